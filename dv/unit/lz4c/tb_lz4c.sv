// ============================================================================
// tb_lz4c.sv : flat-port shell around ade_lz4c for the unit bench
// ============================================================================

module tb_lz4c
  import ade_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             seal_slot,
    input logic             zeroize_valid,
    input logic [CTX_W-1:0] zeroize_ctx,

    input  logic        seal_in_tvalid,
    output logic        seal_in_tready,
    input  logic [63:0] seal_in_tdata,
    input  logic [ 7:0] seal_in_tkeep,
    input  logic        seal_in_tlast,

    input  logic                 job_valid,
    output logic                 job_ready,
    input  logic [    CTX_W-1:0] job_ctx,
    input  logic [JOB_TAG_W-1:0] job_tag,
    input  logic [REC_LEN_W-1:0] job_len,
    input  logic [          1:0] job_gran,
    input  logic [          3:0] job_err,

    output logic                 cand_valid,
    output logic [REC_LEN_W-1:0] cand_len,
    input  logic                 admit,

    output logic                 start_valid,
    output logic [JOB_TAG_W-1:0] start_tag,
    output logic [          3:0] start_err,
    output logic                 start_buf,

    output logic                 end_valid,
    output logic [JOB_TAG_W-1:0] end_tag,
    output logic [          3:0] end_err,
    output logic                 end_hist_buf,
    output logic                 end_compressed,
    output logic [REC_LEN_W-1:0] end_lz4_len,
    output logic                 end_has_seqs,

    output logic                 seq_valid,
    input  logic                 seq_ready,
    output logic [REC_LEN_W-1:0] seq_lit_len,
    output logic [REC_LEN_W-1:0] seq_match_len,
    output logic [         15:0] seq_offset,
    output logic                 seq_last,

    output logic [BLK_W-1:0] lit_data,
    output logic [      4:0] lit_avail,
    input  logic [      4:0] lit_pop,

    input  logic                  raw_valid,
    input  logic                  raw_buf,
    input  logic [REC_ADDR_W-4:0] raw_word,
    output logic [     BLK_W-1:0] raw_data,

    input logic hist_free,
    input logic hist_free_buf,

    output logic [31:0] build_drain,
    output logic [31:0] build_max_rec_bytes,
    output logic [31:0] build_hash_log
);

  seal_job_t job;
  seal_job_t start_job;
  seal_rec_t end_rec;
  lz4_seq_t  seq;
  gran_e     cand_gran;

  always_comb begin
    job      = '0;
    job.ctx  = job_ctx;
    job.tag  = job_tag;
    job.len  = job_len;
    job.gran = gran_e'(job_gran);
    job.seq  = {56'd0, job_tag};
    job.err  = err_e'(job_err);
  end

  assign build_drain         = 32'(LZ4C_DRAIN);
  assign build_max_rec_bytes = 32'(MAX_REC_BYTES);
  assign build_hash_log      = 32'(HASH_LOG);

  assign start_tag           = start_job.tag;
  assign start_err           = start_job.err;
  assign end_tag             = end_rec.job.tag;
  assign end_err             = end_rec.job.err;
  assign end_hist_buf        = end_rec.hist_buf;
  assign end_compressed      = end_rec.compressed;
  assign end_lz4_len         = end_rec.lz4_len;
  assign end_has_seqs        = end_rec.has_seqs;
  assign seq_lit_len         = seq.lit_len;
  assign seq_match_len       = seq.match_len;
  assign seq_offset          = seq.offset;
  assign seq_last            = seq.last;

  ade_lz4c u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .ctl_all_seal_slot      (seal_slot),
      .ctl_all_zeroize_valid  (zeroize_valid),
      .ctl_all_zeroize_ctx    (zeroize_ctx),
      .seal_in_tvalid         (seal_in_tvalid),
      .seal_in_tready         (seal_in_tready),
      .seal_in_tdata          (seal_in_tdata),
      .seal_in_tkeep          (seal_in_tkeep),
      .seal_in_tlast          (seal_in_tlast),
      .ctl_lz4c_job_valid     (job_valid),
      .lz4c_ctl_job_ready     (job_ready),
      .ctl_lz4c_job           (job),
      .lz4c_pack_cand_valid   (cand_valid),
      .lz4c_pack_cand_len     (cand_len),
      .lz4c_pack_cand_gran    (cand_gran),
      .pack_lz4c_admit        (admit),
      .lz4c_pack_start_valid  (start_valid),
      .lz4c_pack_start_job    (start_job),
      .lz4c_pack_start_buf    (start_buf),
      .lz4c_pack_end_valid    (end_valid),
      .lz4c_pack_end_rec      (end_rec),
      .lz4c_pack_seq_valid    (seq_valid),
      .pack_lz4c_seq_ready    (seq_ready),
      .lz4c_pack_seq          (seq),
      .lz4c_pack_lit_data     (lit_data),
      .lz4c_pack_lit_avail    (lit_avail),
      .pack_lz4c_lit_pop      (lit_pop),
      .pack_lz4c_raw_valid    (raw_valid),
      .pack_lz4c_raw_buf      (raw_buf),
      .pack_lz4c_raw_word     (raw_word),
      .lz4c_pack_raw_data     (raw_data),
      .pack_lz4c_hist_free    (hist_free),
      .pack_lz4c_hist_free_buf(hist_free_buf)
  );

endmodule
