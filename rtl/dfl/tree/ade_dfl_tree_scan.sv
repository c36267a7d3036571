// ============================================================================
// ade_dfl_tree_scan.sv : tree builder count reads and fixed size
// ============================================================================

module ade_dfl_tree_scan
  import ade_dfl_pkg::*;
  import ade_dfl_tree_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input state_e             state,
    input logic   [SYM_W-1:0] index,
    input logic               build_start,

    // Counts of the named buffer
    input logic [LITLEN_SYMS-1:0][CNT_W-1:0] blk_tree_litlen_count,
    input logic [  DIST_SYMS-1:0][CNT_W-1:0] blk_tree_dist_count,

    // Counts two cycles after their index
    output logic [DSYM_W-1:0] dist_index,
    output logic [ CNT_W-1:0] lit_count,
    output logic [ CNT_W-1:0] dist_count,

    // Counts in symbol order for the builders
    output logic             scan_valid,
    output logic [SYM_W-1:0] scan_sym,

    output logic              scan_prod_valid,
    output logic [SIZE_W-1:0] fixed_acc,
    output logic [SIZE_W-1:0] extra_acc
);

  // Count reads
  logic [      SYM_W-1:0] lit_index;
  logic                   dist_index_ok;
  logic [LITLEN_SYMS-1:0] lit_select_q;
  logic [  DIST_SYMS-1:0] dist_select_q;
  logic [      CNT_W-1:0] lit_count_q;
  logic [      CNT_W-1:0] dist_count_q;

  // Scan pipeline
  logic                   scan_read_q;
  logic [      SYM_W-1:0] scan_read_sym_q;
  logic                   scan_valid_q;
  logic [      SYM_W-1:0] scan_sym_q;
  logic                   scan_prod_valid_q;
  logic [            3:0] lit_cost_q;
  logic [            3:0] lit_extra_q;
  logic [            4:0] dist_cost_q;
  logic [            3:0] dist_extra_q;
  logic [     SIZE_W-1:0] prod_lit_fixed_q;
  logic [     SIZE_W-1:0] prod_dist_fixed_q;
  logic [     SIZE_W-1:0] prod_lit_extra_q;
  logic [     SIZE_W-1:0] prod_dist_extra_q;
  logic [     SIZE_W-1:0] fixed_acc_q;
  logic [     SIZE_W-1:0] extra_acc_q;

  // ==========================================================================
  // Count reads
  // ==========================================================================

  always_comb begin
    lit_index     = (index < SYM_W'(LITLEN_SYMS)) ? index : '0;
    dist_index    = '0;
    dist_index_ok = 1'b0;
    if (state == S_WALK && index >= SYM_W'(LITLEN_SYMS)) begin
      dist_index    = DSYM_W'(index - SYM_W'(LITLEN_SYMS));
      dist_index_ok = 1'b1;
    end else if (state == S_SCAN && index < SYM_W'(DIST_SYMS)) begin
      dist_index    = DSYM_W'(index);
      dist_index_ok = 1'b1;
    end
  end

  // The index is decoded into a registered one-hot select a cycle ahead,
  // which keeps the decoder off the path through the count multiplexers.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lit_select_q  <= '0;
      dist_select_q <= '0;
    end else begin
      for (int s = 0; s < LITLEN_SYMS; s++) lit_select_q[s] <= (lit_index == SYM_W'(s));
      for (int s = 0; s < DIST_SYMS; s++) begin
        dist_select_q[s] <= dist_index_ok && (dist_index == DSYM_W'(s));
      end
    end
  end

  always_ff @(posedge clk) begin
    lit_count_q  <= '0;
    dist_count_q <= '0;
    for (int s = 0; s < LITLEN_SYMS; s++) begin
      if (lit_select_q[s]) lit_count_q <= blk_tree_litlen_count[s];
    end
    for (int s = 0; s < DIST_SYMS; s++) begin
      if (dist_select_q[s]) dist_count_q <= blk_tree_dist_count[s];
    end
  end

  assign lit_count  = lit_count_q;
  assign dist_count = dist_count_q;

  // ==========================================================================
  // Scan and fixed size
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_read_q       <= 1'b0;
      scan_valid_q      <= 1'b0;
      scan_prod_valid_q <= 1'b0;
    end else begin
      scan_read_q       <= (state == S_SCAN);
      scan_valid_q      <= scan_read_q;
      scan_prod_valid_q <= scan_valid_q;
    end
  end

  // Extra bits count the same in fixed and dynamic coding, so they are
  // summed once.
  always_ff @(posedge clk) begin
    scan_read_sym_q   <= index;
    scan_sym_q        <= scan_read_sym_q;
    lit_cost_q        <= lit_fixed_len(scan_read_sym_q) + lit_extra_bits(scan_read_sym_q);
    lit_extra_q       <= lit_extra_bits(scan_read_sym_q);
    dist_cost_q       <= 4'd5 + dist_extra_bits(DSYM_W'(scan_read_sym_q));
    dist_extra_q      <= dist_extra_bits(DSYM_W'(scan_read_sym_q));
    prod_lit_fixed_q  <= SIZE_W'(lit_count_q) * SIZE_W'(lit_cost_q);
    prod_lit_extra_q  <= SIZE_W'(lit_count_q) * SIZE_W'(lit_extra_q);
    prod_dist_fixed_q <= SIZE_W'(dist_count_q) * SIZE_W'(dist_cost_q);
    prod_dist_extra_q <= SIZE_W'(dist_count_q) * SIZE_W'(dist_extra_q);
    if (build_start) begin
      fixed_acc_q <= '0;
      extra_acc_q <= '0;
    end else if (scan_prod_valid_q) begin
      fixed_acc_q <= fixed_acc_q + prod_lit_fixed_q + prod_dist_fixed_q;
      extra_acc_q <= extra_acc_q + prod_lit_extra_q + prod_dist_extra_q;
    end
  end

  assign scan_valid      = scan_valid_q;
  assign scan_sym        = scan_sym_q;
  assign scan_prod_valid = scan_prod_valid_q;
  assign fixed_acc       = fixed_acc_q;
  assign extra_acc       = extra_acc_q;

endmodule
