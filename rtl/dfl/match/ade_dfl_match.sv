// ============================================================================
// ade_dfl_match.sv : DEFLATE matcher, input to block buffer beats
// ============================================================================

module ade_dfl_match
  import ade_dfl_pkg::*;
  import ade_dfl_match_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic             ctl_match_job_valid,
    output logic             ctl_match_job_ready,
    input  logic [LEN_W-1:0] ctl_match_job_len,

    input  logic        deflate_in_tvalid,
    output logic        deflate_in_tready,
    input  logic [63:0] deflate_in_tdata,
    input  logic [ 7:0] deflate_in_tkeep,
    input  logic        deflate_in_tlast,

    output logic     match_blk_valid,
    input  logic     match_blk_ready,
    output mb_beat_t match_blk_beat,

    output logic                match_ctl_done,
    output status_e             match_ctl_status,
    output logic    [LEN_W-1:0] match_ctl_in_bytes,
    output logic    [     31:0] match_ctl_crc
);

  // ==========================================================================
  // Signals
  // ==========================================================================

  logic                                                           step;
  logic                                                           out_free;
  logic                                                           parse_hold;

  logic                                                           beat_valid;
  logic                                                           beat_ready;
  slot_kind_e                                                     beat_kind;
  slot_t                                                          beat_slot;
  logic       [           63:0]                                   beat_data;

  logic                                                           ring_wr_en;
  logic       [RING_WORD_W-1:0]                                   ring_wr_word;
  logic       [           63:0]                                   ring_wr_data;

  slot_kind_e                                                     s3_kind_q;
  slot_t                                                          s3_slot_q;
  logic       [           63:0]                                   s3_data_q;
  logic       [ HASH_BANKS-1:0]                                   s3_req_q;
  logic       [ HASH_BANKS-1:0][ HASH_IDX_W-1:0]                  s3_idx_q;
  logic       [ HASH_BANKS-1:0][            2:0]                  s3_sel_q;
  logic       [ HASH_BANKS-1:0][           31:0]                  s3_word_q;

  slot_kind_e                                                     ps_kind_q;
  slot_t                                                          ps_slot_q;
  logic       [           63:0]                                   ps_data_q;
  logic       [            7:0]                                   ps_qual_q;
  logic       [            7:0]                                   ps_alias_q;
  logic       [           23:0]                                   ps_next_bytes;
  logic       [            7:0][     DIST_W-1:0]                  ps_dist_q;
  logic       [            7:0][            3:0]                  ps_ref_cap_q;
  logic       [            7:0][            4:0]                  ps_ring_q;
  logic       [            7:0][            3:0][RING_BANK_W-1:0] ps_bank_addr_q;
  logic       [           23:0]                                   ps_limit_q;

  logic                                                           parse_rd_en;
  logic       [            3:0][RING_BANK_W-1:0]                  parse_rd_bank_addr;
  logic       [          255:0]                                   parse_rd_data;

  slot_kind_e                                                     ev_kind_q;
  slot_t                                                          ev_slot_q;
  logic       [           63:0]                                   ev_data_q;
  logic                                                           ev_start_q;
  logic       [            2:0]                                   ev_index_q;
  logic       [     DIST_W-1:0]                                   ev_dist_q;
  logic       [            3:0]                                   ev_ref_cap_q;
  logic       [            7:0]                                   ev_back_q;
  logic                                                           ev_end_q;
  logic       [            4:0]                                   ev_end_index_q;
  logic                                                           ev_busy_q;

  // ==========================================================================
  // Input and framing
  // ==========================================================================

  ade_dfl_match_in u_in (
      .clk                (clk),
      .rst_n              (rst_n),
      .ctl_match_job_valid(ctl_match_job_valid),
      .ctl_match_job_ready(ctl_match_job_ready),
      .ctl_match_job_len  (ctl_match_job_len),
      .deflate_in_tvalid  (deflate_in_tvalid),
      .deflate_in_tready  (deflate_in_tready),
      .deflate_in_tdata   (deflate_in_tdata),
      .deflate_in_tkeep   (deflate_in_tkeep),
      .deflate_in_tlast   (deflate_in_tlast),
      .match_ctl_done     (match_ctl_done),
      .match_ctl_status   (match_ctl_status),
      .match_ctl_in_bytes (match_ctl_in_bytes),
      .match_ctl_crc      (match_ctl_crc),
      .beat_valid         (beat_valid),
      .beat_ready         (beat_ready),
      .beat_kind          (beat_kind),
      .beat_slot          (beat_slot),
      .beat_data          (beat_data)
  );

  // ==========================================================================
  // Hash, table and history
  // ==========================================================================

  ade_dfl_match_hash u_hash (
      .clk         (clk),
      .rst_n       (rst_n),
      .out_free    (out_free),
      .parse_hold  (parse_hold),
      .step        (step),
      .beat_valid  (beat_valid),
      .beat_ready  (beat_ready),
      .beat_kind   (beat_kind),
      .beat_slot   (beat_slot),
      .beat_data   (beat_data),
      .ring_wr_en  (ring_wr_en),
      .ring_wr_word(ring_wr_word),
      .ring_wr_data(ring_wr_data),
      .s3_kind_q   (s3_kind_q),
      .s3_slot_q   (s3_slot_q),
      .s3_data_q   (s3_data_q),
      .s3_req_q    (s3_req_q),
      .s3_idx_q    (s3_idx_q),
      .s3_sel_q    (s3_sel_q),
      .s3_word_q   (s3_word_q)
  );

  ade_dfl_match_table u_table (
      .clk           (clk),
      .rst_n         (rst_n),
      .step          (step),
      .s3_kind_q     (s3_kind_q),
      .s3_slot_q     (s3_slot_q),
      .s3_data_q     (s3_data_q),
      .s3_req_q      (s3_req_q),
      .s3_idx_q      (s3_idx_q),
      .s3_sel_q      (s3_sel_q),
      .s3_word_q     (s3_word_q),
      .ps_kind_q     (ps_kind_q),
      .ps_slot_q     (ps_slot_q),
      .ps_data_q     (ps_data_q),
      .ps_qual_q     (ps_qual_q),
      .ps_alias_q    (ps_alias_q),
      .ps_next_bytes (ps_next_bytes),
      .ps_dist_q     (ps_dist_q),
      .ps_ref_cap_q  (ps_ref_cap_q),
      .ps_ring_q     (ps_ring_q),
      .ps_bank_addr_q(ps_bank_addr_q),
      .ps_limit_q    (ps_limit_q)
  );

  ade_dfl_match_hist u_hist (
      .clk               (clk),
      .ring_wr_en        (ring_wr_en),
      .ring_wr_word      (ring_wr_word),
      .ring_wr_data      (ring_wr_data),
      .parse_rd_en       (parse_rd_en),
      .parse_rd_bank_addr(parse_rd_bank_addr),
      .parse_rd_data     (parse_rd_data)
  );

  // ==========================================================================
  // Parse and beats
  // ==========================================================================

  ade_dfl_match_parse u_parse (
      .clk               (clk),
      .rst_n             (rst_n),
      .step              (step),
      .ps_kind_q         (ps_kind_q),
      .ps_slot_q         (ps_slot_q),
      .ps_data_q         (ps_data_q),
      .ps_qual_q         (ps_qual_q),
      .ps_dist_q         (ps_dist_q),
      .ps_ref_cap_q      (ps_ref_cap_q),
      .ps_ring_q         (ps_ring_q),
      .ps_bank_addr_q    (ps_bank_addr_q),
      .ps_limit_q        (ps_limit_q),
      .ps_alias_q        (ps_alias_q),
      .ps_next_bytes     (ps_next_bytes),
      .parse_hold        (parse_hold),
      .parse_rd_en       (parse_rd_en),
      .parse_rd_bank_addr(parse_rd_bank_addr),
      .parse_rd_data     (parse_rd_data),
      .ev_kind_q         (ev_kind_q),
      .ev_slot_q         (ev_slot_q),
      .ev_data_q         (ev_data_q),
      .ev_start_q        (ev_start_q),
      .ev_index_q        (ev_index_q),
      .ev_dist_q         (ev_dist_q),
      .ev_ref_cap_q      (ev_ref_cap_q),
      .ev_back_q         (ev_back_q),
      .ev_end_q          (ev_end_q),
      .ev_end_index_q    (ev_end_index_q),
      .ev_busy_q         (ev_busy_q)
  );

  ade_dfl_match_emit u_emit (
      .clk            (clk),
      .rst_n          (rst_n),
      .step           (step),
      .ev_kind_q      (ev_kind_q),
      .ev_slot_q      (ev_slot_q),
      .ev_data_q      (ev_data_q),
      .ev_start_q     (ev_start_q),
      .ev_index_q     (ev_index_q),
      .ev_dist_q      (ev_dist_q),
      .ev_ref_cap_q   (ev_ref_cap_q),
      .ev_back_q      (ev_back_q),
      .ev_end_q       (ev_end_q),
      .ev_end_index_q (ev_end_index_q),
      .ev_busy_q      (ev_busy_q),
      .out_free       (out_free),
      .match_blk_valid(match_blk_valid),
      .match_blk_ready(match_blk_ready),
      .match_blk_beat (match_blk_beat)
  );

endmodule
