// ============================================================================
// ade_dfl_ctl_chk.sv : control unit assertions
// ============================================================================

// The reset that disables the assertions is the design's asynchronous reset
/* verilator lint_off SYNCASYNCNET */

module ade_dfl_ctl_chk
  import ade_dfl_pkg::*;
#(
    parameter int CPL_COUNT_W    = $clog2(CPL_DEPTH + 1),
    parameter int FLIGHT_COUNT_W = 3
) (
    input logic clk,
    input logic rst_n,

    // Ports
    input logic s_axil_awready,
    input logic s_axil_wready,
    input logic s_axil_arready,
    input logic job_ready,
    input logic ctl_match_job_valid,
    input logic ctl_dec_job_valid,
    input logic match_ctl_done,
    input logic enc_ctl_done,
    input logic dec_ctl_done,
    input logic copy_ctl_done,

    // Internal
    input logic                      ports_enable_q,
    input logic                      cmp_enable,
    input logic                      dec_enable,
    input logic [   CPL_COUNT_W-1:0] reserve_q,
    input logic [   CPL_COUNT_W-1:0] cpl_count,
    input logic                      cpl_pop,
    input logic                      cmp_pair,
    input logic                      dec_pair,
    input logic [               1:0] enc_wait_q,
    input logic [FLIGHT_COUNT_W-1:0] cmp_flight_count,
    input logic [FLIGHT_COUNT_W-1:0] dec_flight_count,
    input logic                      match_room,
    input logic                      enc_room,
    input logic                      dec_result_room,
    input logic                      copy_room
);

  // ==========================================================================
  // Reset and credit
  // ==========================================================================

  a_closed_in_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
    !ports_enable_q |-> !job_ready && !s_axil_awready && !s_axil_wready && !s_axil_arready);

  a_reserve_bound :
  assert property (@(posedge clk) disable iff (!rst_n) reserve_q <= CPL_COUNT_W'(CPL_DEPTH));

  a_reserve_covers_queue :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_count <= reserve_q);

  a_full_credit_closes :
  assert property (@(posedge clk) disable iff (!rst_n)
    (reserve_q == CPL_COUNT_W'(CPL_DEPTH)) |-> !job_ready);

  a_cpl_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 cpl_count == $past(
      cpl_count
  ) + CPL_COUNT_W'($past(
      cmp_pair
  )) + CPL_COUNT_W'($past(
      dec_pair
  )) - CPL_COUNT_W'($past(
      cpl_pop
  )));

  // ==========================================================================
  // Starts and pairing
  // ==========================================================================

  a_start_enabled :
  assert property (@(posedge clk) disable iff (!rst_n)
    (ctl_match_job_valid |-> cmp_enable) and (ctl_dec_job_valid |-> dec_enable));

  a_encoder_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
    (enc_wait_q == 2'd3) |-> !ctl_match_job_valid);

  a_encoder_owed :
  assert property (@(posedge clk) disable iff (!rst_n) enc_ctl_done |-> (enc_wait_q != '0));

  a_result_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    (match_ctl_done |-> match_room) and (enc_ctl_done |-> enc_room) and
    (dec_ctl_done |-> dec_result_room) and (copy_ctl_done |-> copy_room));

  a_pair_started :
  assert property (@(posedge clk) disable iff (!rst_n)
    (cmp_pair |-> (cmp_flight_count != '0)) and (dec_pair |-> (dec_flight_count != '0)));

endmodule

bind ade_dfl_ctl ade_dfl_ctl_chk u_chk (.*);
