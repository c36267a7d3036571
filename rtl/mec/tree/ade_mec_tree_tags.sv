// ============================================================================
// ade_mec_tree_tags.sv : metadata cache tags, flags and victim search
// ============================================================================

module ade_mec_tree_tags
  import ade_mec_pkg::*;
  import ade_mec_tree_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,

    // C0 stage; each part reads only the fields of its operations
    input  logic       c0_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  op_t        c0_op,
    /* verilator lint_on UNUSEDSIGNAL */
    output c0_result_t c0_res,

    // In-fetch tags of the walks
    input logic      [WALKS-1:0] fetch_valid,
    input node_tag_t [WALKS-1:0] fetch_tag,

    // Write-back slots
    input  logic                     wb_free,
    input  logic      [WB_IDX_W-1:0] wb_free_slot,
    output logic                     claim_valid,
    output wb_claim_t                claim,

    // C4 stage
    input logic c4_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input op_t  c4_op,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic c4_write,
    input logic c4_limit,

    // Entries given back by failed walks
    input logic [WALKS-1:0]              release_valid,
    input logic [WALKS-1:0][ENTRY_W-1:0] release_entry,

    // Flush search
    input  logic [LEVEL_W-1:0] flush_level,
    output logic               flush_found,
    output logic [ENTRY_W-1:0] flush_entry
);

  localparam int N = META_ENTRIES;

  logic      [      N-1:0]              valid_q;
  logic      [      N-1:0]              reserved_q;
  logic      [      N-1:0]              dirty_q;
  logic      [      N-1:0]              top_q;
  node_tag_t [      N-1:0]              tag_q;
  logic      [      N-1:0][ENTRY_W-1:0] parent_q;
  logic      [      N-1:0][  PIN_W-1:0] pins_q;
  logic      [      N-1:0][ KIDS_W-1:0] kids_q;
  logic      [ENTRY_W-1:0]              rr_q;
  logic      [ENTRY_W-1:0]              cand_q;
  logic                                 cand_valid_q;
  logic                                 flush_found_q;
  logic      [ENTRY_W-1:0]              flush_entry_q;

  // ==========================================================================
  // Tag compare
  // ==========================================================================

  logic      [      N-1:0]              hit_vec;
  logic      [ENTRY_W-1:0]              hit_idx;
  logic                                 hit_any;
  logic                                 fetch_hit;
  logic                                 compare_op;

  always_comb begin
    hit_idx = '0;
    for (int e = 0; e < N; e++) begin
      hit_vec[e] = valid_q[e] && (tag_q[e] == c0_op.node);
      if (hit_vec[e]) hit_idx |= ENTRY_W'(e);
    end
    fetch_hit = 1'b0;
    for (int w = 0; w < WALKS; w++) begin
      if (fetch_valid[w] && (fetch_tag[w] == c0_op.node)) fetch_hit = 1'b1;
    end
  end

  assign hit_any = |hit_vec;
  assign compare_op = c0_valid &&
      ((c0_op.kind == OP_LOOKUP) || (c0_op.kind == OP_WALK) || (c0_op.kind == OP_FIND));

  // ==========================================================================
  // Allocation and flush checks
  // ==========================================================================

  // The candidate was searched in the previous cycle and is checked again
  // here, where no compare of the same cycle can pin it.
  logic cand_free;
  logic cand_evict;
  logic alloc_ok;
  logic alloc_evict;
  logic alloc_dirty;
  logic alloc_clean;
  logic flush_ok;

  assign cand_free = !valid_q[cand_q] && !reserved_q[cand_q];
  assign cand_evict = valid_q[cand_q] && (pins_q[cand_q] == '0) && (kids_q[cand_q] == '0) &&
      (!dirty_q[cand_q] || wb_free);
  assign alloc_ok = c0_valid && (c0_op.kind == OP_ALLOC) && cand_valid_q && (cand_free || cand_evict);
  assign alloc_evict = alloc_ok && !cand_free;
  assign alloc_dirty = alloc_evict && dirty_q[cand_q];
  assign alloc_clean = alloc_evict && !dirty_q[cand_q];

  assign flush_ok = c0_valid && (c0_op.kind == OP_FLUSH) && valid_q[c0_op.entry] &&
      dirty_q[c0_op.entry] && (pins_q[c0_op.entry] == '0) && wb_free;

  always_comb begin
    c0_res         = '0;
    c0_res.hit     = compare_op && hit_any;
    c0_res.infetch = compare_op && !hit_any && fetch_hit;
    c0_res.ok      = alloc_ok || flush_ok;
    c0_res.copy    = alloc_dirty || flush_ok;
    c0_res.entry   = (c0_op.kind == OP_ALLOC) ? cand_q : hit_idx;
    c0_res.slot    = wb_free_slot;
  end

  always_comb begin
    claim        = '0;
    claim.slot   = wb_free_slot;
    claim.kind   = flush_ok ? WB_FLUSH : WB_EVICT;
    claim.node   = flush_ok ? tag_q[c0_op.entry] : tag_q[cand_q];
    claim.parent = flush_ok ? parent_q[c0_op.entry] : parent_q[cand_q];
    claim.top    = flush_ok ? top_q[c0_op.entry] : top_q[cand_q];
  end

  assign claim_valid = alloc_dirty || flush_ok;

  // ==========================================================================
  // Flag updates
  // ==========================================================================

  logic c4_unpin;
  logic c4_insert;
  logic c4_dirty;
  logic c4_drop_child;

  assign c4_unpin = c4_valid &&
      ((c4_op.kind == OP_LOOKUP) || (c4_op.kind == OP_PARENT) || (c4_op.kind == OP_UNPIN));
  assign c4_insert = c4_valid && (c4_op.kind == OP_INSERT);
  assign c4_dirty = c4_valid && c4_write && ((c4_op.kind == OP_LOOKUP) || (c4_op.kind == OP_PARENT));
  assign c4_drop_child = c4_valid && (c4_op.kind == OP_PARENT) && c4_op.evict && !c4_limit;

  logic [N-1:0] valid_d;
  logic [N-1:0] reserved_d;
  logic [N-1:0] dirty_d;
  logic [N-1:0][PIN_W-1:0] pins_d;
  logic [N-1:0][KIDS_W-1:0] kids_d;
  logic [N-1:0] insert_vec;

  always_comb begin
    for (int e = 0; e < N; e++) begin
      logic pin_up;
      logic pin_down;
      logic kid_up;
      logic [1:0] kid_down;
      logic is_cand;
      logic is_c0;
      logic is_c4;

      is_cand = (cand_q == ENTRY_W'(e));
      is_c0 = (c0_op.entry == ENTRY_W'(e));
      is_c4 = (c4_op.entry == ENTRY_W'(e));
      insert_vec[e] = c4_insert && is_c4;

      pin_up = (compare_op && hit_vec[e]) || (c0_valid && (c0_op.kind == OP_PARENT) && is_c0);
      pin_down = (c4_unpin && is_c4) || (c4_insert && !c4_op.top && (c4_op.parent == ENTRY_W'(e)));
      pins_d[e] = insert_vec[e] ? PIN_W'(1) : pins_q[e] + PIN_W'(pin_up) - PIN_W'(pin_down);

      kid_up = c4_insert && !c4_op.top && (c4_op.parent == ENTRY_W'(e));
      kid_down = 2'(c4_drop_child && is_c4) +
          2'(alloc_clean && !top_q[cand_q] && (parent_q[cand_q] == ENTRY_W'(e)));
      kids_d[e] = insert_vec[e] ? '0 : kids_q[e] + KIDS_W'(kid_up) - KIDS_W'(kid_down);

      valid_d[e] = valid_q[e];
      reserved_d[e] = reserved_q[e];
      dirty_d[e] = dirty_q[e];
      if (alloc_ok && is_cand) begin
        valid_d[e] = 1'b0;
        reserved_d[e] = 1'b1;
        dirty_d[e] = 1'b0;
      end
      if (flush_ok && is_c0) dirty_d[e] = 1'b0;
      for (int w = 0; w < WALKS; w++) begin
        if (release_valid[w] && (release_entry[w] == ENTRY_W'(e))) reserved_d[e] = 1'b0;
      end
      if (c4_dirty && is_c4) dirty_d[e] = 1'b1;
      if (insert_vec[e]) begin
        valid_d[e] = 1'b1;
        reserved_d[e] = 1'b0;
        dirty_d[e] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q    <= '0;
      reserved_q <= '0;
      dirty_q    <= '0;
      pins_q     <= '0;
      kids_q     <= '0;
    end else if (clear) begin
      valid_q    <= '0;
      reserved_q <= '0;
      dirty_q    <= '0;
      pins_q     <= '0;
      kids_q     <= '0;
    end else begin
      valid_q    <= valid_d;
      reserved_q <= reserved_d;
      dirty_q    <= dirty_d;
      pins_q     <= pins_d;
      kids_q     <= kids_d;
    end
  end

  // Tag, parent and top of an inserted node
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_q    <= '0;
      parent_q <= '0;
      top_q    <= '0;
    end else begin
      for (int e = 0; e < N; e++) begin
        if (insert_vec[e]) begin
          tag_q[e]    <= c4_op.node;
          parent_q[e] <= c4_op.parent;
          top_q[e]    <= c4_op.top;
        end
      end
    end
  end

  // ==========================================================================
  // Victim and flush search
  // ==========================================================================

  // A free entry is taken first. Otherwise the victim is the first valid,
  // unpinned and childless entry at or after the round-robin pointer; a dirty
  // one needs a free write-back slot.
  logic [N-1:0] free_vec;
  logic [N-1:0] evict_vec;
  logic [N-1:0] evict_high;
  logic [N-1:0] flush_vec;
  logic [ENTRY_W-1:0] free_pick;
  logic [ENTRY_W-1:0] evict_pick;
  logic [ENTRY_W-1:0] high_pick;
  logic [ENTRY_W-1:0] flush_pick;

  always_comb begin
    free_pick  = '0;
    evict_pick = '0;
    high_pick  = '0;
    flush_pick = '0;
    for (int e = N - 1; e >= 0; e--) begin
      free_vec[e] = !valid_q[e] && !reserved_q[e];
      evict_vec[e] = valid_q[e] && (pins_q[e] == '0) && (kids_q[e] == '0) && (!dirty_q[e] || wb_free);
      evict_high[e] = evict_vec[e] && (ENTRY_W'(e) >= rr_q);
      flush_vec[e] = valid_q[e] && dirty_q[e] && (tag_q[e].level == flush_level);
      if (free_vec[e]) free_pick = ENTRY_W'(e);
      if (evict_vec[e]) evict_pick = ENTRY_W'(e);
      if (evict_high[e]) high_pick = ENTRY_W'(e);
      if (flush_vec[e]) flush_pick = ENTRY_W'(e);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_q        <= '0;
      cand_valid_q  <= 1'b0;
      flush_found_q <= 1'b0;
      flush_entry_q <= '0;
    end else if (clear) begin
      cand_q        <= '0;
      cand_valid_q  <= 1'b0;
      flush_found_q <= 1'b0;
      flush_entry_q <= '0;
    end else begin
      cand_q        <= (|free_vec) ? free_pick : ((|evict_high) ? high_pick : evict_pick);
      cand_valid_q  <= (|free_vec) || (|evict_vec);
      flush_found_q <= |flush_vec;
      flush_entry_q <= flush_pick;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_q <= '0;
    end else if (clear) begin
      rr_q <= '0;
    end else if (alloc_evict) begin
      rr_q <= cand_q + ENTRY_W'(1);
    end
  end

  assign flush_found = flush_found_q;
  assign flush_entry = flush_entry_q;

endmodule
