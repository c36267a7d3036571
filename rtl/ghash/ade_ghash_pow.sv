// ============================================================================
// ade_ghash_pow.sv : serial computation of the hash key powers
// ============================================================================

module ade_ghash_pow
  import ade_pkg::*;
#(
    parameter int LANES  = GHASH_LANES,
    parameter int LANE_W = (LANES > 1) ? $clog2(LANES) : 1
) (
    input logic clk,
    input logic rst_n,

    input logic             hold,
    input logic             zeroize_valid,
    input logic [CTX_W-1:0] zeroize_ctx,

    // Hash key in polynomial order
    input logic             h_valid,
    input logic [CTX_W-1:0] h_ctx,
    input logic [BLK_W-1:0] h_value,

    // Power write, index j holds H^(j+1)
    output logic              wr_valid,
    output logic [LANE_W-1:0] wr_index,
    output logic [ CTX_W-1:0] wr_ctx,
    output logic [ BLK_W-1:0] wr_power,

    output logic             done,
    output logic [CTX_W-1:0] done_ctx
);

  // Eight multiplier bits per cycle, so one product takes 16 cycles.
  localparam int DIGIT = 8;
  localparam int DIGITS = BLK_W / DIGIT;
  localparam int DIGIT_CNT_W = $clog2(DIGITS);

  typedef enum logic [1:0] {
    POW_IDLE  = 2'd0,
    POW_WRITE = 2'd1,
    POW_MUL   = 2'd2,
    POW_DONE  = 2'd3
  } pow_state_e;

  pow_state_e                   state_q;
  logic       [      CTX_W-1:0] ctx_q;
  logic       [     LANE_W-1:0] index_q;
  logic       [DIGIT_CNT_W-1:0] digit_q;
  logic       [      BLK_W-1:0] base_q;
  logic       [      BLK_W-1:0] cur_q;
  logic       [      BLK_W-1:0] acc_q;

  // ==========================================================================
  // Digit step: acc * x^DIGIT + digit * H
  // ==========================================================================

  logic       [      DIGIT-1:0] digit;
  logic       [BLK_W+DIGIT-1:0] wide;
  logic       [      BLK_W-1:0] acc_next;

  assign digit = cur_q[BLK_W-1-:DIGIT];

  always_comb begin
    wide = {acc_q, {DIGIT{1'b0}}};
    for (int bit_idx = 0; bit_idx < DIGIT; bit_idx++) begin
      wide ^= ((BLK_W + DIGIT)'(base_q) << bit_idx) & {(BLK_W + DIGIT) {digit[bit_idx]}};
    end
    acc_next = wide[BLK_W-1:0];
    for (int bit_idx = 0; bit_idx < DIGIT; bit_idx++) begin
      if (wide[BLK_W+bit_idx]) begin
        acc_next ^= BLK_W'(128'h87) << bit_idx;
      end
    end
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================

  logic accept;
  logic abort;
  logic last_index;
  logic last_digit;

  assign accept = h_valid && state_q == POW_IDLE && !(zeroize_valid && h_ctx == zeroize_ctx);
  assign abort = zeroize_valid && state_q != POW_IDLE && ctx_q == zeroize_ctx;
  assign last_index = 32'(index_q) == LANES - 1;
  assign last_digit = digit_q == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= POW_IDLE;
      ctx_q   <= '0;
      index_q <= '0;
      digit_q <= '0;
      base_q  <= '0;
      cur_q   <= '0;
      acc_q   <= '0;
    end else if (abort || state_q == POW_DONE) begin
      state_q <= POW_IDLE;
      ctx_q   <= '0;
      index_q <= '0;
      digit_q <= '0;
      base_q  <= '0;
      cur_q   <= '0;
      acc_q   <= '0;
    end else if (accept) begin
      state_q <= POW_WRITE;
      ctx_q   <= h_ctx;
      index_q <= '0;
      base_q  <= h_value;
      cur_q   <= h_value;
    end else if (!hold) begin
      case (state_q)
        POW_WRITE: begin
          if (last_index) begin
            state_q <= POW_DONE;
            base_q  <= '0;
            cur_q   <= '0;
          end else begin
            state_q <= POW_MUL;
            digit_q <= DIGIT_CNT_W'(DIGITS - 1);
            acc_q   <= '0;
          end
        end
        POW_MUL: begin
          if (last_digit) begin
            state_q <= POW_WRITE;
            index_q <= index_q + 1'b1;
            cur_q   <= acc_next;
            acc_q   <= '0;
          end else begin
            digit_q <= digit_q - 1'b1;
            cur_q   <= cur_q << DIGIT;
            acc_q   <= acc_next;
          end
        end
        default: begin
        end
      endcase
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign wr_valid = state_q == POW_WRITE && !hold;
  assign wr_index = index_q;
  assign wr_ctx   = ctx_q;
  assign wr_power = cur_q;

  assign done     = state_q == POW_DONE;
  assign done_ctx = ctx_q;

endmodule
