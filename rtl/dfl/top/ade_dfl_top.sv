// ============================================================================
// ade_dfl_top.sv : Addison-CTE DEFLATE engine top level
// ============================================================================

module ade_dfl_top
  import ade_dfl_pkg::*;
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
    input  logic             job_valid,
    output logic             job_ready,
    input  logic             job_op,
    input  logic [TAG_W-1:0] job_tag,
    input  logic [LEN_W-1:0] job_in_len,
    input  logic [LEN_W-1:0] job_out_max,

    // Compress streams
    input  logic        deflate_in_tvalid,
    output logic        deflate_in_tready,
    input  logic [63:0] deflate_in_tdata,
    input  logic [ 7:0] deflate_in_tkeep,
    input  logic        deflate_in_tlast,
    output logic        deflate_out_tvalid,
    input  logic        deflate_out_tready,
    output logic [63:0] deflate_out_tdata,
    output logic [ 7:0] deflate_out_tkeep,
    output logic        deflate_out_tlast,
    output logic        deflate_out_tuser,

    // Decompress streams
    input  logic        inflate_in_tvalid,
    output logic        inflate_in_tready,
    input  logic [63:0] inflate_in_tdata,
    input  logic [ 7:0] inflate_in_tkeep,
    input  logic        inflate_in_tlast,
    output logic        inflate_out_tvalid,
    input  logic        inflate_out_tready,
    output logic [63:0] inflate_out_tdata,
    output logic [ 7:0] inflate_out_tkeep,
    output logic        inflate_out_tlast,
    output logic        inflate_out_tuser,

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

  // Control and compress path
  logic                                   ctl_match_job_valid;
  logic                                   ctl_match_job_ready;
  logic      [      LEN_W-1:0]            ctl_match_job_len;
  logic                                   match_ctl_done;
  status_e                                match_ctl_status;
  logic      [      LEN_W-1:0]            match_ctl_in_bytes;
  logic      [           31:0]            match_ctl_crc;
  logic                                   enc_ctl_done;
  logic      [  OUT_CNT_W-1:0]            enc_ctl_out_bytes;

  // Matcher to block buffer
  logic                                   match_blk_valid;
  logic                                   match_blk_ready;
  mb_beat_t                               match_blk_beat;

  // Block buffer to tree builder
  logic                                   blk_tree_valid;
  logic                                   blk_tree_ready;
  blk_desc_t                              blk_tree_desc;
  logic                                   tree_blk_count_buf;
  logic      [LITLEN_SYMS-1:0][CNT_W-1:0] blk_tree_litlen_count;
  logic      [  DIST_SYMS-1:0][CNT_W-1:0] blk_tree_dist_count;

  // Tree builder to encoder
  logic                                   tree_enc_wr_en;
  logic                                   tree_enc_wr_set;
  table_e                                 tree_enc_wr_table;
  logic      [            8:0]            tree_enc_wr_addr;
  logic      [     CODE_W-1:0]            tree_enc_wr_code;
  logic      [CODE_BITS_W-1:0]            tree_enc_wr_bits;
  logic                                   tree_enc_valid;
  logic                                   tree_enc_ready;
  enc_desc_t                              tree_enc_desc;
  logic                                   enc_tree_set_free;
  logic                                   enc_tree_set_free_id;

  // Encoder reads of the block buffer
  logic                                   enc_blk_seq_rd_en;
  logic                                   enc_blk_seq_rd_buf;
  logic      [ SEQ_ADDR_W-1:0]            enc_blk_seq_rd_addr;
  seq_t                                   blk_enc_seq_rd_data;
  logic                                   enc_blk_byte_rd_en;
  logic                                   enc_blk_byte_rd_buf;
  logic      [ BLK_WORD_W-1:0]            enc_blk_byte_rd_addr;
  logic      [           63:0]            blk_enc_byte_rd_data;
  logic                                   enc_blk_release;
  logic                                   enc_blk_release_buf;

  // Control and decompress path
  logic                                   ctl_dec_job_valid;
  logic                                   ctl_dec_job_ready;
  logic      [      LEN_W-1:0]            ctl_dec_job_in_len;
  logic      [      LEN_W-1:0]            ctl_dec_job_out_max;
  logic                                   dec_ctl_done;
  logic      [      LEN_W-1:0]            dec_ctl_in_bytes;
  logic                                   copy_ctl_done;
  status_e                                copy_ctl_status;
  logic      [  OUT_CNT_W-1:0]            copy_ctl_out_bytes;
  logic      [           31:0]            copy_ctl_crc;

  // Decoder to copy engine
  logic                                   dec_copy_valid;
  logic                                   dec_copy_ready;
  token_t                                 dec_copy_token;
  logic                                   copy_dec_stop;

  // ==========================================================================
  // Control
  // ==========================================================================

  ade_dfl_ctl u_ctl (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .s_axil_awaddr      (s_axil_awaddr),
      .s_axil_awvalid     (s_axil_awvalid),
      .s_axil_awready     (s_axil_awready),
      .s_axil_wdata       (s_axil_wdata),
      .s_axil_wstrb       (s_axil_wstrb),
      .s_axil_wvalid      (s_axil_wvalid),
      .s_axil_wready      (s_axil_wready),
      .s_axil_bresp       (s_axil_bresp),
      .s_axil_bvalid      (s_axil_bvalid),
      .s_axil_bready      (s_axil_bready),
      .s_axil_araddr      (s_axil_araddr),
      .s_axil_arvalid     (s_axil_arvalid),
      .s_axil_arready     (s_axil_arready),
      .s_axil_rdata       (s_axil_rdata),
      .s_axil_rresp       (s_axil_rresp),
      .s_axil_rvalid      (s_axil_rvalid),
      .s_axil_rready      (s_axil_rready),
      .job_valid          (job_valid),
      .job_ready          (job_ready),
      .job_op             (job_op),
      .job_tag            (job_tag),
      .job_in_len         (job_in_len),
      .job_out_max        (job_out_max),
      .ctl_match_job_valid(ctl_match_job_valid),
      .ctl_match_job_ready(ctl_match_job_ready),
      .ctl_match_job_len  (ctl_match_job_len),
      .match_ctl_done     (match_ctl_done),
      .match_ctl_status   (match_ctl_status),
      .match_ctl_in_bytes (match_ctl_in_bytes),
      .match_ctl_crc      (match_ctl_crc),
      .enc_ctl_done       (enc_ctl_done),
      .enc_ctl_out_bytes  (enc_ctl_out_bytes),
      .ctl_dec_job_valid  (ctl_dec_job_valid),
      .ctl_dec_job_ready  (ctl_dec_job_ready),
      .ctl_dec_job_in_len (ctl_dec_job_in_len),
      .ctl_dec_job_out_max(ctl_dec_job_out_max),
      .dec_ctl_done       (dec_ctl_done),
      .dec_ctl_in_bytes   (dec_ctl_in_bytes),
      .copy_ctl_done      (copy_ctl_done),
      .copy_ctl_status    (copy_ctl_status),
      .copy_ctl_out_bytes (copy_ctl_out_bytes),
      .copy_ctl_crc       (copy_ctl_crc),
      .irq                (irq)
  );

  // ==========================================================================
  // Compress path
  // ==========================================================================

  ade_dfl_match u_match (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .ctl_match_job_valid(ctl_match_job_valid),
      .ctl_match_job_ready(ctl_match_job_ready),
      .ctl_match_job_len  (ctl_match_job_len),
      .deflate_in_tvalid  (deflate_in_tvalid),
      .deflate_in_tready  (deflate_in_tready),
      .deflate_in_tdata   (deflate_in_tdata),
      .deflate_in_tkeep   (deflate_in_tkeep),
      .deflate_in_tlast   (deflate_in_tlast),
      .match_blk_valid    (match_blk_valid),
      .match_blk_ready    (match_blk_ready),
      .match_blk_beat     (match_blk_beat),
      .match_ctl_done     (match_ctl_done),
      .match_ctl_status   (match_ctl_status),
      .match_ctl_in_bytes (match_ctl_in_bytes),
      .match_ctl_crc      (match_ctl_crc)
  );

  ade_dfl_blk u_blk (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .match_blk_valid      (match_blk_valid),
      .match_blk_ready      (match_blk_ready),
      .match_blk_beat       (match_blk_beat),
      .blk_tree_valid       (blk_tree_valid),
      .blk_tree_ready       (blk_tree_ready),
      .blk_tree_desc        (blk_tree_desc),
      .tree_blk_count_buf   (tree_blk_count_buf),
      .blk_tree_litlen_count(blk_tree_litlen_count),
      .blk_tree_dist_count  (blk_tree_dist_count),
      .enc_blk_seq_rd_en    (enc_blk_seq_rd_en),
      .enc_blk_seq_rd_buf   (enc_blk_seq_rd_buf),
      .enc_blk_seq_rd_addr  (enc_blk_seq_rd_addr),
      .blk_enc_seq_rd_data  (blk_enc_seq_rd_data),
      .enc_blk_byte_rd_en   (enc_blk_byte_rd_en),
      .enc_blk_byte_rd_buf  (enc_blk_byte_rd_buf),
      .enc_blk_byte_rd_addr (enc_blk_byte_rd_addr),
      .blk_enc_byte_rd_data (blk_enc_byte_rd_data),
      .enc_blk_release      (enc_blk_release),
      .enc_blk_release_buf  (enc_blk_release_buf)
  );

  ade_dfl_tree u_tree (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .blk_tree_valid       (blk_tree_valid),
      .blk_tree_ready       (blk_tree_ready),
      .blk_tree_desc        (blk_tree_desc),
      .tree_blk_count_buf   (tree_blk_count_buf),
      .blk_tree_litlen_count(blk_tree_litlen_count),
      .blk_tree_dist_count  (blk_tree_dist_count),
      .tree_enc_wr_en       (tree_enc_wr_en),
      .tree_enc_wr_set      (tree_enc_wr_set),
      .tree_enc_wr_table    (tree_enc_wr_table),
      .tree_enc_wr_addr     (tree_enc_wr_addr),
      .tree_enc_wr_code     (tree_enc_wr_code),
      .tree_enc_wr_bits     (tree_enc_wr_bits),
      .tree_enc_valid       (tree_enc_valid),
      .tree_enc_ready       (tree_enc_ready),
      .tree_enc_desc        (tree_enc_desc),
      .enc_tree_set_free    (enc_tree_set_free),
      .enc_tree_set_free_id (enc_tree_set_free_id)
  );

  ade_dfl_enc u_enc (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .tree_enc_wr_en      (tree_enc_wr_en),
      .tree_enc_wr_set     (tree_enc_wr_set),
      .tree_enc_wr_table   (tree_enc_wr_table),
      .tree_enc_wr_addr    (tree_enc_wr_addr),
      .tree_enc_wr_code    (tree_enc_wr_code),
      .tree_enc_wr_bits    (tree_enc_wr_bits),
      .tree_enc_valid      (tree_enc_valid),
      .tree_enc_ready      (tree_enc_ready),
      .tree_enc_desc       (tree_enc_desc),
      .enc_tree_set_free   (enc_tree_set_free),
      .enc_tree_set_free_id(enc_tree_set_free_id),
      .enc_blk_seq_rd_en   (enc_blk_seq_rd_en),
      .enc_blk_seq_rd_buf  (enc_blk_seq_rd_buf),
      .enc_blk_seq_rd_addr (enc_blk_seq_rd_addr),
      .blk_enc_seq_rd_data (blk_enc_seq_rd_data),
      .enc_blk_byte_rd_en  (enc_blk_byte_rd_en),
      .enc_blk_byte_rd_buf (enc_blk_byte_rd_buf),
      .enc_blk_byte_rd_addr(enc_blk_byte_rd_addr),
      .blk_enc_byte_rd_data(blk_enc_byte_rd_data),
      .enc_blk_release     (enc_blk_release),
      .enc_blk_release_buf (enc_blk_release_buf),
      .deflate_out_tvalid  (deflate_out_tvalid),
      .deflate_out_tready  (deflate_out_tready),
      .deflate_out_tdata   (deflate_out_tdata),
      .deflate_out_tkeep   (deflate_out_tkeep),
      .deflate_out_tlast   (deflate_out_tlast),
      .deflate_out_tuser   (deflate_out_tuser),
      .enc_ctl_done        (enc_ctl_done),
      .enc_ctl_out_bytes   (enc_ctl_out_bytes)
  );

  // ==========================================================================
  // Decompress path
  // ==========================================================================

  ade_dfl_dec u_dec (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .ctl_dec_job_valid  (ctl_dec_job_valid),
      .ctl_dec_job_ready  (ctl_dec_job_ready),
      .ctl_dec_job_in_len (ctl_dec_job_in_len),
      .ctl_dec_job_out_max(ctl_dec_job_out_max),
      .inflate_in_tvalid  (inflate_in_tvalid),
      .inflate_in_tready  (inflate_in_tready),
      .inflate_in_tdata   (inflate_in_tdata),
      .inflate_in_tkeep   (inflate_in_tkeep),
      .inflate_in_tlast   (inflate_in_tlast),
      .dec_copy_valid     (dec_copy_valid),
      .dec_copy_ready     (dec_copy_ready),
      .dec_copy_token     (dec_copy_token),
      .copy_dec_stop      (copy_dec_stop),
      .dec_ctl_done       (dec_ctl_done),
      .dec_ctl_in_bytes   (dec_ctl_in_bytes)
  );

  ade_dfl_copy u_copy (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .dec_copy_valid    (dec_copy_valid),
      .dec_copy_ready    (dec_copy_ready),
      .dec_copy_token    (dec_copy_token),
      .copy_dec_stop     (copy_dec_stop),
      .inflate_out_tvalid(inflate_out_tvalid),
      .inflate_out_tready(inflate_out_tready),
      .inflate_out_tdata (inflate_out_tdata),
      .inflate_out_tkeep (inflate_out_tkeep),
      .inflate_out_tlast (inflate_out_tlast),
      .inflate_out_tuser (inflate_out_tuser),
      .copy_ctl_done     (copy_ctl_done),
      .copy_ctl_status   (copy_ctl_status),
      .copy_ctl_out_bytes(copy_ctl_out_bytes),
      .copy_ctl_crc      (copy_ctl_crc)
  );

endmodule
