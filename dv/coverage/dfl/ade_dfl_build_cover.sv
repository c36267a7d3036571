// ============================================================================
// ade_dfl_build_cover.sv : code construction cover points per builder
// ============================================================================

module ade_dfl_build_cover #(
    parameter int NUM_W = 10
) (
    input logic clk,
    input logic rst_n,

    input logic [      2:0] phase_q,
    input logic [NUM_W-1:0] used_q,
    input logic [NUM_W-1:0] overflow_q,
    input logic             fix_found,
    input logic             fix_batch,
    input logic             fix_pair,
    input logic [      1:0] fix_follow
);

  // Phase codes of the builder
  localparam logic [2:0] PH_FEW = 3'd2;
  localparam logic [2:0] PH_FIX = 3'd5;

  logic fix_step;

  assign fix_step = (phase_q == PH_FIX) && (overflow_q != '0) && fix_found;

  // ==========================================================================
  // Fewer than two used symbols
  // ==========================================================================

  cc_code_no_symbol :
  cover property (@(posedge clk) disable iff (!rst_n) (phase_q == PH_FEW) && (used_q == '0));

  cc_code_one_symbol :
  cover property (@(posedge clk) disable iff (!rst_n)
    (phase_q == PH_FEW) && (used_q == NUM_W'(1)));

  // ==========================================================================
  // Length limit steps
  // ==========================================================================

  cc_limit_step_batch :
  cover property (@(posedge clk) disable iff (!rst_n) fix_step && fix_batch);

  cc_limit_step_pair :
  cover property (@(posedge clk) disable iff (!rst_n) fix_step && fix_pair && (fix_follow == 2'd0));

  cc_limit_step_pair_one :
  cover property (@(posedge clk) disable iff (!rst_n) fix_step && fix_pair && (fix_follow == 2'd1));

  cc_limit_step_pair_two :
  cover property (@(posedge clk) disable iff (!rst_n) fix_step && fix_pair && (fix_follow == 2'd2));

  cc_limit_step_single :
  cover property (@(posedge clk) disable iff (!rst_n) fix_step && !fix_batch && !fix_pair);

endmodule
