// ============================================================================
// ade_dfl_copy_fv.sv : copy engine limit and history proof wrapper
// ============================================================================

module ade_dfl_copy_fv
  import ade_dfl_pkg::*;
#(
    parameter bit REACH = 0
) (
    input logic   clk,
    input logic   rst_n,
    input logic   dec_copy_valid,
    input token_t dec_copy_token,
    input logic   inflate_out_tready
);

  localparam int POS_W = INF_WINDOW_LOG;
  localparam int WORD_W = POS_W - 3;
  localparam int BANK_WORDS = 2 ** WORD_W;
  localparam int RING = 32;
  localparam int JOBS = 8;
  localparam int JOB_W = $clog2(JOBS);
  localparam int OUT_DEPTH = 4;

  // ==========================================================================
  // Design
  // ==========================================================================

  logic                    dec_copy_ready;
  logic                    copy_dec_stop;
  logic                    inflate_out_tvalid;
  logic    [         63:0] inflate_out_tdata;
  logic    [          7:0] inflate_out_tkeep;
  logic                    inflate_out_tlast;
  logic                    inflate_out_tuser;
  logic                    copy_ctl_done;
  status_e                 copy_ctl_status;
  logic    [OUT_CNT_W-1:0] copy_ctl_out_bytes;
  logic    [         31:0] copy_ctl_crc;

  ade_dfl_copy u_copy (.*);

  // ==========================================================================
  // Reset
  // ==========================================================================

  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb begin
    if (!started_q)
      assume (!rst_n);
      else assume (rst_n);
  end

  // ==========================================================================
  // Tokens as the decoder sends them
  // ==========================================================================

  // A token is held until taken. Every job is START, literals and matches,
  // then END. Distances and job_out_max are free.
  function automatic logic token_ok(token_t token);
    token_ok = 1'b1;
    if (token.kind == TOK_LIT) token_ok = (token.count >= 4'd1) && (token.count <= 4'd8);
    if (token.kind == TOK_MATCH) begin
      token_ok = (token.data[MLEN_W-1:0] >= 9'd3) && (token.data[MLEN_W-1:0] <= 9'd258);
    end
  endfunction

  logic   held_q;
  token_t held_token_q;
  logic   in_open_q;
  logic   take;

  assign take = dec_copy_valid && dec_copy_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q       <= 1'b0;
      held_token_q <= '0;
      in_open_q    <= 1'b0;
    end else begin
      held_q       <= dec_copy_valid && !dec_copy_ready;
      held_token_q <= dec_copy_token;
      if (take && (dec_copy_token.kind == TOK_START)) in_open_q <= 1'b1;
      if (take && (dec_copy_token.kind == TOK_END)) in_open_q <= 1'b0;
    end
  end

  always_comb begin
    if (rst_n) begin
      if (held_q) assume (dec_copy_valid && (dec_copy_token == held_token_q));
      if (dec_copy_valid) begin
        assume ((dec_copy_token.kind == TOK_START) == !in_open_q);
        assume (token_ok(dec_copy_token));
      end
    end
  end

  // ==========================================================================
  // Bookkeeping
  // ==========================================================================

  logic                 beat_push;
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

  assign beat_push = u_copy.beat_valid && u_copy.beat_ready;

  ade_dfl_copy_track #(
      .JOBS(JOBS)
  ) u_track (
      .clk               (clk),
      .rst_n             (rst_n),
      .tok_pop           (u_copy.tok_pop),
      .is_start          (u_copy.is_start),
      .is_end            (u_copy.is_end),
      .tok_out_max       (u_copy.tok.data[LEN_W-1:0]),
      .load              (u_copy.load),
      .match_dist        (u_copy.match_dist),
      .accepted_q        (u_copy.accepted_q),
      .advance           (u_copy.advance),
      .plan_valid        (u_copy.plan_valid),
      .plan_end          (u_copy.cur_end_q),
      .plan_bytes        (u_copy.chunk_bytes),
      .x_valid           (u_copy.u_lane.x_valid_q),
      .x_end             (u_copy.u_lane.x_end_q),
      .x_bytes           (u_copy.u_lane.x_bytes_q),
      .x_ring_index      (u_copy.u_lane.x_ring_index_q),
      .b_end             (u_copy.u_lane.b_end_q),
      .bank_write        (u_copy.u_lane.bank_write),
      .beat_push         (beat_push),
      .beat_keep         (u_copy.beat_keep),
      .beat_last         (u_copy.beat_last),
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

  // ==========================================================================
  // Output limit
  // ==========================================================================

  logic send;
  logic start_pop;

  assign send      = inflate_out_tvalid && inflate_out_tready;
  assign start_pop = u_copy.tok_pop && u_copy.is_start;

  always_comb begin
    if (rst_n) begin
      if (send) begin
        assert (jobs_open != '0);
        assert (packet_bytes + OUT_CNT_W'(beat_bytes) <= OUT_CNT_W'(job_out_max[job_head]));
      end
      if (start_pop) assert (jobs_open < (JOB_W + 1)'(JOBS));
    end
  end

  // ==========================================================================
  // History bank reads and writes
  // ==========================================================================

  // An end chunk can strobe the read enable, but its data is never used, so
  // only chunks with bytes count as reads
  logic bank_read;

  assign bank_read = u_copy.u_lane.read_en && !u_copy.cur_end_q;

  always_comb begin
    if (rst_n) begin
      if (bank_read) begin
        // Not before the job's first byte, every byte already in a written
        // word, and no word overwritten since
        assert (LEN_W'(plan_dist) <= plan_job_bytes);
        assert (u_copy.chunk_bytes != '0);
        assert ((bank_last >> 3) < plan_words_written);
        assert ((bank_src >> 3) + LEN_W'(BANK_WORDS) >= plan_words_written);
        assert (u_copy.cur_src_q == bank_src[POS_W-1:0]);
        assert (u_copy.u_lane.even_rd_addr == bank_even_addr);
        assert (u_copy.u_lane.odd_rd_addr == bank_odd_addr);
      end
      if (u_copy.u_lane.bank_write) begin
        assert (bank_job == b_job);
        assert (u_copy.u_lane.b_word_addr_q == bank_words[WORD_W-1:0]);
      end
    end
  end

  // ==========================================================================
  // Recent-byte ring reads
  // ==========================================================================

  logic ring_read;

  assign ring_read = u_copy.u_lane.x_valid_q && !u_copy.u_lane.x_end_q &&
      !u_copy.u_lane.x_lit_q && !u_copy.u_lane.x_bank_q;

  always_comb begin
    if (rst_n && ring_read) begin
      assert (LEN_W'(x_dist) <= x_job_bytes);
      assert ((x_dist != '0) && (x_dist <= DIST_W'(RING)));
      assert (ring_index_ok);
    end
  end

  // ==========================================================================
  // Invariants for the induction
  // ==========================================================================

  // Output queue entry: data, keep [17:10], count, last [5], user, status
  localparam int BEAT_W = 82;

  logic                 cur_body;
  logic                 cur_match;
  logic                 x_body;
  logic                 x_match;
  logic                 x_end_in;
  logic                 cur_end_in;
  logic                 b_end_in;
  logic [    JOB_W-1:0] push_job;
  logic [    JOB_W-1:0] x_end_job;
  logic [    JOB_W-1:0] cur_end_job;
  logic [    JOB_W-1:0] open_job;
  logic [OUT_CNT_W-1:0] push_left;
  logic [    LEN_W-1:0] full_words;

  assign cur_body = u_copy.cur_valid_q && !u_copy.cur_end_q;
  assign cur_match = cur_body && (u_copy.cur_source_q != 2'd0);
  assign x_body = u_copy.u_lane.x_valid_q && !u_copy.u_lane.x_end_q;
  assign x_match = x_body && !u_copy.u_lane.x_lit_q;
  assign b_end_in = u_copy.u_lane.b_end_q;
  assign x_end_in = u_copy.u_lane.x_valid_q && u_copy.u_lane.x_end_q;
  assign cur_end_in = u_copy.cur_valid_q && u_copy.cur_end_q;
  assign push_job = job_head + JOB_W'(pushed_lasts);
  assign x_end_job = push_job + JOB_W'(b_end_in);
  assign cur_end_job = x_end_job + JOB_W'(x_end_in);
  assign open_job = cur_end_job + JOB_W'(cur_end_in);
  assign full_words = ring_bytes >> 3;
  assign push_left   = ((u_copy.u_lane.pend_valid_q && !u_copy.u_lane.pend_sent_q) ?
                        OUT_CNT_W'(8) : '0) +
                       ((u_copy.u_lane.has_part && !u_copy.u_lane.part_sent_q) ?
                        OUT_CNT_W'(u_copy.u_lane.b_end_fill_q) : '0);

  // Queue pointers
  always_comb begin
    if (rst_n) begin
      assert (u_copy.u_token_queue.count_q <= 2'd2);
      assert (u_copy.u_token_queue.wr_ptr_q ==
              1'(u_copy.u_token_queue.rd_ptr_q + 1'(u_copy.u_token_queue.count_q)));
      assert (u_copy.u_out.u_beat_queue.count_q <= 3'(OUT_DEPTH));
      assert (u_copy.u_out.u_beat_queue.wr_ptr_q ==
              2'(u_copy.u_out.u_beat_queue.rd_ptr_q + 2'(u_copy.u_out.u_beat_queue.count_q)));
    end
  end

  // Token queue entries in order, consistent with the open flags
  always_comb begin
    if (rst_n) begin
      logic open;
      logic [1:0] ends;
      open = check_open;
      ends = '0;
      for (int k = 0; k < 2; k++) begin
        token_t entry;
        entry = token_t'(u_copy.u_token_queue.g_flops.mem_q[1'(u_copy.u_token_queue.rd_ptr_q + 1'(k))]);
        if (32'(k) < 32'(u_copy.u_token_queue.count_q)) begin
          assert ((entry.kind == TOK_START) == !open);
          assert (token_ok(entry));
          if (entry.kind == TOK_START) open = 1'b1;
          if (entry.kind == TOK_END) begin
            open = 1'b0;
            ends = ends + 2'd1;
          end
        end
      end
      assert (open == in_open_q);
      assert (u_copy.ends_held_q == ends);
      if (u_copy.tok_valid) assert (u_copy.is_start == !check_open);
      if (u_copy.stop_q) assert (check_open);
    end
  end

  // ==========================================================================
  // Stop
  // ==========================================================================

  // The stop reaches the decoder only while the decoder still sends the job
  // whose token failed
  always_comb begin
    if (rst_n) begin
      if (copy_dec_stop) assert (u_copy.stop_q && in_open_q && (u_copy.ends_held_q == '0));
    end
  end

  // Checks stage against the plan stage
  always_comb begin
    if (rst_n) begin
      assert (OUT_CNT_W'(u_copy.accepted_q) + OUT_CNT_W'(u_copy.remaining_q) ==
              OUT_CNT_W'(check_out_max));
      if (cur_body) begin
        assert (check_open);
        assert (32'(u_copy.accepted_q) == 32'(plan_job_bytes) + 32'(u_copy.cur_rem_q));
        assert ((u_copy.cur_rem_q != '0) && (u_copy.cur_rem_q <= MLEN_W'(258)));
        assert (u_copy.cur_pos_q == plan_job_bytes[POS_W-1:0]);
      end else if (cur_end_in) begin
        assert (u_copy.accepted_q == (check_open ? '0 : plan_job_bytes));
      end else begin
        if (check_open)
          assert (u_copy.accepted_q == plan_job_bytes);
          else assert (plan_job_bytes == '0);
      end
      assert (u_copy.cur_source_q != 2'd3);
      assert (!(u_copy.u_lane.x_lit_q && u_copy.u_lane.x_bank_q));
      if (cur_match) begin
        assert ((plan_dist != '0) && (32'(plan_dist) <= 32'(INF_WINDOW)));
        assert (LEN_W'(plan_dist) <= plan_job_bytes);
        assert (u_copy.cur_src_q == bank_src[POS_W-1:0]);
        assert (u_copy.cur_short_q == (plan_dist < DIST_W'(8)));
        assert (u_copy.cur_dist_low_q == plan_dist[2:0]);
        assert ((u_copy.cur_source_q == 2'd1) == (plan_dist <= DIST_W'(RING)));
      end
    end
  end

  // Plan stage against the lane stage, ring and banks
  always_comb begin
    if (rst_n) begin
      if (x_body) begin
        assert (x_job == plan_job);
        assert (ring_bytes == x_job_bytes);
        assert (32'(plan_job_bytes) == 32'(x_job_bytes) + 32'(u_copy.u_lane.x_bytes_q));
        assert ((u_copy.u_lane.x_bytes_q != '0) && (u_copy.u_lane.x_bytes_q <= 4'd8));
        assert (u_copy.u_lane.x_pos_q == x_job_bytes[POS_W-1:0]);
      end else if (x_end_in) begin
        assert (x_job + 2'd1 == plan_job);
        assert (plan_job_bytes == '0);
      end else begin
        assert (plan_job_bytes == ring_bytes);
      end
      if (x_match) begin
        assert ((x_dist != '0) && (32'(x_dist) <= 32'(INF_WINDOW)));
        assert (LEN_W'(x_dist) <= x_job_bytes);
        assert (u_copy.u_lane.x_bank_q == (x_dist > DIST_W'(RING)));
      end
      if (b_end_in) begin
        assert (!u_copy.u_lane.b_word_q);
        assert (ring_bytes == '0);
        assert (bank_job == b_job);
      end else begin
        assert (32'(bank_words) + 32'(u_copy.u_lane.b_word_q) == 32'(full_words));
        if (u_copy.u_lane.b_word_q) assert (u_copy.u_lane.b_word_addr_q == bank_words[WORD_W-1:0]);
      end
      assert (plan_job == bank_job + 2'(x_end_in) + 2'(b_end_in));
      if (!x_end_in) assert (x_job == plan_job);
      assert (b_job == bank_job);
      assert (x_job == bank_job + 2'(b_end_in));
    end
  end

  // Jobs in flight, bytes pushed and bytes in the output queue
  always_comb begin
    if (rst_n) begin
      logic [31:0] sums[OUT_DEPTH+1];
      logic [JOB_W:0] lasts;
      for (int k = 0; k <= OUT_DEPTH; k++) sums[k] = '0;
      sums[0] = 32'(packet_bytes);
      lasts   = '0;
      for (int k = 0; k < OUT_DEPTH; k++) begin
        logic [BEAT_W-1:0] entry;
        logic [3:0] count;
        entry = u_copy.u_out.u_beat_queue.g_flops.mem_q[2'(u_copy.u_out.u_beat_queue.rd_ptr_q + 2'(k))];
        count = '0;
        for (int i = 0; i < 8; i++) count = count + 4'(entry[10+i]);
        if (32'(k) < 32'(u_copy.u_out.u_beat_queue.count_q)) begin
          if (!entry[5]) assert (count != '0);
          sums[lasts] = sums[lasts] + 32'(count);
          if (entry[5]) lasts = lasts + 1'b1;
        end
      end
      assert (lasts == pushed_lasts);
      if (jobs_open == pushed_lasts) begin
        assert (pushed_bytes == '0);
        assert (ring_bytes == '0);
        assert (!u_copy.u_lane.x_valid_q && !u_copy.cur_valid_q);
      end
      assert (jobs_open == pushed_lasts + (JOB_W + 1)'(b_end_in) + (JOB_W + 1)'(x_end_in) +
              (JOB_W + 1)'(cur_end_in) + (JOB_W + 1)'(check_open));
      for (int k = 0; k < OUT_DEPTH; k++) begin
        if (32'(k) < 32'(lasts)) begin
          assert (sums[k] == 32'(job_bytes[job_head+JOB_W'(k)]));
        end else if (32'(k) == 32'(lasts)) begin
          assert (sums[k] == 32'(pushed_bytes));
        end
      end
      if (lasts == (JOB_W + 1)'(OUT_DEPTH)) assert (sums[OUT_DEPTH] == 32'(pushed_bytes));

      // Every closed job within its limit
      for (int k = 0; k < JOBS; k++) begin
        logic [JOB_W-1:0] job;
        job = job_head + JOB_W'(k);
        if ((32'(k) < 32'(jobs_open)) && !(check_open && (job == open_job))) begin
          assert (job_bytes[job] <= job_out_max[job]);
        end
      end
      if (check_open) begin
        assert (job_out_max[open_job] == check_out_max);
        assert (open_job + JOB_W'(1) == u_track.tail_q);
      end else begin
        assert (open_job == u_track.tail_q);
      end

      // Bytes of the job being pushed
      if (b_end_in) begin
        assert (32'(job_bytes[push_job]) == 32'(pushed_bytes) + 32'(push_left));
        assert (job_bytes[push_job][2:0] == u_copy.u_lane.b_end_fill_q);
        assert (u_copy.u_lane.pend_valid_q == (job_bytes[push_job] >= LEN_W'(8)));
        if (u_copy.u_lane.pend_sent_q) assert (u_copy.u_lane.pend_valid_q);
        if (u_copy.u_lane.part_sent_q) assert (u_copy.u_lane.has_part);
      end else begin
        assert (u_copy.u_lane.pend_valid_q == (full_words > LEN_W'(u_copy.u_lane.b_word_q)));
        assert (32'(pushed_bytes) == (32'(full_words) - 32'(u_copy.u_lane.pend_valid_q) -
                                      32'(u_copy.u_lane.b_word_q)) << 3);
        assert (!u_copy.u_lane.pend_sent_q && !u_copy.u_lane.part_sent_q);
      end
      if (x_end_in) begin
        assert (job_bytes[x_end_job] == ring_bytes);
        assert (u_copy.u_lane.x_pos_q == ring_bytes[POS_W-1:0]);
      end
      if (cur_end_in) begin
        assert (job_bytes[cur_end_job] == plan_job_bytes);
        assert (u_copy.cur_pos_q == plan_job_bytes[POS_W-1:0]);
      end
    end
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================

  always_comb begin
    if (rst_n && REACH) begin
      cover (send && inflate_out_tlast && (packet_bytes + OUT_CNT_W'(beat_bytes) ==
             OUT_CNT_W'(job_out_max[job_head])) && (packet_bytes != '0));
      cover (bank_read);
      cover (ring_read && (x_dist < DIST_W'(8)));
      cover (bank_read && (plan_words_written > LEN_W'(BANK_WORDS)));
      cover (u_copy.stop_q && !copy_dec_stop);
    end
  end

endmodule
