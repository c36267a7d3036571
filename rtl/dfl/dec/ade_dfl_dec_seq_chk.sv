// ============================================================================
// ade_dfl_dec_seq_chk.sv : decode control cycle assertions
// ============================================================================

// The reset that disables the assertions is the design's asynchronous reset
/* verilator lint_off SYNCASYNCNET */

module ade_dfl_dec_seq_chk
  import ade_dfl_pkg::*;
  import ade_dfl_dec_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic   [       4:0] state_q,
    input logic   [       4:0] state_d,
    input logic                stopping,
    input logic                ctl_dec_job_ready,
    input logic                job_take,
    input logic                pkt_done,
    input logic                usable_end,
    input logic                beat_valid,
    input logic   [       3:0] beat_bytes,
    input logic   [CNT_W8-1:0] win_count,
    input logic                loop_credit,
    input logic                ext_hold,
    input logic   [       6:0] ext_bits,
    input logic   [       5:0] hclen_bits_q,
    input logic                in_bypass,
    input logic                loop_start,
    input logic                rep_pending,
    input logic   [      15:0] stored_left_q,
    input logic   [       3:0] copy_want,
    input logic                ctl_tok_valid,
    input token_e              ctl_tok_kind,
    input logic   [       3:0] ctl_tok_count
);

  // Decode control states
  localparam logic [4:0] C_IDLE = 5'd0;
  localparam logic [4:0] C_START = 5'd1;
  localparam logic [4:0] C_COPY = 5'd4;
  localparam logic [4:0] C_FIXED = 5'd5;
  localparam logic [4:0] C_LENS = 5'd10;
  localparam logic [4:0] C_CODES_GO = 5'd11;
  localparam logic [4:0] C_TAIL = 5'd15;
  localparam logic [4:0] C_END = 5'd16;

  // ==========================================================================
  // Neighbours
  // ==========================================================================

  a_packet_taken :
  assert property (@(posedge clk) disable iff (!rst_n) pkt_done && !job_take |=> pkt_done);

  a_beat_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    beat_valid |-> (beat_bytes >= 4'd1) && (beat_bytes <= 4'd8));

  // ==========================================================================
  // Header fields
  // ==========================================================================

  logic       field_state;
  logic [6:0] field_need;
  logic [7:0] clen_wait;
  logic [7:0] table_wait;
  logic [7:0] drain_wait;

  ade_dfl_dec_seq_track u_track (
      .clk         (clk),
      .rst_n       (rst_n),
      .state_q     (state_q),
      .win_pad     (win_count[2:0]),
      .hclen_bits_q(hclen_bits_q),
      .pkt_done    (pkt_done),
      .field_state (field_state),
      .field_need  (field_need),
      .clen_wait   (clen_wait),
      .table_wait  (table_wait),
      .drain_wait  (drain_wait)
  );

  // A field is taken in the first cycle in which the window holds it. Until
  // then the window stays open to a beat, and an ended input ends the job.
  a_field_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
    field_state && !stopping && (CNT_W8'(field_need) <= win_count) |->
      (field_need >= 7'd3) && ext_hold && (ext_bits == field_need));

  a_field_wait_open :
  assert property (@(posedge clk) disable iff (!rst_n)
    field_state && !stopping && (CNT_W8'(field_need) > win_count) |-> !ext_hold && (ext_bits == '0));

  a_field_short_end :
  assert property (@(posedge clk) disable iff (!rst_n)
    field_state && !stopping && (CNT_W8'(field_need) > win_count) && usable_end |-> state_d == C_END);

  // ==========================================================================
  // Other states outside the loop, the stored copy and the table build
  // ==========================================================================

  a_token_states :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((state_q == C_START) || (state_q == C_END)) && !stopping |-> (state_d != state_q) == loop_credit);

  a_pass_states :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((state_q == C_FIXED) || (state_q == C_CODES_GO)) && !stopping |-> state_d != state_q);

  a_tail_state :
  assert property (@(posedge clk) disable iff (!rst_n)
    (state_q == C_TAIL) && !stopping && ((win_count >= CNT_W8'(8)) || beat_valid || usable_end) |->
      state_d == C_END);

  a_idle_ready :
  assert property (@(posedge clk) disable iff (!rst_n) (state_q == C_IDLE) |-> ctl_dec_job_ready);

  // A repeat symbol holds the loop for its two cycles, and then the loop
  // restarts or the header ends
  a_repeat_restart :
  assert property (@(posedge clk) disable iff (!rst_n)
    (state_q == C_LENS) && !stopping && rep_pending |->
      loop_start || (state_d == C_END) || (state_d == C_CODES_GO));

  // ==========================================================================
  // Table build
  // ==========================================================================

  // Cycles of the code-length build, from its 3 x HCLEN bits to the first
  // run-length symbol, of the table build, from the last length or the fixed
  // block header to the first symbol, and of a fill left running by a stop
  localparam int CLEN_BUILD_MAX = 29;
  localparam int TABLE_BUILD_MAX = 164;
  localparam int DRAIN_FILL_MAX = 147;

  a_clen_build :
  assert property (@(posedge clk) disable iff (!rst_n) clen_wait <= 8'(CLEN_BUILD_MAX));

  a_table_build :
  assert property (@(posedge clk) disable iff (!rst_n) table_wait <= 8'(TABLE_BUILD_MAX));

  a_drain_fill :
  assert property (@(posedge clk) disable iff (!rst_n) drain_wait <= 8'(DRAIN_FILL_MAX));

  // ==========================================================================
  // Stored block
  // ==========================================================================

  a_copy_left :
  assert property (@(posedge clk) disable iff (!rst_n) (state_q == C_COPY) |-> stored_left_q != '0);

  // Every cycle sends stored bytes, waits for credit, lets a beat join a
  // window that holds less than a byte, or ends the job
  a_copy_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
    (state_q == C_COPY) && !stopping |->
      ctl_tok_valid || !loop_credit ||
      ((win_count < CNT_W8'(8)) && !ext_hold && (!beat_valid || (beat_bytes > copy_want))) ||
      (state_d == C_END));

  a_copy_token :
  assert property (@(posedge clk) disable iff (!rst_n)
    (state_q == C_COPY) && !stopping && ctl_tok_valid |->
      (ctl_tok_kind == TOK_LIT) && (ctl_tok_count >= 4'd1) && (ctl_tok_count <= copy_want) &&
      (in_bypass || (ext_bits == {ctl_tok_count, 3'b000})) &&
      ((state_d == C_COPY) == (stored_left_q != 16'(ctl_tok_count))));

  a_copy_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
    (state_q == C_COPY) && !stopping && !ctl_tok_valid |->
      (ext_bits == '0) && ((state_d == C_COPY) || (state_d == C_END)));

endmodule

bind ade_dfl_dec_seq ade_dfl_dec_seq_chk u_chk (
    .state_q      (5'(state_q)),
    .state_d      (5'(state_d)),
    .ctl_tok_kind (ctl_tok.kind),
    .ctl_tok_count(ctl_tok.count),
    .*
);
