// ============================================================================
// ade_pack_formal.sv : packer progress bound with a free compressor
// ============================================================================

module ade_pack_formal
  import ade_pkg::*;
  import ade_pack_pkg::*;
(
  input logic                 clk,

  // Free choices of the compressor
  input logic                 any_offer,
  input logic [REC_LEN_W-1:0] any_len,
  input gran_e                any_gran,
  input logic                 any_push,
  input logic [REC_LEN_W-1:0] any_lit,
  input logic [REC_LEN_W-1:0] any_match
);

  // seal_out is always ready and every job is good: backpressure only delays
  // the reads, and a job that fails takes no staging buffer.
  localparam logic SINK_READY = 1'b1;
  localparam logic JOB_ERROR  = 1'b0;

  // Sequences reach the packer within this many windows of their match end
  localparam int PUSH_WINDOWS = 2;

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

  // Only the lengths matter here: the compressor takes one window per cycle,
  // hands a sequence over at most one per window and within PUSH_WINDOWS of
  // its match end, and the last sequence in the cycle before the record ends.

  logic                 in_rec_q;
  logic                 rec_good_q;
  logic [REC_LEN_W-1:0] rec_len_q;
  gran_e                rec_gran_q;
  logic [REC_LEN_W-1:0] beats_left_q;
  logic [REC_LEN_W+3:0] passed_q;
  logic [REC_LEN_W+3:0] cover_q;
  logic [REC_LEN_W+3:0] lz4_q;
  logic [REC_LEN_W+3:0] last_start_q;
  logic                 matched_q;
  logic [5:0]           drain_q;
  logic                 draining_q;
  logic                 rec_hist_q;
  logic [1:0]           hist_busy_q;
  logic [REC_LEN_W+3:0] lit_count_q;
  logic                 seq_valid_q;
  lz4_seq_t             seq_q;

  logic                 start_hist;
  logic                 hist_ok;
  logic                 push;
  logic                 final_push;
  logic [REC_LEN_W+3:0] push_end;
  logic [REC_LEN_W+3:0] push_start;
  logic [REC_LEN_W+3:0] final_lit;
  logic [REC_LEN_W+3:0] push_bytes;
  logic [REC_LEN_W+3:0] final_bytes;

  function automatic logic [REC_LEN_W+3:0] ext_count(logic [REC_LEN_W-1:0] n);
    logic [EXT_W+7:0] field;
    field = ext_of(n);
    return (REC_LEN_W + 4)'(field[EXT_W+7:8]);
  endfunction

  assign start_hist = !hist_busy_q[0] ? 1'b0 : 1'b1;
  assign hist_ok    = cand_err_q || (hist_busy_q != 2'b11);

  assign start_valid = cand_valid_q && !in_rec_q && !draining_q && admit && slot_q && hist_ok;
  assign start_buf   = start_hist;

  always_comb begin
    start_job     = '0;
    start_job.len = cand_len_q;
    start_job.gran = cand_gran_q;
    start_job.err = cand_err_q ? ERR_LENGTH : ERR_OK;
  end

  // Candidate
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cand_valid_q <= 1'b0;
    end else if (start_valid) begin
      cand_valid_q <= 1'b0;
    end else if (!cand_valid_q && any_offer && (any_len <= REC_LEN_W'(MAX_REC_BYTES))) begin
      cand_valid_q <= 1'b1;
      cand_len_q   <= any_len;
      cand_gran_q  <= any_gran;
      cand_err_q   <= JOB_ERROR;
    end
  end

  // Sequences
  assign push_start  = cover_q + (REC_LEN_W + 4)'(any_lit);
  assign push_end    = push_start + (REC_LEN_W + 4)'(any_match);
  assign push        = (in_rec_q || draining_q) && rec_good_q && any_push && !seq_valid_q &&
                       !final_push && (any_match >= REC_LEN_W'(4)) &&
                       (push_end <= passed_q) &&
                       (push_end + (REC_LEN_W + 4)'(5) <= (REC_LEN_W + 4)'(rec_len_q)) &&
                       (push_end + (REC_LEN_W + 4)'(8 * PUSH_WINDOWS) >= passed_q) &&
                       (!matched_q || ((push_start >> 3) > last_start_q));
  assign final_push  = draining_q && rec_good_q && (drain_q == 6'd1);
  assign final_lit   = (REC_LEN_W + 4)'(rec_len_q) - cover_q;
  assign push_bytes  = (REC_LEN_W + 4)'(3) + (REC_LEN_W + 4)'(any_lit) + ext_count(any_lit) +
                       ext_count(any_match - REC_LEN_W'(4));
  assign final_bytes = (REC_LEN_W + 4)'(1) + final_lit + ext_count(REC_LEN_W'(final_lit));

  // Sequences left behind at the end of a record's windows are pushed late
  // by the parse, so a record only ends once its coverage has caught up.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_rec_q     <= 1'b0;
      draining_q   <= 1'b0;
      seq_valid_q  <= 1'b0;
      lit_count_q  <= '0;
      hist_busy_q  <= '0;
    end else begin
      if (start_valid) begin
        in_rec_q     <= 1'b1;
        rec_good_q   <= !cand_err_q;
        rec_len_q    <= cand_len_q;
        rec_gran_q   <= cand_gran_q;
        rec_hist_q   <= start_hist;
        beats_left_q <= beats_of(cand_len_q);
        passed_q     <= '0;
        cover_q      <= '0;
        lz4_q        <= '0;
        matched_q    <= 1'b0;
      end else if (in_rec_q) begin
        passed_q <= ((passed_q + (REC_LEN_W + 4)'(8)) > (REC_LEN_W + 4)'(rec_len_q)) ?
                    (REC_LEN_W + 4)'(rec_len_q) : passed_q + (REC_LEN_W + 4)'(8);
        if (beats_left_q == REC_LEN_W'(1)) begin
          in_rec_q   <= 1'b0;
          draining_q <= 1'b1;
          drain_q    <= 6'(LZ4C_DRAIN);
        end
        beats_left_q <= beats_left_q - REC_LEN_W'(1);
      end

      if (draining_q) begin
        drain_q <= drain_q - 6'd1;
        if (drain_q == 6'd1) begin
          draining_q <= 1'b0;
        end
      end

      if (seq_valid_q && seq_ready) begin
        seq_valid_q <= 1'b0;
      end
      if (push) begin
        seq_valid_q        <= 1'b1;
        seq_q.lit_len      <= any_lit;
        seq_q.match_len    <= any_match;
        seq_q.offset       <= 16'd1;
        seq_q.last         <= 1'b0;
        cover_q            <= push_end;
        lz4_q              <= lz4_q + push_bytes;
        last_start_q       <= push_start >> 3;
        matched_q          <= 1'b1;
      end else if (final_push) begin
        seq_valid_q        <= 1'b1;
        seq_q.lit_len      <= REC_LEN_W'(final_lit);
        seq_q.match_len    <= '0;
        seq_q.offset       <= '0;
        seq_q.last         <= 1'b1;
        cover_q            <= (REC_LEN_W + 4)'(rec_len_q);
        lz4_q              <= lz4_q + final_bytes;
      end

      lit_count_q <= lit_count_q - (REC_LEN_W + 4)'(lit_pop) +
                     (push ? (REC_LEN_W + 4)'(any_lit) : '0) +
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
  assign lit_avail = (lit_count_q > (REC_LEN_W + 4)'(16)) ? 5'd16 : 5'(lit_count_q);

  // The record ends with the drain, after its last sequence
  logic end_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      end_q <= 1'b0;
    end else begin
      end_q <= draining_q && (drain_q == 6'd1);
    end
  end

  always_comb begin
    end_rec                = '0;
    end_rec.job.len        = rec_len_q;
    end_rec.job.gran       = rec_gran_q;
    end_rec.job.err        = rec_good_q ? ERR_OK : ERR_LENGTH;
    end_rec.hist_buf       = rec_hist_q;
    end_rec.has_seqs       = rec_good_q;
    end_rec.lz4_len        = REC_LEN_W'(lz4_q);
    end_rec.compressed     = rec_good_q && (lz4_q < (REC_LEN_W + 4)'(rec_len_q));
  end

  assign end_valid = end_q;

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

endmodule
