// ============================================================================
// ade_aes_hcalc.sv : iterative AES datapath for the hash key
// ============================================================================

module ade_aes_hcalc
  import ade_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                  clear,
    input logic                  step_valid,
    input logic      [      3:0] step,
    input logic                  phase,
    input key_size_e             size,
    input logic      [BLK_W-1:0] round_key,

    output logic [BLK_W-1:0] h
);

  logic             active;
  logic             last_round;
  logic [BLK_W-1:0] sub_out;
  logic [BLK_W-1:0] mix_out;

  // ==========================================================================
  // Round of the zero block
  // ==========================================================================

  assign active = (size == KEY_256) || step <= 4'd10;
  assign last_round = (step == 4'd14) || (step == 4'd10 && size == KEY_128);

  ade_aes_sbox #(
      .BYTES(16)
  ) u_sbox (
      .in_bytes (h),
      .out_bytes(sub_out)
  );

  ade_aes_mix u_mix (
      .in_state (h),
      .mix_en   (!last_round),
      .out_state(mix_out)
  );

  // Step 0 loads 0 ^ rk0. Every later step spends one cycle on SubBytes and
  // one on the rest of the round.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      h <= '0;
    end else if (clear) begin
      h <= '0;
    end else if (step_valid && active) begin
      if (step == 4'd0) begin
        if (!phase) h <= round_key;
      end else if (!phase) begin
        h <= sub_out;
      end else begin
        h <= mix_out ^ round_key;
      end
    end
  end

endmodule
