// ============================================================================
// ade_ghash_tb.sv : AES core and GHASH unit wrapped for the testbench
// ============================================================================

module ade_ghash_tb
  import ade_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       seal_slot,
    input logic       zeroize_valid,
    input logic [7:0] zeroize_ctx,

    // Requests, seal then open
    input logic         pack_valid,
    input logic [  7:0] pack_ctx,
    input logic [  3:0] pack_flags,
    input logic [  3:0] pack_hpow,
    input logic [127:0] pack_ctr,
    input logic [127:0] pack_data,
    input logic         obuf_valid,
    input logic [  7:0] obuf_ctx,
    input logic [  3:0] obuf_flags,
    input logic [  3:0] obuf_hpow,
    input logic [127:0] obuf_ctr,
    input logic [127:0] obuf_data,

    // Responses, seal then open
    output logic         seal_valid,
    output logic [  7:0] seal_ctx,
    output logic [  3:0] seal_flags,
    output logic [  3:0] seal_hpow,
    output logic         seal_kill,
    output logic [127:0] seal_dout,
    output logic [127:0] seal_din,
    output logic         open_valid,
    output logic [  7:0] open_ctx,
    output logic [  3:0] open_flags,
    output logic [  3:0] open_hpow,
    output logic         open_kill,
    output logic [127:0] open_dout,
    output logic [127:0] open_din,

    // Key setup
    input  logic         key_valid,
    output logic         key_ready,
    input  logic [  7:0] key_ctx,
    input  logic         key_size,
    input  logic [255:0] key_data,
    output logic         h_valid,
    output logic [  7:0] h_ctx,
    output logic [127:0] h_data,
    output logic         setup_done,
    output logic         sweep_done,

    // Tags, seal then open
    output logic         seal_tag_valid,
    output logic         seal_tag_kill,
    output logic [127:0] seal_tag,
    output logic         open_tag_valid,
    output logic         open_tag_kill,
    output logic [127:0] open_tag,

    // Build parameters
    output logic [7:0] cfg_num_ctx,
    output logic [7:0] cfg_aes_lat,
    output logic [7:0] cfg_tag_lat,
    output logic [7:0] cfg_lanes
);

  aes_req_t pack_req;
  aes_req_t obuf_req;
  aes_rsp_t seal_rsp;
  aes_rsp_t open_rsp;
  aes_key_t key;
  ghash_h_t hash_key;
  logic     seal_valid_int;
  logic     open_valid_int;
  tag_t     pack_tag;
  tag_t     obuf_tag;
  logic     aes_sweep_done;
  logic     ghash_sweep_done;

  // Flags are {pass, mask, last} from bit 2 down
  assign pack_req.side.ctx  = CTX_W'(pack_ctx);
  assign pack_req.side.pass = pack_flags[2];
  assign pack_req.side.mask = pack_flags[1];
  assign pack_req.side.last = pack_flags[0];
  assign pack_req.side.hpow = HPOW_W'(pack_hpow);
  assign pack_req.ctr       = pack_ctr;
  assign pack_req.data      = pack_data;

  assign obuf_req.side.ctx  = CTX_W'(obuf_ctx);
  assign obuf_req.side.pass = obuf_flags[2];
  assign obuf_req.side.mask = obuf_flags[1];
  assign obuf_req.side.last = obuf_flags[0];
  assign obuf_req.side.hpow = HPOW_W'(obuf_hpow);
  assign obuf_req.ctr       = obuf_ctr;
  assign obuf_req.data      = obuf_data;

  assign key.ctx            = CTX_W'(key_ctx);
  assign key.size           = key_size_e'(key_size);
  assign key.key            = key_data;

  ade_aes u_aes (
      .clk                  (clk),
      .rst_n                (rst_n),
      .ctl_all_seal_slot    (seal_slot),
      .ctl_all_zeroize_valid(zeroize_valid),
      .ctl_all_zeroize_ctx  (CTX_W'(zeroize_ctx)),
      .pack_aes_req_valid   (pack_valid),
      .pack_aes_req         (pack_req),
      .obuf_aes_req_valid   (obuf_valid),
      .obuf_aes_req         (obuf_req),
      .aes_seal_rsp_valid   (seal_valid_int),
      .aes_seal_rsp         (seal_rsp),
      .aes_open_rsp_valid   (open_valid_int),
      .aes_open_rsp         (open_rsp),
      .ctl_aes_key_valid    (key_valid),
      .aes_ctl_key_ready    (key_ready),
      .ctl_aes_key          (key),
      .aes_ghash_h_valid    (h_valid),
      .aes_ghash_h          (hash_key),
      .aes_ctl_sweep_done   (aes_sweep_done)
  );

  ade_ghash u_ghash (
      .clk                  (clk),
      .rst_n                (rst_n),
      .ctl_all_seal_slot    (seal_slot),
      .ctl_all_zeroize_valid(zeroize_valid),
      .ctl_all_zeroize_ctx  (CTX_W'(zeroize_ctx)),
      .aes_seal_rsp_valid   (seal_valid_int),
      .aes_seal_rsp         (seal_rsp),
      .aes_open_rsp_valid   (open_valid_int),
      .aes_open_rsp         (open_rsp),
      .aes_ghash_h_valid    (h_valid),
      .aes_ghash_h          (hash_key),
      .ghash_pack_tag_valid (seal_tag_valid),
      .ghash_pack_tag       (pack_tag),
      .ghash_obuf_tag_valid (open_tag_valid),
      .ghash_obuf_tag       (obuf_tag),
      .ghash_ctl_setup_done (setup_done),
      .ghash_ctl_sweep_done (ghash_sweep_done)
  );

  assign seal_valid    = seal_valid_int;
  assign open_valid    = open_valid_int;
  assign sweep_done    = aes_sweep_done && ghash_sweep_done;
  assign seal_tag_kill = pack_tag.kill;
  assign seal_tag      = pack_tag.tag;
  assign open_tag_kill = obuf_tag.kill;
  assign open_tag      = obuf_tag.tag;

  assign seal_ctx      = 8'(seal_rsp.side.ctx);
  assign seal_flags    = {1'b0, seal_rsp.side.pass, seal_rsp.side.mask, seal_rsp.side.last};
  assign seal_hpow     = 4'(seal_rsp.side.hpow);
  assign seal_kill     = seal_rsp.kill;
  assign seal_dout     = seal_rsp.dout;
  assign seal_din      = seal_rsp.din;

  assign open_ctx      = 8'(open_rsp.side.ctx);
  assign open_flags    = {1'b0, open_rsp.side.pass, open_rsp.side.mask, open_rsp.side.last};
  assign open_hpow     = 4'(open_rsp.side.hpow);
  assign open_kill     = open_rsp.kill;
  assign open_dout     = open_rsp.dout;
  assign open_din      = open_rsp.din;

  assign h_ctx         = 8'(hash_key.ctx);
  assign h_data        = hash_key.h;

  assign cfg_num_ctx   = 8'(NUM_CTX);
  assign cfg_aes_lat   = 8'(AES_LAT);
  assign cfg_tag_lat   = 8'(TAG_LAT);
  assign cfg_lanes     = 8'(GHASH_LANES);

endmodule
