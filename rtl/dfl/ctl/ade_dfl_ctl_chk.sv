// ============================================================================
// ade_dfl_ctl_chk.sv : control unit assertions
// ============================================================================

// The reset that disables the assertions is the design's asynchronous reset
/* verilator lint_off SYNCASYNCNET */

module ade_dfl_ctl_chk
  import ade_dfl_pkg::*;
#(
    parameter int CPL_COUNT_W    = $clog2(CPL_DEPTH + 1),
    parameter int QUEUE_COUNT_W  = $clog2(QUEUE_DEPTH + 1),
    parameter int FLIGHT_COUNT_W = 3
) (
    input logic clk,
    input logic rst_n,

    // Ports
    input logic             s_axil_awready,
    input logic             s_axil_wready,
    input logic             s_axil_arready,
    input logic             job_ready,
    input logic             job_op,
    input logic [TAG_W-1:0] job_tag,
    input logic [LEN_W-1:0] job_in_len,
    input logic [LEN_W-1:0] job_out_max,
    input logic             ctl_match_job_valid,
    input logic [LEN_W-1:0] ctl_match_job_len,
    input logic             ctl_dec_job_valid,
    input logic [LEN_W-1:0] ctl_dec_job_in_len,
    input logic [LEN_W-1:0] ctl_dec_job_out_max,
    input logic             match_ctl_done,
    input logic             enc_ctl_done,
    input logic             dec_ctl_done,
    input logic             copy_ctl_done,

    // Internal
    input logic                      ports_enable_q,
    input logic                      cmp_enable,
    input logic                      dec_enable,
    input logic [   CPL_COUNT_W-1:0] reserve_q,
    input logic [   CPL_COUNT_W-1:0] cpl_count,
    input logic                      cpl_pop,
    input logic                      job_fire,
    input logic                      cmp_start,
    input logic                      dec_start,
    input logic [ QUEUE_COUNT_W-1:0] cmp_queue_count,
    input logic [ QUEUE_COUNT_W-1:0] dec_queue_count,
    // Only the tag and op of a completion are checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input cpl_t                      cmp_cpl,
    input cpl_t                      dec_cpl,
    /* verilator lint_on UNUSEDSIGNAL */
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

  // ==========================================================================
  // Job conservation
  // ==========================================================================

  // Shadow copies of the accepted and started jobs of each direction, in
  // order, checked at each start and at each completion push
  localparam int SHADOW_DEPTH = 16;
  localparam int SHADOW_PTR_W = $clog2(SHADOW_DEPTH);
  localparam int RUN_W = 6;

  logic cmp_accept;
  logic dec_accept;

  assign cmp_accept = job_fire && (job_op == OP_COMPRESS);
  assign dec_accept = job_fire && (job_op == OP_DECOMPRESS);

  logic [       TAG_W-1:0] cmp_job_tag_q    [SHADOW_DEPTH];
  logic [       LEN_W-1:0] cmp_job_len_q    [SHADOW_DEPTH];
  logic [       TAG_W-1:0] dec_job_tag_q    [SHADOW_DEPTH];
  logic [     2*LEN_W-1:0] dec_job_data_q   [SHADOW_DEPTH];
  logic [       TAG_W-1:0] cmp_run_tag_q    [SHADOW_DEPTH];
  logic [       TAG_W-1:0] dec_run_tag_q    [SHADOW_DEPTH];
  logic [SHADOW_PTR_W-1:0] cmp_job_wr_q;
  logic [SHADOW_PTR_W-1:0] cmp_job_rd_q;
  logic [SHADOW_PTR_W-1:0] dec_job_wr_q;
  logic [SHADOW_PTR_W-1:0] dec_job_rd_q;
  logic [SHADOW_PTR_W-1:0] cmp_run_wr_q;
  logic [SHADOW_PTR_W-1:0] cmp_run_rd_q;
  logic [SHADOW_PTR_W-1:0] dec_run_wr_q;
  logic [SHADOW_PTR_W-1:0] dec_run_rd_q;
  logic [       RUN_W-1:0] cmp_waiting_q;
  logic [       RUN_W-1:0] dec_waiting_q;
  logic [       RUN_W-1:0] cmp_running_q;
  logic [       RUN_W-1:0] dec_running_q;
  logic [       RUN_W-1:0] match_unpaired_q;
  logic [       RUN_W-1:0] enc_unpaired_q;
  logic [       RUN_W-1:0] dec_unpaired_q;
  logic [       RUN_W-1:0] copy_unpaired_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmp_job_wr_q     <= '0;
      cmp_job_rd_q     <= '0;
      dec_job_wr_q     <= '0;
      dec_job_rd_q     <= '0;
      cmp_run_wr_q     <= '0;
      cmp_run_rd_q     <= '0;
      dec_run_wr_q     <= '0;
      dec_run_rd_q     <= '0;
      cmp_waiting_q    <= '0;
      dec_waiting_q    <= '0;
      cmp_running_q    <= '0;
      dec_running_q    <= '0;
      match_unpaired_q <= '0;
      enc_unpaired_q   <= '0;
      dec_unpaired_q   <= '0;
      copy_unpaired_q  <= '0;
    end else begin
      if (cmp_accept) cmp_job_wr_q <= cmp_job_wr_q + 1'b1;
      if (cmp_start) cmp_job_rd_q <= cmp_job_rd_q + 1'b1;
      if (dec_accept) dec_job_wr_q <= dec_job_wr_q + 1'b1;
      if (dec_start) dec_job_rd_q <= dec_job_rd_q + 1'b1;
      if (cmp_start) cmp_run_wr_q <= cmp_run_wr_q + 1'b1;
      if (cmp_pair) cmp_run_rd_q <= cmp_run_rd_q + 1'b1;
      if (dec_start) dec_run_wr_q <= dec_run_wr_q + 1'b1;
      if (dec_pair) dec_run_rd_q <= dec_run_rd_q + 1'b1;

      cmp_waiting_q    <= cmp_waiting_q + RUN_W'(cmp_accept) - RUN_W'(cmp_start);
      dec_waiting_q    <= dec_waiting_q + RUN_W'(dec_accept) - RUN_W'(dec_start);
      cmp_running_q    <= cmp_running_q + RUN_W'(cmp_start) - RUN_W'(cmp_pair);
      dec_running_q    <= dec_running_q + RUN_W'(dec_start) - RUN_W'(dec_pair);
      match_unpaired_q <= match_unpaired_q + RUN_W'(match_ctl_done) - RUN_W'(cmp_pair);
      enc_unpaired_q   <= enc_unpaired_q + RUN_W'(enc_ctl_done) - RUN_W'(cmp_pair);
      dec_unpaired_q   <= dec_unpaired_q + RUN_W'(dec_ctl_done) - RUN_W'(dec_pair);
      copy_unpaired_q  <= copy_unpaired_q + RUN_W'(copy_ctl_done) - RUN_W'(dec_pair);
    end
  end

  always_ff @(posedge clk) begin
    if (cmp_accept) begin
      cmp_job_tag_q[cmp_job_wr_q] <= job_tag;
      cmp_job_len_q[cmp_job_wr_q] <= job_in_len;
    end
    if (dec_accept) begin
      dec_job_tag_q[dec_job_wr_q]  <= job_tag;
      dec_job_data_q[dec_job_wr_q] <= {job_in_len, job_out_max};
    end
    if (cmp_start) cmp_run_tag_q[cmp_run_wr_q] <= cmp_job_tag_q[cmp_job_rd_q];
    if (dec_start) dec_run_tag_q[dec_run_wr_q] <= dec_job_tag_q[dec_job_rd_q];
  end

  // Nothing lost or added between acceptance, start and completion
  a_cmp_queue_conserve :
  assert property (@(posedge clk) disable iff (!rst_n) RUN_W'(cmp_queue_count) == cmp_waiting_q);

  a_dec_queue_conserve :
  assert property (@(posedge clk) disable iff (!rst_n) RUN_W'(dec_queue_count) == dec_waiting_q);

  a_cmp_flight_conserve :
  assert property (@(posedge clk) disable iff (!rst_n) RUN_W'(cmp_flight_count) == cmp_running_q);

  a_dec_flight_conserve :
  assert property (@(posedge clk) disable iff (!rst_n) RUN_W'(dec_flight_count) == dec_running_q);

  a_reserve_sum :
  assert property (@(posedge clk) disable iff (!rst_n)
    RUN_W'(reserve_q) == cmp_waiting_q + dec_waiting_q + cmp_running_q + dec_running_q +
      RUN_W'(cpl_count));

  // A job is completed exactly when both units of its direction have reported
  a_cmp_pair_both :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmp_pair == ((match_unpaired_q != '0) && (enc_unpaired_q != '0)));

  a_dec_pair_both :
  assert property (@(posedge clk) disable iff (!rst_n)
    dec_pair == ((dec_unpaired_q != '0) && (copy_unpaired_q != '0)));

  a_reports_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
    (match_unpaired_q <= cmp_running_q) && (enc_unpaired_q <= cmp_running_q) &&
      (dec_unpaired_q <= dec_running_q) && (copy_unpaired_q <= dec_running_q));

  a_encoder_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    RUN_W'(enc_wait_q) == cmp_running_q - enc_unpaired_q);

  // Each start carries the oldest waiting job, and each completion its tag
  a_cmp_start_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmp_start |-> ctl_match_job_len == cmp_job_len_q[cmp_job_rd_q]);

  a_dec_start_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    dec_start |-> {ctl_dec_job_in_len, ctl_dec_job_out_max} == dec_job_data_q[dec_job_rd_q]);

  a_cmp_cpl_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmp_pair |-> (cmp_cpl.tag == cmp_run_tag_q[cmp_run_rd_q]) && (cmp_cpl.op == OP_COMPRESS));

  a_dec_cpl_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    dec_pair |-> (dec_cpl.tag == dec_run_tag_q[dec_run_rd_q]) && (dec_cpl.op == OP_DECOMPRESS));

endmodule

bind ade_dfl_ctl ade_dfl_ctl_chk u_chk (.*);
