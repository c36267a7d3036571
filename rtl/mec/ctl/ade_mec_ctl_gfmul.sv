// ============================================================================
// ade_mec_ctl_gfmul.sv : digit-serial GHASH multiplier for key setup
// ============================================================================

module ade_mec_ctl_gfmul
  import ade_mec_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic clear,

    // Operands and product as GCM byte strings, byte n at bits 8n+7:8n
    input logic             start,
    input logic [BLK_W-1:0] x,
    input logic [BLK_W-1:0] y,

    output logic             busy,
    output logic             done,
    output logic [BLK_W-1:0] product
);

  localparam int DIGIT_W = 16;
  localparam int STEPS = BLK_W / DIGIT_W;
  localparam int STEP_W = $clog2(STEPS);
  localparam logic [BLK_W-1:0] PolyR = {8'he1, 120'd0};

  // ==========================================================================
  // GCM bit order
  // ==========================================================================

  // The datapath holds a block as GCM writes it, byte 0 leftmost, so bit
  // 127 - d is the coefficient of x^d and a multiply by x is a right shift.
  function automatic logic [BLK_W-1:0] swap_bytes(logic [BLK_W-1:0] value);
    logic [BLK_W-1:0] swapped;
    for (int byte_idx = 0; byte_idx < BLK_W / 8; byte_idx++) begin
      swapped[BLK_W-1-8*byte_idx-:8] = value[8*byte_idx+:8];
    end
    return swapped;
  endfunction

  // value times x^shift. The bits shifted out never reach the reduction
  // bits again for shifts up to 120, so each one folds in once.
  function automatic logic [BLK_W-1:0] mul_xn(logic [BLK_W-1:0] value, int shift);
    logic [BLK_W-1:0] folded;
    folded = value >> shift;
    for (int bit_idx = 0; bit_idx < shift; bit_idx++) begin
      if (value[bit_idx]) folded ^= PolyR >> (shift - 1 - bit_idx);
    end
    return folded;
  endfunction

  // ==========================================================================
  // Horner step
  // ==========================================================================

  // Each step takes the DIGIT_W highest coefficients of x that are left,
  // acc = acc * x^DIGIT_W + digit * y.
  logic               busy_q;
  logic               done_q;
  logic [ STEP_W-1:0] step_q;
  logic [  BLK_W-1:0] acc_q;
  logic [  BLK_W-1:0] x_q;

  logic [  BLK_W-1:0] y_gcm;
  logic [  BLK_W-1:0] acc_next;
  logic [  BLK_W-1:0] y_shifted[DIGIT_W];
  logic [DIGIT_W-1:0] digit;

  assign y_gcm = swap_bytes(y);
  assign digit = x_q[DIGIT_W-1:0];

  always_comb begin
    for (int term = 0; term < DIGIT_W; term++) y_shifted[term] = mul_xn(y_gcm, term);
  end

  always_comb begin
    acc_next = mul_xn(acc_q, DIGIT_W);
    for (int term = 0; term < DIGIT_W; term++) begin
      if (digit[DIGIT_W-1-term]) acc_next ^= y_shifted[term];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      done_q <= 1'b0;
      step_q <= '0;
      acc_q  <= '0;
      x_q    <= '0;
    end else if (clear) begin
      busy_q <= 1'b0;
      done_q <= 1'b0;
      step_q <= '0;
      acc_q  <= '0;
      x_q    <= '0;
    end else if (start && !busy_q) begin
      busy_q <= 1'b1;
      done_q <= 1'b0;
      step_q <= '0;
      acc_q  <= '0;
      x_q    <= swap_bytes(x);
    end else if (busy_q) begin
      acc_q  <= acc_next;
      x_q    <= x_q >> DIGIT_W;
      step_q <= step_q + 1'b1;
      if (step_q == STEP_W'(STEPS - 1)) begin
        busy_q <= 1'b0;
        done_q <= 1'b1;
      end
    end else if (done_q) begin
      done_q <= 1'b0;
      acc_q  <= '0;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign busy    = busy_q;
  assign done    = done_q;
  assign product = swap_bytes(acc_q);

endmodule
