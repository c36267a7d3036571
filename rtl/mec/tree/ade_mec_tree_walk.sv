// ============================================================================
// ade_mec_tree_walk.sv : walk table, node fetch and check
// ============================================================================

module ade_mec_tree_walk
  import ade_mec_pkg::*;
  import ade_mec_tree_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic locked,

    input logic [LEVEL_SLOTS-1:0][MADDR_W-1:0] level_base,
    input logic [    LEVEL_W-1:0]              top_level,

    // Misses from C1, and where they park
    input  logic                   miss_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  miss_t                  miss,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                   park_nowalk,
    output logic  [WALK_IDX_W-1:0] park_walk,
    output logic                   walk_start,

    // Pipeline stages
    input logic                   c0_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input op_t                    c0_op,
    /* verilator lint_on UNUSEDSIGNAL */
    /* verilator lint_off UNUSEDSIGNAL */
    input c0_result_t             c0_res,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                   c1_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input op_t                    c1_op,
    /* verilator lint_on UNUSEDSIGNAL */
    /* verilator lint_off UNUSEDSIGNAL */
    input c0_result_t             c1_res,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                   c4_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input op_t                    c4_op,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       [CTR_W-1:0] c4_counter,

    // Operation requests
    output logic [WALKS-1:0] req_valid,
    output op_t  [WALKS-1:0] req_op,
    input  logic [WALKS-1:0] grant,

    // In-fetch tags and entries given back
    output logic      [WALKS-1:0]              fetch_valid,
    output node_tag_t [WALKS-1:0]              fetch_tag,
    output logic      [WALKS-1:0]              release_valid,
    output logic      [WALKS-1:0][ENTRY_W-1:0] release_entry,

    // Write-back table and root counters
    input logic      [WB_DEPTH-1:0]            wb_busy,
    input node_tag_t [WB_DEPTH-1:0]            wb_tag,
    input logic      [   ROOTS-1:0][CTR_W-1:0] roots,

    // Node reads
    output logic        rcmd_valid,
    input  logic        rcmd_ready,
    output node_cmd_t   rcmd,
    input  logic        rbeat_valid,
    input  node_rbeat_t rbeat,
    input  logic        rd_tag_valid,
    input  mac_tag_t    rd_tag,

    // Read-lane pads
    output logic     pad_valid,
    output xts_job_t pad,
    input  logic     pad_taken,

    // Walk outcome, for the parked lookups
    output logic         [WALKS-1:0] walk_done,
    output logic         [WALKS-1:0] walk_fail,
    output logic                     walk_idle_any,
    output logic                     walk_idle_all,
    output tree_status_e [WALKS-1:0] fail_status,
    output node_tag_t    [WALKS-1:0] fail_node,
    input  logic         [WALKS-1:0] waiters,

    output logic [WALKS-1:0][NODE_BITS-1:0] walk_line
);

  typedef enum logic [3:0] {
    W_IDLE    = 4'd0,
    W_UP      = 4'd1,
    W_DOWN    = 4'd2,
    W_WAIT    = 4'd3,
    W_HOLD    = 4'd4,
    W_ALLOC   = 4'd5,
    W_FETCH   = 4'd6,
    W_INSERT  = 4'd7,
    W_DONE    = 4'd8,
    W_FAIL    = 4'd9,
    W_RELEASE = 4'd10
  } walk_state_e;

  localparam int MAC_LSB = 64;

  walk_state_e  [     WALKS-1:0]                 state_q;
  logic         [     WALKS-1:0][    NODE_W-1:0] target_q;
  logic         [     WALKS-1:0][   LEVEL_W-1:0] level_q;
  logic         [     WALKS-1:0][    NODE_W-1:0] index_q;
  logic         [     WALKS-1:0]                 pend_q;
  logic         [     WALKS-1:0][   ENTRY_W-1:0] parent_q;
  logic         [     WALKS-1:0]                 hold_q;
  logic         [     WALKS-1:0]                 root_q;
  logic         [     WALKS-1:0]                 unpin_q;
  logic         [     WALKS-1:0][   ENTRY_W-1:0] old_q;
  logic         [     WALKS-1:0][   ENTRY_W-1:0] entry_q;
  logic         [     WALKS-1:0]                 down_q;
  node_tag_t    [     WALKS-1:0]                 wait_tag_q;
  logic         [     WALKS-1:0]                 fetch_q;
  logic         [     WALKS-1:0][   MADDR_W-1:0] addr_q;
  logic         [     WALKS-1:0]                 rcmd_done_q;
  logic         [     WALKS-1:0][     CTR_W-1:0] ctr_q;
  logic         [     WALKS-1:0]                 ctr_ok_q;
  logic         [     WALKS-1:0]                 pad_done_q;
  logic         [     WALKS-1:0][LINE_BEATS-1:0] beats_q;
  logic         [     WALKS-1:0]                 err_q;
  logic         [     WALKS-1:0]                 tag_seen_q;
  logic         [     WALKS-1:0][NODE_MAC_W-1:0] tag_q;
  logic         [     WALKS-1:0][NODE_MAC_W-1:0] mac_q;
  logic         [     WALKS-1:0][ NODE_BITS-1:0] line_q;
  tree_status_e [     WALKS-1:0]                 status_q;
  logic                                          rcmd_busy_q;
  logic         [WALK_IDX_W-1:0]                 rcmd_walk_q;

  // ==========================================================================
  // Miss hand-over
  // ==========================================================================

  // A miss joins the walk of its level-0 node, unless that walk has failed or
  // is ending, or else takes an idle walk, or else parks until one is idle.
  logic         [     WALKS-1:0]                 match;
  logic         [     WALKS-1:0]                 idle;
  logic         [WALK_IDX_W-1:0]                 match_pick;
  logic         [WALK_IDX_W-1:0]                 idle_pick;
  logic                                          match_any;
  logic                                          alloc;
  logic         [     WALKS-1:0]                 join_now;

  always_comb begin
    match_pick = '0;
    idle_pick  = '0;
    for (int w = WALKS - 1; w >= 0; w--) begin
      idle[w] = (state_q[w] == W_IDLE);
      match[w] = !idle[w] && (state_q[w] != W_FAIL) && (state_q[w] != W_RELEASE) &&
          (target_q[w] == miss.index);
      if (match[w]) match_pick = WALK_IDX_W'(w);
      if (idle[w]) idle_pick = WALK_IDX_W'(w);
    end
  end

  assign match_any   = |match;
  assign alloc       = miss_valid && !match_any && (|idle);
  assign park_nowalk = !match_any && !(|idle);
  assign park_walk   = match_any ? match_pick : idle_pick;
  assign walk_start  = alloc;

  always_comb begin
    for (int w = 0; w < WALKS; w++) begin
      join_now[w] = miss_valid && !park_nowalk && (park_walk == WALK_IDX_W'(w));
    end
  end

  // ==========================================================================
  // Operation requests
  // ==========================================================================

  always_comb begin
    for (int w = 0; w < WALKS; w++) begin
      op_t  o;
      logic want;
      o        = '0;
      o.walk   = WALK_IDX_W'(w);
      o.node   = node_tag_t'{level: level_q[w], index: index_q[w]};
      o.k      = index_q[w][K_W-1:0];
      o.entry  = parent_q[w];
      o.parent = parent_q[w];
      o.top    = root_q[w];
      want     = 1'b0;
      if (unpin_q[w]) begin
        o.kind  = OP_UNPIN;
        o.entry = old_q[w];
        want    = 1'b1;
      end else begin
        case (state_q[w])
          W_UP: begin
            o.kind = OP_WALK;
            want   = !pend_q[w];
          end
          W_DOWN: begin
            o.kind = OP_FIND;
            want   = !pend_q[w];
          end
          W_ALLOC: begin
            o.kind = OP_ALLOC;
            want   = !pend_q[w];
          end
          W_FETCH: begin
            o.kind = OP_READ;
            want   = !pend_q[w] && !ctr_ok_q[w] && !root_q[w];
          end
          W_INSERT: begin
            o.kind  = OP_INSERT;
            o.entry = entry_q[w];
            want    = !pend_q[w];
          end
          W_RELEASE: begin
            o.kind = OP_UNPIN;
            want   = hold_q[w];
          end
          default: o.kind = OP_UNPIN;
        endcase
      end
      req_valid[w] = want;
      req_op[w]    = o;
    end
  end

  // ==========================================================================
  // Walk states
  // ==========================================================================

  logic [WALKS-1:0] resp;
  logic [WALKS-1:0] read_back;
  logic [WALKS-1:0] inserted;
  logic [WALKS-1:0] fetch_set;
  logic [WALKS-1:0] wait_clear;
  logic [WALKS-1:0] wb_clear;
  logic [WALKS-1:0] complete;
  logic [WALKS-1:0] mac_match;
  logic [WALKS-1:0] beat_in;
  logic [WALKS-1:0] tag_in;

  always_comb begin
    for (int w = 0; w < WALKS; w++) begin
      resp[w] = c1_valid && (c1_op.walk == WALK_IDX_W'(w)) &&
          (((c1_op.kind == OP_WALK) && (state_q[w] == W_UP)) ||
           ((c1_op.kind == OP_FIND) && (state_q[w] == W_DOWN)) ||
           ((c1_op.kind == OP_ALLOC) && (state_q[w] == W_ALLOC)));
      read_back[w] = c4_valid && (c4_op.kind == OP_READ) && (c4_op.walk == WALK_IDX_W'(w)) &&
          (state_q[w] == W_FETCH);
      inserted[w] = c4_valid && (c4_op.kind == OP_INSERT) && (c4_op.walk == WALK_IDX_W'(w)) &&
          (state_q[w] == W_INSERT);
      fetch_set[w] = c0_valid && (c0_op.kind == OP_FIND) && (c0_op.walk == WALK_IDX_W'(w)) &&
          !c0_res.hit && !c0_res.infetch;
      wait_clear[w] = 1'b1;
      for (int v = 0; v < WALKS; v++) begin
        if (fetch_q[v] && (fetch_tag[v] == wait_tag_q[w])) wait_clear[w] = 1'b0;
      end
      wb_clear[w] = 1'b1;
      for (int s = 0; s < WB_DEPTH; s++) begin
        if (wb_busy[s] && (wb_tag[s] == node_tag_t'{level: level_q[w], index: index_q[w]}))
          wb_clear[w] = 1'b0;
      end
      beat_in[w] = rbeat_valid && (rbeat.slot == SLOT_W'(w)) && (state_q[w] == W_FETCH);
      tag_in[w] = rd_tag_valid && rd_tag.ctx[TAG_W] && (rd_tag.ctx[TAG_W-1:0] == TAG_W'(w)) &&
          (state_q[w] == W_FETCH);
      complete[w] = (state_q[w] == W_FETCH) && rcmd_done_q[w] && pad_done_q[w] && tag_seen_q[w] &&
          (&beats_q[w]);
      mac_match[w] = (tag_q[w] == mac_q[w]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q    <= '{default: W_IDLE};
      target_q   <= '0;
      level_q    <= '0;
      index_q    <= '0;
      pend_q     <= '0;
      parent_q   <= '0;
      hold_q     <= '0;
      root_q     <= '0;
      unpin_q    <= '0;
      old_q      <= '0;
      entry_q    <= '0;
      down_q     <= '0;
      wait_tag_q <= '0;
      fetch_q    <= '0;
      status_q   <= '{default: TREE_OK};
    end else if (clear) begin
      state_q <= '{default: W_IDLE};
      pend_q  <= '0;
      hold_q  <= '0;
      unpin_q <= '0;
      fetch_q <= '0;
    end else begin
      for (int w = 0; w < WALKS; w++) begin
        // Grants
        if (grant[w]) begin
          if (unpin_q[w]) begin
            unpin_q[w] <= 1'b0;
          end else if (state_q[w] == W_RELEASE) begin
            hold_q[w]  <= 1'b0;
            state_q[w] <= W_IDLE;
          end else begin
            pend_q[w] <= 1'b1;
          end
        end

        if (fetch_set[w]) fetch_q[w] <= 1'b1;

        case (state_q[w])
          W_IDLE: begin
            if (alloc && (idle_pick == WALK_IDX_W'(w))) begin
              state_q[w]  <= W_UP;
              target_q[w] <= miss.index;
              level_q[w]  <= LEVEL_W'(1);
              index_q[w]  <= miss.index >> 3;
              hold_q[w]   <= 1'b0;
              root_q[w]   <= 1'b0;
              pend_q[w]   <= 1'b0;
            end
          end

          W_UP: begin
            if (resp[w]) begin
              pend_q[w] <= 1'b0;
              if (c1_res.hit) begin
                parent_q[w] <= c1_res.entry;
                hold_q[w]   <= 1'b1;
                level_q[w]  <= level_q[w] - LEVEL_W'(1);
                index_q[w]  <= ancestor(target_q[w], level_q[w] - LEVEL_W'(1));
                state_q[w]  <= W_DOWN;
              end else if (c1_res.infetch) begin
                wait_tag_q[w] <= node_tag_t'{level: level_q[w], index: index_q[w]};
                down_q[w]     <= 1'b0;
                state_q[w]    <= W_WAIT;
              end else if (level_q[w] == top_level) begin
                root_q[w]  <= 1'b1;
                state_q[w] <= W_DOWN;
              end else begin
                level_q[w] <= level_q[w] + LEVEL_W'(1);
                index_q[w] <= index_q[w] >> 3;
              end
            end
          end

          W_DOWN: begin
            if (resp[w]) begin
              pend_q[w] <= 1'b0;
              if (c1_res.hit) begin
                // Fetched meanwhile by another walk: move the pin down
                if (hold_q[w]) begin
                  unpin_q[w] <= 1'b1;
                  old_q[w]   <= parent_q[w];
                end
                parent_q[w] <= c1_res.entry;
                hold_q[w]   <= 1'b1;
                root_q[w]   <= 1'b0;
                if (level_q[w] == '0) begin
                  state_q[w] <= W_DONE;
                end else begin
                  level_q[w] <= level_q[w] - LEVEL_W'(1);
                  index_q[w] <= ancestor(target_q[w], level_q[w] - LEVEL_W'(1));
                end
              end else if (c1_res.infetch) begin
                wait_tag_q[w] <= node_tag_t'{level: level_q[w], index: index_q[w]};
                down_q[w]     <= 1'b1;
                state_q[w]    <= W_WAIT;
              end else begin
                state_q[w] <= W_HOLD;
              end
            end
          end

          W_WAIT: begin
            if (wait_clear[w]) state_q[w] <= down_q[w] ? W_DOWN : W_UP;
          end

          W_HOLD: begin
            if (wb_clear[w]) state_q[w] <= W_ALLOC;
          end

          W_ALLOC: begin
            if (resp[w]) begin
              pend_q[w] <= 1'b0;
              if (c1_res.ok) begin
                entry_q[w] <= c1_res.entry;
                state_q[w] <= W_FETCH;
              end
            end
          end

          W_FETCH: begin
            if (read_back[w]) pend_q[w] <= 1'b0;
            if (complete[w]) begin
              if (err_q[w] || !mac_match[w]) begin
                status_q[w] <= err_q[w] ? TREE_MEM_READ : TREE_NODE_MAC;
                fetch_q[w]  <= 1'b0;
                state_q[w]  <= W_FAIL;
              end else begin
                state_q[w] <= W_INSERT;
              end
            end
          end

          W_INSERT: begin
            if (inserted[w]) begin
              pend_q[w]   <= 1'b0;
              fetch_q[w]  <= 1'b0;
              parent_q[w] <= entry_q[w];
              hold_q[w]   <= 1'b1;
              root_q[w]   <= 1'b0;
              if (level_q[w] == '0) begin
                state_q[w] <= W_DONE;
              end else begin
                level_q[w] <= level_q[w] - LEVEL_W'(1);
                index_q[w] <= ancestor(target_q[w], level_q[w] - LEVEL_W'(1));
                state_q[w] <= W_DOWN;
              end
            end
          end

          W_DONE: begin
            if (!waiters[w] && !join_now[w]) state_q[w] <= W_RELEASE;
          end

          W_FAIL: begin
            if (!waiters[w]) state_q[w] <= W_RELEASE;
          end

          W_RELEASE: begin
            if (!hold_q[w] && !unpin_q[w]) state_q[w] <= W_IDLE;
          end

          default: state_q[w] <= W_IDLE;
        endcase
      end
    end
  end

  // Entry given back by a failed fetch
  always_comb begin
    for (int w = 0; w < WALKS; w++) begin
      release_valid[w] = complete[w] && (err_q[w] || !mac_match[w]);
      release_entry[w] = entry_q[w];
    end
  end

  // ==========================================================================
  // Fetch
  // ==========================================================================

  // Address of the node to fetch, in two steps: the level base, then the
  // add. Level and index hold for at least two cycles before FETCH.
  logic [WALKS-1:0][MADDR_W-1:0] base_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base_q <= '0;
      addr_q <= '0;
    end else begin
      for (int w = 0; w < WALKS; w++) begin
        if ((state_q[w] == W_HOLD) || (state_q[w] == W_ALLOC)) begin
          base_q[w] <= level_base[level_q[w]];
          addr_q[w] <= node_addr(base_q[w], index_q[w]);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rcmd_done_q <= '0;
      ctr_q       <= '0;
      ctr_ok_q    <= '0;
      pad_done_q  <= '0;
      beats_q     <= '0;
      err_q       <= '0;
      tag_seen_q  <= '0;
      tag_q       <= '0;
      mac_q       <= '0;
      line_q      <= '0;
    end else begin
      for (int w = 0; w < WALKS; w++) begin
        if (clear || (state_q[w] == W_ALLOC)) begin
          rcmd_done_q[w] <= 1'b0;
          ctr_q[w]       <= roots[index_q[w][ROOT_W-1:0]];
          ctr_ok_q[w]    <= root_q[w];
          pad_done_q[w]  <= 1'b0;
          beats_q[w]     <= '0;
          err_q[w]       <= 1'b0;
          tag_seen_q[w]  <= 1'b0;
        end else begin
          if (rcmd_valid && rcmd_ready && (rcmd_walk_q == WALK_IDX_W'(w))) rcmd_done_q[w] <= 1'b1;
          if (read_back[w]) begin
            ctr_q[w]    <= c4_counter;
            ctr_ok_q[w] <= 1'b1;
          end
          if (pad_taken && (pad.ctx[WALK_IDX_W-1:0] == WALK_IDX_W'(w))) pad_done_q[w] <= 1'b1;
          if (beat_in[w]) begin
            beats_q[w][rbeat.beat] <= 1'b1;
            if (rbeat.error) err_q[w] <= 1'b1;
            if (rbeat.beat == BEAT_W'(LINE_BEATS - 1)) begin
              line_q[w][NODE_BITS-1-:MAC_LSB] <= rbeat.data[MAC_LSB-1:0];
              mac_q[w] <= rbeat.data[MAC_LSB+:NODE_MAC_W];
            end else begin
              line_q[w][DATA_W*rbeat.beat+:DATA_W] <= rbeat.data;
            end
          end
          if (tag_in[w]) begin
            tag_seen_q[w] <= 1'b1;
            tag_q[w]      <= rd_tag.tag[NODE_MAC_W-1:0];
          end
        end
      end
    end
  end

  // Node reads, one command held until taken. LOCKED issues none.
  logic [WALKS-1:0] rcmd_want;
  logic [WALK_IDX_W-1:0] rcmd_pick;

  always_comb begin
    rcmd_pick = '0;
    for (int w = WALKS - 1; w >= 0; w--) begin
      rcmd_want[w] = (state_q[w] == W_FETCH) && !rcmd_done_q[w];
      if (rcmd_want[w]) rcmd_pick = WALK_IDX_W'(w);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rcmd_busy_q <= 1'b0;
      rcmd_walk_q <= '0;
    end else if (clear) begin
      rcmd_busy_q <= 1'b0;
      rcmd_walk_q <= '0;
    end else if (rcmd_busy_q) begin
      if (rcmd_valid && rcmd_ready) rcmd_busy_q <= 1'b0;
    end else if (|rcmd_want && !locked) begin
      rcmd_busy_q <= 1'b1;
      rcmd_walk_q <= rcmd_pick;
    end
  end

  assign rcmd_valid = rcmd_busy_q && !locked;

  always_comb begin
    rcmd      = '0;
    rcmd.slot = SLOT_W'(rcmd_walk_q);
    rcmd.addr = addr_q[rcmd_walk_q];
  end

  // Read-lane pad once the parent counter is known
  logic [WALKS-1:0] pad_want;
  logic [WALK_IDX_W-1:0] pad_pick;

  always_comb begin
    pad_pick = '0;
    for (int w = WALKS - 1; w >= 0; w--) begin
      pad_want[w] = (state_q[w] == W_FETCH) && ctr_ok_q[w] && !pad_done_q[w];
      if (pad_want[w]) pad_pick = WALK_IDX_W'(w);
    end
  end

  assign pad_valid = |pad_want;

  always_comb begin
    pad = '0;
    pad.kind = XJOB_PAD;
    pad.lane = LANE_READ;
    pad.ctx = {1'b1, TAG_W'(pad_pick)};
    pad.block =
        node_j0(ctr_q[pad_pick], node_tag_t'{level: level_q[pad_pick], index: index_q[pad_pick]});
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  always_comb begin
    for (int w = 0; w < WALKS; w++) begin
      fetch_valid[w] = fetch_q[w];
      fetch_tag[w]   = node_tag_t'{level: level_q[w], index: index_q[w]};
      walk_done[w]   = (state_q[w] == W_DONE);
      walk_fail[w]   = (state_q[w] == W_FAIL);
      fail_status[w] = status_q[w];
      fail_node[w]   = node_tag_t'{level: level_q[w], index: index_q[w]};
      walk_line[w]   = line_q[w];
    end
  end

  assign walk_idle_any = |idle;
  assign walk_idle_all = &idle;

endmodule
