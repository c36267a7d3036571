// ============================================================================
// ade_dfl_tree_walk.sv : tree builder walk over both alphabets
// ============================================================================

module ade_dfl_tree_walk
  import ade_dfl_pkg::*;
  import ade_dfl_tree_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input state_e              state,
    input logic   [ SYM_W-1:0] index,
    input logic   [DSYM_W-1:0] dist_index,
    input logic                build_start,
    input logic                replay,

    // Counts two cycles after their index
    input logic [CNT_W-1:0] lit_count,
    input logic [CNT_W-1:0] dist_count,

    // Builders
    input  logic              lit_done,
    input  logic              dist_done,
    input  logic [ SYM_W-1:0] lit_top,
    input  logic [DSYM_W-1:0] dist_top,
    output logic              lit_walk,
    output logic              dist_walk,
    input  logic [       3:0] lit_len,
    input  logic [       3:0] dist_len,
    input  logic [      14:0] lit_code,
    input  logic [      14:0] dist_code,

    // Lengths and codes in walk order
    output logic             walk_out_valid,
    output logic             walk_out_dist,
    output logic [SYM_W-1:0] walk_out_sym,
    output logic [      3:0] walk_len,
    output logic [     14:0] walk_code,
    output logic             walk_last,

    // Run-length coder
    output logic rle_len_valid,
    output logic rle_flush,

    output logic [SIZE_W-1:0] dyn_acc,
    output logic [       9:0] hlit,
    output logic [       5:0] hdist
);

  logic              walk1_valid_q;
  logic              walk1_dist_q;
  logic [ SYM_W-1:0] walk1_sym_q;
  logic              walk2_valid_q;
  logic              walk2_dist_q;
  logic [ SYM_W-1:0] walk2_sym_q;
  logic [ CNT_W-1:0] walk2_count_q;
  logic              walk_mid_valid_q;
  logic              walk_mid_dist_q;
  logic [ SYM_W-1:0] walk_mid_sym_q;
  logic              walk_prod_valid_q;
  logic [SIZE_W-1:0] walk_prod_q;
  logic [SIZE_W-1:0] dyn_acc_q;
  logic [       9:0] hlit_q;
  logic [       5:0] hdist_q;

  // ==========================================================================
  // Walk pipeline
  // ==========================================================================

  assign lit_walk  = (state == S_WALK) && (index < SYM_W'(LITLEN_SYMS));
  assign dist_walk = (state == S_WALK) && (index >= SYM_W'(LITLEN_SYMS));
  assign walk_last = walk2_valid_q && walk2_dist_q && (walk2_sym_q == SYM_W'(DIST_SYMS - 1));

  // The walk writes the dynamic codes before the block type is known. A
  // fixed block writes its codes over them, and a stored block leaves them.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk1_valid_q     <= 1'b0;
      walk_mid_valid_q  <= 1'b0;
      walk2_valid_q     <= 1'b0;
      walk_prod_valid_q <= 1'b0;
    end else begin
      walk1_valid_q     <= (state == S_WALK);
      walk_mid_valid_q  <= walk1_valid_q;
      walk2_valid_q     <= walk_mid_valid_q;
      walk_prod_valid_q <= walk2_valid_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk1_dist_q    <= 1'b0;
      walk1_sym_q     <= '0;
      walk_mid_dist_q <= 1'b0;
      walk_mid_sym_q  <= '0;
      walk2_dist_q    <= 1'b0;
      walk2_sym_q     <= '0;
    end else begin
      walk1_dist_q    <= dist_walk;
      walk1_sym_q     <= dist_walk ? SYM_W'(dist_index) : index;
      walk_mid_dist_q <= walk1_dist_q;
      walk_mid_sym_q  <= walk1_sym_q;
      walk2_dist_q    <= walk_mid_dist_q;
      walk2_sym_q     <= walk_mid_sym_q;
    end
  end

  // ==========================================================================
  // Dynamic data size
  // ==========================================================================

  always_ff @(posedge clk) begin
    walk2_count_q <= walk_mid_dist_q ? dist_count : lit_count;
    walk_prod_q   <= SIZE_W'(walk2_count_q) * SIZE_W'(walk_len);
    if (build_start) begin
      dyn_acc_q <= '0;
    end else if (walk_prod_valid_q && !replay) begin
      dyn_acc_q <= dyn_acc_q + walk_prod_q;
    end
  end

  assign walk_len  = walk2_dist_q ? dist_len : lit_len;
  assign walk_code = walk2_dist_q ? dist_code : lit_code;

  // ==========================================================================
  // Sent lengths
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hlit_q  <= 10'd257;
      hdist_q <= 6'd1;
    end else begin
      if (lit_done) hlit_q <= (lit_top < SYM_W'(256)) ? 10'd257 : 10'(lit_top) + 1'b1;
      if (dist_done) hdist_q <= 6'(dist_top) + 1'b1;
    end
  end

  assign rle_len_valid = walk2_valid_q &&
      (walk2_dist_q ? (6'(walk2_sym_q) < hdist_q) : (10'(walk2_sym_q) < hlit_q));
  assign rle_flush = (state == S_RLE_FLUSH);

  assign walk_out_valid = walk2_valid_q;
  assign walk_out_dist = walk2_dist_q;
  assign walk_out_sym = walk2_sym_q;
  assign dyn_acc = dyn_acc_q;
  assign hlit = hlit_q;
  assign hdist = hdist_q;

endmodule
