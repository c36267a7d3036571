// ============================================================================
// ade_lz4d_chk.sv : decompressor assertions
// ============================================================================

// The reset that disables the assertions is the design's asynchronous reset
/* verilator lint_off SYNCASYNCNET */

module ade_lz4d_chk
  import ade_pkg::*;
  import ade_lz4d_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                       obuf_lz4d_rel_valid,
    input logic                       lz4d_obuf_rel_ready,
    input open_rel_t                  obuf_lz4d_rel,
    input logic                       lz4d_obuf_rd_valid,
    input logic                       lz4d_obuf_rd_buf,
    input logic      [REC_ADDR_W-5:0] lz4d_obuf_rd_addr,
    input logic                       lz4d_obuf_free_valid,
    input logic                       lz4d_ctl_cpl_valid,
    input cpl_t                       lz4d_ctl_cpl,
    input logic                       open_out_tvalid,
    input logic                       open_out_tready,
    input logic      [          63:0] open_out_tdata,
    input logic      [           7:0] open_out_tkeep,
    input logic                       open_out_tlast,
    input logic                       open_out_tuser,

    // Internal state
    input err_e                       rel_err,
    input logic                       rec_kill,
    input logic                       busy_q,
    input logic      [     CTX_W-1:0] rec_ctx_q,
    input logic      [ JOB_TAG_W-1:0] rec_tag_q,
    input logic                       freed_q,
    input logic                       rec_buf_q,
    input logic      [ REC_LEN_W-1:0] rec_len_q,
    input logic      [REC_ADDR_W-4:0] parse_words_stored,
    input logic                       parse_ctl_idle,
    input logic                       parse_segq_push0_valid,
    input logic                       parse_segq_push1_valid,
    input logic                       segq_parse_room,
    input logic      [           1:0] copy_segq_pop,
    input logic      [           3:0] segq_count,
    input logic                       copy_out_push_valid,
    input logic                       out_copy_room,
    input lane_src_e                  copy_lane_src         [8],
    input logic      [           3:0] copy_lane_idx         [8],
    input logic      [           3:0] copy_take             [3],
    input logic      [           1:0] copy_pops,
    input logic                       copy_part_next
);

  // Cycles an output beat may take with open_out ready. The longest gap is a
  // saturating chain of 255 bytes at one byte per cycle, plus the first fetch.
  localparam int WATCHDOG_CYCLES = MAX_REC_BYTES / 255 + 64;

  localparam int AGE_W = $clog2(STATUS_LAT + 2);

  // ==========================================================================
  // Bookkeeping
  // ==========================================================================

  logic               out_beat;
  logic [        3:0] beat_bytes;
  logic [REC_LEN_W:0] sent_q;
  logic [       15:0] stall_q;
  logic               rel_take;

  assign out_beat = open_out_tvalid && open_out_tready;
  assign rel_take = obuf_lz4d_rel_valid && lz4d_obuf_rel_ready;

  always_comb begin
    beat_bytes = '0;
    for (int i = 0; i < 8; i++) beat_bytes = beat_bytes + 4'(open_out_tkeep[i]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_q  <= '0;
      stall_q <= '0;
    end else begin
      if (out_beat) begin
        sent_q <= open_out_tlast ? '0 : sent_q + (REC_LEN_W + 1)'(beat_bytes);
      end
      if (!busy_q || out_beat) begin
        stall_q <= '0;
      end else if (open_out_tready && (stall_q != 16'hffff)) begin
        stall_q <= stall_q + 16'd1;
      end
    end
  end

  // ==========================================================================
  // Open output stream
  // ==========================================================================

  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    open_out_tvalid && !open_out_tready |=> open_out_tvalid &&
    $stable(
      open_out_tdata
  ) && $stable(
      open_out_tkeep
  ) && $stable(
      open_out_tlast
  ) && $stable(
      open_out_tuser
  ));

  a_out_keep_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
    open_out_tvalid |-> ((open_out_tkeep & (open_out_tkeep + 8'd1)) == 8'h00));

  a_out_keep_full :
  assert property (@(posedge clk) disable iff (!rst_n)
    open_out_tvalid && !open_out_tlast |-> (open_out_tkeep == 8'hff));

  a_out_error_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
    open_out_tvalid && open_out_tuser |->
    open_out_tlast && (open_out_tkeep == 8'h00) && (open_out_tdata == 64'd0));

  a_out_only_busy :
  assert property (@(posedge clk) disable iff (!rst_n) open_out_tvalid |-> busy_q);

  a_out_within_len :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_beat |-> (sent_q + (REC_LEN_W + 1)'(beat_bytes) <= (REC_LEN_W + 1)'(rec_len_q)));

  a_out_full_len :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_beat && open_out_tlast && !open_out_tuser |->
    (sent_q + (REC_LEN_W + 1)'(beat_bytes) == (REC_LEN_W + 1)'(rec_len_q)));

  a_out_progress :
  assert property (@(posedge clk) disable iff (!rst_n) stall_q < 16'(WATCHDOG_CYCLES));

  // ==========================================================================
  // Status latency
  // ==========================================================================

  // A failed or raw record sends its first beat exactly STATUS_LAT cycles
  // after its release. The output queue is empty at every release, so this
  // holds whatever open_out_tready does. A zeroize can end a raw record early.
  logic             status_wait_q;
  logic             status_killed_q;
  logic [AGE_W-1:0] status_age_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_wait_q   <= 1'b0;
      status_killed_q <= 1'b0;
      status_age_q    <= '0;
    end else if (rel_take) begin
      status_wait_q   <= (rel_err != ERR_OK) || (obuf_lz4d_rel.flag == FLAG_RAW);
      status_killed_q <= 1'b0;
      status_age_q    <= AGE_W'(1);
    end else if (status_wait_q) begin
      if (open_out_tvalid) status_wait_q <= 1'b0;
      if (rec_kill) status_killed_q <= 1'b1;
      if (status_age_q <= AGE_W'(STATUS_LAT)) status_age_q <= status_age_q + AGE_W'(1);
    end
  end

  a_status_not_early :
  assert property (@(posedge clk) disable iff (!rst_n)
    status_wait_q && open_out_tvalid && !status_killed_q |-> (status_age_q == AGE_W'(STATUS_LAT)));

  a_status_not_late :
  assert property (@(posedge clk) disable iff (!rst_n)
    status_wait_q && !status_killed_q |-> (status_age_q <= AGE_W'(STATUS_LAT)));

  // ==========================================================================
  // Release, completion and buffer return
  // ==========================================================================

  a_rel_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    obuf_lz4d_rel_valid && !lz4d_obuf_rel_ready |=> obuf_lz4d_rel_valid &&
    $stable(
      obuf_lz4d_rel
  ));

  a_rel_one_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n) rel_take |-> !busy_q);

  a_cpl_on_last_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
    lz4d_ctl_cpl_valid == (out_beat && open_out_tlast));

  a_cpl_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
    lz4d_ctl_cpl_valid |-> (lz4d_ctl_cpl.op == OP_OPEN) &&
    (lz4d_ctl_cpl.ctx == rec_ctx_q) && (lz4d_ctl_cpl.tag == rec_tag_q) &&
    ((lz4d_ctl_cpl.err == ERR_OK) ? (lz4d_ctl_cpl.len == JOB_LEN_W'(rec_len_q)) :
                                    (lz4d_ctl_cpl.len == '0)) &&
    ((lz4d_ctl_cpl.err != ERR_OK) == open_out_tuser));

  a_free_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    lz4d_obuf_free_valid |-> busy_q && !freed_q && parse_ctl_idle);

  a_free_before_end :
  assert property (@(posedge clk) disable iff (!rst_n) busy_q ##1 !busy_q |-> $past(
      freed_q || lz4d_obuf_free_valid
  ));

  a_cpl_before_end :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_beat && open_out_tlast |=> !open_out_tvalid || !busy_q);

  // ==========================================================================
  // Payload reads
  // ==========================================================================

  a_read_in_payload :
  assert property (@(posedge clk) disable iff (!rst_n)
    lz4d_obuf_rd_valid |-> busy_q && !freed_q &&
    ((REC_ADDR_W - 3)'(lz4d_obuf_rd_addr) < parse_words_stored));

  // ==========================================================================
  // Internal queues
  // ==========================================================================

  a_segq_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    parse_segq_push0_valid || parse_segq_push1_valid |-> segq_parse_room);

  a_segq_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) 4'(copy_segq_pop) <= segq_count);

  a_outq_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) copy_out_push_valid |-> out_copy_room);

  // Reads name the buffer of the record being decoded, before its free
  a_read_own_buf :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    lz4d_obuf_rd_valid |-> busy_q && !freed_q && (lz4d_obuf_rd_buf == rec_buf_q));

  // ==========================================================================
  // Segment take
  // ==========================================================================

  // The pop count, formed from length sums, names the segments that the take
  // loop used up. A segment that the loop cut stays at the head.
  logic [1:0] segs_taken;

  assign segs_taken = 2'(copy_take[0] != '0) + 2'(copy_take[1] != '0) + 2'(copy_take[2] != '0);

  a_pops_take :
  assert property (@(posedge clk) disable iff (!rst_n)
    copy_pops == ((segs_taken == 2'd0) ? 2'd0 : segs_taken - 2'(copy_part_next)));

  // ==========================================================================
  // Lane assembly
  // ==========================================================================

  // The assembly resolves one level of LANE_CUR, so a current lane must read
  // a lane of the beat that has a source of its own
  for (genvar lane = 0; lane < 8; lane++) begin : g_lane
    a_cur_one_level :
    assert property (@(posedge clk) disable iff (!rst_n)
        copy_lane_src[lane] == LANE_CUR |->
        copy_lane_idx[lane] < 4'd8 && copy_lane_src[copy_lane_idx[lane][2:0]] != LANE_CUR);
  end

endmodule

bind ade_lz4d ade_lz4d_chk u_chk (
    .copy_lane_src(u_copy.s2_src_q),
    .copy_lane_idx(u_copy.s2_idx_q),
    .copy_take(u_copy.take),
    .copy_pops(u_copy.pops),
    .copy_part_next(u_copy.part_next),
    .*
);
