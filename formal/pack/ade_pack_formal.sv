// ============================================================================
// ade_pack_formal.sv : packer progress bound with a free compressor
// ============================================================================

module ade_pack_formal
  import ade_pkg::*;
  import ade_pack_pkg::*;
#(
  // Every record full size at granule 64, beats back to back, no errors
  parameter bit FULL_SIZE = 1'b0,
  // Full-size records as above, each with one fixed sequence pattern
  parameter bit PATTERN   = 1'b0,
  // Covers of the staging reads in place of the assertions
  parameter bit REACH     = 1'b0
)
(
  input logic                 clk,

  // Free choices of the compressor
  input logic                 any_offer,
  input logic [REC_LEN_W-1:0] any_len,
  input gran_e                any_gran,
  input logic                 any_error,
  input logic                 any_framing,
  input logic                 any_beat,
  input logic                 any_push,
  input logic [REC_LEN_W-1:0] any_lit,
  input logic [REC_LEN_W-1:0] any_match
);

  // seal_out is always ready and no context is zeroized. Backpressure only
  // delays the reads, and a zeroized record reads no staging word.
  localparam logic SINK_READY = 1'b1;

  localparam int COUNT_W = REC_LEN_W + 4;

  // Choices, fixed for the full-size, pattern and reach runs
  logic                 fixed;
  logic                 offer;
  logic [REC_LEN_W-1:0] offer_len;
  gran_e                offer_gran;
  logic                 offer_error;
  logic                 offer_framing;
  logic                 beat_offer;
  logic                 seq_push;
  logic [REC_LEN_W-1:0] seq_lit;
  logic [REC_LEN_W-1:0] seq_match;

  // A reach run takes records of 16 bytes, each one sequence of an 8-byte
  // match and a final literal run. A pattern run sends a sequence of four
  // literals and a 4-byte match as soon as the compressor model allows, so
  // every input of the run is fixed. Each record then packs to 114 bytes
  // and reads all eight staging words.
  assign fixed         = FULL_SIZE || PATTERN || REACH;
  assign offer         = fixed || any_offer;
  assign offer_len     = (FULL_SIZE || PATTERN) ? REC_LEN_W'(MAX_REC_BYTES) :
                         REACH ? REC_LEN_W'(16) : any_len;
  assign offer_gran    = fixed ? GRAN_64 : any_gran;
  assign offer_error   = !fixed && any_error;
  assign offer_framing = !fixed && any_framing;
  assign beat_offer    = fixed || any_beat;
  assign seq_push      = PATTERN || REACH || any_push;
  assign seq_lit       = PATTERN ? REC_LEN_W'(4) : REACH ? '0 : any_lit;
  assign seq_match     = PATTERN ? REC_LEN_W'(4) : REACH ? REC_LEN_W'(8) : any_match;

  // ==========================================================================
  // Reset and slots
  // ==========================================================================

  logic rst_n   = 1'b0;
  logic slot_q  = 1'b1;

  always_ff @(posedge clk) begin
    rst_n  <= 1'b1;
    slot_q <= rst_n ? !slot_q : 1'b1;
  end

  // ==========================================================================
  // Packer
  // ==========================================================================

  logic                  admit;
  logic                  start_valid;
  seal_job_t             start_job;
  logic                  start_buf;
  logic                  end_valid;
  seal_rec_t             end_rec;
  logic                  seq_valid;
  logic                  seq_ready;
  lz4_seq_t              seq;
  logic [4:0]            lit_avail;
  logic [4:0]            lit_pop;
  logic                  raw_valid;
  logic                  raw_buf;
  logic [REC_ADDR_W-4:0] raw_word;
  logic                  hist_free;
  logic                  hist_free_buf;
  logic                  req_valid;
  aes_req_t              req;
  logic                  rsp_valid;
  aes_rsp_t              rsp;
  logic                  tag_valid;
  logic                  cpl_valid;
  cpl_t                  cpl;
  logic                  out_valid;
  logic [63:0]           out_data;
  logic [7:0]            out_keep;
  logic                  out_last;
  logic                  out_user;

  logic                  cand_valid_q;
  logic [REC_LEN_W-1:0]  cand_len_q;
  gran_e                 cand_gran_q;
  logic                  cand_err_q;
  logic                  cand_framing_q;

  ade_pack u_pack (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .ctl_all_seal_slot      (slot_q),
    .ctl_all_zeroize_valid  (1'b0),
    .ctl_all_zeroize_ctx    ('0),
    .lz4c_pack_cand_valid   (cand_valid_q),
    .lz4c_pack_cand_len     (cand_len_q),
    .lz4c_pack_cand_gran    (cand_gran_q),
    .pack_lz4c_admit        (admit),
    .lz4c_pack_start_valid  (start_valid),
    .lz4c_pack_start_job    (start_job),
    .lz4c_pack_start_buf    (start_buf),
    .lz4c_pack_end_valid    (end_valid),
    .lz4c_pack_end_rec      (end_rec),
    .lz4c_pack_seq_valid    (seq_valid),
    .pack_lz4c_seq_ready    (seq_ready),
    .lz4c_pack_seq          (seq),
    .lz4c_pack_lit_data     ('0),
    .lz4c_pack_lit_avail    (lit_avail),
    .pack_lz4c_lit_pop      (lit_pop),
    .pack_lz4c_raw_valid    (raw_valid),
    .pack_lz4c_raw_buf      (raw_buf),
    .pack_lz4c_raw_word     (raw_word),
    .lz4c_pack_raw_data     ('0),
    .pack_lz4c_hist_free    (hist_free),
    .pack_lz4c_hist_free_buf(hist_free_buf),
    .pack_aes_req_valid     (req_valid),
    .pack_aes_req           (req),
    .aes_seal_rsp_valid     (rsp_valid),
    .aes_seal_rsp           (rsp),
    .ghash_pack_tag_valid   (tag_valid),
    .ghash_pack_tag         ('0),
    .pack_ctl_cpl_valid     (cpl_valid),
    .pack_ctl_cpl           (cpl),
    .seal_out_tvalid        (out_valid),
    .seal_out_tready        (SINK_READY),
    .seal_out_tdata         (out_data),
    .seal_out_tkeep         (out_keep),
    .seal_out_tlast         (out_last),
    .seal_out_tuser         (out_user)
  );

  // ==========================================================================
  // AES core and GHASH timing
  // ==========================================================================

  logic [AES_LAT-1:0] rsp_valid_q;
  logic [AES_LAT-1:0] rsp_mask_q;
  logic [AES_LAT-1:0] rsp_last_q;
  logic [TAG_LAT-1:0] tag_valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid_q <= '0;
      tag_valid_q <= '0;
    end else begin
      rsp_valid_q <= {rsp_valid_q[AES_LAT-2:0], req_valid};
      tag_valid_q <= {tag_valid_q[TAG_LAT-2:0], rsp_valid && rsp_last_q[AES_LAT-1]};
    end
    rsp_mask_q <= {rsp_mask_q[AES_LAT-2:0], req.side.mask};
    rsp_last_q <= {rsp_last_q[AES_LAT-2:0], req.side.last};
  end

  always_comb begin
    rsp           = '0;
    rsp.side.mask = rsp_mask_q[AES_LAT-1];
    rsp.side.last = rsp_last_q[AES_LAT-1];
  end

  assign rsp_valid = rsp_valid_q[AES_LAT-1];
  assign tag_valid = tag_valid_q[TAG_LAT-1];

  // ==========================================================================
  // Compressor
  // ==========================================================================

  // Only lengths and times matter here. The compressor holds two records,
  // takes beats of one record at a time with any gaps, and sends the end
  // pulse LZ4C_DRAIN cycles after the last beat. Sequences come in record
  // order, at most one per cycle and one per window taken, each after the
  // bytes it covers were taken, and the last one is on offer by the end
  // pulse. Literals become available only with their sequence. A record may
  // start as soon as the previous one has taken its last beat, which is
  // earlier than the compressor allows.

  logic [1:0]           rec_valid_q;
  logic [1:0]           rec_in_q;
  logic [1:0]           rec_good_q;
  logic [1:0]           rec_framing_q;
  logic [1:0]           rec_hist_q;
  logic [1:0]           rec_done_q;
  logic [REC_LEN_W-1:0] rec_len_q   [2];
  gran_e                rec_gran_q  [2];
  logic [REC_LEN_W-1:0] rec_beats_q [2];
  logic [REC_LEN_W-1:0] rec_taken_q [2];
  logic [4:0]           rec_age_q   [2];
  logic [COUNT_W-1:0]   rec_lz4_q   [2];
  logic                 new_q;
  logic                 old_q;

  logic [1:0]           hist_busy_q;
  logic [COUNT_W-1:0]   cover_q;
  logic [COUNT_W-1:0]   lz4_q;
  logic [REC_LEN_W-1:0] seqs_q;
  logic [COUNT_W-1:0]   lit_count_q;
  logic                 seq_valid_q;
  lz4_seq_t             seq_q;

  logic                 taking;
  logic                 beat;
  logic                 start_hist;
  logic                 hist_ok;
  logic                 emit_rec;
  logic                 emit_ok;
  logic                 seq_free;
  logic [COUNT_W-1:0]   passed;
  logic                 due;
  logic                 push;
  logic                 final_push;
  logic [COUNT_W-1:0]   push_end;
  logic [COUNT_W-1:0]   push_start;
  logic [COUNT_W-1:0]   final_lit;
  logic [COUNT_W-1:0]   push_bytes;
  logic [COUNT_W-1:0]   final_bytes;

  function automatic logic [COUNT_W-1:0] ext_count(logic [REC_LEN_W-1:0] n);
    logic [EXT_W+7:0] field;
    field = ext_of(n);
    return COUNT_W'(field[EXT_W+7:8]);
  endfunction

  // Input
  assign taking     = rec_in_q != 2'b00;
  assign beat       = taking && beat_offer;
  assign start_hist = hist_busy_q[0];
  assign hist_ok    = cand_err_q || (hist_busy_q != 2'b11);

  assign start_valid = cand_valid_q && admit && slot_q && !taking && !rec_valid_q[new_q] && hist_ok;
  assign start_buf   = start_hist;

  always_comb begin
    start_job      = '0;
    start_job.len  = cand_len_q;
    start_job.gran = cand_gran_q;
    start_job.err  = cand_err_q ? ERR_NO_KEY : ERR_OK;
  end

  // Candidate
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cand_valid_q <= 1'b0;
    end else if (start_valid) begin
      cand_valid_q <= 1'b0;
    end else if (!cand_valid_q && offer && (offer_len <= REC_LEN_W'(MAX_REC_BYTES))) begin
      cand_valid_q   <= 1'b1;
      cand_len_q     <= offer_len;
      cand_gran_q    <= offer_gran;
      cand_err_q     <= offer_error;
      cand_framing_q <= offer_framing;
    end
  end

  // Sequences of the oldest record whose last sequence is still to come
  assign emit_rec   = (rec_valid_q[old_q] && !rec_done_q[old_q]) ? old_q : !old_q;
  assign emit_ok    = rec_valid_q[emit_rec] && !rec_done_q[emit_rec];
  assign seq_free   = !seq_valid_q || seq_ready;
  assign passed     = (COUNT_W'(rec_taken_q[emit_rec]) << 3) > COUNT_W'(rec_len_q[emit_rec]) ?
                      COUNT_W'(rec_len_q[emit_rec]) : COUNT_W'(rec_taken_q[emit_rec]) << 3;
  assign due        = !rec_in_q[emit_rec] && (rec_age_q[emit_rec] == 5'(LZ4C_DRAIN - 1));

  assign push_start  = cover_q + COUNT_W'(seq_lit);
  assign push_end    = push_start + COUNT_W'(seq_match);
  assign push        = emit_ok && seq_free && seq_push && !due && (seq_match >= REC_LEN_W'(4)) &&
                       (push_end <= passed) &&
                       (push_end + COUNT_W'(5) <= COUNT_W'(rec_len_q[emit_rec])) &&
                       (seqs_q < rec_taken_q[emit_rec]);
  assign final_push  = emit_ok && seq_free && !rec_in_q[emit_rec] &&
                       (due || (seq_push && (seq_match == '0)));
  assign final_lit   = COUNT_W'(rec_len_q[emit_rec]) - cover_q;
  assign push_bytes  = COUNT_W'(3) + COUNT_W'(seq_lit) + ext_count(seq_lit) +
                       ext_count(seq_match - REC_LEN_W'(4));
  assign final_bytes = COUNT_W'(1) + final_lit + ext_count(REC_LEN_W'(final_lit));

  assign end_valid = rec_valid_q[old_q] && !rec_in_q[old_q] &&
                     (rec_age_q[old_q] == 5'(LZ4C_DRAIN));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rec_valid_q <= '0;
      rec_in_q    <= '0;
      new_q       <= 1'b0;
      old_q       <= 1'b0;
      hist_busy_q <= '0;
      seq_valid_q <= 1'b0;
      cover_q     <= '0;
      lz4_q       <= '0;
      seqs_q      <= '0;
      lit_count_q <= '0;
    end else begin
      // Beats and drain
      for (int r = 0; r < 2; r++) begin
        if (rec_in_q[r] && beat) begin
          rec_taken_q[r] <= rec_taken_q[r] + REC_LEN_W'(1);
          if (rec_taken_q[r] + REC_LEN_W'(1) == rec_beats_q[r]) begin
            rec_in_q[r]  <= 1'b0;
            rec_age_q[r] <= 5'd1;
          end
        end else if (!rec_in_q[r] && (rec_age_q[r] != 5'(LZ4C_DRAIN))) begin
          rec_age_q[r] <= rec_age_q[r] + 5'd1;
        end
      end

      if (end_valid) begin
        rec_valid_q[old_q] <= 1'b0;
        old_q              <= !old_q;
      end

      if (start_valid) begin
        rec_valid_q[new_q]   <= 1'b1;
        rec_in_q[new_q]      <= beats_of(cand_len_q) != REC_LEN_W'(1);
        rec_good_q[new_q]    <= !cand_err_q;
        rec_framing_q[new_q] <= cand_framing_q;
        rec_hist_q[new_q]    <= start_hist;
        rec_done_q[new_q]    <= cand_err_q;
        rec_len_q[new_q]     <= cand_len_q;
        rec_gran_q[new_q]    <= cand_gran_q;
        rec_beats_q[new_q]   <= beats_of(cand_len_q);
        rec_taken_q[new_q]   <= REC_LEN_W'(1);
        rec_age_q[new_q]     <= 5'd1;
        rec_lz4_q[new_q]     <= '0;
        new_q                <= !new_q;
      end

      // Sequences
      if (seq_valid_q && seq_ready) begin
        seq_valid_q <= 1'b0;
      end
      if (push) begin
        seq_valid_q     <= 1'b1;
        seq_q.lit_len   <= seq_lit;
        seq_q.match_len <= seq_match;
        seq_q.offset    <= 16'd1;
        seq_q.last      <= 1'b0;
        cover_q         <= push_end;
        lz4_q           <= lz4_q + push_bytes;
        seqs_q          <= seqs_q + REC_LEN_W'(1);
      end else if (final_push) begin
        seq_valid_q                <= 1'b1;
        seq_q.lit_len              <= REC_LEN_W'(final_lit);
        seq_q.match_len            <= '0;
        seq_q.offset               <= '0;
        seq_q.last                 <= 1'b1;
        rec_done_q[emit_rec]       <= 1'b1;
        rec_lz4_q[emit_rec]        <= lz4_q + final_bytes;
        cover_q                    <= '0;
        lz4_q                      <= '0;
        seqs_q                     <= '0;
      end

      lit_count_q <= lit_count_q - COUNT_W'(lit_pop) +
                     (push ? COUNT_W'(seq_lit) : '0) +
                     (final_push ? final_lit : '0);

      if (hist_free) begin
        hist_busy_q[hist_free_buf] <= 1'b0;
      end
      if (start_valid && !cand_err_q) begin
        hist_busy_q[start_hist] <= 1'b1;
      end
    end
  end

  assign seq_valid = seq_valid_q;
  assign seq       = seq_q;
  assign lit_avail = (lit_count_q > COUNT_W'(16)) ? 5'd16 : 5'(lit_count_q);

  always_comb begin
    end_rec            = '0;
    end_rec.job.len    = rec_len_q[old_q];
    end_rec.job.gran   = rec_gran_q[old_q];
    end_rec.job.err    = !rec_good_q[old_q] ? ERR_NO_KEY :
                         rec_framing_q[old_q] ? ERR_FRAMING : ERR_OK;
    end_rec.hist_buf   = rec_hist_q[old_q];
    end_rec.has_seqs   = rec_good_q[old_q];
    end_rec.lz4_len    = REC_LEN_W'(rec_lz4_q[old_q]);
    end_rec.compressed = rec_good_q[old_q] && (rec_lz4_q[old_q] < COUNT_W'(rec_len_q[old_q]));
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  // Staging words written for each buffer and record
  logic [REC_ID_W-1:0] word_rec_q   [2];
  logic [WORD_W:0]     word_count_q [2];
  logic                word_done_q  [2];
  logic                word_seen_q  [2];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int b = 0; b < 2; b++) begin
        word_count_q[b] <= '0;
        word_done_q[b]  <= 1'b0;
        word_seen_q[b]  <= 1'b0;
      end
    end else if (u_pack.stage_wr_en) begin
      word_rec_q[u_pack.stage_wr_buf]   <= u_pack.stage_wr_rec;
      word_count_q[u_pack.stage_wr_buf] <= (WORD_W + 1)'(u_pack.stage_wr_addr) + 1'b1;
      word_done_q[u_pack.stage_wr_buf]  <= u_pack.stage_wr_last;
      word_seen_q[u_pack.stage_wr_buf]  <= 1'b1;
    end
  end

  // Step count and the last staging read of the second record
  localparam int PATTERN_LAST_READ = 87;

  logic [6:0] step_q      = '0;
  logic       last_read_q = 1'b0;

  always_ff @(posedge clk) begin
    step_q      <= (step_q == 7'h7F) ? step_q : step_q + 7'd1;
    last_read_q <= last_read_q || (u_pack.stage_rd_en && (u_pack.stage_rd_rec == REC_ID_W'(1)) &&
                                   (u_pack.stage_rd_word == WORD_W'(STAGE_DEPTH - 1)));
  end

  if (!REACH) begin : g_assert
    always_ff @(posedge clk) begin
      if (rst_n) begin
        assert (!u_pack.stage_rd_en ||
                (word_seen_q[u_pack.stage_rd_buf] &&
                 (word_rec_q[u_pack.stage_rd_buf] == u_pack.stage_rd_rec) &&
                 (((WORD_W + 1)'(u_pack.stage_rd_word) < word_count_q[u_pack.stage_rd_buf]) ||
                  word_done_q[u_pack.stage_rd_buf])));
        assert (!seq_valid || seq_ready);
        assert (lit_pop <= lit_avail);
      end
    end

    // Every input of a pattern run is fixed, so reaching the read shows the
    // staging read assertion is not vacuous there.
    if (PATTERN) begin : g_reached
      always_ff @(posedge clk) begin
        assert ((step_q <= 7'(PATTERN_LAST_READ)) || last_read_q);
      end
    end
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================

  if (REACH) begin : g_cover
    always_ff @(posedge clk) begin
      if (rst_n) begin
        cover (u_pack.stage_rd_en);
      end
    end
  end

endmodule
