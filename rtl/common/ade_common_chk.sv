// ============================================================================
// ade_common_chk.sv : assertions for the FIFO and skid wrappers
// ============================================================================

module ade_common_chk #(
    parameter int WIDTH       = 8,
    parameter int DEPTH       = 4,
    parameter int COUNT_W     = $clog2(DEPTH + 1),
    parameter int PTR_W       = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    parameter bit CHECK_COUNT = 1'b1
) (
    input logic               clk,
    input logic               rst_n,
    input logic               in_valid,
    input logic               in_ready,
    input logic [  WIDTH-1:0] in_data,
    input logic               out_valid,
    input logic               out_ready,
    input logic [  WIDTH-1:0] out_data,
    input logic [COUNT_W-1:0] count,
    input logic [  PTR_W-1:0] wr_ptr_q,
    input logic [  PTR_W-1:0] rd_ptr_q
);

  // ==========================================================================
  // Handshakes
  // ==========================================================================

  // A producer that drops or changes a stalled beat loses it, which for a
  // FIFO written without looking at in_ready is an overflow.
  a_in_hold :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    in_valid && !in_ready |=> in_valid && $stable(
      in_data
  ));

  a_out_hold :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ));

  // ==========================================================================
  // Occupancy
  // ==========================================================================

  if (CHECK_COUNT) begin : g_count

    logic push;
    logic pop;

    assign push = in_valid && in_ready;
    assign pop  = out_valid && out_ready;

    a_count_range :
    assert property (@(posedge clk) disable iff (!rst_n) count <= COUNT_W'(DEPTH));

    a_no_push_full :
    assert property (@(posedge clk) disable iff (!rst_n) push |-> count < COUNT_W'(DEPTH));

    a_no_pop_empty :
    assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> count != '0);

    // The read of a depth that is not a power of two has spare indices that
    // return zero, so a pointer that reached one would lose data silently.
    a_wr_ptr_range :
    assert property (@(posedge clk) disable iff (!rst_n) int'(wr_ptr_q) < DEPTH);

    a_rd_ptr_range :
    assert property (@(posedge clk) disable iff (!rst_n) int'(rd_ptr_q) < DEPTH);

    a_count_step :
    assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> count == $past(
        count
    ) + COUNT_W'($past(
        push
    )) - COUNT_W'($past(
        pop
    )));

  end

endmodule

bind ade_fifo ade_common_chk #(
    .WIDTH      (WIDTH),
    .DEPTH      (DEPTH),
    .CHECK_COUNT(1'b1)
) u_chk (.*);

bind ade_skid ade_common_chk #(
    .WIDTH      (WIDTH),
    .DEPTH      (1),
    .CHECK_COUNT(1'b0)
) u_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .count    (1'b0),
    .wr_ptr_q (1'b0),
    .rd_ptr_q (1'b0)
);
