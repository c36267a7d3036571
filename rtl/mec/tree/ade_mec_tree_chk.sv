// ============================================================================
// ade_mec_tree_chk.sv : tree unit assertions
// ============================================================================

// The reset that disables the assertions is the design's asynchronous reset
/* verilator lint_off SYNCASYNCNET */

module ade_mec_tree_chk
  import ade_mec_pkg::*;
  import ade_mec_tree_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic ctl_zeroize,
    input logic locked,

    // Handshakes; of the lookup and result only the tag counts here
    input logic                      req_tree_lookup_valid,
    input logic                      req_tree_lookup_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input tree_lookup_t              req_tree_lookup,
    input logic                      tree_req_result_valid,
    input tree_result_t              tree_req_result,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                      tree_xts_job_valid,
    input logic                      tree_xts_job_ready,
    input xts_job_t                  tree_xts_job,
    input logic                      tree_mac_wr_block_valid,
    input logic                      tree_mac_wr_block_ready,
    input ctx_block_t                tree_mac_wr_block,
    input logic                      tree_mem_rcmd_valid,
    input logic                      tree_mem_rcmd_ready,
    input node_cmd_t                 tree_mem_rcmd,
    input logic                      tree_mem_wcmd_valid,
    input logic                      tree_mem_wcmd_ready,
    input node_cmd_t                 tree_mem_wcmd,
    input logic                      tree_mem_wbeat_valid,
    input logic                      tree_mem_wbeat_ready,
    input logic         [DATA_W-1:0] tree_mem_wbeat,

    // Walks and write-back table
    input logic      [   WALKS-1:0] fetch_valid,
    input node_tag_t [   WALKS-1:0] fetch_tag,
    input logic      [WB_DEPTH-1:0] wb_busy,
    input node_tag_t [WB_DEPTH-1:0] wb_tag,

    // Cache flags
    input logic      [META_ENTRIES-1:0]              valid,
    input logic      [META_ENTRIES-1:0]              top,
    input node_tag_t [META_ENTRIES-1:0]              tag,
    input logic      [META_ENTRIES-1:0][ENTRY_W-1:0] parent,
    input logic      [META_ENTRIES-1:0][  PIN_W-1:0] pins,
    input logic      [META_ENTRIES-1:0][ KIDS_W-1:0] kids,
    input logic                                      evict,
    input logic      [     ENTRY_W-1:0]              victim,

    // Write-back slots whose parent increment is not yet written
    input logic [WB_SLOTS-1:0]              wb_pending,
    input logic [WB_SLOTS-1:0][ENTRY_W-1:0] wb_parent,

    // Node write IDs in use, and node write responses
    input logic        [(1<<SLOT_W)-1:0] wid_busy,
    input logic                          mem_tree_bresp_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input node_bresp_t                   mem_tree_bresp
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int N = META_ENTRIES;

  default clocking @(posedge clk);
  endclocking

  // ==========================================================================
  // Handshakes
  // ==========================================================================

  a_job_hold :
  assert property (disable iff (!rst_n || ctl_zeroize)
    tree_xts_job_valid && !tree_xts_job_ready |=> tree_xts_job_valid && $stable(
      tree_xts_job
  ));

  a_block_hold :
  assert property (disable iff (!rst_n || ctl_zeroize)
    tree_mac_wr_block_valid && !tree_mac_wr_block_ready |=>
        tree_mac_wr_block_valid && $stable(
      tree_mac_wr_block
  ));

  a_rcmd_hold :
  assert property (disable iff (!rst_n || ctl_zeroize || locked)
    tree_mem_rcmd_valid && !tree_mem_rcmd_ready |=> tree_mem_rcmd_valid && $stable(
      tree_mem_rcmd
  ));

  a_wcmd_hold :
  assert property (disable iff (!rst_n || ctl_zeroize || locked)
    tree_mem_wcmd_valid && !tree_mem_wcmd_ready |=> tree_mem_wcmd_valid && $stable(
      tree_mem_wcmd
  ));

  a_wbeat_hold :
  assert property (disable iff (!rst_n)
    tree_mem_wbeat_valid && !tree_mem_wbeat_ready |=>
        tree_mem_wbeat_valid && $stable(
      tree_mem_wbeat
  ));

  a_no_memory_in_locked :
  assert property (disable iff (!rst_n)
    locked || ctl_zeroize |-> !tree_mem_rcmd_valid && !tree_mem_wcmd_valid);

  // ==========================================================================
  // One result per lookup
  // ==========================================================================

  logic [REQ_DEPTH-1:0] open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= '0;
    end else if (ctl_zeroize) begin
      open_q <= '0;
    end else begin
      if (tree_req_result_valid) open_q[tree_req_result.tag] <= 1'b0;
      if (req_tree_lookup_valid && req_tree_lookup_ready) open_q[req_tree_lookup.tag] <= 1'b1;
    end
  end

  a_lookup_once :
  assert property (disable iff (!rst_n || ctl_zeroize)
    req_tree_lookup_valid && req_tree_lookup_ready |-> !open_q[req_tree_lookup.tag]);

  a_result_once :
  assert property (disable iff (!rst_n || ctl_zeroize)
    tree_req_result_valid |-> open_q[tree_req_result.tag]);

  // ==========================================================================
  // Cache invariants
  // ==========================================================================

  logic dup_tag;
  logic dup_fetch;
  logic not_inclusive;
  logic bad_kids;
  logic bad_bounds;
  logic dup_wb;

  always_comb begin
    dup_tag       = 1'b0;
    dup_fetch     = 1'b0;
    not_inclusive = 1'b0;
    bad_kids      = 1'b0;
    bad_bounds    = 1'b0;
    dup_wb        = 1'b0;
    for (int a = 0; a < N; a++) begin
      int children;
      for (int b = a + 1; b < N; b++) begin
        if (valid[a] && valid[b] && (tag[a] == tag[b])) dup_tag = 1'b1;
      end
      for (int w = 0; w < WALKS; w++) begin
        if (valid[a] && fetch_valid[w] && (tag[a] == fetch_tag[w])) dup_fetch = 1'b1;
      end
      if (valid[a] && !top[a]) begin
        if (!valid[parent[a]] || (tag[parent[a]].level != tag[a].level + LEVEL_W'(1)) ||
            (tag[parent[a]].index != (tag[a].index >> 3))) begin
          not_inclusive = 1'b1;
        end
      end
      children = 0;
      for (int b = 0; b < N; b++) begin
        if (valid[b] && !top[b] && (parent[b] == ENTRY_W'(a))) children++;
      end
      for (int s = 0; s < WB_DEPTH; s++) begin
        if (wb_pending[s] && (wb_parent[s] == ENTRY_W'(a))) children++;
      end
      if (valid[a] && (32'(kids[a]) != children)) bad_kids = 1'b1;
      if ((pins[a] == '1) || (kids[a] > KIDS_W'(ARITY))) bad_bounds = 1'b1;
    end
    for (int w = 0; w < WALKS; w++) begin
      for (int v = w + 1; v < WALKS; v++) begin
        if (fetch_valid[w] && fetch_valid[v] && (fetch_tag[w] == fetch_tag[v])) dup_fetch = 1'b1;
      end
    end
    for (int s = 0; s < WB_DEPTH; s++) begin
      for (int t = s + 1; t < WB_DEPTH; t++) begin
        if (wb_busy[s] && wb_busy[t] && (wb_tag[s] == wb_tag[t])) dup_wb = 1'b1;
      end
    end
  end

  a_unique_tags :
  assert property (disable iff (!rst_n) !dup_tag);

  a_unique_fetch :
  assert property (disable iff (!rst_n) !dup_fetch);

  a_inclusive :
  assert property (disable iff (!rst_n) !not_inclusive);

  a_child_counts :
  assert property (disable iff (!rst_n) !bad_kids);

  a_pin_child_bounds :
  assert property (disable iff (!rst_n) !bad_bounds);

  a_unique_writebacks :
  assert property (disable iff (!rst_n) !dup_wb);

  a_evict_free :
  assert property (disable iff (!rst_n)
    evict |-> valid[victim] && (pins[victim] == '0) && (kids[victim] == '0));

  // ==========================================================================
  // Memory order
  // ==========================================================================

  logic fetch_in_wb;

  always_comb begin
    fetch_in_wb = 1'b0;
    for (int s = 0; s < WB_DEPTH; s++) begin
      if (wb_busy[s] && (wb_tag[s] == fetch_tag[WALK_IDX_W'(tree_mem_rcmd.slot)]))
        fetch_in_wb = 1'b1;
    end
  end

  a_no_fetch_in_writeback :
  assert property (disable iff (!rst_n) tree_mem_rcmd_valid |-> !fetch_in_wb);

  a_write_id_free :
  assert property (disable iff (!rst_n || ctl_zeroize)
    tree_mem_wcmd_valid |-> !wid_busy[tree_mem_wcmd.slot]);

  a_write_response_due :
  assert property (disable iff (!rst_n || ctl_zeroize)
    mem_tree_bresp_valid |-> wid_busy[mem_tree_bresp.slot]);

endmodule

bind ade_mec_tree ade_mec_tree_chk u_chk (
    .*,
    .valid     (u_tags.valid_q),
    .top       (u_tags.top_q),
    .tag       (u_tags.tag_q),
    .parent    (u_tags.parent_q),
    .pins      (u_tags.pins_q),
    .kids      (u_tags.kids_q),
    .evict     (u_tags.alloc_evict),
    .victim    (u_tags.cand_q),
    .wb_pending(u_wb.pending),
    .wb_parent (u_wb.parent_q),
    .wid_busy  (u_wb.wid_busy_q)
);
