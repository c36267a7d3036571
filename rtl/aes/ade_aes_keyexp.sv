// ============================================================================
// ade_aes_keyexp.sv : iterative key expansion into the round-key caches
// ============================================================================

module ade_aes_keyexp
  import ade_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic enable,
    input logic hold,

    // Zeroize, one cycle after the broadcast
    input logic             zeroize_valid,
    input logic [CTX_W-1:0] zeroize_ctx,

    // Key from control
    input  logic     key_valid,
    output logic     key_ready,
    input  aes_key_t key,

    // Round-key write
    output logic             wr_valid,
    output logic [      3:0] wr_round,
    output logic [CTX_W-1:0] wr_ctx,
    output logic [BLK_W-1:0] wr_key,

    // Step of the H datapath
    output logic                  step_valid,
    output logic      [      3:0] step,
    output logic                  phase,
    output key_size_e             size,
    output logic      [BLK_W-1:0] round_key,
    output logic                  clear,

    // Setup under way, and setup finished for one cycle
    output logic                  busy,
    output logic                  done,
    output logic      [CTX_W-1:0] done_ctx,
    output key_size_e             done_size
);

  localparam logic [3:0] LastStep = 4'd14;
  localparam logic [3:0] Last128 = 4'd10;

  logic                  busy_q;
  logic                  done_q;
  logic      [CTX_W-1:0] ctx_q;
  key_size_e             size_q;
  logic      [      3:0] step_q;
  logic                  phase_q;
  logic                  rot_q;
  logic      [     31:0] last_q;
  logic      [      7:0] rcon_q;
  logic      [BLK_W-1:0] prev_q;
  logic      [BLK_W-1:0] cur_q;
  logic      [     31:0] mix_q;

  // ==========================================================================
  // Control
  // ==========================================================================

  logic                  accept;
  logic                  abort;
  logic                  advance;
  logic                  finish;

  // A key taken in the cycle of a zeroize of its context is aborted in the
  // next cycle, when the zeroize reaches this module.
  assign key_ready = enable && !busy_q && !done_q;
  assign accept = key_valid && key_ready;
  assign abort = zeroize_valid && (busy_q || done_q) && ctx_q == zeroize_ctx;
  assign advance = busy_q && !hold;
  assign finish = advance && phase_q && step_q == LastStep;

  // ==========================================================================
  // Next round key
  // ==========================================================================

  // AES-256 expands from pairs of round keys, rk[r+1] coming from rk[r-1] and
  // the last word of rk[r], with RotWord and Rcon only when r+1 is even.
  // AES-128 uses rk[r] for both. The S-box runs on last_q, rotated ahead of
  // time, in the first cycle of a step and the XOR chain in the second, so the
  // two never share a path.
  logic             rot_next;
  logic [BLK_W-1:0] base_key;
  logic [     31:0] sub_word;
  logic [     31:0] mix_word;
  logic [BLK_W-1:0] next_key;
  logic [BLK_W-1:0] step_key;

  function automatic logic [31:0] rot_word(logic [31:0] word, logic rotate);
    return rotate ? {word[7:0], word[31:8]} : word;
  endfunction

  assign base_key = (size_q == KEY_256) ? prev_q : cur_q;
  assign rot_next = (size_q == KEY_128) || !step_q[0];

  ade_aes_sbox #(
      .BYTES(4)
  ) u_sbox (
      .in_bytes (last_q),
      .out_bytes(sub_word)
  );

  assign mix_word = sub_word ^ (rot_q ? {24'h0, rcon_q} : 32'h0);

  always_comb begin
    next_key[31:0]   = base_key[31:0] ^ mix_q;
    next_key[63:32]  = base_key[63:32] ^ next_key[31:0];
    next_key[95:64]  = base_key[95:64] ^ next_key[63:32];
    next_key[127:96] = base_key[127:96] ^ next_key[95:64];
  end

  // The second AES-256 round key is the upper key half, held in prev_q.
  assign step_key = (step_q == 4'd0 && size_q == KEY_256) ? prev_q : next_key;

  // ==========================================================================
  // Setup registers
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q  <= 1'b0;
      done_q  <= 1'b0;
      ctx_q   <= '0;
      size_q  <= KEY_128;
      step_q  <= '0;
      phase_q <= 1'b0;
      rot_q   <= 1'b0;
      last_q  <= '0;
      rcon_q  <= '0;
      prev_q  <= '0;
      cur_q   <= '0;
      mix_q   <= '0;
    end else if (abort || done_q) begin
      busy_q  <= 1'b0;
      done_q  <= 1'b0;
      ctx_q   <= '0;
      size_q  <= KEY_128;
      step_q  <= '0;
      phase_q <= 1'b0;
      rot_q   <= 1'b0;
      last_q  <= '0;
      rcon_q  <= '0;
      prev_q  <= '0;
      cur_q   <= '0;
      mix_q   <= '0;
    end else if (accept) begin
      busy_q  <= 1'b1;
      ctx_q   <= key.ctx;
      size_q  <= key.size;
      step_q  <= '0;
      phase_q <= 1'b0;
      rot_q   <= key.size == KEY_128;
      last_q  <= rot_word(key.key[127:96], 1'b1);
      rcon_q  <= 8'h01;
      cur_q   <= key.key[127:0];
      prev_q  <= (key.size == KEY_256) ? key.key[255:128] : '0;
    end else if (finish) begin
      busy_q <= 1'b0;
      done_q <= 1'b1;
      prev_q <= '0;
      cur_q  <= '0;
      mix_q  <= '0;
      last_q <= '0;
      rcon_q <= '0;
    end else if (advance) begin
      phase_q <= !phase_q;
      if (!phase_q) begin
        mix_q <= mix_word;
      end else begin
        step_q <= step_q + 4'd1;
        rot_q  <= rot_next;
        last_q <= rot_word(step_key[127:96], rot_next);
        prev_q <= cur_q;
        cur_q  <= step_key;
        if (rot_q) rcon_q <= {rcon_q[6:0], 1'b0} ^ (rcon_q[7] ? 8'h1b : 8'h00);
      end
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  // Rounds 11 to 14 of an AES-128 context are written with zero.
  assign wr_valid   = advance && !phase_q;
  assign wr_round   = step_q;
  assign wr_ctx     = ctx_q;
  assign wr_key     = (size_q == KEY_128 && step_q > Last128) ? '0 : cur_q;

  assign step_valid = advance;
  assign step       = step_q;
  assign phase      = phase_q;
  assign size       = size_q;
  assign round_key  = cur_q;
  assign clear      = abort || done_q;

  assign busy       = busy_q;
  assign done       = done_q && !abort;
  assign done_ctx   = ctx_q;
  assign done_size  = size_q;

endmodule
