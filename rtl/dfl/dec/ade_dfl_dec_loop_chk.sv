// ============================================================================
// ade_dfl_dec_loop_chk.sv : symbol loop step assertions
// ============================================================================

// The reset that disables the assertions is the design's asynchronous reset
/* verilator lint_off SYNCASYNCNET */

module ade_dfl_dec_loop_chk
  import ade_dfl_dec_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                     in_valid,
    input logic        [       6:0] in_bits,
    input logic                     in_absorb,
    input logic                     in_end,
    input logic                     in_bypass,
    input logic                     win_clear,
    input logic                     ext_hold,
    input logic        [       6:0] ext_bits,
    input logic        [CNT_W8-1:0] cnt_q,
    input logic                     loop_start,
    input logic                     loop_halt,
    input logic                     loop_credit,
    input logic                     loop_busy,
    input loop_state_e              state_q,
    input kind_e                    entry_kind,
    input logic        [       4:0] entry_total,
    input logic                     go,
    input logic                     trunc,
    input logic        [       4:0] loop_bits
);

  logic sec_state;

  assign sec_state = (state_q == S_LL_SEC) || (state_q == S_DIST_SEC);

  // ==========================================================================
  // Neighbours
  // ==========================================================================

  a_beat_bytes :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_valid |-> (in_bits[2:0] == '0) && (in_bits >= 7'd8) && (in_bits <= 7'd64));

  a_end_no_beat :
  assert property (@(posedge clk) disable iff (!rst_n) in_end |-> !in_valid);

  a_ext_held_bits :
  assert property (@(posedge clk) disable iff (!rst_n)
    (ext_bits != '0) |-> ext_hold && (CNT_W8'(ext_bits) <= cnt_q));

  a_loop_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
    loop_busy |-> !ext_hold && !in_bypass && !win_clear);

  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) loop_start |-> !loop_busy);

  // The tables are written by the builders, whose entries keep these rules
  a_step_sec_entry :
  assert property (@(posedge clk) disable iff (!rst_n) go && sec_state |-> entry_kind != K_SUB);

  a_step_entry_bits :
  assert property (@(posedge clk) disable iff (!rst_n)
    go && (entry_kind != K_SUB) |-> entry_total != '0);

  // ==========================================================================
  // Steps
  // ==========================================================================

  // Steps without a consumed bit in a row, while the loop runs
  logic [1:0] still_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) still_q <= '0;
    else if (!loop_busy) still_q <= '0;
    else if (go) still_q <= (loop_bits == '0) ? still_q + 2'd1 : 2'd0;
  end

  // A step consumes bits, or reads the secondary table and consumes in the
  // next step
  a_step_still_once :
  assert property (@(posedge clk) disable iff (!rst_n) still_q <= 2'd1);

  // A running loop with credit steps once the window holds a symbol
  a_step_when_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    loop_busy && !loop_halt && loop_credit && ((cnt_q >= CNT_W8'(LOOP_BITS_MIN)) || in_end) |-> go);

  // A loop that waits for bits takes every beat offered
  a_wait_absorb :
  assert property (@(posedge clk) disable iff (!rst_n)
    loop_busy && !loop_halt && loop_credit && (cnt_q < CNT_W8'(LOOP_BITS_MIN)) && !in_end &&
      in_valid |-> in_absorb);

  // A consumed symbol leaves the window by its bits
  a_step_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    go && !trunc |-> cnt_q >= CNT_W8'(loop_bits));

endmodule

bind ade_dfl_dec_loop ade_dfl_dec_loop_chk u_chk (
    .entry_kind (entry.kind),
    .entry_total(entry.total),
    .*
);
