// ============================================================================
// ade_mec_tree_wb.sv : write-back slots, node signing and root counters
// ============================================================================

module ade_mec_tree_wb
  import ade_mec_pkg::*;
  import ade_mec_tree_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic zeroize,
    input logic init_clear,
    input logic locked,

    input logic [LEVEL_SLOTS-1:0][MADDR_W-1:0] level_base,

    // Slot claims and copies
    input  logic                      claim_valid,
    input  wb_claim_t                 claim,
    output logic                      free_any,
    output logic      [ WB_IDX_W-1:0] free_slot,
    input  logic                      copy_valid,
    input  logic      [ WB_IDX_W-1:0] copy_slot,
    input  logic      [NODE_BITS-1:0] copy_line,

    // Parent increments
    output logic             req_valid,
    output op_t              req_op,
    input  logic             grant,
    input  logic             c4_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  op_t              c4_op,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic             c4_limit,
    input  logic [CTR_W-1:0] c4_counter,

    output logic [ROOTS-1:0][CTR_W-1:0] roots,

    // Signing
    output logic       pad_valid,
    output xts_job_t   pad,
    input  logic       pad_taken,
    output logic       block_valid,
    input  logic       block_ready,
    output ctx_block_t block,
    input  logic       wr_tag_valid,
    input  mac_tag_t   wr_tag,

    // Node writes
    output logic                     wcmd_valid,
    input  logic                     wcmd_ready,
    output node_cmd_t                wcmd,
    output logic                     wbeat_valid,
    input  logic                     wbeat_ready,
    output logic        [DATA_W-1:0] wbeat,
    input  logic                     bresp_valid,
    input  node_bresp_t              bresp,

    output logic       err_valid,
    output err_event_t err,

    // Write-back table
    output logic      [WB_DEPTH-1:0] busy,
    output node_tag_t [WB_DEPTH-1:0] busy_tag,
    output logic                     all_free,
    output logic                     any_fill,
    output logic                     writeback
);

  typedef enum logic [2:0] {
    S_FREE  = 3'd0,
    S_FILL  = 3'd1,
    S_SIGN  = 3'd2,
    S_SEND  = 3'd3,
    S_WAIT  = 3'd4,
    S_STUCK = 3'd5,
    S_DRAIN = 3'd6
  } slot_state_e;

  localparam int N = WB_DEPTH;
  // The slot arrays are padded to a power of two, so that every slot number
  // selects a defined entry. The spare entries keep their reset values.
  localparam int P = WB_SLOTS;

  slot_state_e [       P-1:0]                 state_q;
  wb_kind_e    [       P-1:0]                 kind_q;
  node_tag_t   [       P-1:0]                 node_q;
  logic        [       P-1:0][   ENTRY_W-1:0] parent_q;
  logic        [       P-1:0]                 top_q;
  logic        [       P-1:0][   MADDR_W-1:0] addr_q;
  logic        [       P-1:0][ NODE_BITS-1:0] data_q;
  logic        [       P-1:0]                 data_ok_q;
  logic        [       P-1:0][     CTR_W-1:0] ctr_q;
  logic        [       P-1:0]                 ctr_ok_q;
  logic        [       P-1:0]                 par_pend_q;
  logic        [       P-1:0]                 pad_done_q;
  logic        [       P-1:0][           2:0] blocks_q;
  logic        [       P-1:0]                 tag_ok_q;
  logic        [       P-1:0][NODE_MAC_W-1:0] mac_q;
  logic        [       P-1:0]                 beats_done_q;
  logic        [       P-1:0]                 err_pend_q;
  err_code_e   [       P-1:0]                 err_code_q;
  logic        [   ROOTS-1:0][     CTR_W-1:0] roots_q;

  // ==========================================================================
  // Slot picks
  // ==========================================================================

  logic        [       N-1:0]                 is_free;
  logic        [       N-1:0]                 want_parent;
  logic        [       N-1:0]                 want_root;
  logic        [       N-1:0]                 want_pad;
  logic        [       N-1:0]                 want_block;
  logic        [       N-1:0]                 want_send;
  logic        [       N-1:0]                 want_err;
  logic        [WB_IDX_W-1:0]                 parent_pick;
  logic        [WB_IDX_W-1:0]                 root_pick;
  logic        [WB_IDX_W-1:0]                 pad_pick;
  logic        [WB_IDX_W-1:0]                 block_pick;
  logic        [WB_IDX_W-1:0]                 send_pick;
  logic        [WB_IDX_W-1:0]                 err_pick;

  always_comb begin
    free_slot   = '0;
    parent_pick = '0;
    root_pick   = '0;
    pad_pick    = '0;
    block_pick  = '0;
    send_pick   = '0;
    err_pick    = '0;
    for (int s = N - 1; s >= 0; s--) begin
      logic filling;
      filling = (state_q[s] == S_FILL) && !ctr_ok_q[s];
      is_free[s] = (state_q[s] == S_FREE);
      want_parent[s] = filling && !top_q[s] && !par_pend_q[s];
      want_root[s] = filling && top_q[s];
      want_pad[s] = (state_q[s] == S_SIGN) && !pad_done_q[s];
      want_block[s] = (state_q[s] == S_SIGN) && (blocks_q[s] == '0);
      want_send[s] = (state_q[s] == S_SEND);
      want_err[s] = err_pend_q[s];
      if (is_free[s]) free_slot = WB_IDX_W'(s);
      if (want_parent[s]) parent_pick = WB_IDX_W'(s);
      if (want_root[s]) root_pick = WB_IDX_W'(s);
      if (want_pad[s]) pad_pick = WB_IDX_W'(s);
      if (want_block[s]) block_pick = WB_IDX_W'(s);
      if (want_send[s]) send_pick = WB_IDX_W'(s);
      if (want_err[s]) err_pick = WB_IDX_W'(s);
    end
  end

  assign free_any  = |is_free;

  // ==========================================================================
  // Parent counters
  // ==========================================================================

  assign req_valid = |want_parent;

  always_comb begin
    req_op       = '0;
    req_op.kind  = OP_PARENT;
    req_op.entry = parent_q[parent_pick];
    req_op.k     = node_q[parent_pick].index[K_W-1:0];
    req_op.slot  = parent_pick;
    req_op.evict = (kind_q[parent_pick] == WB_EVICT);
  end

  // A write-back of a top node increments its root counter in place
  logic [ROOT_W-1:0] root_index;
  logic [ CTR_W-1:0] root_value;
  logic              root_step;
  logic              root_limit;

  assign root_index = node_q[root_pick].index[ROOT_W-1:0];
  assign root_value = roots_q[root_index];
  assign root_step  = |want_root;
  assign root_limit = (root_value == CTR_MAX);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      roots_q <= '0;
    end else if (zeroize || init_clear) begin
      roots_q <= '0;
    end else if (root_step && !root_limit) begin
      roots_q[root_index] <= root_value + CTR_W'(1);
    end
  end

  assign roots = roots_q;

  logic parent_back;
  assign parent_back = c4_valid && (c4_op.kind == OP_PARENT);

  // ==========================================================================
  // MAC blocks
  // ==========================================================================

  // The four blocks of one slot leave back to back from an output register.
  logic                      stream_q;
  logic       [WB_IDX_W-1:0] stream_slot_q;
  logic                      block_valid_q;
  ctx_block_t                block_q;
  logic                      block_load;
  logic       [WB_IDX_W-1:0] block_src;
  logic       [         2:0] block_num;

  assign block_src  = stream_q ? stream_slot_q : block_pick;
  assign block_num  = blocks_q[block_src];
  assign block_load = (!block_valid_q || block_ready) && (stream_q || (|want_block));

  // The MAC unit zeroes bytes 56 to 63 of a node's last block itself
  logic [LINE_BEATS*DATA_W-1:0] block_image;

  assign block_image = {{(LINE_BEATS * DATA_W - NODE_BITS) {1'b0}}, data_q[block_src]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_q      <= 1'b0;
      stream_slot_q <= '0;
      block_valid_q <= 1'b0;
      block_q       <= '0;
    end else if (zeroize) begin
      stream_q      <= 1'b0;
      stream_slot_q <= '0;
      block_valid_q <= 1'b0;
      block_q       <= '0;
    end else begin
      if (block_load) begin
        stream_q      <= (block_num != 3'd3);
        stream_slot_q <= block_src;
        block_valid_q <= 1'b1;
        block_q.ctx   <= {1'b1, TAG_W'(block_src)};
        block_q.beat  <= BEAT_W'(block_num);
        block_q.block <= block_image[DATA_W*block_num[1:0]+:DATA_W];
      end else if (block_ready) begin
        block_valid_q <= 1'b0;
      end
    end
  end

  assign block_valid = block_valid_q;
  assign block       = block_q;

  // ==========================================================================
  // Pads
  // ==========================================================================

  assign pad_valid   = |want_pad;

  always_comb begin
    pad       = '0;
    pad.kind  = XJOB_PAD;
    pad.lane  = LANE_WRITE;
    pad.ctx   = {1'b1, TAG_W'(pad_pick)};
    pad.block = node_j0(ctr_q[pad_pick], node_q[pad_pick]);
  end

  // ==========================================================================
  // Write IDs
  // ==========================================================================

  // A node write holds its memory ID until its B. A write-back keeps its slot
  // (and so its node in the table) until then too, but an init write gives
  // its slot back once its beats have left, so more init writes are in
  // flight than there are slots.
  localparam int WIDS = 1 << SLOT_W;

  logic      [  WIDS-1:0]               wid_busy_q;
  logic      [  WIDS-1:0][WB_IDX_W-1:0] wid_slot_q;
  logic      [  WIDS-1:0]               wid_init_q;
  node_tag_t [  WIDS-1:0]               wid_node_q;
  logic      [  WIDS-1:0]               wid_err_q;
  logic      [SLOT_W-1:0]               wid_pick;
  logic      [SLOT_W-1:0]               wid_err_pick;
  logic                                 wid_free;
  logic                                 bresp_hit;
  logic                                 wid_err_out;

  always_comb begin
    wid_pick     = '0;
    wid_err_pick = '0;
    for (int i = WIDS - 1; i >= 0; i--) begin
      if (!wid_busy_q[i]) wid_pick = SLOT_W'(i);
      if (wid_err_q[i]) wid_err_pick = SLOT_W'(i);
    end
  end

  assign wid_free  = !(&wid_busy_q);
  assign bresp_hit = bresp_valid && wid_busy_q[bresp.slot];

  // ==========================================================================
  // Write commands and beats
  // ==========================================================================

  logic                wcmd_busy_q;
  logic [WB_IDX_W-1:0] wcmd_slot_q;
  logic [  SLOT_W-1:0] wcmd_id_q;
  logic                wcmd_fire;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wcmd_busy_q <= 1'b0;
      wcmd_slot_q <= '0;
      wcmd_id_q   <= '0;
    end else if (zeroize) begin
      wcmd_busy_q <= 1'b0;
      wcmd_slot_q <= '0;
      wcmd_id_q   <= '0;
    end else if (wcmd_busy_q) begin
      if (wcmd_fire) wcmd_busy_q <= 1'b0;
    end else if ((|want_send) && wid_free && !locked) begin
      wcmd_busy_q <= 1'b1;
      wcmd_slot_q <= send_pick;
      wcmd_id_q   <= wid_pick;
    end
  end

  assign wcmd_valid = wcmd_busy_q && !locked && !zeroize;
  assign wcmd_fire  = wcmd_valid && wcmd_ready;
  assign writeback  = wcmd_fire && (kind_q[wcmd_slot_q] != WB_INIT);

  always_comb begin
    wcmd      = '0;
    wcmd.slot = wcmd_id_q;
    wcmd.addr = addr_q[wcmd_slot_q];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wid_busy_q <= '0;
      wid_slot_q <= '0;
      wid_init_q <= '0;
      wid_node_q <= '0;
      wid_err_q  <= '0;
    end else if (zeroize) begin
      wid_busy_q <= '0;
      wid_err_q  <= '0;
    end else begin
      if (bresp_hit) begin
        wid_busy_q[bresp.slot] <= 1'b0;
        if (bresp.error) wid_err_q[bresp.slot] <= 1'b1;
      end
      if (wid_err_out) wid_err_q[wid_err_pick] <= 1'b0;
      if (wcmd_fire) begin
        wid_busy_q[wcmd_id_q] <= 1'b1;
        wid_slot_q[wcmd_id_q] <= wcmd_slot_q;
        wid_init_q[wcmd_id_q] <= (kind_q[wcmd_slot_q] == WB_INIT);
        wid_node_q[wcmd_id_q] <= node_q[wcmd_slot_q];
      end
    end
  end

  // Beats follow in command order, and are sent even in LOCKED and zeroize
  // because the memory port owes them for its issued command.
  logic                beat_head_valid;
  logic [WB_IDX_W-1:0] beat_head;
  logic [  BEAT_W-1:0] beat_q;
  logic                beat_fire;
  logic                beat_last;

  ade_fifo #(
      .WIDTH(WB_IDX_W),
      .DEPTH(N)
  ) u_beat_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (wcmd_fire),
      /* verilator lint_off PINCONNECTEMPTY */
      .in_ready (),
      /* verilator lint_on PINCONNECTEMPTY */
      .in_data  (wcmd_slot_q),
      .out_valid(beat_head_valid),
      .out_ready(beat_fire && beat_last),
      .out_data (beat_head),
      /* verilator lint_off PINCONNECTEMPTY */
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign beat_fire   = wbeat_valid && wbeat_ready;
  assign beat_last   = (beat_q == BEAT_W'(LINE_BEATS - 1));
  assign wbeat_valid = beat_head_valid;

  // Beat 3 carries bytes 48 to 55, the MAC and a zero byte 63
  logic [LINE_BEATS*DATA_W-1:0] beat_image;

  assign beat_image = {8'h00, mac_q[beat_head], data_q[beat_head]};
  assign wbeat = beat_image[DATA_W*beat_q+:DATA_W];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q <= '0;
    end else if (beat_fire) begin
      beat_q <= beat_q + BEAT_W'(1);
    end
  end

  // ==========================================================================
  // Slots
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= '{default: S_FREE};
      kind_q       <= '{default: WB_EVICT};
      node_q       <= '0;
      parent_q     <= '0;
      top_q        <= '0;
      data_q       <= '0;
      data_ok_q    <= '0;
      ctr_q        <= '0;
      ctr_ok_q     <= '0;
      par_pend_q   <= '0;
      pad_done_q   <= '0;
      blocks_q     <= '0;
      tag_ok_q     <= '0;
      mac_q        <= '0;
      beats_done_q <= '0;
      err_pend_q   <= '0;
      err_code_q   <= '{default: ERR_NONE};
    end else if (zeroize) begin
      // Slots whose beats are still owed keep them until they leave
      for (int s = 0; s < N; s++) begin
        logic owed;
        owed = ((state_q[s] == S_WAIT) || (state_q[s] == S_DRAIN)) && !beats_done_q[s] &&
            !(beat_fire && beat_last && (beat_head == WB_IDX_W'(s)));
        if (!owed) begin
          state_q[s] <= S_FREE;
          data_q[s]  <= '0;
        end
        err_pend_q[s] <= 1'b0;
      end
    end else begin
      for (int s = 0; s < N; s++) begin
        // Claim
        if (claim_valid && (claim.slot == WB_IDX_W'(s))) begin
          state_q[s]      <= S_FILL;
          kind_q[s]       <= claim.kind;
          node_q[s]       <= claim.node;
          parent_q[s]     <= claim.parent;
          top_q[s]        <= claim.top;
          data_ok_q[s]    <= (claim.kind == WB_INIT);
          ctr_q[s]        <= '0;
          ctr_ok_q[s]     <= (claim.kind == WB_INIT);
          par_pend_q[s]   <= 1'b0;
          pad_done_q[s]   <= 1'b0;
          blocks_q[s]     <= '0;
          tag_ok_q[s]     <= 1'b0;
          beats_done_q[s] <= 1'b0;
          if (claim.kind == WB_INIT) data_q[s] <= '0;
        end

        // Fill
        if (copy_valid && (copy_slot == WB_IDX_W'(s))) begin
          data_q[s]    <= copy_line;
          data_ok_q[s] <= 1'b1;
        end
        if (grant && (parent_pick == WB_IDX_W'(s))) par_pend_q[s] <= 1'b1;
        if (parent_back && (c4_op.slot == WB_IDX_W'(s)) && (state_q[s] == S_FILL)) begin
          if (c4_limit) begin
            state_q[s]    <= S_STUCK;
            err_pend_q[s] <= 1'b1;
            err_code_q[s] <= ERR_PARENT;
          end else begin
            ctr_q[s]    <= c4_counter;
            ctr_ok_q[s] <= 1'b1;
          end
        end
        if (root_step && (root_pick == WB_IDX_W'(s))) begin
          if (root_limit) begin
            state_q[s]    <= S_STUCK;
            err_pend_q[s] <= 1'b1;
            err_code_q[s] <= ERR_PARENT;
          end else begin
            ctr_q[s]    <= root_value + CTR_W'(1);
            ctr_ok_q[s] <= 1'b1;
          end
        end
        if ((state_q[s] == S_FILL) && data_ok_q[s] && ctr_ok_q[s]) state_q[s] <= S_SIGN;

        // Sign
        if (pad_taken && (pad_pick == WB_IDX_W'(s))) pad_done_q[s] <= 1'b1;
        if (block_load && (block_src == WB_IDX_W'(s))) blocks_q[s] <= block_num + 3'd1;
        if (wr_tag_valid && wr_tag.ctx[TAG_W] && (wr_tag.ctx[TAG_W-1:0] == TAG_W'(s)) &&
            (state_q[s] == S_SIGN)) begin
          mac_q[s]    <= wr_tag.tag[NODE_MAC_W-1:0];
          tag_ok_q[s] <= 1'b1;
        end
        if ((state_q[s] == S_SIGN) && pad_done_q[s] && (blocks_q[s] == 3'd4) && tag_ok_q[s]) begin
          state_q[s] <= S_SEND;
        end

        // Send
        if (wcmd_fire && (wcmd_slot_q == WB_IDX_W'(s))) begin
          state_q[s] <= (kind_q[s] == WB_INIT) ? S_DRAIN : S_WAIT;
        end
        if (beat_fire && beat_last && (beat_head == WB_IDX_W'(s))) begin
          beats_done_q[s] <= 1'b1;
          if (state_q[s] == S_DRAIN) state_q[s] <= S_FREE;
        end
        if (bresp_hit && !wid_init_q[bresp.slot] && (wid_slot_q[bresp.slot] == WB_IDX_W'(s)) &&
            (state_q[s] == S_WAIT)) begin
          state_q[s] <= S_FREE;
        end

        if (err_valid && (err_pick == WB_IDX_W'(s))) err_pend_q[s] <= 1'b0;
      end
    end
  end

  // Address of the slot's node in two steps, the level base and then the
  // add, long before the slot reaches SEND
  logic [P-1:0][MADDR_W-1:0] base_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base_q <= '0;
      addr_q <= '0;
    end else begin
      for (int s = 0; s < N; s++) begin
        if ((state_q[s] == S_FILL) || (state_q[s] == S_SIGN)) begin
          base_q[s] <= level_base[node_q[s].level];
          addr_q[s] <= node_addr(base_q[s], node_q[s].index);
        end
      end
    end
  end

  // ==========================================================================
  // Errors and table
  // ==========================================================================

  // A PARENT error of a slot first, then a MEM_WRITE error of a write ID
  assign wid_err_out = !(|want_err) && (|wid_err_q);
  assign err_valid   = (|want_err) || (|wid_err_q);

  always_comb begin
    err      = '0;
    err.node = 1'b1;
    if (|want_err) begin
      err.code  = err_code_q[err_pick];
      err.level = node_q[err_pick].level;
      err.index = LINE_W'(node_q[err_pick].index);
    end else begin
      err.code  = ERR_MEM_WRITE;
      err.level = wid_node_q[wid_err_pick].level;
      err.index = LINE_W'(wid_node_q[wid_err_pick].index);
    end
  end

  always_comb begin
    for (int s = 0; s < N; s++) begin
      busy[s]     = !is_free[s];
      busy_tag[s] = node_q[s];
    end
  end

  assign all_free = (&is_free) && !(|wid_busy_q);

  // Evicted children still counted by their parent, read by the checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [P-1:0] pending;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    pending = '0;
    for (int s = 0; s < N; s++) begin
      pending[s] = (kind_q[s] == WB_EVICT) && !top_q[s] &&
          (((state_q[s] == S_FILL) && !ctr_ok_q[s]) || (state_q[s] == S_STUCK));
    end
  end

  always_comb begin
    any_fill = 1'b0;
    for (int s = 0; s < N; s++) begin
      if (state_q[s] == S_FILL) any_fill = 1'b1;
    end
  end

endmodule
