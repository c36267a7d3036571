// ============================================================================
// ade_dfl_copy_cover.sv : copy engine distance and limit cover points
// ============================================================================

module ade_dfl_copy_cover
  import ade_dfl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic              load,
    input logic              is_lit,
    input logic              is_match,
    input logic              dist_bad,
    input logic              len_over,
    input logic              lit_over,
    input logic [DIST_W-1:0] match_dist
);

  logic match_copied;

  assign match_copied = load && is_match && !dist_bad && !len_over;

  // ==========================================================================
  // Distances
  // ==========================================================================

  cc_distance_1 :
  cover property (@(posedge clk) disable iff (!rst_n) match_copied && (match_dist == 16'd1));

  cc_distance_2 :
  cover property (@(posedge clk) disable iff (!rst_n) match_copied && (match_dist == 16'd2));

  cc_distance_3 :
  cover property (@(posedge clk) disable iff (!rst_n) match_copied && (match_dist == 16'd3));

  cc_distance_4 :
  cover property (@(posedge clk) disable iff (!rst_n) match_copied && (match_dist == 16'd4));

  cc_distance_5 :
  cover property (@(posedge clk) disable iff (!rst_n) match_copied && (match_dist == 16'd5));

  cc_distance_6 :
  cover property (@(posedge clk) disable iff (!rst_n) match_copied && (match_dist == 16'd6));

  cc_distance_7 :
  cover property (@(posedge clk) disable iff (!rst_n) match_copied && (match_dist == 16'd7));

  cc_distance_window :
  cover property (@(posedge clk) disable iff (!rst_n)
    match_copied && (32'(match_dist) == INF_WINDOW));

  // ==========================================================================
  // Output limit
  // ==========================================================================

  cc_literal_cut_by_limit :
  cover property (@(posedge clk) disable iff (!rst_n) load && is_lit && lit_over);

  cc_match_cut_by_limit :
  cover property (@(posedge clk) disable iff (!rst_n) load && is_match && !dist_bad && len_over);

endmodule
