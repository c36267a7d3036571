// ============================================================================
// tb_dfl_tree.sv : flat-port wrapper around the tree builder
// ============================================================================

module tb_dfl_tree
  import ade_dfl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                         blk_tree_valid,
    output logic                         blk_tree_ready,
    input  logic                         blk_desc_buffer,
    input  logic                         blk_desc_final,
    input  logic                         blk_desc_abort,
    input  logic [        BLK_LEN_W-1:0] blk_desc_bytes,
    input  logic [        SEQ_CNT_W-1:0] blk_desc_seq_count,
    output logic                         tree_blk_count_buf,
    input  logic [LITLEN_SYMS*CNT_W-1:0] litlen_count_flat,
    input  logic [  DIST_SYMS*CNT_W-1:0] dist_count_flat,

    output logic                   tree_enc_wr_en,
    output logic                   tree_enc_wr_set,
    output logic [            1:0] tree_enc_wr_table,
    output logic [            8:0] tree_enc_wr_addr,
    output logic [     CODE_W-1:0] tree_enc_wr_code,
    output logic [CODE_BITS_W-1:0] tree_enc_wr_bits,

    output logic                 tree_enc_valid,
    input  logic                 tree_enc_ready,
    output logic                 enc_desc_set,
    output logic                 enc_desc_buffer,
    output logic [          1:0] enc_desc_btype,
    output logic                 enc_desc_final,
    output logic                 enc_desc_abort,
    output logic [BLK_LEN_W-1:0] enc_desc_bytes,
    output logic [SEQ_CNT_W-1:0] enc_desc_seq_count,
    output logic [ HDR_ADDR_W:0] enc_desc_hdr_count,

    input logic enc_tree_set_free,
    input logic enc_tree_set_free_id,

    // Length-limit phase of each code builder
    output logic lit_limit,
    output logic dist_limit,
    output logic clen_limit
);

  localparam logic [2:0] PH_FIX = 3'd5;

  blk_desc_t                              blk_tree_desc;
  enc_desc_t                              tree_enc_desc;
  table_e                                 tree_enc_wr_table_e;
  logic      [LITLEN_SYMS-1:0][CNT_W-1:0] blk_tree_litlen_count;
  logic      [  DIST_SYMS-1:0][CNT_W-1:0] blk_tree_dist_count;

  // Struct packing
  always_comb begin
    blk_tree_desc           = '0;
    blk_tree_desc.buffer    = blk_desc_buffer;
    blk_tree_desc.final_blk = blk_desc_final;
    blk_tree_desc.abort     = blk_desc_abort;
    blk_tree_desc.bytes     = blk_desc_bytes;
    blk_tree_desc.seq_count = blk_desc_seq_count;
  end

  assign blk_tree_litlen_count = litlen_count_flat;
  assign blk_tree_dist_count   = dist_count_flat;

  ade_dfl_tree u_tree (
      .clk                  (clk),
      .rst_n                (rst_n),
      .blk_tree_valid       (blk_tree_valid),
      .blk_tree_ready       (blk_tree_ready),
      .blk_tree_desc        (blk_tree_desc),
      .tree_blk_count_buf   (tree_blk_count_buf),
      .blk_tree_litlen_count(blk_tree_litlen_count),
      .blk_tree_dist_count  (blk_tree_dist_count),
      .tree_enc_wr_en       (tree_enc_wr_en),
      .tree_enc_wr_set      (tree_enc_wr_set),
      .tree_enc_wr_table    (tree_enc_wr_table_e),
      .tree_enc_wr_addr     (tree_enc_wr_addr),
      .tree_enc_wr_code     (tree_enc_wr_code),
      .tree_enc_wr_bits     (tree_enc_wr_bits),
      .tree_enc_valid       (tree_enc_valid),
      .tree_enc_ready       (tree_enc_ready),
      .tree_enc_desc        (tree_enc_desc),
      .enc_tree_set_free    (enc_tree_set_free),
      .enc_tree_set_free_id (enc_tree_set_free_id)
  );

  assign lit_limit  = 3'(u_tree.u_lit.phase_q) == PH_FIX;
  assign dist_limit = 3'(u_tree.u_dist.phase_q) == PH_FIX;
  assign clen_limit = 3'(u_tree.u_clen.u_build.phase_q) == PH_FIX;

  // Struct unpacking
  assign tree_enc_wr_table  = tree_enc_wr_table_e;
  assign enc_desc_set       = tree_enc_desc.set;
  assign enc_desc_buffer    = tree_enc_desc.buffer;
  assign enc_desc_btype     = tree_enc_desc.btype;
  assign enc_desc_final     = tree_enc_desc.final_blk;
  assign enc_desc_abort     = tree_enc_desc.abort;
  assign enc_desc_bytes     = tree_enc_desc.bytes;
  assign enc_desc_seq_count = tree_enc_desc.seq_count;
  assign enc_desc_hdr_count = tree_enc_desc.hdr_count;

endmodule
