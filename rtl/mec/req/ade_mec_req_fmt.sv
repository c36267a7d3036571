// ============================================================================
// ade_mec_req_fmt.sv : job blocks, memory addresses and the MAC beat
// ============================================================================

module ade_mec_req_fmt
  import ade_mec_pkg::*;
(
    input logic [    BASE_W-1:0] data_base,
    input logic [    BASE_W-1:0] meta_base,
    input logic [    LINE_W-1:0] line,
    input logic [     CTR_W-1:0] counter,
    input logic [DATA_MAC_W-1:0] mac,

    output logic [  BLK_W-1:0] tweak_block,
    output logic [  BLK_W-1:0] j0_block,
    output logic [MADDR_W-1:0] data_addr,
    output logic [MADDR_W-1:0] mac_addr,
    output logic [ DATA_W-1:0] mac_data,
    output logic [ STRB_W-1:0] mac_strb
);

  localparam int INDEX_W = 32;

  // ==========================================================================
  // Cipher jobs
  // ==========================================================================

  // Tweak input: the line index as a 16-byte little-endian value
  assign tweak_block = BLK_W'(line);

  // J0: counter (7 bytes), kind 0, line index (4 bytes), then 00 00 00 01
  assign j0_block = {8'h01, 16'h0000, 8'h00, INDEX_W'(line), 8'h00, counter};

  // ==========================================================================
  // Addresses
  // ==========================================================================

  // Both bases are 4 KiB aligned, so only address bits 39:12 take a carry.
  // The MAC of line i sits at META_BASE + 8i, read as the 16-byte beat
  // holding it.
  assign data_addr = {data_base + BASE_W'(line[LINE_W-1:6]), line[5:0], 6'd0};
  assign mac_addr = {meta_base + BASE_W'(line[LINE_W-1:9]), line[8:1], 4'd0};

  // ==========================================================================
  // MAC beat
  // ==========================================================================

  assign mac_data = line[0] ? {mac, 64'd0} : {64'd0, mac};
  assign mac_strb = line[0] ? 16'hFF00 : 16'h00FF;

endmodule
