// ============================================================================
// ade_lz4c.sv : LZ4 compressor with history buffers and queues
// ============================================================================

module ade_lz4c
  import ade_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic             ctl_all_seal_slot,
    input logic             ctl_all_zeroize_valid,
    input logic [CTX_W-1:0] ctl_all_zeroize_ctx,

    input  logic        seal_in_tvalid,
    output logic        seal_in_tready,
    input  logic [63:0] seal_in_tdata,
    input  logic [ 7:0] seal_in_tkeep,
    input  logic        seal_in_tlast,

    input  logic      ctl_lz4c_job_valid,
    output logic      lz4c_ctl_job_ready,
    input  seal_job_t ctl_lz4c_job,

    output logic                  lz4c_pack_cand_valid,
    output logic  [REC_LEN_W-1:0] lz4c_pack_cand_len,
    output gran_e                 lz4c_pack_cand_gran,
    input  logic                  pack_lz4c_admit,

    output logic      lz4c_pack_start_valid,
    output seal_job_t lz4c_pack_start_job,
    output logic      lz4c_pack_start_buf,
    output logic      lz4c_pack_end_valid,
    output seal_rec_t lz4c_pack_end_rec,

    output logic     lz4c_pack_seq_valid,
    input  logic     pack_lz4c_seq_ready,
    output lz4_seq_t lz4c_pack_seq,

    output logic [BLK_W-1:0] lz4c_pack_lit_data,
    output logic [      4:0] lz4c_pack_lit_avail,
    input  logic [      4:0] pack_lz4c_lit_pop,

    input  logic                  pack_lz4c_raw_valid,
    input  logic                  pack_lz4c_raw_buf,
    input  logic [REC_ADDR_W-4:0] pack_lz4c_raw_word,
    output logic [     BLK_W-1:0] lz4c_pack_raw_data,

    input logic pack_lz4c_hist_free,
    input logic pack_lz4c_hist_free_buf
);

  // Steps after the last beat until its window has left the emitter
  localparam int DRAIN_STEPS = 10;
  localparam int WORD_W = REC_ADDR_W - 3;
  localparam int BANK_W = REC_ADDR_W - 5;
  localparam int SEQ_DEPTH = REC_WORDS8;

  // ==========================================================================
  // Signals
  // ==========================================================================

  logic                                                  beat_valid_q;
  logic     [          63:0]                             beat_data_q;
  logic     [    WORD_W-1:0]                             beat_index_q;
  logic                                                  beat_last_q;
  logic                                                  step;
  logic                                                  rec_busy_q;
  logic     [ REC_LEN_W-1:0]                             rec_len_q;
  logic                                                  rec_buf_q;
  logic                                                  rec_slot_q;
  logic     [           1:0]                             hist_owned_q;
  logic                                                  end_result_ready;

  logic                                                  s3_valid_q;
  logic                                                  s3_first_q;
  logic                                                  s3_last_q;
  logic     [ REC_LEN_W-1:0]                             s3_pos_q;
  logic     [          63:0]                             s3_beat_q;
  logic     [HASH_BANKS-1:0]                             s3_req_q;
  logic     [HASH_BANKS-1:0][HASH_IDX_W-1:0]             s3_idx_q;
  logic     [HASH_BANKS-1:0][           2:0]             s3_sel_q;
  logic     [HASH_BANKS-1:0][          31:0]             s3_word_q;

  logic                                                  ps_valid_q;
  logic                                                  ps_first_q;
  logic                                                  ps_last_q;
  logic     [ REC_LEN_W-1:0]                             ps_pos_q;
  logic     [          63:0]                             ps_beat_q;
  logic     [           7:0]                             ps_qual_q;
  logic     [           7:0][REC_ADDR_W-1:0]             ps_ref_q;
  logic     [           7:0][           4:0]             ps_ring_q;
  logic     [           7:0][           3:0][BANK_W-1:0] ps_bank_addr_q;
  logic     [          23:0]                             ps_limit_q;

  logic                                                  parse_rd_en;
  logic                                                  parse_rd_buf;
  logic     [           3:0][    BANK_W-1:0]             parse_rd_bank_addr;
  logic     [         255:0]                             parse_rd_data;

  logic                                                  ev_valid_q;
  logic                                                  ev_first_q;
  logic                                                  ev_last_q;
  logic     [ REC_LEN_W-1:0]                             ev_pos_q;
  logic     [          63:0]                             ev_beat_q;
  logic                                                  ev_start_q;
  logic     [           2:0]                             ev_index_q;
  logic     [REC_ADDR_W-1:0]                             ev_ref_q;
  logic     [           7:0]                             ev_back_q;
  logic                                                  ev_end_q;
  logic     [           4:0]                             ev_end_index_q;
  logic                                                  ev_busy_q;

  logic                                                  lit_valid_q;
  logic     [           7:0]                             lit_mask_q;
  logic     [          63:0]                             lit_beat_q;
  logic     [           1:0]                             lit_entry_push;
  logic     [           1:0]                             lit_entry_ready;

  logic                                                  seq_push_q;
  lz4_seq_t                                              seq_push_data_q;
  logic                                                  seq_push_ready;

  logic                                                  result_valid;
  logic                                                  result_slot;
  logic     [ REC_LEN_W-1:0]                             result_lz4_len;
  logic                                                  result_compressed;

  // ==========================================================================
  // Seal input
  // ==========================================================================

  ade_lz4c_seal_in #(
      .DRAIN_STEPS(DRAIN_STEPS)
  ) u_seal_in (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .ctl_all_seal_slot      (ctl_all_seal_slot),
      .ctl_all_zeroize_valid  (ctl_all_zeroize_valid),
      .ctl_all_zeroize_ctx    (ctl_all_zeroize_ctx),
      .seal_in_tvalid         (seal_in_tvalid),
      .seal_in_tready         (seal_in_tready),
      .seal_in_tdata          (seal_in_tdata),
      .seal_in_tkeep          (seal_in_tkeep),
      .seal_in_tlast          (seal_in_tlast),
      .ctl_lz4c_job_valid     (ctl_lz4c_job_valid),
      .lz4c_ctl_job_ready     (lz4c_ctl_job_ready),
      .ctl_lz4c_job           (ctl_lz4c_job),
      .lz4c_pack_cand_valid   (lz4c_pack_cand_valid),
      .lz4c_pack_cand_len     (lz4c_pack_cand_len),
      .lz4c_pack_cand_gran    (lz4c_pack_cand_gran),
      .pack_lz4c_admit        (pack_lz4c_admit),
      .lz4c_pack_start_valid  (lz4c_pack_start_valid),
      .lz4c_pack_start_job    (lz4c_pack_start_job),
      .lz4c_pack_start_buf    (lz4c_pack_start_buf),
      .lz4c_pack_end_valid    (lz4c_pack_end_valid),
      .lz4c_pack_end_rec      (lz4c_pack_end_rec),
      .pack_lz4c_hist_free    (pack_lz4c_hist_free),
      .pack_lz4c_hist_free_buf(pack_lz4c_hist_free_buf),
      .beat_valid_q           (beat_valid_q),
      .beat_data_q            (beat_data_q),
      .beat_index_q           (beat_index_q),
      .beat_last_q            (beat_last_q),
      .step                   (step),
      .rec_busy_q             (rec_busy_q),
      .rec_len_q              (rec_len_q),
      .rec_buf_q              (rec_buf_q),
      .rec_slot_q             (rec_slot_q),
      .result_valid           (result_valid),
      .result_slot            (result_slot),
      .result_lz4_len         (result_lz4_len),
      .result_compressed      (result_compressed),
      .hist_owned_q           (hist_owned_q),
      .end_result_ready       (end_result_ready)
  );

  // ==========================================================================
  // History buffers
  // ==========================================================================

  ade_lz4c_hist u_hist (
      .clk                (clk),
      .rst_n              (rst_n),
      .hist_wr_en         (beat_valid_q),
      .hist_wr_buf        (rec_buf_q),
      .hist_wr_word       (beat_index_q),
      .hist_wr_data       (beat_data_q),
      .parse_rd_en        (parse_rd_en),
      .parse_rd_buf       (parse_rd_buf),
      .parse_rd_bank_addr (parse_rd_bank_addr),
      .parse_rd_data      (parse_rd_data),
      .pack_lz4c_raw_valid(pack_lz4c_raw_valid),
      .pack_lz4c_raw_buf  (pack_lz4c_raw_buf),
      .pack_lz4c_raw_word (pack_lz4c_raw_word),
      .lz4c_pack_raw_data (lz4c_pack_raw_data)
  );

  // ==========================================================================
  // Hash, table and parse
  // ==========================================================================

  ade_lz4c_hash u_hash (
      .clk         (clk),
      .rst_n       (rst_n),
      .step        (step),
      .beat_valid_q(beat_valid_q),
      .beat_data_q (beat_data_q),
      .beat_index_q(beat_index_q),
      .beat_last_q (beat_last_q),
      .rec_len_q   (rec_len_q),
      .s3_valid_q  (s3_valid_q),
      .s3_first_q  (s3_first_q),
      .s3_last_q   (s3_last_q),
      .s3_pos_q    (s3_pos_q),
      .s3_beat_q   (s3_beat_q),
      .s3_req_q    (s3_req_q),
      .s3_idx_q    (s3_idx_q),
      .s3_sel_q    (s3_sel_q),
      .s3_word_q   (s3_word_q)
  );

  ade_lz4c_table u_table (
      .clk           (clk),
      .rst_n         (rst_n),
      .step          (step),
      .rec_len_q     (rec_len_q),
      .s3_valid_q    (s3_valid_q),
      .s3_first_q    (s3_first_q),
      .s3_last_q     (s3_last_q),
      .s3_pos_q      (s3_pos_q),
      .s3_beat_q     (s3_beat_q),
      .s3_req_q      (s3_req_q),
      .s3_idx_q      (s3_idx_q),
      .s3_sel_q      (s3_sel_q),
      .s3_word_q     (s3_word_q),
      .ps_valid_q    (ps_valid_q),
      .ps_first_q    (ps_first_q),
      .ps_last_q     (ps_last_q),
      .ps_pos_q      (ps_pos_q),
      .ps_beat_q     (ps_beat_q),
      .ps_qual_q     (ps_qual_q),
      .ps_ref_q      (ps_ref_q),
      .ps_ring_q     (ps_ring_q),
      .ps_bank_addr_q(ps_bank_addr_q),
      .ps_limit_q    (ps_limit_q)
  );

  ade_lz4c_parse u_parse (
      .clk               (clk),
      .rst_n             (rst_n),
      .step              (step),
      .rec_buf_q         (rec_buf_q),
      .ps_valid_q        (ps_valid_q),
      .ps_first_q        (ps_first_q),
      .ps_last_q         (ps_last_q),
      .ps_pos_q          (ps_pos_q),
      .ps_beat_q         (ps_beat_q),
      .ps_qual_q         (ps_qual_q),
      .ps_ref_q          (ps_ref_q),
      .ps_ring_q         (ps_ring_q),
      .ps_bank_addr_q    (ps_bank_addr_q),
      .ps_limit_q        (ps_limit_q),
      .parse_rd_en       (parse_rd_en),
      .parse_rd_buf      (parse_rd_buf),
      .parse_rd_bank_addr(parse_rd_bank_addr),
      .parse_rd_data     (parse_rd_data),
      .ev_valid_q        (ev_valid_q),
      .ev_first_q        (ev_first_q),
      .ev_last_q         (ev_last_q),
      .ev_pos_q          (ev_pos_q),
      .ev_beat_q         (ev_beat_q),
      .ev_start_q        (ev_start_q),
      .ev_index_q        (ev_index_q),
      .ev_ref_q          (ev_ref_q),
      .ev_back_q         (ev_back_q),
      .ev_end_q          (ev_end_q),
      .ev_end_index_q    (ev_end_index_q),
      .ev_busy_q         (ev_busy_q)
  );

  // ==========================================================================
  // Emitter and queues
  // ==========================================================================

  ade_lz4c_emit u_emit (
      .clk              (clk),
      .rst_n            (rst_n),
      .step             (step),
      .rec_len_q        (rec_len_q),
      .rec_slot_q       (rec_slot_q),
      .ev_valid_q       (ev_valid_q),
      .ev_first_q       (ev_first_q),
      .ev_last_q        (ev_last_q),
      .ev_pos_q         (ev_pos_q),
      .ev_beat_q        (ev_beat_q),
      .ev_start_q       (ev_start_q),
      .ev_index_q       (ev_index_q),
      .ev_ref_q         (ev_ref_q),
      .ev_back_q        (ev_back_q),
      .ev_end_q         (ev_end_q),
      .ev_end_index_q   (ev_end_index_q),
      .ev_busy_q        (ev_busy_q),
      .lit_valid_q      (lit_valid_q),
      .lit_mask_q       (lit_mask_q),
      .lit_beat_q       (lit_beat_q),
      .seq_push_q       (seq_push_q),
      .seq_push_data_q  (seq_push_data_q),
      .result_valid     (result_valid),
      .result_slot      (result_slot),
      .result_lz4_len   (result_lz4_len),
      .result_compressed(result_compressed)
  );

  ade_lz4c_litq u_litq (
      .clk                (clk),
      .rst_n              (rst_n),
      .lit_valid_q        (lit_valid_q),
      .lit_mask_q         (lit_mask_q),
      .lit_beat_q         (lit_beat_q),
      .lz4c_pack_lit_data (lz4c_pack_lit_data),
      .lz4c_pack_lit_avail(lz4c_pack_lit_avail),
      .pack_lz4c_lit_pop  (pack_lz4c_lit_pop),
      .entry_push         (lit_entry_push),
      .entry_ready        (lit_entry_ready)
  );

  ade_fifo #(
      .WIDTH($bits(lz4_seq_t)),
      .DEPTH(SEQ_DEPTH)
  ) u_seq_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (seq_push_q),
      .in_ready (seq_push_ready),
      .in_data  (seq_push_data_q),
      .out_valid(lz4c_pack_seq_valid),
      .out_ready(pack_lz4c_seq_ready),
      .out_data (lz4c_pack_seq),
      // The FIFO checker covers the count.
      /* verilator lint_off PINCONNECTEMPTY */
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

endmodule
