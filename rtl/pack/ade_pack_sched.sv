// ============================================================================
// ade_pack_sched.sv : admission, record table and output schedule
// ============================================================================

module ade_pack_sched
  import ade_pkg::*;
  import ade_pack_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic             ctl_all_seal_slot,
    input logic             ctl_all_zeroize_valid,
    input logic [CTX_W-1:0] ctl_all_zeroize_ctx,

    // Admission and record events
    input  logic                      lz4c_pack_cand_valid,
    input  logic      [REC_LEN_W-1:0] lz4c_pack_cand_len,
    // A candidate's own bucket does not matter, only when its phase would start
    /* verilator lint_off UNUSEDSIGNAL */
    input  gran_e                     lz4c_pack_cand_gran,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                      pack_lz4c_admit,
    input  logic                      lz4c_pack_start_valid,
    input  seal_job_t                 lz4c_pack_start_job,
    input  logic                      lz4c_pack_start_buf,
    input  logic                      lz4c_pack_end_valid,
    // The history buffer and has_seqs are known from the start of the record
    /* verilator lint_off UNUSEDSIGNAL */
    input  seal_rec_t                 lz4c_pack_end_rec,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                      pack_lz4c_hist_free,
    output logic                      pack_lz4c_hist_free_buf,

    // Records for the former
    output logic      form_rec_valid,
    output form_rec_t form_rec,
    input  logic      form_rec_pop,

    // Output accounting
    input logic [OUT_COUNT_W-1:0] out_count,
    input logic                   out_release,
    input logic [            1:0] drop_release,
    input logic                   desc_room,
    input logic                   out_stall,

    // Decided items and records
    output logic  item_valid,
    output item_t item,
    output logic  desc_push,
    output desc_t desc,

    // Schedule state
    output logic phase_active,
    output logic phase_due
);

  localparam int K_CONST = LZ4C_DRAIN + OUT_OFFSET;

  if (OUT_OFFSET < REQ_LAT + 1) begin : g_bad_offset
    $error("OUT_OFFSET must cover the request pipeline");
  end

  logic             zeroize_valid;
  logic [CTX_W-1:0] zeroize_ctx;

  assign zeroize_valid = ctl_all_zeroize_valid;
  assign zeroize_ctx   = ctl_all_zeroize_ctx;

  function automatic logic zero_match(logic valid, logic [CTX_W-1:0] zero_ctx,
                                      logic [CTX_W-1:0] ctx);
    return valid && (zero_ctx == ctx);
  endfunction

  // Cycles from a phase start to the next J0, 2 x (bucket/16 + 3)
  function automatic logic [FREE_W-1:0] phase_cycles(logic [BKT_LEN_W-1:0] bucket);
    return FREE_W'(bucket >> 3) + FREE_W'(6);
  endfunction

  // ==========================================================================
  // Record table
  // ==========================================================================

  rec_t                 tbl_q          [REC_SLOTS];
  logic [REC_SLOTS-1:0] tbl_valid_q;
  logic [   WAIT_W-1:0] wait_q         [REC_SLOTS];
  logic [ REC_ID_W-1:0] alloc_ptr_q;
  logic [ REC_ID_W-1:0] head_ptr_q;
  logic [ REC_ID_W-1:0] end_ptr_q;
  logic [          1:0] stage_busy_q;
  logic                 stage_next_q;

  logic                 start_good;
  logic                 start_stage;
  logic                 retire;
  logic                 free_bufs;
  logic                 free_hist;
  logic                 free_hist_buf;
  logic                 free_stage_buf;

  assign start_good  = lz4c_pack_start_valid && (lz4c_pack_start_job.err == ERR_OK);
  assign start_stage = !stage_busy_q[stage_next_q] ? stage_next_q : !stage_next_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_valid_q  <= '0;
      alloc_ptr_q  <= '0;
      head_ptr_q   <= '0;
      end_ptr_q    <= '0;
      stage_busy_q <= '0;
      stage_next_q <= 1'b0;
    end else begin
      if (lz4c_pack_start_valid) begin
        tbl_valid_q[alloc_ptr_q] <= 1'b1;
        alloc_ptr_q              <= alloc_ptr_q + REC_ID_W'(1);
      end
      if (retire) begin
        tbl_valid_q[head_ptr_q] <= 1'b0;
        head_ptr_q              <= head_ptr_q + REC_ID_W'(1);
      end
      if (lz4c_pack_end_valid) begin
        end_ptr_q <= end_ptr_q + REC_ID_W'(1);
      end
      if (free_bufs) begin
        stage_busy_q[free_stage_buf] <= 1'b0;
      end
      if (start_good) begin
        stage_busy_q[start_stage] <= 1'b1;
        stage_next_q              <= !start_stage;
      end
    end
  end

  // Entries: allocate, end, kill
  always_ff @(posedge clk) begin
    for (int i = 0; i < REC_SLOTS; i++) begin
      if (lz4c_pack_start_valid && (alloc_ptr_q == REC_ID_W'(i))) begin
        tbl_q[i].job        <= lz4c_pack_start_job;
        tbl_q[i].hist_buf   <= lz4c_pack_start_buf;
        tbl_q[i].has_seqs   <= start_good;
        tbl_q[i].stage_buf  <= start_stage;
        tbl_q[i].ended      <= 1'b0;
        tbl_q[i].compressed <= 1'b0;
        tbl_q[i].lz4_len    <= '0;
        tbl_q[i].killed     <= zero_match(zeroize_valid, zeroize_ctx, lz4c_pack_start_job.ctx);
        // A failed job never sends its J0. Its IV is dropped too, because a job
        // zeroized while held in the compressor starts after the broadcast.
        if (!start_good || zero_match(zeroize_valid, zeroize_ctx, lz4c_pack_start_job.ctx)) begin
          tbl_q[i].job.iv <= '0;
        end
      end else if (zero_match(zeroize_valid, zeroize_ctx, tbl_q[i].job.ctx)) begin
        // Freed slots too, because their IV still carries the salt
        tbl_q[i].job.iv <= '0;
        if (tbl_valid_q[i]) begin
          tbl_q[i].killed <= 1'b1;
        end
      end
      if (lz4c_pack_end_valid && (end_ptr_q == REC_ID_W'(i))) begin
        tbl_q[i].ended      <= 1'b1;
        tbl_q[i].compressed <= lz4c_pack_end_rec.compressed;
        tbl_q[i].lz4_len    <= lz4c_pack_end_rec.lz4_len;
        tbl_q[i].job.err    <= lz4c_pack_end_rec.job.err;
      end
    end
  end

  // Start countdown after the end of compression
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < REC_SLOTS; i++) begin
        wait_q[i] <= '0;
      end
    end else begin
      for (int i = 0; i < REC_SLOTS; i++) begin
        if (lz4c_pack_end_valid && (end_ptr_q == REC_ID_W'(i))) begin
          wait_q[i] <= WAIT_W'(OUT_OFFSET - REQ_LAT - 1);
        end else if (wait_q[i] != '0) begin
          wait_q[i] <= wait_q[i] - WAIT_W'(1);
        end
      end
    end
  end

  // ==========================================================================
  // Records for the former
  // ==========================================================================

  logic form_fifo_ready;
  // Admission looks at the ready side only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(REC_SLOTS+1)-1:0] form_fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */

  ade_fifo #(
      .WIDTH($bits(form_rec_t)),
      .DEPTH(REC_SLOTS)
  ) u_form_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (start_good),
      .in_ready (form_fifo_ready),
      .in_data  ({start_stage, alloc_ptr_q}),
      .out_valid(form_rec_valid),
      .out_ready(form_rec_pop),
      .out_data (form_rec),
      .count    (form_fifo_count)
  );

  // ==========================================================================
  // Admission
  // ==========================================================================

  // free_in_q bounds the cycles from now to the end of the newest record's
  // phase, as planned with seal_out ready. It holds still while that record
  // may still be taking input, so an input gap of the previous packet cannot
  // make two phases overlap.
  //
  // slip_q bounds how far the output has fallen behind that plan since the
  // newest good record started. Every cycle seal_out holds a beat adds one,
  // and every seal slot in which a full output FIFO held back an item adds
  // two. It counts down once free_in_q is spent and clears when nothing is
  // left to send. A saturated count holds until that clear.
  //
  // A FIFO within one entry of full can still hold back two seal slots after
  // seal_out turns ready, which STALL_AHEAD covers, and no record is admitted
  // in a cycle that holds a beat. A record admitted with seal_out ready from
  // its first beat on therefore never waits for the one before it.

  localparam int STALL_AHEAD = 4;
  localparam int BOUND_W = FREE_W + 2;

  logic [   FREE_W-1:0] free_in_q;
  logic [   FREE_W-1:0] slip_q;
  logic [REC_LEN_W-1:0] input_left_q;
  logic                 latest_open_q;
  logic                 admit_q;

  logic                 sched_stall;
  logic                 sched_stall_q;
  logic                 sched_empty;
  logic [          1:0] slip_step;
  logic                 slip_full;
  logic                 free_hold;
  logic                 out_near_full;
  logic [  BOUND_W-1:0] busy_bound;

  logic [   FREE_W-1:0] cand_start;
  logic [   FREE_W-1:0] start_span;
  logic [   FREE_W-1:0] start_bound;
  logic [   FREE_W-1:0] end_bound;
  logic [   FREE_W-1:0] free_dec;
  logic                 end_new;
  logic                 end_latest;
  logic [BKT_LEN_W-1:0] end_payload;
  logic [BKT_LEN_W-1:0] end_bucket;
  logic                 admit_d;

  function automatic logic [FREE_W-1:0] ceil_even(logic [FREE_W-1:0] value);
    return value + FREE_W'(value[0]);
  endfunction

  // Cycles from the first beat to the J0 request, assuming back-to-back beats
  function automatic logic [FREE_W-1:0] start_delay(logic [REC_LEN_W-1:0] len);
    return ceil_even(FREE_W'(beats_of(len)) - FREE_W'(1) + FREE_W'(K_CONST));
  endfunction

  assign cand_start = FREE_W'(1) + start_delay(lz4c_pack_cand_len);

  assign start_span = start_delay(
      lz4c_pack_start_job.len
  ) + phase_cycles(
      bucket_of(BKT_LEN_W'(lz4c_pack_start_job.len) + BKT_LEN_W'(3), lz4c_pack_start_job.gran)
  ) - FREE_W'(1);

  assign free_dec = (free_in_q != '0) ? free_in_q - FREE_W'(1) : '0;
  assign start_bound = ((free_dec > FREE_W'(REQ_LAT + 4)) ? free_dec : FREE_W'(REQ_LAT + 4)) +
                       FREE_W'(4);

  assign end_new = lz4c_pack_start_valid && (end_ptr_q == alloc_ptr_q);
  assign end_latest  = lz4c_pack_end_valid &&
                       (end_new || (!lz4c_pack_start_valid && (end_ptr_q + REC_ID_W'(1) == alloc_ptr_q)));
  assign end_payload = lz4c_pack_end_rec.compressed ? BKT_LEN_W'(lz4c_pack_end_rec.lz4_len) :
                                                      BKT_LEN_W'(lz4c_pack_end_rec.job.len);
  assign end_bucket = bucket_of(end_payload + BKT_LEN_W'(3), lz4c_pack_end_rec.job.gran);
  assign end_bound   = FREE_W'(OUT_OFFSET) + FREE_W'(ctl_all_seal_slot == OUT_OFFSET[0]) +
                       phase_cycles(
      end_bucket
  ) - FREE_W'(1);

  assign free_hold = latest_open_q && (input_left_q == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_in_q     <= '0;
      input_left_q  <= '0;
      latest_open_q <= 1'b0;
    end else begin
      if (end_latest && (lz4c_pack_end_rec.job.err == ERR_OK)) begin
        free_in_q <= end_bound;
      end else if (start_good) begin
        free_in_q <= start_span;
      end else if (lz4c_pack_start_valid) begin
        free_in_q <= start_bound;
      end else if (!end_latest && !free_hold) begin
        free_in_q <= free_dec;
      end

      if (start_good) begin
        input_left_q <= (beats_of(lz4c_pack_start_job.len) > REC_LEN_W'(1)) ?
            beats_of(lz4c_pack_start_job.len) - REC_LEN_W'(2) : '0;
      end else if (lz4c_pack_start_valid) begin
        input_left_q <= '0;
      end else if (input_left_q != '0) begin
        input_left_q <= input_left_q - REC_LEN_W'(1);
      end

      if (end_latest) begin
        latest_open_q <= 1'b0;
      end else if (lz4c_pack_start_valid) begin
        latest_open_q <= 1'b1;
      end
    end
  end

  assign admit_d = lz4c_pack_cand_valid && !lz4c_pack_start_valid && !tbl_valid_q[alloc_ptr_q] &&
                   (stage_busy_q != 2'b11) && form_fifo_ready && !out_stall &&
                   (BOUND_W'(cand_start) >= busy_bound);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      admit_q <= 1'b0;
    end else begin
      admit_q <= admit_d;
    end
  end

  assign pack_lz4c_admit = admit_q;

  // ==========================================================================
  // Phase state
  // ==========================================================================

  typedef enum logic [1:0] {
    NEXT_HDR  = 2'd0,
    NEXT_BODY = 2'd1,
    NEXT_LEN  = 2'd2
  } next_e;

  logic                    active_q;
  next_e                   next_q;
  logic  [      CTX_W-1:0] cur_ctx_q;
  logic  [     SALT_W-1:0] cur_iv_q;
  logic  [      SEQ_W-1:0] cur_seq_q;
  logic  [  REC_LEN_W-1:0] cur_len_q;
  logic                    cur_compressed_q;
  logic  [  BKT_LEN_W-1:0] cur_bucket_q;
  logic                    cur_hist_buf_q;
  logic                    cur_stage_buf_q;
  logic                    cur_killed_q;
  logic  [   REC_ID_W-1:0] cur_rec_q;
  logic  [     WORD_W-1:0] body_word_q;
  logic  [     WORD_W-1:0] body_last_q;
  logic  [  REC_LEN_W+1:0] body_left_q;
  logic  [    BKT_BLK_W:0] hashed_left_q;

  // ==========================================================================
  // Reservations
  // ==========================================================================

  logic  [OUT_COUNT_W+1:0] resv_q;
  logic                    reserve;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resv_q <= '0;
    end else begin
      resv_q <= resv_q + (OUT_COUNT_W + 2)'(reserve) - (OUT_COUNT_W + 2)'(out_release) -
                (OUT_COUNT_W + 2)'(drop_release);
    end
  end

  // ==========================================================================
  // Decision
  // ==========================================================================

  // Decisions are made in seal slots for the request REQ_LAT cycles later,
  // which is a seal slot too.

  rec_t                  head;
  logic                  head_ending;
  logic                  head_ready;
  logic                  head_error;
  logic                  head_due;
  logic                  cur_killed;
  logic                  room;
  logic                  decide;
  logic  [BKT_LEN_W-1:0] head_payload;
  logic  [BKT_LEN_W-1:0] head_body_len;
  logic  [BKT_LEN_W-1:0] head_bucket;
  logic  [   HPOW_W-1:0] hpow_now;
  logic  [          4:0] body_bytes;
  logic  [         23:0] cipher_bits;

  logic                  item_en;
  item_t                 item_d;
  logic                  start_phase;
  logic                  end_phase;
  logic                  mark_head;

  assign head = tbl_q[head_ptr_q];

  // A record that failed at dispatch takes nothing from its end pulse, so its
  // error item may be decided in the pulse cycle. One cycle later it could
  // take the slot of the next record's J0.
  assign head_ending = lz4c_pack_end_valid && (end_ptr_q == head_ptr_q) && !head.has_seqs;
  assign head_ready = tbl_valid_q[head_ptr_q] && (head.ended || head_ending);

  assign head_error = (head.job.err != ERR_OK) || head.killed || zero_match(
      zeroize_valid, zeroize_ctx, head.job.ctx
  );
  assign head_due = head_ready && !head_error && (wait_q[head_ptr_q] == '0);
  assign cur_killed = cur_killed_q || zero_match(zeroize_valid, zeroize_ctx, cur_ctx_q);
  assign room          = (OUT_COUNT_W + 2)'(out_count) + (OUT_COUNT_W + 2)'(resv_q) +
                         (OUT_COUNT_W + 2)'(1) <= (OUT_COUNT_W + 2)'(OUT_DEPTH);
  assign decide = ctl_all_seal_slot;

  assign head_payload = head.compressed ? BKT_LEN_W'(head.lz4_len) : BKT_LEN_W'(head.job.len);
  assign head_body_len = head_payload + BKT_LEN_W'(3);
  assign head_bucket = bucket_of(head_body_len, head.job.gran);

  assign hpow_now      = (hashed_left_q >= (BKT_BLK_W + 1)'(GHASH_LANES)) ? HPOW_W'(GHASH_LANES) :
                                                                          HPOW_W'(hashed_left_q);
  assign cipher_bits = 24'(cur_bucket_q) << 3;
  assign body_bytes    = body_left_q[REC_LEN_W+1] ? 5'd0 :
                         (body_left_q >= (REC_LEN_W + 2)'(16)) ? 5'd16 : 5'(body_left_q);

  always_comb begin
    item_en           = 1'b0;
    start_phase       = 1'b0;
    end_phase         = 1'b0;
    mark_head         = 1'b0;

    item_d            = '0;
    item_d.kind       = ITEM_MARK;
    item_d.ctx        = cur_ctx_q;
    item_d.iv         = cur_iv_q;
    item_d.word       = body_word_q;
    item_d.hist_buf   = cur_hist_buf_q;
    item_d.stage_buf  = cur_stage_buf_q;
    item_d.len        = cur_len_q;
    item_d.compressed = cur_compressed_q;
    item_d.hpow       = hpow_now;
    item_d.rec        = cur_rec_q;

    if (decide && active_q) begin
      if (cur_killed) begin
        item_en   = room;
        end_phase = room;
        item_d.iv = '0;
      end else begin
        case (next_q)
          NEXT_HDR: begin
            item_en = room;
            item_d.kind = ITEM_HDR;
            item_d.data = {cur_seq_q, 32'h0, 16'(cur_bucket_q >> 6), 8'(cur_ctx_q), RECORD_VERSION};
          end
          NEXT_BODY: begin
            item_en          = room;
            item_d.kind      = ITEM_BODY;
            item_d.nbytes    = body_bytes;
            item_d.src_raw   = (body_bytes != 5'd0) && !cur_compressed_q;
            item_d.src_stage = (body_bytes != 5'd0) && cur_compressed_q;
          end
          default: begin
            item_en = room;
            end_phase = room;
            item_d.kind = ITEM_LEN;
            item_d.data = {
              cipher_bits[7:0], cipher_bits[15:8], cipher_bits[23:16], 40'h0, 8'h80, 56'h0
            };
          end
        endcase
      end
    end else if (decide && head_ready && desc_room) begin
      if (head_error) begin
        item_en          = room;
        mark_head        = room;
        item_d.ctx       = head.job.ctx;
        item_d.iv        = '0;
        item_d.hist_buf  = head.hist_buf;
        item_d.stage_buf = head.stage_buf;
      end else if (head_due) begin
        item_en          = 1'b1;
        start_phase      = 1'b1;
        item_d.kind      = ITEM_J0;
        item_d.ctx       = head.job.ctx;
        item_d.iv        = head.job.iv;
        item_d.hist_buf  = head.hist_buf;
        item_d.stage_buf = head.stage_buf;
        item_d.hpow      = '0;
        item_d.rec       = head_ptr_q;
      end
    end
  end

  assign reserve        = item_en && (item_d.kind != ITEM_J0);
  assign retire         = start_phase || mark_head;
  assign free_bufs      = end_phase || (mark_head && head.has_seqs);
  assign free_hist      = free_bufs;
  assign free_hist_buf  = end_phase ? cur_hist_buf_q : head.hist_buf;
  assign free_stage_buf = end_phase ? cur_stage_buf_q : head.stage_buf;

  // Both steps of next_q share one branch. As two branches they leave synthesis
  // an x arm for the cycles that take neither, which the equivalence check
  // can only treat as a don't-care.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      next_q   <= NEXT_HDR;
    end else begin
      if (start_phase) begin
        active_q <= 1'b1;
        next_q   <= NEXT_HDR;
      end else if (end_phase) begin
        active_q <= 1'b0;
      end else if (item_en && ((next_q == NEXT_HDR) ||
                               ((next_q == NEXT_BODY) && (body_word_q == body_last_q)))) begin
        next_q <= (next_q == NEXT_HDR) ? NEXT_BODY : NEXT_LEN;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start_phase) begin
      cur_ctx_q        <= head.job.ctx;
      cur_iv_q         <= head.job.iv;
      cur_seq_q        <= head.job.seq;
      cur_len_q        <= head.job.len;
      cur_compressed_q <= head.compressed;
      cur_bucket_q     <= head_bucket;
      cur_hist_buf_q   <= head.hist_buf;
      cur_stage_buf_q  <= head.stage_buf;
      cur_rec_q        <= head_ptr_q;
      body_word_q      <= '0;
      body_last_q      <= WORD_W'(head_bucket >> 4) - WORD_W'(1);
      body_left_q      <= (REC_LEN_W + 2)'(head_body_len);
      hashed_left_q    <= (BKT_BLK_W + 1)'(head_bucket >> 4) + (BKT_BLK_W + 1)'(2);
    end else begin
      if (item_en && (item_d.kind == ITEM_BODY)) begin
        body_word_q <= body_word_q + WORD_W'(1);
        body_left_q <= body_left_q - (REC_LEN_W + 2)'(16);
      end
      if (item_en && (item_d.kind inside {ITEM_HDR, ITEM_BODY})) begin
        hashed_left_q <= hashed_left_q - (BKT_BLK_W + 1)'(1);
      end
      if (zero_match(zeroize_valid, zeroize_ctx, cur_ctx_q)) begin
        cur_iv_q <= '0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_killed_q <= 1'b0;
    end else if (start_phase) begin
      cur_killed_q <= 1'b0;
    end else if (zero_match(zeroize_valid, zeroize_ctx, cur_ctx_q)) begin
      cur_killed_q <= 1'b1;
    end
  end

  // ==========================================================================
  // Output stall slip
  // ==========================================================================

  assign sched_stall = decide && !item_en && (active_q || (head_ready && (head_error || head_due)));
  assign slip_step = {sched_stall_q, out_stall};
  assign sched_empty = !active_q && (tbl_valid_q == '0) && (out_count == '0) && (resv_q == '0);
  assign slip_full = (slip_q >= FREE_W'(2 ** FREE_W - 4));
  assign out_near_full = (OUT_COUNT_W + 2)'(out_count) + resv_q + (OUT_COUNT_W + 2)'(2) >
                         (OUT_COUNT_W + 2)'(OUT_DEPTH);
  assign busy_bound    = BOUND_W'(free_in_q) + BOUND_W'(slip_q) +
                         (out_near_full ? BOUND_W'(STALL_AHEAD) : '0);

  // The held slot is counted a cycle late to keep the decision off this path.
  // The margin of a nearly full FIFO covers the admission in between.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_stall_q <= 1'b0;
    end else begin
      sched_stall_q <= sched_stall;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slip_q <= '0;
    end else begin
      if (start_good) begin
        slip_q <= FREE_W'(slip_step);
      end else if (sched_empty) begin
        slip_q <= '0;
      end else if (slip_full) begin
        slip_q <= '1;
      end else if (slip_step != 2'd0) begin
        slip_q <= slip_q + FREE_W'(slip_step);
      end else if ((free_in_q == '0) && !free_hold && (slip_q != '0)) begin
        slip_q <= slip_q - FREE_W'(1);
      end
    end
  end

  assign phase_active = active_q;
  assign phase_due    = head_due;

  // ==========================================================================
  // Outputs
  // ==========================================================================

  logic  item_valid_q;
  item_t item_q;
  desc_t desc_q;
  logic  hist_free_q;
  logic  hist_free_buf_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      item_valid_q <= 1'b0;
      hist_free_q  <= 1'b0;
    end else begin
      item_valid_q <= item_en;
      hist_free_q  <= free_hist;
    end
  end

  always_ff @(posedge clk) begin
    if (item_en) begin
      item_q <= item_d;
    end else if (zero_match(zeroize_valid, zeroize_ctx, item_q.ctx)) begin
      item_q.iv <= '0;
    end
    if (free_hist) begin
      hist_free_buf_q <= free_hist_buf;
    end
  end

  // Record descriptor, pushed with its first item
  assign desc_push = retire;

  always_comb begin
    desc_q            = '0;
    desc_q.ctx        = head.job.ctx;
    desc_q.tag        = head.job.tag;
    desc_q.err        = head.job.err;
    desc_q.sealed_len = JOB_LEN_W'(head_bucket) + JOB_LEN_W'(32);
    if (mark_head) begin
      desc_q.err        = (head.job.err != ERR_OK) ? head.job.err : ERR_ZEROIZED;
      desc_q.sealed_len = '0;
    end
  end

  assign desc                    = desc_q;
  assign item_valid              = item_valid_q;
  assign item                    = item_q;
  assign pack_lz4c_hist_free     = hist_free_q;
  assign pack_lz4c_hist_free_buf = hist_free_buf_q;

endmodule
