// ============================================================================
// ade_dfl_dec_chk.sv : decoder assertions
// ============================================================================

// The reset that disables the assertions is the design's asynchronous reset
/* verilator lint_off SYNCASYNCNET */

module ade_dfl_dec_chk
  import ade_dfl_pkg::*;
  import ade_dfl_dec_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic               ctl_dec_job_valid,
    input logic               ctl_dec_job_ready,
    input logic   [LEN_W-1:0] ctl_dec_job_in_len,
    input logic               inflate_in_tvalid,
    input logic               inflate_in_tready,
    input logic               dec_copy_valid,
    input logic               dec_copy_ready,
    input token_t             dec_copy_token,
    input logic               dec_ctl_done,
    input logic               copy_dec_stop,

    // Stop
    input logic   ctl_tok_valid,
    input token_e ctl_tok_kind,
    input logic   stop,

    // Internal state
    input logic              tok_push,
    input logic              tok_room,
    input logic              loop_busy,
    input logic              ll_fill_busy,
    input logic              d_fill_busy,
    input logic [CNT_W8-1:0] win_count,
    input logic              beat_absorb,
    input logic              beat_valid,
    input logic              ext_hold,
    input logic [       6:0] ext_bits
);

  // ==========================================================================
  // Bookkeeping
  // ==========================================================================

  logic job_open_q;
  logic tok_open_q;
  logic tok_take;

  assign tok_take = dec_copy_valid && dec_copy_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_open_q <= 1'b0;
      tok_open_q <= 1'b0;
    end else begin
      if (tok_take && (dec_copy_token.kind == TOK_START)) tok_open_q <= 1'b1;
      if (tok_take && (dec_copy_token.kind == TOK_END)) tok_open_q <= 1'b0;
      if (ctl_dec_job_valid && ctl_dec_job_ready) job_open_q <= 1'b1;
      if (dec_ctl_done) job_open_q <= 1'b0;
    end
  end

  // ==========================================================================
  // Streams
  // ==========================================================================

  a_tok_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    dec_copy_valid && !dec_copy_ready |=> dec_copy_valid && $stable(
      dec_copy_token
  ));

  // Every job's tokens open with START and close with END
  a_tok_start_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    tok_take && !tok_open_q |-> dec_copy_token.kind == TOK_START);

  a_tok_start_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    tok_take && tok_open_q |-> dec_copy_token.kind != TOK_START);

  a_lit_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    tok_take && (dec_copy_token.kind == TOK_LIT) |->
      (dec_copy_token.count >= 4'd1) && (dec_copy_token.count <= 4'd8));

  a_match_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    tok_take && (dec_copy_token.kind == TOK_MATCH) |->
      (dec_copy_token.data[8:0] >= 9'd3) && (dec_copy_token.data[8:0] <= 9'd258) &&
      (dec_copy_token.data[31:16] >= 16'd1) && (dec_copy_token.data[31:16] <= 16'd32768));

  a_end_status :
  assert property (@(posedge clk) disable iff (!rst_n)
    tok_take && (dec_copy_token.kind == TOK_END) |->
      (dec_copy_token.data[3:0] != ST_DISTANCE) && (dec_copy_token.data[3:0] != ST_OVERRUN));

  a_tok_room :
  assert property (@(posedge clk) disable iff (!rst_n) tok_push |-> tok_room);

  a_in_ready_job :
  assert property (@(posedge clk) disable iff (!rst_n) inflate_in_tready |-> job_open_q);

  a_done_after_end :
  assert property (@(posedge clk) disable iff (!rst_n)
    dec_ctl_done |-> job_open_q && !ctl_dec_job_ready);

  a_job_ready_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctl_dec_job_ready |-> !loop_busy && !ll_fill_busy && !d_fill_busy);

  // ==========================================================================
  // Stop
  // ==========================================================================

  // ENDs sent by the decode control and not yet taken by the copy engine
  localparam int ENDS_W = 4;

  logic [ENDS_W-1:0] ends_open_q;
  logic              end_sent;
  logic              end_taken;

  assign end_sent  = ctl_tok_valid && (ctl_tok_kind == TOK_END);
  assign end_taken = tok_take && (dec_copy_token.kind == TOK_END);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ends_open_q <= '0;
    end else if (end_sent != end_taken) begin
      ends_open_q <= end_sent ? ends_open_q + ENDS_W'(1) : ends_open_q - ENDS_W'(1);
    end
  end

  // The copy engine raises the stop only before the failing job's END is
  // taken, so a stop taken while no earlier END waits here is that job's
  a_stop_own_job :
  assert property (@(posedge clk) disable iff (!rst_n) stop |-> $past(ends_open_q == '0));

  a_stop_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
    copy_dec_stop && (ends_open_q == '0) |=> stop);

  // ==========================================================================
  // Cycle bound
  // ==========================================================================

  // The decoder's own cycles of a job, from its first input beat to its end,
  // stay within the bound of hostile input less the copy engine's share,
  // which a_cycle_bound in ade_dfl_top_chk adds
  logic        bound_counting;
  logic [31:0] bound_cycles;
  logic [31:0] bound_cycles_max;

  ade_dfl_dec_budget u_budget (
      .clk       (clk),
      .rst_n     (rst_n),
      .job_take  (ctl_dec_job_valid && ctl_dec_job_ready),
      .job_in_len(ctl_dec_job_in_len),
      .beat_take (inflate_in_tvalid && inflate_in_tready),
      .in_wait   (inflate_in_tready && !inflate_in_tvalid),
      .copy_wait (dec_copy_valid && !dec_copy_ready),
      .done      (dec_ctl_done),
      .counting  (bound_counting),
      .cycles    (bound_cycles),
      .bound     (bound_cycles_max)
  );

  a_dec_cycle_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    bound_counting |-> bound_cycles <= bound_cycles_max);

  // ==========================================================================
  // Window
  // ==========================================================================

  a_window_bound :
  assert property (@(posedge clk) disable iff (!rst_n) win_count <= CNT_W8'(WIN_W));

  // Header fields and stored bytes are never taken while the loop runs
  a_ext_loop_apart :
  assert property (@(posedge clk) disable iff (!rst_n) (ext_bits != '0) |-> !loop_busy);

  a_ext_held :
  assert property (@(posedge clk) disable iff (!rst_n) (ext_bits != '0) |-> ext_hold);

  a_absorb_valid :
  assert property (@(posedge clk) disable iff (!rst_n) beat_absorb |-> beat_valid);

endmodule

bind ade_dfl_dec ade_dfl_dec_chk u_chk (
    .*,
    .ctl_tok_kind(ctl_tok.kind)
);
