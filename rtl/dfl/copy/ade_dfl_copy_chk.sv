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
    input logic              stop_q,
    input logic [ LEN_W-1:0] remaining_q,
    input logic [MLEN_W-1:0] take_bytes,
    input logic              cur_valid_q,
    input logic              cur_end_q,
    input logic [MLEN_W-1:0] cur_rem_q,
    input logic              beat_valid,
    input logic              beat_ready,
    input logic [       7:0] beat_keep,
    input logic              beat_last,

    // Output limit and history sources
    // Only the START payload is read
    /* verilator lint_off UNUSEDSIGNAL */
    input token_t                           tok,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic   [        DIST_W-1:0]      match_dist,
    input logic   [         LEN_W-1:0]      accepted_q,
    input logic                             advance,
    input logic                             plan_valid,
    input logic   [               3:0]      chunk_bytes,
    input logic   [INF_WINDOW_LOG-1:0]      cur_src_q,
    input logic                             x_valid_q,
    input logic                             x_end_q,
    input logic                             x_lit_q,
    input logic                             x_bank_q,
    input logic   [               3:0]      x_bytes_q,
    input logic   [               7:0][4:0] x_ring_index_q,
    input logic                             b_end_q,
    input logic                             bank_write,
    input logic   [INF_WINDOW_LOG-4:0]      b_word_addr_q,
    input logic                             read_en,
    input logic   [INF_WINDOW_LOG-5:0]      even_rd_addr,
    input logic   [INF_WINDOW_LOG-5:0]      odd_rd_addr
);

  localparam int POS_W = INF_WINDOW_LOG;
  localparam int WORD_W = POS_W - 3;
  localparam int BANK_WORDS = 2 ** WORD_W;
  localparam int RING = 32;
  localparam int JOBS = 8;
  localparam int JOB_W = $clog2(JOBS);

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

  // ENDs taken from the decoder and ENDs passed by the check stage, which
  // differ while an END waits in the token queue
  logic [JOB_W-1:0] ends_taken_q;
  logic [JOB_W-1:0] ends_checked_q;
  logic             end_take;

  assign end_take = dec_copy_valid && dec_copy_ready && (dec_copy_token.kind == TOK_END);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ends_taken_q   <= '0;
      ends_checked_q <= '0;
    end else begin
      if (end_take) ends_taken_q <= ends_taken_q + JOB_W'(1);
      if (tok_pop && is_end) ends_checked_q <= ends_checked_q + JOB_W'(1);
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
  // Jobs and source positions
  // ==========================================================================

  // Some bookkeeping is read only by the proof's induction invariants
  /* verilator lint_off UNUSEDSIGNAL */
  logic                 check_open;
  logic [    LEN_W-1:0] check_out_max;
  logic [      JOB_W:0] jobs_open;
  logic [    JOB_W-1:0] job_head;
  logic [    LEN_W-1:0] job_out_max        [JOBS];
  logic [    LEN_W-1:0] job_bytes          [JOBS];
  logic [OUT_CNT_W-1:0] packet_bytes;
  logic [          3:0] beat_bytes;
  logic [OUT_CNT_W-1:0] pushed_bytes;
  logic [          3:0] push_bytes;
  logic [      JOB_W:0] pushed_lasts;
  logic [    LEN_W-1:0] plan_job_bytes;
  logic [   DIST_W-1:0] plan_dist;
  logic [          1:0] plan_job;
  logic [    LEN_W-1:0] plan_words_written;
  logic [    LEN_W-1:0] x_job_bytes;
  logic [   DIST_W-1:0] x_dist;
  logic [          1:0] x_job;
  logic [    LEN_W-1:0] ring_bytes;
  logic [    LEN_W-1:0] bank_words;
  logic [          1:0] bank_job;
  logic [          1:0] b_job;
  logic [    LEN_W-1:0] bank_src;
  logic [    LEN_W-1:0] bank_last;
  logic [   WORD_W-2:0] bank_even_addr;
  logic [   WORD_W-2:0] bank_odd_addr;
  logic                 ring_index_ok;

  /* verilator lint_on UNUSEDSIGNAL */

  ade_dfl_copy_track #(
      .JOBS(JOBS)
  ) u_track (
      .clk               (clk),
      .rst_n             (rst_n),
      .tok_pop           (tok_pop),
      .is_start          (is_start),
      .is_end            (is_end),
      .tok_out_max       (tok.data[LEN_W-1:0]),
      .load              (load),
      .match_dist        (match_dist),
      .accepted_q        (accepted_q),
      .advance           (advance),
      .plan_valid        (plan_valid),
      .plan_end          (cur_end_q),
      .plan_bytes        (chunk_bytes),
      .x_valid           (x_valid_q),
      .x_end             (x_end_q),
      .x_bytes           (x_bytes_q),
      .x_ring_index      (x_ring_index_q),
      .b_end             (b_end_q),
      .bank_write        (bank_write),
      .beat_push         (beat_valid && beat_ready),
      .beat_keep         (beat_keep),
      .beat_last         (beat_last),
      .inflate_out_tvalid(inflate_out_tvalid),
      .inflate_out_tready(inflate_out_tready),
      .inflate_out_tkeep (inflate_out_tkeep),
      .inflate_out_tlast (inflate_out_tlast),
      .check_open        (check_open),
      .check_out_max     (check_out_max),
      .jobs_open         (jobs_open),
      .job_head          (job_head),
      .job_out_max       (job_out_max),
      .job_bytes         (job_bytes),
      .packet_bytes      (packet_bytes),
      .beat_bytes        (beat_bytes),
      .pushed_bytes      (pushed_bytes),
      .push_bytes        (push_bytes),
      .pushed_lasts      (pushed_lasts),
      .plan_job_bytes    (plan_job_bytes),
      .plan_dist         (plan_dist),
      .plan_job          (plan_job),
      .plan_words_written(plan_words_written),
      .x_job_bytes       (x_job_bytes),
      .x_dist            (x_dist),
      .x_job             (x_job),
      .ring_bytes        (ring_bytes),
      .bank_words        (bank_words),
      .bank_job          (bank_job),
      .b_job             (b_job),
      .bank_src          (bank_src),
      .bank_last         (bank_last),
      .bank_even_addr    (bank_even_addr),
      .bank_odd_addr     (bank_odd_addr),
      .ring_index_ok     (ring_index_ok)
  );

  // An end chunk can strobe the read enable, but its data is never used
  logic bank_read;
  logic ring_read;

  assign bank_read = read_en && !cur_end_q;
  assign ring_read = x_valid_q && !x_end_q && !x_lit_q && !x_bank_q;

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
  assert property (@(posedge clk) disable iff (!rst_n) $fell(stop_q) |-> $past(tok_pop && is_end));

  a_stop_holds :
  assert property (@(posedge clk) disable iff (!rst_n) error_now |=> stop_q);

  // The stop reaches the decoder only while the decoder still sends the job
  // whose token failed, and it does reach it then
  a_stop_own_job :
  assert property (@(posedge clk) disable iff (!rst_n)
    copy_dec_stop |-> (ends_taken_q == ends_checked_q));

  a_stop_sent :
  assert property (@(posedge clk) disable iff (!rst_n)
    stop_q && (ends_taken_q == ends_checked_q) |-> copy_dec_stop);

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
  // Output limit
  // ==========================================================================

  a_limit_job :
  assert property (@(posedge clk) disable iff (!rst_n)
    send |-> (jobs_open != '0) &&
    (packet_bytes + OUT_CNT_W'(beat_bytes) <= OUT_CNT_W'(job_out_max[job_head])));

  a_limit_jobs_tracked :
  assert property (@(posedge clk) disable iff (!rst_n)
    tok_pop && is_start |-> jobs_open < (JOB_W + 1)'(JOBS));

  // ==========================================================================
  // History sources
  // ==========================================================================

  // A bank read starts inside the job, finds every byte in a word already
  // written and not yet overwritten, and addresses exactly those words
  a_bank_read_source :
  assert property (@(posedge clk) disable iff (!rst_n)
    bank_read |-> (LEN_W'(plan_dist) <= plan_job_bytes) && (chunk_bytes != '0) &&
    ((bank_last >> 3) < plan_words_written) &&
    ((bank_src >> 3) + LEN_W'(BANK_WORDS) >= plan_words_written) &&
    (cur_src_q == bank_src[POS_W-1:0]) &&
    (even_rd_addr == bank_even_addr) && (odd_rd_addr == bank_odd_addr));

  a_bank_write_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    bank_write |-> (bank_job == b_job) && (b_word_addr_q == bank_words[WORD_W-1:0]));

  // A ring read starts inside the job and reads only bytes already written
  // to the ring and not yet overwritten
  a_ring_read_source :
  assert property (@(posedge clk) disable iff (!rst_n)
    ring_read |-> (LEN_W'(x_dist) <= x_job_bytes) && (x_dist != '0) &&
    (x_dist <= DIST_W'(RING)) && ring_index_ok);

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

bind ade_dfl_copy ade_dfl_copy_chk u_chk (
    .*,
    .x_valid_q     (u_lane.x_valid_q),
    .x_end_q       (u_lane.x_end_q),
    .x_lit_q       (u_lane.x_lit_q),
    .x_bank_q      (u_lane.x_bank_q),
    .x_bytes_q     (u_lane.x_bytes_q),
    .x_ring_index_q(u_lane.x_ring_index_q),
    .b_end_q       (u_lane.b_end_q),
    .bank_write    (u_lane.bank_write),
    .b_word_addr_q (u_lane.b_word_addr_q),
    .read_en       (u_lane.read_en),
    .even_rd_addr  (u_lane.even_rd_addr),
    .odd_rd_addr   (u_lane.odd_rd_addr)
);
