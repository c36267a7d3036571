// ============================================================================
// ade_mec_xts_imix.sv : AES AddRoundKey and optional InvMixColumns
// ============================================================================

module ade_mec_xts_imix (
    input  logic [127:0] in_state,
    input  logic [127:0] round_key,
    input  logic         mix_en,
    output logic [127:0] out_state
);

  logic [127:0] keyed;
  logic [127:0] mixed;

  function automatic logic [7:0] xtime(logic [7:0] value);
    return {value[6:0], 1'b0} ^ (value[7] ? 8'h1b : 8'h00);
  endfunction

  assign keyed = in_state ^ round_key;

  // InvMixColumns, each column times {0e, 0b, 0d, 09}
  for (genvar col = 0; col < 4; col++) begin : g_mix_col
    logic [3:0][7:0] a;
    logic [3:0][7:0] a2;
    logic [3:0][7:0] a4;
    logic [3:0][7:0] a8;
    logic [3:0][7:0] a9;
    logic [3:0][7:0] a11;
    logic [3:0][7:0] a13;
    logic [3:0][7:0] a14;

    for (genvar row = 0; row < 4; row++) begin : g_row
      assign a[row]   = keyed[32*col+8*row+:8];
      assign a2[row]  = xtime(a[row]);
      assign a4[row]  = xtime(a2[row]);
      assign a8[row]  = xtime(a4[row]);
      assign a9[row]  = a8[row] ^ a[row];
      assign a11[row] = a8[row] ^ a2[row] ^ a[row];
      assign a13[row] = a8[row] ^ a4[row] ^ a[row];
      assign a14[row] = a8[row] ^ a4[row] ^ a2[row];
    end

    assign mixed[32*col+:8]    = a14[0] ^ a11[1] ^ a13[2] ^ a9[3];
    assign mixed[32*col+8+:8]  = a9[0] ^ a14[1] ^ a11[2] ^ a13[3];
    assign mixed[32*col+16+:8] = a13[0] ^ a9[1] ^ a14[2] ^ a11[3];
    assign mixed[32*col+24+:8] = a11[0] ^ a13[1] ^ a9[2] ^ a14[3];
  end

  assign out_state = mix_en ? mixed : keyed;

endmodule
