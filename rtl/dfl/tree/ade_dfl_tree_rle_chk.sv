// ============================================================================
// ade_dfl_tree_rle_chk.sv : run-length coder assertions, bound into the coder
// ============================================================================

module ade_dfl_tree_rle_chk
  import ade_dfl_pkg::*;
#(
    parameter int RLE_W = 9
) (
    input logic clk,
    input logic rst_n,

    input logic             len_valid,
    input logic             flush,
    input logic [      1:0] emit_count,
    input logic [      3:0] queue_kept,
    input logic             queue_pop,
    input logic [RLE_W-1:0] rle_count_q
);

  localparam int SLOTS = 8;
  localparam int RLE_DEPTH = LITLEN_SYMS + DIST_SYMS;

  a_len_or_flush :
  assert property (@(posedge clk) disable iff (!rst_n) !(len_valid && flush));

  a_queue_room :
  assert property (
    @(posedge clk) disable iff (!rst_n) 5'(queue_kept) + 5'(emit_count) <= 5'(SLOTS)
  );

  a_store_room :
  assert property (
    @(posedge clk) disable iff (!rst_n) queue_pop |-> rle_count_q < RLE_W'(RLE_DEPTH)
  );

endmodule

bind ade_dfl_tree_rle ade_dfl_tree_rle_chk #(.RLE_W(RLE_W)) u_chk (.*);
