// ============================================================================
// ade_mec_xts_iround.sv : inverse AES round in two pipeline stages
// ============================================================================

module ade_mec_xts_iround
  import ade_mec_pkg::*;
#(
    parameter int SIDE_W = 8
) (
    input logic clk,
    input logic rst_n,

    input logic clear,
    input logic mix_en,

    // K1 round key of this round
    input logic [BLK_W-1:0] round_key,

    // Block entering InvShiftRows
    input logic              in_valid,
    input logic [SIDE_W-1:0] in_side,
    input logic [ BLK_W-1:0] in_state,

    // Block leaving InvMixColumns
    output logic              out_valid,
    output logic [SIDE_W-1:0] out_side,
    output logic [ BLK_W-1:0] out_state
);

  // ==========================================================================
  // Stage A: InvShiftRows, InvSubBytes
  // ==========================================================================

  logic              mid_valid_q;
  logic [SIDE_W-1:0] mid_side_q;
  logic [ BLK_W-1:0] mid_state_q;
  logic [ BLK_W-1:0] shifted;
  logic [ BLK_W-1:0] sub_out;
  logic              mid_load;
  logic              mid_take;

  // InvShiftRows moves byte (row, col) to (row, col + row)
  for (genvar col = 0; col < 4; col++) begin : g_shift_col
    for (genvar row = 0; row < 4; row++) begin : g_shift_row
      assign shifted[8*(row+4*((col+row)%4))+:8] = in_state[8*(row+4*col)+:8];
    end
  end

  ade_mec_xts_isbox #(
      .BYTES(16)
  ) u_isbox (
      .in_bytes (shifted),
      .out_bytes(sub_out)
  );

  assign mid_take = in_valid && !clear;
  assign mid_load = in_valid || mid_valid_q || clear;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mid_valid_q <= 1'b0;
      mid_side_q  <= '0;
      mid_state_q <= '0;
    end else if (mid_load) begin
      mid_valid_q <= mid_take;
      mid_side_q  <= mid_take ? in_side : '0;
      mid_state_q <= mid_take ? sub_out : '0;
    end
  end

  // ==========================================================================
  // Stage B: AddRoundKey, InvMixColumns
  // ==========================================================================

  logic [BLK_W-1:0] mix_out;
  logic             out_load;
  logic             out_take;

  ade_mec_xts_imix u_imix (
      .in_state (mid_state_q),
      .round_key(round_key),
      .mix_en   (mix_en),
      .out_state(mix_out)
  );

  assign out_take = mid_valid_q && !clear;
  assign out_load = mid_valid_q || out_valid || clear;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_side  <= '0;
      out_state <= '0;
    end else if (out_load) begin
      out_valid <= out_take;
      out_side  <= out_take ? mid_side_q : '0;
      out_state <= out_take ? mix_out : '0;
    end
  end

endmodule
