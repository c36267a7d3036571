// ============================================================================
// ade_aes_mix.sv : AES ShiftRows and optional MixColumns
// ============================================================================

module ade_aes_mix (
    input  logic [127:0] in_state,
    input  logic         mix_en,
    output logic [127:0] out_state
);

  logic [127:0] shifted;
  logic [127:0] mixed;

  function automatic logic [7:0] xtime(logic [7:0] value);
    return {value[6:0], 1'b0} ^ (value[7] ? 8'h1b : 8'h00);
  endfunction

  // ShiftRows moves byte (row, col + row) to (row, col)
  for (genvar col = 0; col < 4; col++) begin : g_shift_col
    for (genvar row = 0; row < 4; row++) begin : g_shift_row
      assign shifted[8*(row+4*col)+:8] = in_state[8*(row+4*((col+row)%4))+:8];
    end
  end

  // MixColumns
  for (genvar col = 0; col < 4; col++) begin : g_mix_col
    logic [7:0] a0;
    logic [7:0] a1;
    logic [7:0] a2;
    logic [7:0] a3;

    assign a0 = shifted[32*col+:8];
    assign a1 = shifted[32*col+8+:8];
    assign a2 = shifted[32*col+16+:8];
    assign a3 = shifted[32*col+24+:8];

    assign mixed[32*col+:8]    = xtime(a0 ^ a1) ^ a1 ^ a2 ^ a3;
    assign mixed[32*col+8+:8]  = xtime(a1 ^ a2) ^ a2 ^ a3 ^ a0;
    assign mixed[32*col+16+:8] = xtime(a2 ^ a3) ^ a3 ^ a0 ^ a1;
    assign mixed[32*col+24+:8] = xtime(a3 ^ a0) ^ a0 ^ a1 ^ a2;
  end

  assign out_state = mix_en ? mixed : shifted;

endmodule
