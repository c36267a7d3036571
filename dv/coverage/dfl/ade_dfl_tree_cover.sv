// ============================================================================
// ade_dfl_tree_cover.sv : block type tie cover points
// ============================================================================

module ade_dfl_tree_cover #(
    parameter int SIZE_W = 20
) (
    input logic clk,
    input logic rst_n,

    input logic              choose,
    input logic [SIZE_W-1:0] stored_bits_q,
    input logic [SIZE_W-1:0] fixed_bits_q,
    input logic [SIZE_W-1:0] dyn_bits
);

  // Each tie is taken only where the tied sizes are also the smallest
  cc_tie_stored_fixed :
  cover property (@(posedge clk) disable iff (!rst_n)
    choose && (stored_bits_q == fixed_bits_q) && (stored_bits_q <= dyn_bits));

  cc_tie_stored_dynamic :
  cover property (@(posedge clk) disable iff (!rst_n)
    choose && (stored_bits_q == dyn_bits) && (stored_bits_q <= fixed_bits_q));

  cc_tie_fixed_dynamic :
  cover property (@(posedge clk) disable iff (!rst_n)
    choose && (fixed_bits_q == dyn_bits) && (fixed_bits_q < stored_bits_q));

endmodule
