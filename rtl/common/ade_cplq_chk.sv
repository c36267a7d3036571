// ============================================================================
// ade_cplq_chk.sv : completion queue assertions
// ============================================================================

// The reset that disables the assertions is the design's asynchronous reset
/* verilator lint_off SYNCASYNCNET */

module ade_cplq_chk #(
    parameter int DEPTH   = 16,
    parameter int COUNT_W = $clog2(DEPTH + 1),
    parameter int PTR_W   = $clog2(DEPTH),
    parameter int PUSH_W  = 2
) (
    input logic               clk,
    input logic               rst_n,
    input logic               pop,
    input logic [ PUSH_W-1:0] push_count,
    input logic [COUNT_W-1:0] count_q,
    input logic [  PTR_W-1:0] rd_ptr_q,
    input logic [  PTR_W-1:0] wr_ptr_q
);

  // ==========================================================================
  // Occupancy
  // ==========================================================================

  // A pop frees its entry in the cycle of a push, so a full queue may take
  // one push for each pop.
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    int'(count_q) + int'(push_count) <= DEPTH + int'(pop));

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> count_q != '0);

  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 count_q == $past(
      count_q
  ) + COUNT_W'($past(
      push_count
  )) - COUNT_W'($past(
      pop
  )));

  // ==========================================================================
  // Pointers
  // ==========================================================================

  a_ptr_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    (int'(rd_ptr_q) < DEPTH) && (int'(wr_ptr_q) < DEPTH));

  a_ptr_distance :
  assert property (@(posedge clk) disable iff (!rst_n)
    int'(wr_ptr_q) == (int'(rd_ptr_q) + int'(count_q)) % DEPTH);

endmodule

bind ade_cplq ade_cplq_chk #(
    .DEPTH (DEPTH),
    .PUSH_W(PUSH_W)
) u_chk (.*);
