// ============================================================================
// ade_mec_req_pkg.sv : request unit job blocks and memory addresses
// ============================================================================

package ade_mec_req_pkg;

  import ade_mec_pkg::*;

  localparam int INDEX_W = 32;

  // Tweak input: the line index as a 16-byte little-endian value
  function automatic logic [BLK_W-1:0] tweak_block(logic [LINE_W-1:0] line);
    return BLK_W'(line);
  endfunction

  // J0: counter (7 bytes), kind 0, line index (4 bytes), then 00 00 00 01
  function automatic logic [BLK_W-1:0] j0_block(logic [LINE_W-1:0] line, logic [CTR_W-1:0] counter);
    return {8'h01, 16'h0000, 8'h00, INDEX_W'(line), 8'h00, counter};
  endfunction

  // Both bases are 4 KiB aligned, so only address bits 39:12 take a carry
  function automatic logic [MADDR_W-1:0] data_addr(logic [BASE_W-1:0] base,
                                                   logic [LINE_W-1:0] line);
    return {base + BASE_W'(line[LINE_W-1:6]), line[5:0], 6'd0};
  endfunction

  // The MAC of line i sits at META_BASE + 8i. The address is sent unrounded
  // and the memory port rounds it to the 16-byte beat.
  function automatic logic [MADDR_W-1:0] mac_addr(logic [BASE_W-1:0] base, logic [LINE_W-1:0] line);
    return {base + BASE_W'(line[LINE_W-1:9]), line[8:0], 3'd0};
  endfunction

  function automatic logic [DATA_W-1:0] mac_data(logic odd, logic [DATA_MAC_W-1:0] mac);
    return odd ? {mac, 64'd0} : {64'd0, mac};
  endfunction

  function automatic logic [STRB_W-1:0] mac_strb(logic odd);
    return odd ? 16'hFF00 : 16'h00FF;
  endfunction

endpackage
