// ============================================================================
// ade_ghash_mul.sv : pipelined GF(2^128) multiplier for GHASH
// ============================================================================

module ade_ghash_mul (
    input logic clk,
    input logic rst_n,

    input logic         in_valid,
    input logic [127:0] in_a,
    input logic [127:0] in_b,

    output logic [127:0] out_product
);

  localparam int GROUPS = 4;
  localparam int ROWS = 128 / GROUPS;
  localparam int PART_W = 128 + ROWS - 1;

  // ==========================================================================
  // Stage 1: partial products
  // ==========================================================================

  logic [PART_W-1:0] part_d[GROUPS];
  logic [PART_W-1:0] part_q[GROUPS];

  always_comb begin
    for (int group = 0; group < GROUPS; group++) begin
      part_d[group] = '0;
      for (int row = 0; row < ROWS; row++) begin
        part_d[group] ^= (PART_W'(in_b) << row) & {PART_W{in_a[group*ROWS+row]}};
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int group = 0; group < GROUPS; group++) part_q[group] <= '0;
    end else begin
      for (int group = 0; group < GROUPS; group++) begin
        part_q[group] <= in_valid ? part_d[group] : '0;
      end
    end
  end

  // ==========================================================================
  // Stage 2: combine and reduce by x^128 + x^7 + x^2 + x + 1
  // ==========================================================================

  logic [254:0] full;
  logic [126:0] high;
  logic [133:0] fold;
  logic [  5:0] carry;

  always_comb begin
    full = '0;
    for (int group = 0; group < GROUPS; group++) begin
      full ^= 255'(part_q[group]) << (group * ROWS);
    end
  end

  // Bit i of every operand holds the coefficient of x^i. The product is
  // combinational from the partial-product registers and is registered where
  // it is used. The first fold leaves six bits above x^127, which fold again.
  assign high = full[254:128];
  assign fold  = 134'(full[127:0]) ^ 134'(high) ^ (134'(high) << 1) ^ (134'(high) << 2) ^
      (134'(high) << 7);
  assign carry = fold[133:128];

  assign out_product = fold[127:0] ^ 128'(carry) ^ (128'(carry) << 1) ^ (128'(carry) << 2) ^
      (128'(carry) << 7);

endmodule
