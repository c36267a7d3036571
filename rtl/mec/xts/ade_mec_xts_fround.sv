// ============================================================================
// ade_mec_xts_fround.sv : forward AES round in two pipeline stages
// ============================================================================

module ade_mec_xts_fround
  import ade_mec_pkg::*;
#(
    parameter int SIDE_W = 8
) (
    input logic clk,
    input logic rst_n,

    input logic clear,
    input logic mix_en,

    // Round keys of this round
    input logic [BLK_W-1:0] key_k1,
    input logic [BLK_W-1:0] key_k2,
    input logic [BLK_W-1:0] key_km,

    // Block entering SubBytes
    input logic                 in_valid,
    input rk_sel_e              in_key,
    input logic    [SIDE_W-1:0] in_side,
    input logic    [ BLK_W-1:0] in_state,

    // Block leaving AddRoundKey
    output logic                 out_valid,
    output rk_sel_e              out_key,
    output logic    [SIDE_W-1:0] out_side,
    output logic    [ BLK_W-1:0] out_state
);

  // A stage loads when a block enters or leaves it, so a block's state does
  // not stay behind in an idle stage.

  // ==========================================================================
  // Stage A: SubBytes
  // ==========================================================================

  logic                 mid_valid_q;
  rk_sel_e              mid_key_q;
  logic    [SIDE_W-1:0] mid_side_q;
  logic    [ BLK_W-1:0] mid_state_q;
  logic    [ BLK_W-1:0] sub_out;
  logic                 mid_load;
  logic                 mid_take;

  ade_aes_sbox #(
      .BYTES(16)
  ) u_sbox (
      .in_bytes (in_state),
      .out_bytes(sub_out)
  );

  assign mid_take = in_valid && !clear;
  assign mid_load = in_valid || mid_valid_q || clear;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mid_valid_q <= 1'b0;
      mid_key_q   <= RK_K1;
      mid_side_q  <= '0;
      mid_state_q <= '0;
    end else if (mid_load) begin
      mid_valid_q <= mid_take;
      mid_key_q   <= mid_take ? in_key : RK_K1;
      mid_side_q  <= mid_take ? in_side : '0;
      mid_state_q <= mid_take ? sub_out : '0;
    end
  end

  // ==========================================================================
  // Stage B: ShiftRows, MixColumns, AddRoundKey
  // ==========================================================================

  logic [BLK_W-1:0] mix_out;
  logic [BLK_W-1:0] round_key;
  logic             out_load;
  logic             out_take;

  ade_aes_mix u_mix (
      .in_state (mid_state_q),
      .mix_en   (mix_en),
      .out_state(mix_out)
  );

  always_comb begin
    case (mid_key_q)
      RK_K2:   round_key = key_k2;
      RK_KM:   round_key = key_km;
      default: round_key = key_k1;
    endcase
  end

  assign out_take = mid_valid_q && !clear;
  assign out_load = mid_valid_q || out_valid || clear;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_key   <= RK_K1;
      out_side  <= '0;
      out_state <= '0;
    end else if (out_load) begin
      out_valid <= out_take;
      out_key   <= out_take ? mid_key_q : RK_K1;
      out_side  <= out_take ? mid_side_q : '0;
      out_state <= out_take ? mix_out ^ round_key : '0;
    end
  end

endmodule
