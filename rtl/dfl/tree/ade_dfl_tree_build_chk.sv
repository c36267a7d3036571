// ============================================================================
// ade_dfl_tree_build_chk.sv : code builder assertions, bound into each builder
// ============================================================================

module ade_dfl_tree_build_chk #(
    parameter int SYMS  = 286,
    parameter int LIMIT = 15,
    parameter int SYM_W = 9,
    parameter int LEN_W = 4,
    parameter int NUM_W = 10,
    parameter int NODES = 143
) (
    input logic clk,
    input logic rst_n,

    input logic [2:0] phase_q,
    input logic       scan_valid,
    input logic       walk_valid,
    input logic       done,

    input logic [ SYMS-1:0] leaf_valid_q,
    input logic [NODES-1:0] node_valid_q,
    input logic [      1:0] node_take,
    input logic [SYM_W-1:0] level_left_q,
    input logic [SYM_W-1:0] rank_next_q,
    input logic [NUM_W-1:0] used_q,
    input logic [NUM_W-1:0] overflow_q,
    input logic             fix_found,
    input logic [LEN_W-1:0] code_step_q,
    input logic [NUM_W-1:0] bl_count_q  [LIMIT+1]
);

  // Phase codes of the builder
  localparam logic [2:0] PH_SCAN = 3'd1;
  localparam logic [2:0] PH_MERGE = 3'd3;
  localparam logic [2:0] PH_DEPTH = 3'd4;
  localparam logic [2:0] PH_FIX = 3'd5;
  localparam logic [2:0] PH_CODES = 3'd6;

  logic [LIMIT:0] kraft_sum;

  always_comb begin
    kraft_sum = '0;
    for (int k = 1; k <= LIMIT; k++)
    kraft_sum = kraft_sum + ((LIMIT + 1)'(bl_count_q[k]) << (LIMIT - k));
  end

  // ==========================================================================
  // Sequencing
  // ==========================================================================

  a_scan_phase :
  assert property (@(posedge clk) disable iff (!rst_n) scan_valid |-> phase_q == PH_SCAN);

  a_walk_done :
  assert property (@(posedge clk) disable iff (!rst_n) walk_valid |-> done);

  // ==========================================================================
  // Queues
  // ==========================================================================

  a_leaf_prefix :
  assert property (@(posedge clk) disable iff (!rst_n) (leaf_valid_q & (leaf_valid_q + 1'b1)) == '0);

  a_node_prefix :
  assert property (@(posedge clk) disable iff (!rst_n) (node_valid_q & (node_valid_q + 1'b1)) == '0);

  // A live node covers two leaves at least, so the node queue never fills
  a_node_room :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    phase_q == PH_MERGE && node_valid_q[NODES-1] |-> node_take != '0
  );

  a_depth_level :
  assert property (@(posedge clk) disable iff (!rst_n) phase_q == PH_DEPTH |-> level_left_q != '0);

  a_ranks :
  assert property (
    @(posedge clk) disable iff (!rst_n) phase_q == PH_DEPTH |-> NUM_W'(rank_next_q) == used_q
  );

  // ==========================================================================
  // Lengths
  // ==========================================================================

  a_fix_found :
  assert property (
    @(posedge clk) disable iff (!rst_n) phase_q == PH_FIX && overflow_q != '0 |-> fix_found
  );

  // Every code is complete, which zlib's inflate needs
  a_kraft :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    phase_q == PH_CODES && code_step_q == LEN_W'(1) |->
      kraft_sum == (LIMIT + 1)'(1) << LIMIT
  );

endmodule

bind ade_dfl_tree_build ade_dfl_tree_build_chk #(
    .SYMS (SYMS),
    .LIMIT(LIMIT),
    .SYM_W(SYM_W),
    .LEN_W(LEN_W),
    .NUM_W(SYM_W + 1),
    .NODES(SYMS / 2)
) u_chk (
    .phase_q(3'(phase_q)),
    .*
);
