// ============================================================================
// ade_mec_tree.sv : tree unit, metadata cache, walks and write-back
// ============================================================================

module ade_mec_tree
  import ade_mec_pkg::*;
  import ade_mec_tree_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Control
    input  mec_state_e ctl_state,
    input  mec_cfg_t   ctl_cfg,
    input  logic       ctl_zeroize,
    input  logic       ctl_tree_init_start,
    output logic       tree_ctl_init_done,
    input  logic       ctl_tree_flush_start,
    output logic       tree_ctl_flush_done,
    output logic       tree_ctl_zeroized,
    output logic       tree_ctl_err_valid,
    output err_event_t tree_ctl_err,
    output logic       tree_ctl_walk,
    output logic       tree_ctl_writeback,
    output logic       tree_ctl_hit,

    // Request unit
    input  logic         req_tree_lookup_valid,
    output logic         req_tree_lookup_ready,
    input  tree_lookup_t req_tree_lookup,
    output logic         tree_req_result_valid,
    output tree_result_t tree_req_result,
    input  logic         req_tree_idle,

    // XTS unit
    output logic     tree_xts_job_valid,
    input  logic     tree_xts_job_ready,
    output xts_job_t tree_xts_job,

    // MAC unit
    output logic       tree_mac_wr_block_valid,
    input  logic       tree_mac_wr_block_ready,
    output ctx_block_t tree_mac_wr_block,
    input  logic       mac_tree_rd_tag_valid,
    input  mac_tag_t   mac_tree_rd_tag,
    input  logic       mac_tree_wr_tag_valid,
    input  mac_tag_t   mac_tree_wr_tag,

    // Memory port
    output logic                     tree_mem_rcmd_valid,
    input  logic                     tree_mem_rcmd_ready,
    output node_cmd_t                tree_mem_rcmd,
    output logic                     tree_mem_wcmd_valid,
    input  logic                     tree_mem_wcmd_ready,
    output node_cmd_t                tree_mem_wcmd,
    output logic                     tree_mem_wbeat_valid,
    input  logic                     tree_mem_wbeat_ready,
    output logic        [DATA_W-1:0] tree_mem_wbeat,
    input  logic                     mem_tree_rbeat_valid,
    input  node_rbeat_t              mem_tree_rbeat,
    input  logic                     mem_tree_bresp_valid,
    input  node_bresp_t              mem_tree_bresp
);

  localparam int SRC_PARK = WALKS;
  localparam int SRC_WB = WALKS + 1;
  localparam int SRC_FLUSH = WALKS + 2;
  localparam int SRC_REQ = WALKS + 3;
  localparam int SOURCES = WALKS + 4;
  localparam int SRC_W = $clog2(SOURCES);

  logic locked;
  logic init_clear;
  logic clear;

  assign locked = (ctl_state == ST_LOCKED);
  assign clear  = ctl_zeroize || init_clear;

  // ==========================================================================
  // Signals between the parts
  // ==========================================================================

  logic                                          c0_valid;
  op_t                                           c0_op;
  c0_result_t                                    c0_res;
  logic                                          c1_valid;
  op_t                                           c1_op;
  c0_result_t                                    c1_res;
  logic                                          c4_valid;
  op_t                                           c4_op;
  logic                                          c4_write;
  logic                                          c4_limit;
  logic         [      CTR_W-1:0]                c4_counter;
  logic                                          miss_valid;
  miss_t                                         miss;
  logic                                          pipe_busy;
  logic                                          copy_valid;
  logic         [   WB_IDX_W-1:0]                copy_slot;
  logic         [  NODE_BITS-1:0]                copy_line;
  logic         [      WALKS-1:0][NODE_BITS-1:0] walk_line;

  logic                                          park_nowalk;
  logic         [ WALK_IDX_W-1:0]                park_walk;
  logic         [      WALKS-1:0]                walk_req_valid;
  op_t          [      WALKS-1:0]                walk_req_op;
  logic         [      WALKS-1:0]                walk_grant;
  logic         [      WALKS-1:0]                fetch_valid;
  node_tag_t    [      WALKS-1:0]                fetch_tag;
  logic         [      WALKS-1:0]                release_valid;
  logic         [      WALKS-1:0][  ENTRY_W-1:0] release_entry;
  logic         [      WALKS-1:0]                walk_done;
  logic         [      WALKS-1:0]                walk_fail;
  logic                                          walk_idle_any;
  logic                                          walk_idle_all;
  tree_status_e [      WALKS-1:0]                fail_status;
  node_tag_t    [      WALKS-1:0]                fail_node;
  logic         [      WALKS-1:0]                waiters;
  logic                                          walk_pad_valid;
  xts_job_t                                      walk_pad;
  logic                                          walk_pad_taken;

  logic                                          park_req_valid;
  op_t                                           park_req_op;
  logic                                          park_grant;
  logic                                          park_empty;

  logic                                          tags_claim_valid;
  wb_claim_t                                     tags_claim;
  logic                                          init_claim_valid;
  wb_claim_t                                     init_claim;
  logic                                          claim_valid;
  wb_claim_t                                     claim;
  logic                                          init_claim_ready;
  logic                                          wb_free;
  logic         [   WB_IDX_W-1:0]                wb_free_slot;
  logic                                          wb_req_valid;
  op_t                                           wb_req_op;
  logic                                          wb_grant;
  logic         [      ROOTS-1:0][    CTR_W-1:0] roots;
  logic                                          wb_pad_valid;
  xts_job_t                                      wb_pad;
  logic                                          wb_pad_taken;
  logic                                          wb_err_valid;
  err_event_t                                    wb_err;
  logic         [   WB_DEPTH-1:0]                wb_busy;
  node_tag_t    [   WB_DEPTH-1:0]                wb_tag;
  logic                                          wb_all_free;
  logic                                          wb_any_fill;

  logic         [LEVEL_SLOTS-1:0][  MADDR_W-1:0] level_base;
  logic         [    LEVEL_W-1:0]                top_level;
  logic         [    LEVEL_W-1:0]                flush_level;
  logic                                          flush_found;
  logic         [    ENTRY_W-1:0]                flush_entry;
  logic                                          flush_req_valid;
  op_t                                           flush_req_op;
  logic                                          flush_grant;
  logic                                          flush_back;

  // ==========================================================================
  // Operation arbiter
  // ==========================================================================

  // Round robin over every source, the request port included, so that parent
  // increments, walks and lookups all make progress. The port's ready does
  // not depend on its valid.
  logic         [    SOURCES-1:0]                want;
  logic         [    SOURCES-1:0]                want_ready;
  op_t                                           lookup_op;
  logic         [      SRC_W-1:0]                rr_q;
  logic         [      SRC_W-1:0]                pick;
  logic         [      SRC_W-1:0]                pick_ready;
  logic                                          pick_any;
  op_t                                           granted_op;

  always_comb begin
    lookup_op            = '0;
    lookup_op.kind       = OP_LOOKUP;
    lookup_op.node.index = NODE_W'(req_tree_lookup.line >> 3);
    lookup_op.k          = req_tree_lookup.line[K_W-1:0];
    lookup_op.tag        = req_tree_lookup.tag;
    lookup_op.incr       = req_tree_lookup.incr;
  end

  always_comb begin
    want                = '0;
    want[WALKS-1:0]     = walk_req_valid;
    want[SRC_PARK]      = park_req_valid;
    want[SRC_WB]        = wb_req_valid;
    want[SRC_FLUSH]     = flush_req_valid;
    want[SRC_REQ]       = req_tree_lookup_valid;
    want_ready          = want;
    want_ready[SRC_REQ] = 1'b1;
  end

  function automatic logic [SRC_W-1:0] rotate_pick(logic [SOURCES-1:0] wants,
                                                   logic [SRC_W-1:0] first);
    logic [SRC_W-1:0] found_at;
    logic found;
    found_at = '0;
    found    = 1'b0;
    for (int i = 0; i < SOURCES; i++) begin
      if (!found && (SRC_W'(i) >= first) && wants[i]) begin
        found_at = SRC_W'(i);
        found    = 1'b1;
      end
    end
    for (int i = 0; i < SOURCES; i++) begin
      if (!found && wants[i]) begin
        found_at = SRC_W'(i);
        found    = 1'b1;
      end
    end
    return found_at;
  endfunction

  assign pick                  = rotate_pick(want, rr_q);
  assign pick_ready            = rotate_pick(want_ready, rr_q);
  assign pick_any              = |want;

  assign req_tree_lookup_ready = (pick_ready == SRC_W'(SRC_REQ));

  always_comb begin
    granted_op = lookup_op;
    for (int w = 0; w < WALKS; w++) begin
      if (pick == SRC_W'(w)) granted_op = walk_req_op[w];
    end
    if (pick == SRC_W'(SRC_PARK)) granted_op = park_req_op;
    if (pick == SRC_W'(SRC_WB)) granted_op = wb_req_op;
    if (pick == SRC_W'(SRC_FLUSH)) granted_op = flush_req_op;
  end

  always_comb begin
    for (int w = 0; w < WALKS; w++) begin
      walk_grant[w] = pick_any && !clear && (pick == SRC_W'(w));
    end
  end

  assign park_grant  = pick_any && !clear && (pick == SRC_W'(SRC_PARK));
  assign wb_grant    = pick_any && !clear && (pick == SRC_W'(SRC_WB));
  assign flush_grant = pick_any && !clear && (pick == SRC_W'(SRC_FLUSH));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_q <= '0;
    end else if (pick_any) begin
      rr_q <= (pick == SRC_W'(SOURCES - 1)) ? '0 : pick + SRC_W'(1);
    end
  end

  // ==========================================================================
  // Parts
  // ==========================================================================

  ade_mec_tree_pipe u_pipe (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .op_valid    (pick_any && !clear),
      .op          (granted_op),
      .c0_valid    (c0_valid),
      .c0_op       (c0_op),
      .c0_res      (c0_res),
      .c1_valid    (c1_valid),
      .c1_op       (c1_op),
      .c1_res      (c1_res),
      .miss_valid  (miss_valid),
      .miss        (miss),
      .hit_event   (tree_ctl_hit),
      .walk_line   (walk_line),
      .copy_valid  (copy_valid),
      .copy_slot   (copy_slot),
      .copy_line   (copy_line),
      .c4_valid    (c4_valid),
      .c4_op       (c4_op),
      .c4_write    (c4_write),
      .c4_limit    (c4_limit),
      .c4_counter  (c4_counter),
      .result_valid(tree_req_result_valid),
      .result      (tree_req_result),
      .busy        (pipe_busy)
  );

  ade_mec_tree_tags u_tags (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (clear),
      .c0_valid     (c0_valid),
      .c0_op        (c0_op),
      .c0_res       (c0_res),
      .fetch_valid  (fetch_valid),
      .fetch_tag    (fetch_tag),
      .wb_free      (wb_free),
      .wb_free_slot (wb_free_slot),
      .claim_valid  (tags_claim_valid),
      .claim        (tags_claim),
      .c4_valid     (c4_valid),
      .c4_op        (c4_op),
      .c4_write     (c4_write),
      .c4_limit     (c4_limit),
      .release_valid(release_valid),
      .release_entry(release_entry),
      .flush_level  (flush_level),
      .flush_found  (flush_found),
      .flush_entry  (flush_entry)
  );

  ade_mec_tree_walk u_walk (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (clear),
      .locked       (locked || ctl_zeroize),
      .level_base   (level_base),
      .top_level    (top_level),
      .miss_valid   (miss_valid),
      .miss         (miss),
      .park_nowalk  (park_nowalk),
      .park_walk    (park_walk),
      .walk_start   (tree_ctl_walk),
      .c0_valid     (c0_valid),
      .c0_op        (c0_op),
      .c0_res       (c0_res),
      .c1_valid     (c1_valid),
      .c1_op        (c1_op),
      .c1_res       (c1_res),
      .c4_valid     (c4_valid),
      .c4_op        (c4_op),
      .c4_counter   (c4_counter),
      .req_valid    (walk_req_valid),
      .req_op       (walk_req_op),
      .grant        (walk_grant),
      .fetch_valid  (fetch_valid),
      .fetch_tag    (fetch_tag),
      .release_valid(release_valid),
      .release_entry(release_entry),
      .wb_busy      (wb_busy),
      .wb_tag       (wb_tag),
      .roots        (roots),
      .rcmd_valid   (tree_mem_rcmd_valid),
      .rcmd_ready   (tree_mem_rcmd_ready),
      .rcmd         (tree_mem_rcmd),
      .rbeat_valid  (mem_tree_rbeat_valid),
      .rbeat        (mem_tree_rbeat),
      .rd_tag_valid (mac_tree_rd_tag_valid),
      .rd_tag       (mac_tree_rd_tag),
      .pad_valid    (walk_pad_valid),
      .pad          (walk_pad),
      .pad_taken    (walk_pad_taken),
      .walk_done    (walk_done),
      .walk_fail    (walk_fail),
      .walk_idle_any(walk_idle_any),
      .walk_idle_all(walk_idle_all),
      .fail_status  (fail_status),
      .fail_node    (fail_node),
      .waiters      (waiters),
      .walk_line    (walk_line)
  );

  ade_mec_tree_park u_park (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (clear),
      .miss_valid   (miss_valid),
      .miss         (miss),
      .park_nowalk  (park_nowalk),
      .park_walk    (park_walk),
      .walk_done    (walk_done),
      .walk_fail    (walk_fail),
      .walk_idle_any(walk_idle_any),
      .fail_status  (fail_status),
      .fail_node    (fail_node),
      .req_valid    (park_req_valid),
      .req_op       (park_req_op),
      .grant        (park_grant),
      .waiters      (waiters),
      .empty        (park_empty)
  );

  // The C0 stage claims a slot first; the init engine takes the other cycles
  assign claim_valid = tags_claim_valid || (init_claim_valid && wb_free);
  assign init_claim_ready = init_claim_valid && wb_free && !tags_claim_valid;

  always_comb begin
    claim = tags_claim;
    if (!tags_claim_valid) begin
      claim      = init_claim;
      claim.slot = wb_free_slot;
    end
  end

  ade_mec_tree_wb u_wb (
      .clk         (clk),
      .rst_n       (rst_n),
      .zeroize     (ctl_zeroize),
      .init_clear  (init_clear),
      .locked      (locked),
      .level_base  (level_base),
      .claim_valid (claim_valid),
      .claim       (claim),
      .free_any    (wb_free),
      .free_slot   (wb_free_slot),
      .copy_valid  (copy_valid),
      .copy_slot   (copy_slot),
      .copy_line   (copy_line),
      .req_valid   (wb_req_valid),
      .req_op      (wb_req_op),
      .grant       (wb_grant),
      .c4_valid    (c4_valid),
      .c4_op       (c4_op),
      .c4_limit    (c4_limit),
      .c4_counter  (c4_counter),
      .roots       (roots),
      .pad_valid   (wb_pad_valid),
      .pad         (wb_pad),
      .pad_taken   (wb_pad_taken),
      .block_valid (tree_mac_wr_block_valid),
      .block_ready (tree_mac_wr_block_ready),
      .block       (tree_mac_wr_block),
      .wr_tag_valid(mac_tree_wr_tag_valid),
      .wr_tag      (mac_tree_wr_tag),
      .wcmd_valid  (tree_mem_wcmd_valid),
      .wcmd_ready  (tree_mem_wcmd_ready),
      .wcmd        (tree_mem_wcmd),
      .wbeat_valid (tree_mem_wbeat_valid),
      .wbeat_ready (tree_mem_wbeat_ready),
      .wbeat       (tree_mem_wbeat),
      .bresp_valid (mem_tree_bresp_valid),
      .bresp       (mem_tree_bresp),
      .err_valid   (wb_err_valid),
      .err         (wb_err),
      .busy        (wb_busy),
      .busy_tag    (wb_tag),
      .all_free    (wb_all_free),
      .any_fill    (wb_any_fill),
      .writeback   (tree_ctl_writeback)
  );

  assign flush_back = c1_valid && (c1_op.kind == OP_FLUSH);

  ade_mec_tree_init u_init (
      .clk            (clk),
      .rst_n          (rst_n),
      .zeroize        (ctl_zeroize),
      .locked         (locked),
      .cfg            (ctl_cfg),
      .level_base     (level_base),
      .top_level      (top_level),
      .init_start     (ctl_tree_init_start),
      .init_done      (tree_ctl_init_done),
      .init_clear     (init_clear),
      .claim_valid    (init_claim_valid),
      .claim          (init_claim),
      .claim_ready    (init_claim_ready),
      .flush_start    (ctl_tree_flush_start),
      .flush_done     (tree_ctl_flush_done),
      .req_idle       (req_tree_idle),
      .units_idle     (walk_idle_all && park_empty && !pipe_busy),
      .wb_all_free    (wb_all_free),
      .wb_any_fill    (wb_any_fill),
      .wb_free        (wb_free),
      .flush_level    (flush_level),
      .flush_found    (flush_found),
      .flush_entry    (flush_entry),
      .flush_req_valid(flush_req_valid),
      .flush_req_op   (flush_req_op),
      .flush_grant    (flush_grant),
      .flush_back     (flush_back)
  );

  // ==========================================================================
  // Pad jobs
  // ==========================================================================

  // One output register; read-lane and write-lane pads take turns.
  logic     job_valid_q;
  xts_job_t job_q;
  logic     job_turn_q;
  logic     job_load;
  logic     take_walk;

  assign job_load = (!job_valid_q || tree_xts_job_ready) && (walk_pad_valid || wb_pad_valid);
  assign take_walk = walk_pad_valid && (!wb_pad_valid || !job_turn_q);
  assign walk_pad_taken = job_load && take_walk;
  assign wb_pad_taken = job_load && !take_walk;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_valid_q <= 1'b0;
      job_q       <= '0;
      job_turn_q  <= 1'b0;
    end else if (ctl_zeroize) begin
      job_valid_q <= 1'b0;
      job_q       <= '0;
      job_turn_q  <= 1'b0;
    end else if (job_load) begin
      job_valid_q <= 1'b1;
      job_q       <= take_walk ? walk_pad : wb_pad;
      job_turn_q  <= take_walk;
    end else if (tree_xts_job_ready) begin
      job_valid_q <= 1'b0;
    end
  end

  assign tree_xts_job_valid = job_valid_q;
  assign tree_xts_job       = job_q;

  // ==========================================================================
  // Errors and zeroize
  // ==========================================================================

  // No error is raised in LOCKED or during a zeroize
  assign tree_ctl_err_valid = wb_err_valid && !locked && !ctl_zeroize;
  assign tree_ctl_err       = wb_err;

  logic zeroized_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zeroized_q <= 1'b0;
    end else begin
      zeroized_q <= ctl_zeroize;
    end
  end

  assign tree_ctl_zeroized = ctl_zeroize && zeroized_q;

endmodule
