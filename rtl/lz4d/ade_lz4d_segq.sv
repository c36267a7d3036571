// ============================================================================
// ade_lz4d_segq.sv : segment queue, two pushes and three pops
// ============================================================================

module ade_lz4d_segq
  import ade_pkg::*;
  import ade_lz4d_pkg::*;
#(
    parameter int DEPTH = 8
) (
    input logic clk,
    input logic rst_n,
    input logic ctl_segq_clear,

    // Pushes from the parser, in order, either may be idle
    input  logic parse_segq_push0_valid,
    input  seg_t parse_segq_push0,
    input  logic parse_segq_push1_valid,
    input  seg_t parse_segq_push1,
    output logic segq_parse_room,

    // Three oldest entries for the copy engine
    output logic       segq_copy_head0_valid,
    output seg_t       segq_copy_head0,
    output logic       segq_copy_head1_valid,
    output seg_t       segq_copy_head1,
    output logic       segq_copy_head2_valid,
    output seg_t       segq_copy_head2,
    input  logic [1:0] copy_segq_pop,

    output logic [$clog2(DEPTH+1)-1:0] segq_count
);

  localparam int CNT_W = $clog2(DEPTH + 1);

  // Entries shift towards entry 0 on a pop, so the heads come from flops
  seg_t             entry_q          [DEPTH];
  logic [CNT_W-1:0] count_q;
  logic [CNT_W-1:0] kept;
  logic [      1:0] push_count;
  seg_t             write_first_data;

  assign push_count       = 2'(parse_segq_push0_valid) + 2'(parse_segq_push1_valid);
  assign write_first_data = parse_segq_push0_valid ? parse_segq_push0 : parse_segq_push1;
  assign kept             = count_q - CNT_W'(copy_segq_pop);

  always_ff @(posedge clk) begin
    for (int k = 0; k < DEPTH; k++) begin
      if (CNT_W'(k) < kept) begin
        for (int pop = 1; pop < 4; pop++) begin
          if ((copy_segq_pop == 2'(pop)) && (k + pop < DEPTH)) entry_q[k] <= entry_q[k+pop];
        end
      end else if ((CNT_W'(k) == kept) && (push_count != 2'd0)) begin
        entry_q[k] <= write_first_data;
      end else if ((CNT_W'(k) == kept + CNT_W'(1)) && (push_count == 2'd2)) begin
        entry_q[k] <= parse_segq_push1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (ctl_segq_clear) begin
      count_q <= '0;
    end else begin
      count_q <= kept + CNT_W'(push_count);
    end
  end

  // Heads
  assign segq_parse_room       = (count_q <= CNT_W'(DEPTH - 2));
  assign segq_copy_head0_valid = (count_q >= CNT_W'(1));
  assign segq_copy_head1_valid = (count_q >= CNT_W'(2));
  assign segq_copy_head2_valid = (count_q >= CNT_W'(3));
  assign segq_copy_head0       = entry_q[0];
  assign segq_copy_head1       = entry_q[1];
  assign segq_copy_head2       = entry_q[2];
  assign segq_count            = count_q;

endmodule
