// ============================================================================
// ade_mec_xts_inv.sv : inverse AES pipeline for read data beats
// ============================================================================

module ade_mec_xts_inv
  import ade_mec_pkg::*;
#(
    parameter int RK_COUNT = 15
) (
    input logic clk,
    input logic rst_n,

    input logic clear,
    input logic key_256_in,

    input logic [RK_COUNT-1:0][BLK_W-1:0] k1_keys,

    // Accepted cipher beat
    input logic       cipher_valid,
    input ctx_block_t cipher,

    // Tweak reads: whitening, then the output
    output logic [1:0][ TAG_W-1:0] tweak_tag,
    output logic [1:0][BEAT_W-1:0] tweak_beat,
    input  logic [1:0][ BLK_W-1:0] tweak_value,

    output logic       plain_valid,
    output ctx_block_t plain
);

  localparam int ROUNDS = RK_COUNT - 1;
  localparam int LAST_OF_128 = 10;
  localparam int FIRST_OF_128 = ROUNDS - LAST_OF_128 + 1;

  typedef struct packed {
    logic [CTX_W-1:0]  ctx;
    logic [BEAT_W-1:0] beat;
  } side_t;

  localparam int SIDE_W = $bits(side_t);

  // The key size changes only while no block is in flight
  logic key_256;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_256 <= 1'b0;
    end else if (key_256 != key_256_in) begin
      key_256 <= key_256_in;
    end
  end

  // ==========================================================================
  // Stage 0: tweak and last round key
  // ==========================================================================

  // The whitened block lands in the register of its entry position: the
  // long one for AES-256 (position 1) or the short one for AES-128
  // (position 5). An empty register holds zero, so position 5 takes the OR
  // of the short register and position 4, and no key size select lies in
  // front of its S-box.
  logic              white_take;
  logic  [BLK_W-1:0] white_key;
  side_t             white_side;
  logic  [BLK_W-1:0] white_state;
  logic              long_valid_q;
  side_t             long_side_q;
  logic  [BLK_W-1:0] long_state_q;
  logic              short_valid_q;
  side_t             short_side_q;
  logic  [BLK_W-1:0] short_state_q;
  logic              long_take;
  logic              short_take;
  logic              long_load;
  logic              short_load;

  assign tweak_tag[0]  = cipher.ctx[TAG_W-1:0];
  assign tweak_beat[0] = cipher.beat;
  assign white_key     = key_256 ? k1_keys[ROUNDS] : k1_keys[LAST_OF_128];
  assign white_side    = side_t'{cipher.ctx, cipher.beat};
  assign white_state   = cipher.block ^ tweak_value[0] ^ white_key;

  assign white_take    = cipher_valid && !clear;
  assign long_take     = white_take && key_256;
  assign short_take    = white_take && !key_256;
  assign long_load     = long_take || long_valid_q || clear;
  assign short_load    = short_take || short_valid_q || clear;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      long_valid_q <= 1'b0;
      long_side_q  <= '0;
      long_state_q <= '0;
    end else if (long_load) begin
      long_valid_q <= long_take;
      long_side_q  <= long_take ? white_side : '0;
      long_state_q <= long_take ? white_state : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      short_valid_q <= 1'b0;
      short_side_q  <= '0;
      short_state_q <= '0;
    end else if (short_load) begin
      short_valid_q <= short_take;
      short_side_q  <= short_take ? white_side : '0;
      short_state_q <= short_take ? white_state : '0;
    end
  end

  // ==========================================================================
  // Rounds
  // ==========================================================================

  // Position p uses K1 round key 14 - p at both key sizes. AES-256 blocks
  // enter at position 1, AES-128 blocks at position 5.
  logic [ROUNDS:0]             round_valid;
  logic [ROUNDS:0][SIDE_W-1:0] round_side;
  logic [ROUNDS:0][ BLK_W-1:0] round_state;

  assign round_valid[0] = long_valid_q;
  assign round_side[0]  = long_side_q;
  assign round_state[0] = long_state_q;

  for (genvar position = 1; position <= ROUNDS; position++) begin : g_round
    logic              enter;
    logic [SIDE_W-1:0] enter_side;
    logic [ BLK_W-1:0] enter_state;

    if (position == FIRST_OF_128) begin : g_entry
      assign enter       = round_valid[position-1] || short_valid_q;
      assign enter_side  = round_side[position-1] | short_side_q;
      assign enter_state = round_state[position-1] | short_state_q;
    end else begin : g_chain
      assign enter       = round_valid[position-1];
      assign enter_side  = round_side[position-1];
      assign enter_state = round_state[position-1];
    end

    ade_mec_xts_iround #(
        .SIDE_W(SIDE_W)
    ) u_round (
        .clk      (clk),
        .rst_n    (rst_n),
        .clear    (clear),
        .mix_en   (position != ROUNDS),
        .round_key(k1_keys[ROUNDS-position]),
        .in_valid (enter),
        .in_side  (enter_side),
        .in_state (enter_state),
        .out_valid(round_valid[position]),
        .out_side (round_side[position]),
        .out_state(round_state[position])
    );
  end

  // ==========================================================================
  // Output: tweak XOR
  // ==========================================================================

  side_t fin_side;
  logic  fin_take;
  logic  out_load;

  assign fin_side      = side_t'(round_side[ROUNDS]);
  assign tweak_tag[1]  = fin_side.ctx[TAG_W-1:0];
  assign tweak_beat[1] = fin_side.beat;

  assign fin_take      = round_valid[ROUNDS] && !clear;
  assign out_load      = round_valid[ROUNDS] || plain_valid || clear;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plain_valid <= 1'b0;
      plain       <= '0;
    end else if (out_load) begin
      plain_valid <= fin_take;
      plain <= fin_take ? ctx_block_t
'{fin_side.ctx, fin_side.beat, round_state[ROUNDS] ^ tweak_value[1]}
      : '0;
    end
  end

endmodule
