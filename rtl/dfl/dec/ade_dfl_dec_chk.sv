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

    input logic   ctl_dec_job_valid,
    input logic   ctl_dec_job_ready,
    input logic   inflate_in_tready,
    input logic   dec_copy_valid,
    input logic   dec_copy_ready,
    input token_t dec_copy_token,
    input logic   dec_ctl_done,

    // Internal state
    input logic              tok_valid_q,
    input logic              fifo_ready,
    input logic              loop_busy,
    input logic              ll_fill_busy,
    input logic              d_fill_busy,
    input logic [CNT_W8-1:0] win_count,
    input logic              beat_absorb,
    input logic              beat_valid
);

  // ==========================================================================
  // Bookkeeping
  // ==========================================================================

  logic job_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_open_q <= 1'b0;
    end else begin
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

  a_tok_room :
  assert property (@(posedge clk) disable iff (!rst_n) tok_valid_q |-> fifo_ready);

  a_in_ready_job :
  assert property (@(posedge clk) disable iff (!rst_n) inflate_in_tready |-> job_open_q);

  a_done_after_end :
  assert property (@(posedge clk) disable iff (!rst_n)
    dec_ctl_done |-> job_open_q && !ctl_dec_job_ready);

  a_job_ready_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctl_dec_job_ready |-> !loop_busy && !ll_fill_busy && !d_fill_busy);

  // ==========================================================================
  // Window
  // ==========================================================================

  a_window_bound :
  assert property (@(posedge clk) disable iff (!rst_n) win_count <= CNT_W8'(WIN_W));

  a_absorb_valid :
  assert property (@(posedge clk) disable iff (!rst_n) beat_absorb |-> beat_valid);

endmodule

bind ade_dfl_dec ade_dfl_dec_chk u_chk (.*);
