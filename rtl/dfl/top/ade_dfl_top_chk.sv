// ============================================================================
// ade_dfl_top_chk.sv : decompress job cycles against the datasheet bound
// ============================================================================

// The reset that disables the assertions is the design's asynchronous reset
/* verilator lint_off SYNCASYNCNET */

module ade_dfl_top_chk
  import ade_dfl_pkg::*;
#(
    parameter int BASE     = 1024,
    parameter int PER_BYTE = 128,
    parameter int PER_OUT  = 2
) (
    input logic clk,
    input logic rst_n,

    input logic             ctl_dec_job_valid,
    input logic             ctl_dec_job_ready,
    input logic [LEN_W-1:0] ctl_dec_job_in_len,
    input logic             inflate_in_tvalid,
    input logic             inflate_in_tready,
    input logic             inflate_out_tvalid,
    input logic             inflate_out_tready,
    input logic [      7:0] inflate_out_tkeep,
    input logic             inflate_out_tlast,
    input logic             dec_cpl_push
);

  // ==========================================================================
  // Jobs in flight
  // ==========================================================================

  // Jobs run in order. Input beats belong to the decoder's latest job,
  // output beats to the oldest job whose packet has not ended, and a
  // completion push ends the oldest job.
  localparam int JOBS = 8;
  localparam int JOB_W = $clog2(JOBS);

  logic [JOB_W-1:0] head_q;
  logic [JOB_W-1:0] in_job_q;
  logic [JOB_W-1:0] out_job_q;
  logic [  JOB_W:0] open_q;
  logic [LEN_W-1:0] in_len_q   [JOBS];
  logic [     31:0] beats_q    [JOBS];
  logic [     31:0] out_bytes_q[JOBS];
  logic             counting_q [JOBS];
  logic [     31:0] cycles_q;

  logic             job_take;
  logic             beat_take;
  logic             beat_send;
  logic             in_wait;
  logic             out_wait;
  logic [      3:0] send_bytes;
  logic [     31:0] head_bound;
  logic [JOB_W-1:0] new_job;

  assign job_take  = ctl_dec_job_valid && ctl_dec_job_ready;
  assign beat_take = inflate_in_tvalid && inflate_in_tready;
  assign beat_send = inflate_out_tvalid && inflate_out_tready;
  assign in_wait   = inflate_in_tready && !inflate_in_tvalid;
  assign out_wait  = inflate_out_tvalid && !inflate_out_tready;
  assign new_job   = head_q + JOB_W'(open_q);

  always_comb begin
    send_bytes = '0;
    for (int i = 0; i < 8; i++) send_bytes = send_bytes + 4'(inflate_out_tkeep[i]);
  end

  // Cycles of the oldest job from its first input beat. A cycle in which
  // the input is not offered or the output not taken is left out, as the
  // bound assumes both ports run at full rate.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q    <= '0;
      in_job_q  <= '0;
      out_job_q <= '0;
      open_q    <= '0;
      cycles_q  <= '0;
      for (int k = 0; k < JOBS; k++) begin
        in_len_q[k]    <= '0;
        beats_q[k]     <= '0;
        out_bytes_q[k] <= '0;
        counting_q[k]  <= 1'b0;
      end
    end else begin
      if (job_take) begin
        in_job_q             <= new_job;
        in_len_q[new_job]    <= ctl_dec_job_in_len;
        beats_q[new_job]     <= '0;
        out_bytes_q[new_job] <= '0;
        counting_q[new_job]  <= 1'b0;
      end
      if (beat_take && !job_take) begin
        beats_q[in_job_q]    <= beats_q[in_job_q] + 32'd1;
        counting_q[in_job_q] <= 1'b1;
      end
      if (beat_send) begin
        out_bytes_q[out_job_q] <= out_bytes_q[out_job_q] + 32'(send_bytes);
        if (inflate_out_tlast) out_job_q <= out_job_q + JOB_W'(1);
      end
      if (dec_cpl_push) begin
        head_q   <= head_q + JOB_W'(1);
        cycles_q <= '0;
      end else if ((open_q != '0) && (counting_q[head_q] || (beat_take && (in_job_q == head_q))) &&
                   !in_wait && !out_wait) begin
        cycles_q <= cycles_q + 32'd1;
      end
      open_q <= open_q + (JOB_W + 1)'(job_take) - (JOB_W + 1)'(dec_cpl_push);
    end
  end

  assign head_bound = 32'(BASE) + 32'(PER_BYTE) * 32'(in_len_q[head_q]) +
                      32'(PER_OUT) * out_bytes_q[head_q] + beats_q[head_q];

  // ==========================================================================
  // Bound
  // ==========================================================================

  // The oldest job's cycles stay within the bound of its input length, the
  // bytes it has sent and its input beats, up to its completion push
  a_cycle_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    (open_q != '0) && counting_q[head_q] |-> cycles_q <= head_bound);

  a_jobs_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) open_q < (JOB_W + 1)'(JOBS));

endmodule

bind ade_dfl_top ade_dfl_top_chk u_chk (
    .dec_cpl_push(u_ctl.dec_pair),
    .*
);
