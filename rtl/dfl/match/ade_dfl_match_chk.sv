// ============================================================================
// ade_dfl_match_chk.sv : matcher assertions, bound into ade_dfl_match
// ============================================================================

module ade_dfl_match_chk
  import ade_dfl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic             ctl_match_job_valid,
    input logic             ctl_match_job_ready,
    input logic [LEN_W-1:0] ctl_match_job_len,

    input logic        deflate_in_tvalid,
    input logic        deflate_in_tready,
    input logic [63:0] deflate_in_tdata,
    input logic [ 7:0] deflate_in_tkeep,
    input logic        deflate_in_tlast,

    input logic     match_blk_valid,
    input logic     match_blk_ready,
    input mb_beat_t match_blk_beat,

    input logic match_ctl_done,

    input logic step,
    input logic out_free,
    input logic beat_valid,
    input logic beat_ready
);

  logic [3:0] open_jobs_q;
  logic       job_take;
  logic       job_end;

  // ==========================================================================
  // Handshakes
  // ==========================================================================

  a_job_hold :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    ctl_match_job_valid && !ctl_match_job_ready |=> ctl_match_job_valid && $stable(
      ctl_match_job_len
  ));

  a_in_hold :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    deflate_in_tvalid && !deflate_in_tready |=>
      deflate_in_tvalid && $stable(
      deflate_in_tdata
  ) && $stable(
      deflate_in_tkeep
  ) && $stable(
      deflate_in_tlast
  ));

  a_blk_hold :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    match_blk_valid && !match_blk_ready |=> match_blk_valid && $stable(
      match_blk_beat
  ));

  // The input is ready only while a job is served.
  a_in_served :
  assert property (@(posedge clk) disable iff (!rst_n) deflate_in_tready |-> !ctl_match_job_ready);

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) match_ctl_done |=> !match_ctl_done);

  // ==========================================================================
  // Pipeline
  // ==========================================================================

  a_step_room :
  assert property (@(posedge clk) disable iff (!rst_n) step |-> out_free);

  a_beat_taken_on_step :
  assert property (@(posedge clk) disable iff (!rst_n) beat_ready |-> step && beat_valid);

  // ==========================================================================
  // Block buffer beats
  // ==========================================================================

  a_abort_alone :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    match_blk_valid && match_blk_beat.abort |->
      !match_blk_beat.win_valid && !match_blk_beat.seq_valid && !match_blk_beat.blk_end
  );

  a_end_final_sequence :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    match_blk_valid && match_blk_beat.blk_end |->
      match_blk_beat.seq_valid && (match_blk_beat.seq.match_len == '0)
  );

  a_final_has_end :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    match_blk_valid && match_blk_beat.blk_final |-> match_blk_beat.blk_end
  );

  a_match_length :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    match_blk_valid && match_blk_beat.seq_valid && !match_blk_beat.blk_end |->
      (match_blk_beat.seq.match_len >= BLK_LEN_W'(4)) && (match_blk_beat.seq.distance != '0) &&
      (match_blk_beat.seq.distance <= DIST_W'(DIST_MAX))
  );

  a_block_length :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    match_blk_valid && match_blk_beat.blk_end |-> match_blk_beat.blk_bytes <= BLK_LEN_W'(BLOCK_BYTES)
  );

  // Every job ends with exactly one beat that has blk_final or abort.
  assign job_take = ctl_match_job_valid && ctl_match_job_ready;
  assign job_end  = match_blk_valid && match_blk_ready &&
                    (match_blk_beat.blk_final || match_blk_beat.abort);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_jobs_q <= '0;
    end else if (job_take != job_end) begin
      open_jobs_q <= job_take ? open_jobs_q + 4'd1 : open_jobs_q - 4'd1;
    end
  end

  a_job_end_owned :
  assert property (@(posedge clk) disable iff (!rst_n) job_end |-> (open_jobs_q != '0) || job_take);

endmodule

bind ade_dfl_match ade_dfl_match_chk u_chk (.*);
