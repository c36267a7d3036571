// ============================================================================
// tb_dfl_dec.sv : flat-port wrapper around the decoder
// ============================================================================

module tb_dfl_dec
  import ade_dfl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic             ctl_dec_job_valid,
    output logic             ctl_dec_job_ready,
    input  logic [LEN_W-1:0] ctl_dec_job_in_len,
    input  logic [LEN_W-1:0] ctl_dec_job_out_max,

    input  logic        inflate_in_tvalid,
    output logic        inflate_in_tready,
    input  logic [63:0] inflate_in_tdata,
    input  logic [ 7:0] inflate_in_tkeep,
    input  logic        inflate_in_tlast,

    output logic        dec_copy_valid,
    input  logic        dec_copy_ready,
    output logic [ 1:0] dec_copy_kind,
    output logic [ 3:0] dec_copy_count,
    output logic [63:0] dec_copy_data,
    input  logic        copy_dec_stop,

    output logic             dec_ctl_done,
    output logic [LEN_W-1:0] dec_ctl_in_bytes
);

  token_t dec_copy_token;

  ade_dfl_dec u_dec (
      .clk                (clk),
      .rst_n              (rst_n),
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

  // Token fields
  assign dec_copy_kind  = dec_copy_token.kind;
  assign dec_copy_count = dec_copy_token.count;
  assign dec_copy_data  = dec_copy_token.data;

endmodule
