// ============================================================================
// ade_dfl_copy_chk.sv : copy engine assertions
// ============================================================================

// The reset that disables the assertions is the design's asynchronous reset
/* verilator lint_off SYNCASYNCNET */

module ade_dfl_copy_chk
  import ade_dfl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Ports
    input logic                    dec_copy_valid,
    input logic                    dec_copy_ready,
    input token_t                  dec_copy_token,
    input logic                    copy_dec_stop,
    input logic                    inflate_out_tvalid,
    input logic                    inflate_out_tready,
    input logic    [         63:0] inflate_out_tdata,
    input logic    [          7:0] inflate_out_tkeep,
    input logic                    inflate_out_tlast,
    input logic                    inflate_out_tuser,
    input logic                    copy_ctl_done,
    input status_e                 copy_ctl_status,
    // The byte count is checked by the testbench
    /* verilator lint_off UNUSEDSIGNAL */
    input logic    [OUT_CNT_W-1:0] copy_ctl_out_bytes,
    /* verilator lint_on UNUSEDSIGNAL */

    // Internal
    input logic              tok_valid,
    input logic              tok_pop,
    input logic              load,
    input logic              is_end,
    input logic              is_start,
    input logic              error_now,
    input logic [ LEN_W-1:0] remaining_q,
    input logic [MLEN_W-1:0] take_bytes,
    input logic              cur_valid_q,
    input logic              cur_end_q,
    input logic [MLEN_W-1:0] cur_rem_q,
    input logic              beat_valid,
    input logic              beat_ready
);

  // ==========================================================================
  // Bookkeeping
  // ==========================================================================

  logic send;
  logic after_partial_q;
  logic in_job_q;

  assign send = inflate_out_tvalid && inflate_out_tready;

  // A partial beat without tlast must be followed by the error beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      after_partial_q <= 1'b0;
    end else if (send) begin
      after_partial_q <= !inflate_out_tlast && (inflate_out_tkeep != 8'hff);
    end
  end

  // Tokens between START and END belong to one job
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_job_q <= 1'b0;
    end else if (tok_pop && is_start) begin
      in_job_q <= 1'b1;
    end else if (tok_pop && is_end) begin
      in_job_q <= 1'b0;
    end
  end

  // A waiting token is taken within this many cycles of a ready output. The
  // longest wait is a match of 258 bytes in 33 chunks, then an end flush.
  localparam int WATCHDOG_CYCLES = 96;

  logic [7:0] wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= '0;
    end else if (!tok_valid || tok_pop) begin
      wait_q <= '0;
    end else if (inflate_out_tready && (wait_q != 8'hff)) begin
      wait_q <= wait_q + 8'd1;
    end
  end

  // ==========================================================================
  // Token input
  // ==========================================================================

  a_token_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    dec_copy_valid && !dec_copy_ready |=> dec_copy_valid && $stable(
      dec_copy_token
  ));

  a_token_sizes :
  assert property (@(posedge clk) disable iff (!rst_n)
    dec_copy_valid |->
    ((dec_copy_token.kind != TOK_LIT) || ((dec_copy_token.count >= 4'd1) &&
     (dec_copy_token.count <= 4'd8))) &&
    ((dec_copy_token.kind != TOK_MATCH) || ((dec_copy_token.data[MLEN_W-1:0] >= 9'd3) &&
     (dec_copy_token.data[MLEN_W-1:0] <= 9'd258))));

  a_token_progress :
  assert property (@(posedge clk) disable iff (!rst_n) wait_q < 8'(WATCHDOG_CYCLES));

  a_token_in_job :
  assert property (@(posedge clk) disable iff (!rst_n) tok_valid && !is_start |-> in_job_q);

  // ==========================================================================
  // Checks and stop
  // ==========================================================================

  a_within_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
    load |-> (LEN_W'(take_bytes) <= remaining_q));

  a_stop_after_error :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(copy_dec_stop) |-> $past(error_now));

  a_stop_until_end :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      copy_dec_stop
  ) |-> $past(
      tok_pop && is_end
  ));

  a_stop_holds :
  assert property (@(posedge clk) disable iff (!rst_n) error_now |=> copy_dec_stop);

  a_cur_has_bytes :
  assert property (@(posedge clk) disable iff (!rst_n)
    cur_valid_q && !cur_end_q |-> (cur_rem_q != '0));

  a_beat_room :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid |-> beat_ready);

  // ==========================================================================
  // Inflate output
  // ==========================================================================

  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    inflate_out_tvalid && !inflate_out_tready |=> inflate_out_tvalid &&
    $stable(
      inflate_out_tdata
  ) && $stable(
      inflate_out_tkeep
  ) && $stable(
      inflate_out_tlast
  ) && $stable(
      inflate_out_tuser
  ));

  a_out_keep_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
    inflate_out_tvalid |-> ((inflate_out_tkeep & (inflate_out_tkeep + 8'd1)) == 8'h00));

  a_out_partial_before_error :
  assert property (@(posedge clk) disable iff (!rst_n)
    inflate_out_tvalid && after_partial_q |-> inflate_out_tuser);

  a_out_error_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
    inflate_out_tvalid && inflate_out_tuser |->
    inflate_out_tlast && (inflate_out_tkeep == 8'h00) && (inflate_out_tdata == 64'd0));

  a_out_empty_only_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    inflate_out_tvalid && (inflate_out_tkeep == 8'h00) |-> inflate_out_tlast);

  // ==========================================================================
  // Completion
  // ==========================================================================

  a_done_after_last :
  assert property (@(posedge clk) disable iff (!rst_n) copy_ctl_done == $past(
      send && inflate_out_tlast, 2
  ));

  a_done_error_code :
  assert property (@(posedge clk) disable iff (!rst_n)
    copy_ctl_done |-> ((copy_ctl_status != ST_OK) == $past(
      inflate_out_tuser, 2
  )));

endmodule

bind ade_dfl_copy ade_dfl_copy_chk u_chk (.*);
