// ============================================================================
// ade_lz4d_copy.sv : copy engine and output beat assembly
// ============================================================================

module ade_lz4d_copy
  import ade_pkg::*;
  import ade_lz4d_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Record control
    input  logic                 ctl_copy_clear,
    input  logic [REC_LEN_W-1:0] ctl_copy_len,
    input  logic                 ctl_copy_stop,
    input  err_e                 ctl_copy_stop_err,
    output logic                 copy_ctl_done,

    // Segment queue heads
    input  logic       segq_copy_head0_valid,
    input  seg_t       segq_copy_head0,
    input  logic       segq_copy_head1_valid,
    // Only the end segment at the first head uses the err field
    /* verilator lint_off UNUSEDSIGNAL */
    input  seg_t       segq_copy_head1,
    input  logic       segq_copy_head2_valid,
    input  seg_t       segq_copy_head2,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [1:0] copy_segq_pop,

    // Far-match source bytes and history writes
    input  logic [          63:0] fetch_copy_bytes,
    input  logic [           3:0] fetch_copy_count,
    output logic [           3:0] copy_fetch_pop,
    output logic                  copy_fetch_write_valid,
    output logic [REC_ADDR_W-4:0] copy_fetch_write_word,
    output logic [          63:0] copy_fetch_write_data,

    // Beats to the output queue
    input  logic  out_copy_room,
    output logic  copy_out_push_valid,
    output beat_t copy_out_push,
    output err_e  copy_out_push_err
);

  // ==========================================================================
  // Parameters
  // ==========================================================================

  localparam int LANES = 8;
  localparam int SEGS = 3;
  localparam int WORD8_W = REC_ADDR_W - 3;

  // Period of an overlapping match, for x < 8 and d from 1 to 7. This is a
  // six-input table, the loop only describes it.
  function automatic logic [2:0] mod_small(logic [2:0] x, logic [2:0] d);
    logic [2:0] r;
    r = x;
    for (int k = 0; k < 7; k++) begin
      if (r >= d) r = r - d;
    end
    return r;
  endfunction

  // ==========================================================================
  // Plan stage registers
  // ==========================================================================

  logic                 run;
  logic [    POS_W-1:0] base_q;
  logic [          3:0] fill_q;
  logic [REC_LEN_W-1:0] done_q;
  logic                 part_q;
  logic [REC_LEN_W-1:0] part_left_q;
  logic                 ended_q;
  logic                 pend_q;
  err_e                 pend_err_q;

  assign run = out_copy_room;

  // ==========================================================================
  // Segment take
  // ==========================================================================

  seg_t                 head           [SEGS];
  logic                 head_valid     [SEGS];
  logic [          3:0] take           [SEGS];
  logic [          3:0] start          [SEGS];
  logic [          3:0] far_before     [SEGS];
  logic                 far            [SEGS];
  logic [          3:0] cursor;
  logic [          3:0] far_used;
  logic [          1:0] pops;
  logic [REC_LEN_W-1:0] done_next;
  logic                 part_next;
  logic [REC_LEN_W-1:0] part_left_next;
  logic                 end_hit;
  err_e                 end_err;

  logic                 end_head;
  logic                 stop_valid;
  logic                 end_valid;
  logic                 data_valid;
  logic                 beat_complete;
  logic                 join_end;
  logic                 pend_set;
  logic                 final_valid;
  logic                 plan_valid;

  assign head[0]       = segq_copy_head0;
  assign head[1]       = segq_copy_head1;
  assign head[2]       = segq_copy_head2;
  assign head_valid[0] = segq_copy_head0_valid;
  assign head_valid[1] = segq_copy_head1_valid;
  assign head_valid[2] = segq_copy_head2_valid;
  assign end_head      = head_valid[0] && (head[0].kind == SEG_END);

  assign stop_valid    = ctl_copy_stop && !ended_q;
  assign end_valid     = !ended_q && !ctl_copy_stop && (pend_q || end_head);

  // Up to three segments fill the beat in order. Each later one starts only
  // when the one before it ends inside this beat. The bytes left of a
  // segment cut by the beat are kept in part_left_q, so the first remainder
  // needs no subtract.
  always_comb begin
    logic                 open;
    logic [REC_LEN_W-1:0] rem;
    logic [          3:0] limit;

    open           = !ended_q && !ctl_copy_stop && !pend_q;
    cursor         = fill_q;
    far_used       = '0;
    done_next      = done_q;
    part_next      = part_q;
    part_left_next = part_left_q;

    for (int j = 0; j < SEGS; j++) begin
      take[j]       = '0;
      start[j]      = cursor;
      far_before[j] = far_used;
      far[j]        = (head[j].kind == SEG_MATCH) && (head[j].offset > 16'(NEAR_MAX));
      rem           = ((j == 0) && part_q) ? part_left_q : head[j].len;
      limit         = 4'(LANES) - cursor;
      if (far[j] && (fetch_copy_count - far_used < limit)) limit = fetch_copy_count - far_used;
      if (REC_LEN_W'(limit) > rem) limit = 4'(rem);

      // The third segment may not replicate lanes of the second
      if (!open || !head_valid[j] || (head[j].kind == SEG_END) || (cursor >= 4'(LANES)) ||
          ((j == SEGS - 1) && (head[j].kind == SEG_MATCH) && (head[j].offset < 16'd8)) ||
          (limit == '0)) begin
        open = 1'b0;
      end else begin
        take[j] = limit;
        cursor  = cursor + limit;
        if (far[j]) far_used = far_used + limit;
        if (REC_LEN_W'(limit) == rem) begin
          done_next = '0;
          part_next = 1'b0;
        end else begin
          open           = 1'b0;
          done_next      = (j == 0) ? done_q + REC_LEN_W'(limit) : REC_LEN_W'(limit);
          part_next      = 1'b1;
          part_left_next = rem - REC_LEN_W'(limit);
        end
      end
    end
  end

  // ==========================================================================
  // Segment pops
  // ==========================================================================

  // The segments used up are counted again from sums of their lengths, which
  // gives the loop's count without waiting for its chain of limits. The pop
  // count feeds the segment queue's shift.
  localparam int SUM_W = 6;

  logic [SUM_W-1:0] len_small[SEGS];
  logic             used_up  [SEGS];

  always_comb begin
    logic                 fits;
    logic [    SUM_W-1:0] lane_sum;
    logic [    SUM_W-1:0] far_sum;
    logic [REC_LEN_W-1:0] rem;

    fits     = !ended_q && !ctl_copy_stop && !pend_q;
    lane_sum = SUM_W'(fill_q);
    far_sum  = '0;

    for (int j = 0; j < SEGS; j++) begin
      rem          = ((j == 0) && part_q) ? part_left_q : head[j].len;
      len_small[j] = (rem > REC_LEN_W'(LANES)) ? SUM_W'(LANES + 1) : SUM_W'(rem);
      lane_sum     = lane_sum + len_small[j];
      if (far[j]) far_sum = far_sum + len_small[j];
      fits = fits && head_valid[j] && (head[j].kind != SEG_END) &&
          !((j == SEGS - 1) && (head[j].kind == SEG_MATCH) && (head[j].offset < 16'd8)) &&
          (len_small[j] != '0) && (lane_sum <= SUM_W'(LANES)) &&
          (!far[j] || (far_sum <= SUM_W'(fetch_copy_count)));
      used_up[j] = fits;
    end
  end

  assign pops = used_up[2] ? 2'd3 : used_up[1] ? 2'd2 : used_up[0] ? 2'd1 : 2'd0;

  assign data_valid = (take[0] != '0);
  assign plan_valid = stop_valid || end_valid || data_valid;
  // The beat that reaches L is held until the end segment decides its fate
  assign beat_complete = data_valid && (cursor == 4'(LANES)) &&
                         (base_q + POS_W'(LANES) < POS_W'(ctl_copy_len));

  // An end segment right behind the last data closes the beat in this cycle.
  // A full beat short of L is sent first and the end waits one cycle in
  // pend_q, because its segment is already popped.
  assign join_end = data_valid && end_hit && !beat_complete;
  assign pend_set = data_valid && end_hit && beat_complete;
  assign final_valid = stop_valid || end_valid || join_end;

  // The end segment is reached exactly when every segment before it is used
  // up, so only the head at index pops is looked at. Its error is that of
  // the first end segment among the heads.
  always_comb begin
    end_hit = 1'b0;
    end_err = head[SEGS-1].err;
    for (int j = 0; j < SEGS; j++) begin
      if ((pops == 2'(j)) && head_valid[j] && (head[j].kind == SEG_END)) end_hit = 1'b1;
    end
    for (int j = SEGS - 2; j >= 0; j--) begin
      if (head[j].kind == SEG_END) end_err = head[j].err;
    end
    if (pend_q) end_err = pend_err_q;
    end_hit = end_hit && !ended_q && !ctl_copy_stop && !pend_q;
  end

  assign copy_segq_pop  = !run ? 2'd0 : pops + 2'(end_hit);
  assign copy_fetch_pop = run ? far_used : 4'd0;

  // ==========================================================================
  // Lane plan
  // ==========================================================================

  lane_src_e plan_src[LANES];
  logic [3:0] plan_idx[LANES];
  logic [7:0] plan_lit[LANES];

  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      plan_src[i] = LANE_ZERO;
      plan_idx[i] = 4'(i);
      plan_lit[i] = 8'h00;

      if (4'(i) < fill_q) begin
        plan_src[i] = (stop_valid || (end_valid && head[0].err != ERR_OK)) ? LANE_ZERO : LANE_ACC;
      end

      for (int j = 0; j < SEGS; j++) begin
        logic        [3:0] lane;
        logic        [3:0] lit_byte;
        logic        [2:0] far_byte;
        logic signed [5:0] rel;

        lane = 4'(i) - start[j];
        lit_byte = ((j == 0) ? 4'(done_q) : 4'd0) + lane;
        far_byte = far_before[j][2:0] + lane[2:0];
        rel = 6'(start[j]) - 6'(head[j].offset[2:0]) +
            6'(mod_small(lane[2:0], head[j].offset[2:0]));

        if ((4'(i) >= start[j]) && (lane < take[j])) begin
          if (head[j].kind == SEG_LIT) begin
            plan_src[i] = LANE_LIT;
            plan_lit[i] = head[j].data[8*lit_byte+:8];
          end else if (far[j]) begin
            plan_src[i] = LANE_LIT;
            plan_lit[i] = fetch_copy_bytes[8*far_byte+:8];
          end else if (head[j].offset < 16'd8) begin
            // The first segment copies from below fill_q and reads the
            // accumulator, so a later one, which reads earlier lanes of the
            // beat, meets no LANE_CUR lane. The assembly resolves one level.
            plan_idx[i] = (rel < 0) ? 4'(rel + 6'sd16) : 4'(rel);
            plan_src[i] = (rel < 0) ? LANE_PREV : (j == 0) ? LANE_ACC : LANE_CUR;
          end else begin
            plan_src[i] = LANE_PREV;
            plan_idx[i] = 4'(16'(i) + 16'd16 - head[j].offset);
          end
        end
      end
    end
  end

  // ==========================================================================
  // Plan stage state
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base_q      <= '0;
      fill_q      <= '0;
      done_q      <= '0;
      part_q      <= 1'b0;
      part_left_q <= '0;
      ended_q     <= 1'b0;
      pend_q      <= 1'b0;
      pend_err_q  <= ERR_OK;
    end else if (ctl_copy_clear) begin
      base_q      <= '0;
      fill_q      <= '0;
      done_q      <= '0;
      part_q      <= 1'b0;
      part_left_q <= '0;
      ended_q     <= 1'b0;
      pend_q      <= 1'b0;
      pend_err_q  <= ERR_OK;
    end else if (run) begin
      if (final_valid) begin
        ended_q <= 1'b1;
        pend_q  <= 1'b0;
      end else if (data_valid) begin
        fill_q      <= beat_complete ? 4'd0 : cursor;
        done_q      <= done_next;
        part_q      <= part_next;
        part_left_q <= part_left_next;
        if (beat_complete) base_q <= base_q + POS_W'(LANES);
        if (pend_set) begin
          pend_q     <= 1'b1;
          pend_err_q <= end_err;
        end
      end
    end
  end

  // ==========================================================================
  // Assembly stage registers
  // ==========================================================================

  logic                    s2_valid_q;
  logic                    s2_complete_q;
  logic                    s2_final_q;
  err_e                    s2_err_q;
  logic      [        3:0] s2_fill_q;
  logic      [WORD8_W-1:0] s2_word_q;
  lane_src_e               s2_src_q      [LANES];
  logic      [        3:0] s2_idx_q      [LANES];
  logic      [        7:0] s2_lit_q      [LANES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q    <= 1'b0;
      s2_complete_q <= 1'b0;
      s2_final_q    <= 1'b0;
      s2_err_q      <= ERR_OK;
      s2_fill_q     <= '0;
      s2_word_q     <= '0;
      for (int i = 0; i < LANES; i++) begin
        s2_src_q[i] <= LANE_ZERO;
        s2_idx_q[i] <= '0;
        s2_lit_q[i] <= '0;
      end
    end else if (ctl_copy_clear) begin
      s2_valid_q <= 1'b0;
    end else if (run) begin
      s2_valid_q    <= plan_valid;
      s2_complete_q <= beat_complete;
      s2_final_q    <= final_valid;
      s2_err_q      <= stop_valid ? ctl_copy_stop_err : end_err;
      s2_fill_q     <= cursor;
      s2_word_q     <= base_q[3+:WORD8_W];
      for (int i = 0; i < LANES; i++) begin
        s2_src_q[i] <= plan_src[i];
        s2_idx_q[i] <= plan_idx[i];
        s2_lit_q[i] <= plan_lit[i];
      end
    end
  end

  // ==========================================================================
  // Lane assembly
  // ==========================================================================

  logic [ 7:0] acc_q      [  LANES];
  logic [ 7:0] recent_q   [2*LANES];
  logic [ 7:0] lane_first [  LANES];
  logic [ 7:0] lane_value [  LANES];
  logic [63:0] beat_data;
  logic        beat_write;

  assign beat_write = run && s2_valid_q && s2_complete_q;

  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      case (s2_src_q[i])
        LANE_ACC:  lane_first[i] = acc_q[s2_idx_q[i][2:0]];
        LANE_LIT:  lane_first[i] = s2_lit_q[i];
        LANE_PREV: lane_first[i] = recent_q[s2_idx_q[i]];
        default:   lane_first[i] = 8'h00;
      endcase
    end

    // Overlapping matches read lanes placed earlier in the same cycle
    for (int i = 0; i < LANES; i++) begin
      lane_value[i] = (s2_src_q[i] == LANE_CUR) ? lane_first[s2_idx_q[i][2:0]] : lane_first[i];
      beat_data[8*i+:8] = lane_value[i];
    end
  end

  // The last sixteen bytes before the beat serve near matches
  always_ff @(posedge clk) begin
    if (run && s2_valid_q) begin
      for (int i = 0; i < LANES; i++) acc_q[i] <= lane_value[i];
    end
    if (beat_write) begin
      for (int i = 0; i < LANES; i++) begin
        recent_q[i]       <= recent_q[i+LANES];
        recent_q[i+LANES] <= lane_value[i];
      end
    end
  end

  assign copy_fetch_write_valid = beat_write;
  assign copy_fetch_write_word  = s2_word_q;
  assign copy_fetch_write_data  = beat_data;

  // ==========================================================================
  // Beat out
  // ==========================================================================

  logic [7:0] final_keep;
  logic       final_pushed_q;

  always_comb begin
    final_keep = 8'h00;
    for (int i = 0; i < LANES; i++) begin
      if (4'(i) < s2_fill_q) final_keep[i] = 1'b1;
    end
  end

  assign copy_out_push_valid = run && s2_valid_q && (s2_complete_q || s2_final_q);
  assign copy_out_push_err   = s2_final_q ? s2_err_q : ERR_OK;

  always_comb begin
    copy_out_push      = '0;
    copy_out_push.data = beat_data;
    copy_out_push.keep = 8'hff;
    if (s2_final_q) begin
      copy_out_push.last = 1'b1;
      if (s2_err_q != ERR_OK) begin
        copy_out_push.data = '0;
        copy_out_push.keep = 8'h00;
        copy_out_push.user = 1'b1;
      end else begin
        copy_out_push.keep = final_keep;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      final_pushed_q <= 1'b0;
    end else if (ctl_copy_clear) begin
      final_pushed_q <= 1'b0;
    end else if (copy_out_push_valid && s2_final_q) begin
      final_pushed_q <= 1'b1;
    end
  end

  assign copy_ctl_done = final_pushed_q;

endmodule
