// ============================================================================
// tb_lz4d.sv : flat-port wrapper around the decompressor
// ============================================================================

module tb_lz4d
  import ade_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic             zeroize_valid,
    input logic [CTX_W-1:0] zeroize_ctx,

    input  logic                 rel_valid,
    output logic                 rel_ready,
    input  logic [    CTX_W-1:0] rel_ctx,
    input  logic [JOB_TAG_W-1:0] rel_tag,
    input  logic [          3:0] rel_err,
    input  logic                 rel_buf,
    input  logic [         15:0] rel_inner_len,
    input  logic [          7:0] rel_flag,
    input  logic [BKT_LEN_W-1:0] rel_payload_len,

    output logic                  rd_valid,
    output logic                  rd_buf,
    output logic [REC_ADDR_W-5:0] rd_addr,
    input  logic [     BLK_W-1:0] rd_data,
    output logic                  free_valid,
    output logic                  free_buf,

    output logic                 cpl_valid,
    output logic                 cpl_op,
    output logic [    CTX_W-1:0] cpl_ctx,
    output logic [JOB_TAG_W-1:0] cpl_tag,
    output logic [          3:0] cpl_err,
    output logic [         15:0] cpl_len,

    output logic        out_tvalid,
    input  logic        out_tready,
    output logic [63:0] out_tdata,
    output logic [ 7:0] out_tkeep,
    output logic        out_tlast,
    output logic        out_tuser
);

  open_rel_t rel;
  cpl_t      cpl;

  // Struct packing
  always_comb begin
    rel             = '0;
    rel.ctx         = rel_ctx;
    rel.tag         = rel_tag;
    rel.err         = err_e'(rel_err);
    rel.buf_sel     = rel_buf;
    rel.inner_len   = rel_inner_len;
    rel.flag        = rel_flag;
    rel.payload_len = rel_payload_len;
  end

  assign cpl_op  = cpl.op;
  assign cpl_ctx = cpl.ctx;
  assign cpl_tag = cpl.tag;
  assign cpl_err = cpl.err;
  assign cpl_len = cpl.len;

  ade_lz4d u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .ctl_all_zeroize_valid(zeroize_valid),
      .ctl_all_zeroize_ctx  (zeroize_ctx),
      .obuf_lz4d_rel_valid  (rel_valid),
      .lz4d_obuf_rel_ready  (rel_ready),
      .obuf_lz4d_rel        (rel),
      .lz4d_obuf_rd_valid   (rd_valid),
      .lz4d_obuf_rd_buf     (rd_buf),
      .lz4d_obuf_rd_addr    (rd_addr),
      .obuf_lz4d_rd_data    (rd_data),
      .lz4d_obuf_free_valid (free_valid),
      .lz4d_obuf_free_buf   (free_buf),
      .lz4d_ctl_cpl_valid   (cpl_valid),
      .lz4d_ctl_cpl         (cpl),
      .open_out_tvalid      (out_tvalid),
      .open_out_tready      (out_tready),
      .open_out_tdata       (out_tdata),
      .open_out_tkeep       (out_tkeep),
      .open_out_tlast       (out_tlast),
      .open_out_tuser       (out_tuser)
  );

endmodule
