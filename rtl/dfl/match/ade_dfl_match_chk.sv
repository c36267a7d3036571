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
    input logic beat_ready,
    input logic parse_hold
);

  logic [          3:0] open_jobs_q;
  logic                 job_take;
  logic                 job_end;
  logic                 blk_take;
  logic [BLK_LEN_W+1:0] coded_q;
  logic [BLK_LEN_W+1:0] literals_q;
  logic [BLK_LEN_W+1:0] seq_literals_q;
  logic [BLK_LEN_W+1:0] coded_sum;
  logic [BLK_LEN_W+1:0] literals_sum;
  logic [BLK_LEN_W+1:0] seq_literals_sum;
  logic [          3:0] mask_count;

  // ==========================================================================
  // Handshakes
  // ==========================================================================

  // The control unit withdraws an offer when its enable is cleared, so only
  // the length of an offer that stays is checked
  a_job_hold :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    ctl_match_job_valid && !ctl_match_job_ready |=> !ctl_match_job_valid || $stable(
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

  // A window holds for one look at the allowed positions, at most 8 alias
  // checks and one restore read.
  a_hold_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) parse_hold [* 10] |=> !parse_hold);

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

  // ==========================================================================
  // Block contents
  // ==========================================================================

  // Every byte of a block is a literal or inside one match, and the literal
  // runs of the sequences count the literal mask bits.
  assign blk_take = match_blk_valid && match_blk_ready;

  always_comb begin
    mask_count = '0;
    for (int i = 0; i < 8; i++) mask_count = mask_count + 4'(match_blk_beat.win_lit[i]);
    coded_sum        = coded_q;
    literals_sum     = literals_q;
    seq_literals_sum = seq_literals_q;
    if (match_blk_beat.win_valid) literals_sum = literals_sum + (BLK_LEN_W + 2)'(mask_count);
    if (match_blk_beat.seq_valid) begin
      coded_sum = coded_sum + (BLK_LEN_W + 2)'(match_blk_beat.seq.lit_len) +
                  (BLK_LEN_W + 2)'(match_blk_beat.seq.match_len);
      seq_literals_sum = seq_literals_sum + (BLK_LEN_W + 2)'(match_blk_beat.seq.lit_len);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coded_q        <= '0;
      literals_q     <= '0;
      seq_literals_q <= '0;
    end else if (blk_take) begin
      if (match_blk_beat.blk_end || match_blk_beat.abort) begin
        coded_q        <= '0;
        literals_q     <= '0;
        seq_literals_q <= '0;
      end else begin
        coded_q        <= coded_sum;
        literals_q     <= literals_sum;
        seq_literals_q <= seq_literals_sum;
      end
    end
  end

  a_block_covered :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    blk_take && match_blk_beat.blk_end |->
      (coded_sum == (BLK_LEN_W + 2)'(match_blk_beat.blk_bytes)) && (literals_sum == seq_literals_sum)
  );

  a_job_end_owned :
  assert property (@(posedge clk) disable iff (!rst_n) job_end |-> (open_jobs_q != '0) || job_take);

endmodule

bind ade_dfl_match ade_dfl_match_chk u_chk (.*);
