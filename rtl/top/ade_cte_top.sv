// ============================================================================
// ade_cte_top.sv : Addison-CTE record engine top level
// ============================================================================

module ade_cte_top
  import ade_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // AXI4-Lite registers
    input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic                   s_axil_awvalid,
    output logic                   s_axil_awready,
    input  logic [AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic [            3:0] s_axil_wstrb,
    input  logic                   s_axil_wvalid,
    output logic                   s_axil_wready,
    output logic [            1:0] s_axil_bresp,
    output logic                   s_axil_bvalid,
    input  logic                   s_axil_bready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic                   s_axil_arvalid,
    output logic                   s_axil_arready,
    output logic [AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [            1:0] s_axil_rresp,
    output logic                   s_axil_rvalid,
    input  logic                   s_axil_rready,

    // Job port
    input  logic                 job_valid,
    output logic                 job_ready,
    input  logic                 job_op,
    input  logic [JOB_CTX_W-1:0] job_ctx,
    input  logic [JOB_TAG_W-1:0] job_tag,
    input  logic [JOB_LEN_W-1:0] job_len,
    input  logic [          1:0] job_gran,

    // Key port, write-only
    input  logic              key_valid,
    output logic              key_ready,
    input  logic [ CTX_W-1:0] key_ctx,
    input  logic              key_size,
    input  logic              key_open_only,
    input  logic [ KEY_W-1:0] key_data,
    input  logic [SALT_W-1:0] key_salt,
    input  logic [ SEQ_W-1:0] key_seq,

    // Seal streams
    input  logic        seal_in_tvalid,
    output logic        seal_in_tready,
    input  logic [63:0] seal_in_tdata,
    input  logic [ 7:0] seal_in_tkeep,
    input  logic        seal_in_tlast,
    output logic        seal_out_tvalid,
    input  logic        seal_out_tready,
    output logic [63:0] seal_out_tdata,
    output logic [ 7:0] seal_out_tkeep,
    output logic        seal_out_tlast,
    output logic        seal_out_tuser,

    // Open streams
    input  logic        open_in_tvalid,
    output logic        open_in_tready,
    input  logic [63:0] open_in_tdata,
    input  logic [ 7:0] open_in_tkeep,
    input  logic        open_in_tlast,
    output logic        open_out_tvalid,
    input  logic        open_out_tready,
    output logic [63:0] open_out_tdata,
    output logic [ 7:0] open_out_tkeep,
    output logic        open_out_tlast,
    output logic        open_out_tuser,

    output logic irq
);

  // ==========================================================================
  // Reset
  // ==========================================================================

  logic rst_sync_n;

  ade_rst_sync u_rst_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  // ==========================================================================
  // Unit connections
  // ==========================================================================

  job_req_t                   job_req;
  key_load_t                  key_load;

  logic                       ctl_all_seal_slot;
  logic                       ctl_all_zeroize_valid;
  logic      [     CTX_W-1:0] ctl_all_zeroize_ctx;

  logic                       ctl_lz4c_job_valid;
  logic                       lz4c_ctl_job_ready;
  seal_job_t                  ctl_lz4c_job;
  logic                       ctl_obuf_job_valid;
  logic                       obuf_ctl_job_ready;
  open_job_t                  ctl_obuf_job;

  logic                       ctl_aes_key_valid;
  logic                       aes_ctl_key_ready;
  aes_key_t                   ctl_aes_key;
  logic                       aes_ghash_h_valid;
  ghash_h_t                   aes_ghash_h;
  logic                       ghash_ctl_setup_done;
  logic                       aes_ctl_sweep_done;
  logic                       ghash_ctl_sweep_done;

  logic                       pack_ctl_cpl_valid;
  cpl_t                       pack_ctl_cpl;
  logic                       lz4d_ctl_cpl_valid;
  cpl_t                       lz4d_ctl_cpl;

  logic                       lz4c_pack_cand_valid;
  logic      [ REC_LEN_W-1:0] lz4c_pack_cand_len;
  gran_e                      lz4c_pack_cand_gran;
  logic                       pack_lz4c_admit;
  logic                       lz4c_pack_start_valid;
  seal_job_t                  lz4c_pack_start_job;
  logic                       lz4c_pack_start_buf;
  logic                       lz4c_pack_end_valid;
  seal_rec_t                  lz4c_pack_end_rec;
  logic                       lz4c_pack_seq_valid;
  logic                       pack_lz4c_seq_ready;
  lz4_seq_t                   lz4c_pack_seq;
  logic      [     BLK_W-1:0] lz4c_pack_lit_data;
  logic      [           4:0] lz4c_pack_lit_avail;
  logic      [           4:0] pack_lz4c_lit_pop;
  logic                       pack_lz4c_raw_valid;
  logic                       pack_lz4c_raw_buf;
  logic      [REC_ADDR_W-4:0] pack_lz4c_raw_word;
  logic      [     BLK_W-1:0] lz4c_pack_raw_data;
  logic                       pack_lz4c_hist_free;
  logic                       pack_lz4c_hist_free_buf;

  logic                       pack_aes_req_valid;
  aes_req_t                   pack_aes_req;
  logic                       obuf_aes_req_valid;
  aes_req_t                   obuf_aes_req;
  logic                       aes_seal_rsp_valid;
  aes_rsp_t                   aes_seal_rsp;
  logic                       aes_open_rsp_valid;
  aes_rsp_t                   aes_open_rsp;
  logic                       ghash_pack_tag_valid;
  tag_t                       ghash_pack_tag;
  logic                       ghash_obuf_tag_valid;
  tag_t                       ghash_obuf_tag;

  logic                       obuf_lz4d_rel_valid;
  logic                       lz4d_obuf_rel_ready;
  open_rel_t                  obuf_lz4d_rel;
  logic                       lz4d_obuf_rd_valid;
  logic                       lz4d_obuf_rd_buf;
  logic      [REC_ADDR_W-5:0] lz4d_obuf_rd_addr;
  logic      [     BLK_W-1:0] obuf_lz4d_rd_data;
  logic                       lz4d_obuf_free_valid;
  logic                       lz4d_obuf_free_buf;

  // ==========================================================================
  // Port packing
  // ==========================================================================

  assign job_req = '{
          op: op_e'(job_op),
          ctx: job_ctx,
          tag: job_tag,
          len: job_len,
          gran: gran_e'(job_gran)
      };

  assign key_load = '{
          ctx: key_ctx,
          size: key_size_e'(key_size),
          open_only: key_open_only,
          key: key_data,
          salt: key_salt,
          seq: key_seq
      };

  // ==========================================================================
  // Job and context control
  // ==========================================================================

  ade_ctl u_ctl (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .s_axil_awaddr        (s_axil_awaddr),
      .s_axil_awvalid       (s_axil_awvalid),
      .s_axil_awready       (s_axil_awready),
      .s_axil_wdata         (s_axil_wdata),
      .s_axil_wstrb         (s_axil_wstrb),
      .s_axil_wvalid        (s_axil_wvalid),
      .s_axil_wready        (s_axil_wready),
      .s_axil_bresp         (s_axil_bresp),
      .s_axil_bvalid        (s_axil_bvalid),
      .s_axil_bready        (s_axil_bready),
      .s_axil_araddr        (s_axil_araddr),
      .s_axil_arvalid       (s_axil_arvalid),
      .s_axil_arready       (s_axil_arready),
      .s_axil_rdata         (s_axil_rdata),
      .s_axil_rresp         (s_axil_rresp),
      .s_axil_rvalid        (s_axil_rvalid),
      .s_axil_rready        (s_axil_rready),
      .job_valid            (job_valid),
      .job_ready            (job_ready),
      .job_req              (job_req),
      .key_valid            (key_valid),
      .key_ready            (key_ready),
      .key_load             (key_load),
      .irq                  (irq),
      .ctl_all_seal_slot    (ctl_all_seal_slot),
      .ctl_all_zeroize_valid(ctl_all_zeroize_valid),
      .ctl_all_zeroize_ctx  (ctl_all_zeroize_ctx),
      .ctl_lz4c_job_valid   (ctl_lz4c_job_valid),
      .lz4c_ctl_job_ready   (lz4c_ctl_job_ready),
      .ctl_lz4c_job         (ctl_lz4c_job),
      .ctl_obuf_job_valid   (ctl_obuf_job_valid),
      .obuf_ctl_job_ready   (obuf_ctl_job_ready),
      .ctl_obuf_job         (ctl_obuf_job),
      .ctl_aes_key_valid    (ctl_aes_key_valid),
      .aes_ctl_key_ready    (aes_ctl_key_ready),
      .ctl_aes_key          (ctl_aes_key),
      .ghash_ctl_setup_done (ghash_ctl_setup_done),
      .aes_ctl_sweep_done   (aes_ctl_sweep_done),
      .ghash_ctl_sweep_done (ghash_ctl_sweep_done),
      .pack_ctl_cpl_valid   (pack_ctl_cpl_valid),
      .pack_ctl_cpl         (pack_ctl_cpl),
      .lz4d_ctl_cpl_valid   (lz4d_ctl_cpl_valid),
      .lz4d_ctl_cpl         (lz4d_ctl_cpl)
  );

  // ==========================================================================
  // Seal path
  // ==========================================================================

  ade_lz4c u_lz4c (
      .clk                    (clk),
      .rst_n                  (rst_sync_n),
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
      .lz4c_pack_seq_valid    (lz4c_pack_seq_valid),
      .pack_lz4c_seq_ready    (pack_lz4c_seq_ready),
      .lz4c_pack_seq          (lz4c_pack_seq),
      .lz4c_pack_lit_data     (lz4c_pack_lit_data),
      .lz4c_pack_lit_avail    (lz4c_pack_lit_avail),
      .pack_lz4c_lit_pop      (pack_lz4c_lit_pop),
      .pack_lz4c_raw_valid    (pack_lz4c_raw_valid),
      .pack_lz4c_raw_buf      (pack_lz4c_raw_buf),
      .pack_lz4c_raw_word     (pack_lz4c_raw_word),
      .lz4c_pack_raw_data     (lz4c_pack_raw_data),
      .pack_lz4c_hist_free    (pack_lz4c_hist_free),
      .pack_lz4c_hist_free_buf(pack_lz4c_hist_free_buf)
  );

  ade_pack u_pack (
      .clk                    (clk),
      .rst_n                  (rst_sync_n),
      .ctl_all_seal_slot      (ctl_all_seal_slot),
      .ctl_all_zeroize_valid  (ctl_all_zeroize_valid),
      .ctl_all_zeroize_ctx    (ctl_all_zeroize_ctx),
      .lz4c_pack_cand_valid   (lz4c_pack_cand_valid),
      .lz4c_pack_cand_len     (lz4c_pack_cand_len),
      .lz4c_pack_cand_gran    (lz4c_pack_cand_gran),
      .pack_lz4c_admit        (pack_lz4c_admit),
      .lz4c_pack_start_valid  (lz4c_pack_start_valid),
      .lz4c_pack_start_job    (lz4c_pack_start_job),
      .lz4c_pack_start_buf    (lz4c_pack_start_buf),
      .lz4c_pack_end_valid    (lz4c_pack_end_valid),
      .lz4c_pack_end_rec      (lz4c_pack_end_rec),
      .lz4c_pack_seq_valid    (lz4c_pack_seq_valid),
      .pack_lz4c_seq_ready    (pack_lz4c_seq_ready),
      .lz4c_pack_seq          (lz4c_pack_seq),
      .lz4c_pack_lit_data     (lz4c_pack_lit_data),
      .lz4c_pack_lit_avail    (lz4c_pack_lit_avail),
      .pack_lz4c_lit_pop      (pack_lz4c_lit_pop),
      .pack_lz4c_raw_valid    (pack_lz4c_raw_valid),
      .pack_lz4c_raw_buf      (pack_lz4c_raw_buf),
      .pack_lz4c_raw_word     (pack_lz4c_raw_word),
      .lz4c_pack_raw_data     (lz4c_pack_raw_data),
      .pack_lz4c_hist_free    (pack_lz4c_hist_free),
      .pack_lz4c_hist_free_buf(pack_lz4c_hist_free_buf),
      .pack_aes_req_valid     (pack_aes_req_valid),
      .pack_aes_req           (pack_aes_req),
      .aes_seal_rsp_valid     (aes_seal_rsp_valid),
      .aes_seal_rsp           (aes_seal_rsp),
      .ghash_pack_tag_valid   (ghash_pack_tag_valid),
      .ghash_pack_tag         (ghash_pack_tag),
      .pack_ctl_cpl_valid     (pack_ctl_cpl_valid),
      .pack_ctl_cpl           (pack_ctl_cpl),
      .seal_out_tvalid        (seal_out_tvalid),
      .seal_out_tready        (seal_out_tready),
      .seal_out_tdata         (seal_out_tdata),
      .seal_out_tkeep         (seal_out_tkeep),
      .seal_out_tlast         (seal_out_tlast),
      .seal_out_tuser         (seal_out_tuser)
  );

  // ==========================================================================
  // Shared cryptography
  // ==========================================================================

  ade_aes u_aes (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .ctl_all_seal_slot    (ctl_all_seal_slot),
      .ctl_all_zeroize_valid(ctl_all_zeroize_valid),
      .ctl_all_zeroize_ctx  (ctl_all_zeroize_ctx),
      .pack_aes_req_valid   (pack_aes_req_valid),
      .pack_aes_req         (pack_aes_req),
      .obuf_aes_req_valid   (obuf_aes_req_valid),
      .obuf_aes_req         (obuf_aes_req),
      .aes_seal_rsp_valid   (aes_seal_rsp_valid),
      .aes_seal_rsp         (aes_seal_rsp),
      .aes_open_rsp_valid   (aes_open_rsp_valid),
      .aes_open_rsp         (aes_open_rsp),
      .ctl_aes_key_valid    (ctl_aes_key_valid),
      .aes_ctl_key_ready    (aes_ctl_key_ready),
      .ctl_aes_key          (ctl_aes_key),
      .aes_ghash_h_valid    (aes_ghash_h_valid),
      .aes_ghash_h          (aes_ghash_h),
      .aes_ctl_sweep_done   (aes_ctl_sweep_done)
  );

  ade_ghash u_ghash (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .ctl_all_seal_slot    (ctl_all_seal_slot),
      .ctl_all_zeroize_valid(ctl_all_zeroize_valid),
      .ctl_all_zeroize_ctx  (ctl_all_zeroize_ctx),
      .aes_seal_rsp_valid   (aes_seal_rsp_valid),
      .aes_seal_rsp         (aes_seal_rsp),
      .aes_open_rsp_valid   (aes_open_rsp_valid),
      .aes_open_rsp         (aes_open_rsp),
      .aes_ghash_h_valid    (aes_ghash_h_valid),
      .aes_ghash_h          (aes_ghash_h),
      .ghash_pack_tag_valid (ghash_pack_tag_valid),
      .ghash_pack_tag       (ghash_pack_tag),
      .ghash_obuf_tag_valid (ghash_obuf_tag_valid),
      .ghash_obuf_tag       (ghash_obuf_tag),
      .ghash_ctl_setup_done (ghash_ctl_setup_done),
      .ghash_ctl_sweep_done (ghash_ctl_sweep_done)
  );

  // ==========================================================================
  // Open path
  // ==========================================================================

  ade_obuf u_obuf (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .ctl_all_seal_slot    (ctl_all_seal_slot),
      .ctl_all_zeroize_valid(ctl_all_zeroize_valid),
      .ctl_all_zeroize_ctx  (ctl_all_zeroize_ctx),
      .open_in_tvalid       (open_in_tvalid),
      .open_in_tready       (open_in_tready),
      .open_in_tdata        (open_in_tdata),
      .open_in_tkeep        (open_in_tkeep),
      .open_in_tlast        (open_in_tlast),
      .ctl_obuf_job_valid   (ctl_obuf_job_valid),
      .obuf_ctl_job_ready   (obuf_ctl_job_ready),
      .ctl_obuf_job         (ctl_obuf_job),
      .obuf_aes_req_valid   (obuf_aes_req_valid),
      .obuf_aes_req         (obuf_aes_req),
      .aes_open_rsp_valid   (aes_open_rsp_valid),
      .aes_open_rsp         (aes_open_rsp),
      .ghash_obuf_tag_valid (ghash_obuf_tag_valid),
      .ghash_obuf_tag       (ghash_obuf_tag),
      .obuf_lz4d_rel_valid  (obuf_lz4d_rel_valid),
      .lz4d_obuf_rel_ready  (lz4d_obuf_rel_ready),
      .obuf_lz4d_rel        (obuf_lz4d_rel),
      .lz4d_obuf_rd_valid   (lz4d_obuf_rd_valid),
      .lz4d_obuf_rd_buf     (lz4d_obuf_rd_buf),
      .lz4d_obuf_rd_addr    (lz4d_obuf_rd_addr),
      .obuf_lz4d_rd_data    (obuf_lz4d_rd_data),
      .lz4d_obuf_free_valid (lz4d_obuf_free_valid),
      .lz4d_obuf_free_buf   (lz4d_obuf_free_buf)
  );

  ade_lz4d u_lz4d (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .ctl_all_zeroize_valid(ctl_all_zeroize_valid),
      .ctl_all_zeroize_ctx  (ctl_all_zeroize_ctx),
      .obuf_lz4d_rel_valid  (obuf_lz4d_rel_valid),
      .lz4d_obuf_rel_ready  (lz4d_obuf_rel_ready),
      .obuf_lz4d_rel        (obuf_lz4d_rel),
      .lz4d_obuf_rd_valid   (lz4d_obuf_rd_valid),
      .lz4d_obuf_rd_buf     (lz4d_obuf_rd_buf),
      .lz4d_obuf_rd_addr    (lz4d_obuf_rd_addr),
      .obuf_lz4d_rd_data    (obuf_lz4d_rd_data),
      .lz4d_obuf_free_valid (lz4d_obuf_free_valid),
      .lz4d_obuf_free_buf   (lz4d_obuf_free_buf),
      .lz4d_ctl_cpl_valid   (lz4d_ctl_cpl_valid),
      .lz4d_ctl_cpl         (lz4d_ctl_cpl),
      .open_out_tvalid      (open_out_tvalid),
      .open_out_tready      (open_out_tready),
      .open_out_tdata       (open_out_tdata),
      .open_out_tkeep       (open_out_tkeep),
      .open_out_tlast       (open_out_tlast),
      .open_out_tuser       (open_out_tuser)
  );

endmodule
