// ============================================================================
// ade_aes_round.sv : one AES round in two pipeline stages
// ============================================================================

module ade_aes_round
  import ade_pkg::*;
#(
    parameter int ROUND = 1
) (
    input logic clk,
    input logic rst_n,

    input logic             zeroize_valid,
    input logic [CTX_W-1:0] zeroize_ctx,

    // Block entering SubBytes
    input logic                  in_valid,
    input logic                  in_seal,
    input logic                  in_kill,
    input key_size_e             in_size,
    input blk_side_t             in_side,
    input logic      [BLK_W-1:0] in_state,
    input logic      [BLK_W-1:0] in_whiten_key,

    // Key of this round, from its read register
    input logic [BLK_W-1:0] round_key,

    // Block between SubBytes and MixColumns
    output logic      mid_valid,
    output logic      mid_kill,
    output key_size_e mid_size,
    output blk_side_t mid_side,

    // Block leaving the round
    output logic                  out_valid,
    output logic                  out_seal,
    output logic                  out_kill,
    output key_size_e             out_size,
    output blk_side_t             out_side,
    output logic      [BLK_W-1:0] out_state
);

  // ==========================================================================
  // Round position
  // ==========================================================================

  // Rounds past the tenth run only for AES-256, and AES-128 blocks pass them unchanged.
  localparam bit ExtraRound = (ROUND > 10);
  localparam bit LastOf128 = (ROUND == 10);
  localparam bit LastOf256 = (ROUND == 14);

  logic             mid_seal;
  logic [BLK_W-1:0] mid_state_q;

  // ==========================================================================
  // Stage A: SubBytes
  // ==========================================================================

  logic             in_active;
  logic             in_kill_now;
  logic [BLK_W-1:0] sub_in;
  logic [BLK_W-1:0] sub_out;
  logic [BLK_W-1:0] mid_state_d;

  // A block zeroized in this cycle is marked now and its state is cleared by
  // the next stage, so the zeroize compare drives no wide gating.
  assign in_kill_now = in_kill || (zeroize_valid && in_valid && in_side.ctx == zeroize_ctx);
  assign in_active = in_valid && !in_kill;
  assign sub_in = in_state ^ in_whiten_key;

  ade_aes_sbox #(
      .BYTES(16)
  ) u_sbox (
      .in_bytes (sub_in),
      .out_bytes(sub_out)
  );

  always_comb begin
    mid_state_d = '0;
    if (in_active) begin
      if (ExtraRound && in_size == KEY_128) mid_state_d = in_state;
      else mid_state_d = sub_out;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mid_valid   <= 1'b0;
      mid_seal    <= 1'b0;
      mid_kill    <= 1'b0;
      mid_size    <= KEY_128;
      mid_side    <= '0;
      mid_state_q <= '0;
    end else begin
      mid_valid   <= in_valid;
      mid_seal    <= in_seal;
      mid_kill    <= in_valid && in_kill_now;
      mid_size    <= in_valid ? in_size : KEY_128;
      mid_side    <= in_valid ? in_side : '0;
      mid_state_q <= mid_state_d;
    end
  end

  // ==========================================================================
  // Stage B: ShiftRows, MixColumns, AddRoundKey
  // ==========================================================================

  logic             mid_kill_now;
  logic             mid_active;
  logic             mix_en;
  logic [BLK_W-1:0] mix_out;
  logic [BLK_W-1:0] out_state_d;

  assign mid_kill_now = mid_kill || (zeroize_valid && mid_valid && mid_side.ctx == zeroize_ctx);
  assign mid_active = mid_valid && !mid_kill;
  assign mix_en = !(LastOf256 || (LastOf128 && mid_size == KEY_128));

  ade_aes_mix u_mix (
      .in_state (mid_state_q),
      .mix_en   (mix_en),
      .out_state(mix_out)
  );

  always_comb begin
    out_state_d = '0;
    if (mid_active) begin
      if (ExtraRound && mid_size == KEY_128) out_state_d = mid_state_q;
      else out_state_d = mix_out ^ round_key;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_seal  <= 1'b0;
      out_kill  <= 1'b0;
      out_size  <= KEY_128;
      out_side  <= '0;
      out_state <= '0;
    end else begin
      out_valid <= mid_valid;
      out_seal  <= mid_seal;
      out_kill  <= mid_valid && mid_kill_now;
      out_size  <= mid_valid ? mid_size : KEY_128;
      out_side  <= mid_valid ? mid_side : '0;
      out_state <= out_state_d;
    end
  end

endmodule
