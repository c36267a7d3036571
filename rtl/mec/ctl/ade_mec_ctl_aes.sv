// ============================================================================
// ade_mec_ctl_aes.sv : sequential AES encryption for key setup
// ============================================================================

module ade_mec_ctl_aes
  import ade_mec_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic clear,

    // Block and key
    input logic             start,
    input logic             key_256,
    input logic [KEY_W-1:0] key,
    input logic [BLK_W-1:0] block,

    // Round keys as the schedule produces them
    output logic             rk_valid,
    output logic [      3:0] rk_round,
    output logic [BLK_W-1:0] rk_key,

    output logic             busy,
    output logic             done,
    output logic [BLK_W-1:0] result
);

  localparam logic [3:0] LastRound128 = 4'd10;
  localparam logic [3:0] LastRound256 = 4'd14;

  function automatic logic [31:0] rot_word(logic [31:0] word);
    return {word[7:0], word[31:8]};
  endfunction

  function automatic logic [7:0] xtime(logic [7:0] value);
    return {value[6:0], 1'b0} ^ (value[7] ? 8'h1b : 8'h00);
  endfunction

  // ==========================================================================
  // Registers
  // ==========================================================================

  // A round takes two cycles. The sub phase runs SubBytes on the state, the
  // mix phase runs ShiftRows, MixColumns and AddRoundKey. The S-boxes are
  // idle in the mix phase, so they then substitute the key word of the next
  // round key, and the key XOR chain runs in the following sub phase.
  logic             busy_q;
  logic             done_q;
  logic             size_q;
  logic             mix_phase_q;
  logic [      3:0] round_q;
  logic [      7:0] rcon_q;
  logic [BLK_W-1:0] state_q;
  logic [BLK_W-1:0] sub_q;
  logic [BLK_W-1:0] key_cur_q;
  logic [BLK_W-1:0] key_old_q;
  logic [     31:0] temp_q;

  // ==========================================================================
  // Shared S-boxes
  // ==========================================================================

  logic             last_round;
  logic             rotate;
  logic [     31:0] key_word;
  logic [BLK_W-1:0] sbox_in;
  logic [BLK_W-1:0] sbox_out;
  logic [     31:0] temp_d;

  assign last_round = (round_q == (size_q ? LastRound256 : LastRound128));

  // AES-128 rotates and adds Rcon for every round key. AES-256 does so for
  // even round keys only, and the mix phase of round r prepares key r + 1.
  assign rotate = !size_q || round_q[0];
  assign key_word = rotate ? rot_word(key_cur_q[127:96]) : key_cur_q[127:96];
  assign sbox_in = mix_phase_q ? {96'd0, key_word} : state_q;

  ade_aes_sbox #(
      .BYTES(16)
  ) u_sbox (
      .in_bytes (sbox_in),
      .out_bytes(sbox_out)
  );

  assign temp_d = sbox_out[31:0] ^ (rotate ? {24'd0, rcon_q} : 32'd0);

  // ==========================================================================
  // Key schedule
  // ==========================================================================

  // AES-256 builds key r from key r - 2, and its key 1 is the upper key half,
  // parked in key_old_q at the start.
  logic [BLK_W-1:0] key_base;
  logic [BLK_W-1:0] key_chain;
  logic [BLK_W-1:0] key_next;

  assign key_base = size_q ? key_old_q : key_cur_q;

  always_comb begin
    key_chain[31:0]   = key_base[31:0] ^ temp_q;
    key_chain[63:32]  = key_base[63:32] ^ key_chain[31:0];
    key_chain[95:64]  = key_base[95:64] ^ key_chain[63:32];
    key_chain[127:96] = key_base[127:96] ^ key_chain[95:64];
  end

  assign key_next = (size_q && round_q == 4'd1) ? key_old_q : key_chain;

  // ==========================================================================
  // Round datapath
  // ==========================================================================

  logic [BLK_W-1:0] mix_out;

  ade_aes_mix u_mix (
      .in_state (sub_q),
      .mix_en   (!last_round),
      .out_state(mix_out)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q      <= 1'b0;
      done_q      <= 1'b0;
      size_q      <= 1'b0;
      mix_phase_q <= 1'b0;
      round_q     <= '0;
      rcon_q      <= '0;
      state_q     <= '0;
      sub_q       <= '0;
      key_cur_q   <= '0;
      key_old_q   <= '0;
      temp_q      <= '0;
    end else if (clear || done_q) begin
      busy_q      <= 1'b0;
      done_q      <= 1'b0;
      size_q      <= 1'b0;
      mix_phase_q <= 1'b0;
      round_q     <= '0;
      rcon_q      <= '0;
      state_q     <= '0;
      sub_q       <= '0;
      key_cur_q   <= '0;
      key_old_q   <= '0;
      temp_q      <= '0;
    end else if (start && !busy_q) begin
      busy_q      <= 1'b1;
      size_q      <= key_256;
      mix_phase_q <= 1'b1;
      round_q     <= '0;
      rcon_q      <= 8'h01;
      state_q     <= block ^ key[127:0];
      key_cur_q   <= key[127:0];
      key_old_q   <= key_256 ? key[255:128] : '0;
    end else if (busy_q && mix_phase_q) begin
      if (round_q != 4'd0) state_q <= mix_out ^ key_cur_q;
      if (last_round) begin
        busy_q      <= 1'b0;
        done_q      <= 1'b1;
        mix_phase_q <= 1'b0;
        round_q     <= '0;
        rcon_q      <= '0;
        sub_q       <= '0;
        key_cur_q   <= '0;
        key_old_q   <= '0;
        temp_q      <= '0;
      end else begin
        mix_phase_q <= 1'b0;
        round_q     <= round_q + 4'd1;
        temp_q      <= temp_d;
        if (rotate) rcon_q <= xtime(rcon_q);
      end
    end else if (busy_q) begin
      mix_phase_q <= 1'b1;
      sub_q       <= sbox_out;
      key_old_q   <= key_cur_q;
      key_cur_q   <= key_next;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  // Round key r is complete during the mix phase of round r
  assign rk_valid = busy_q && mix_phase_q;
  assign rk_round = round_q;
  assign rk_key   = key_cur_q;

  assign busy     = busy_q;
  assign done     = done_q;
  assign result   = state_q;

endmodule
