// ============================================================================
// ade_dfl_ctl_cplq.sv : completion queue with two push ports
// ============================================================================

module ade_dfl_ctl_cplq
  import ade_dfl_pkg::*;
#(
    parameter int DEPTH   = CPL_DEPTH,
    parameter int COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic cmp_valid,
    input cpl_t cmp_cpl,
    input logic dec_valid,
    input cpl_t dec_cpl,

    input  logic               pop,
    output logic               head_valid,
    output cpl_t               head,
    output logic [COUNT_W-1:0] count
);

  localparam int PTR_W = $clog2(DEPTH);

  // ==========================================================================
  // Pointers
  // ==========================================================================

  logic [  PTR_W-1:0] rd_ptr_q;
  logic [  PTR_W-1:0] wr_ptr_q;
  logic [  PTR_W-1:0] wr_ptr_second;
  logic [COUNT_W-1:0] count_q;
  logic [        1:0] push_count;

  function automatic logic [PTR_W-1:0] ptr_next(logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  assign wr_ptr_second = ptr_next(wr_ptr_q);
  assign push_count    = {1'b0, cmp_valid} + {1'b0, dec_valid};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_ptr_q <= '0;
      wr_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (pop) rd_ptr_q <= ptr_next(rd_ptr_q);
      if (push_count == 2'd1) wr_ptr_q <= wr_ptr_second;
      if (push_count == 2'd2) wr_ptr_q <= ptr_next(wr_ptr_second);
      if ((push_count != 2'd0) || pop) begin
        count_q <= count_q + COUNT_W'(push_count) - COUNT_W'(pop);
      end
    end
  end

  assign count = count_q;

  // ==========================================================================
  // Entries
  // ==========================================================================

  // The compress completion takes the first free entry when both arrive
  cpl_t entries[DEPTH];

  for (genvar i = 0; i < DEPTH; i++) begin : g_entry
    cpl_t entry_q;
    logic cmp_write;
    logic dec_write;

    assign cmp_write = cmp_valid && (wr_ptr_q == PTR_W'(i));
    assign dec_write = dec_valid &&
        (cmp_valid ? (wr_ptr_second == PTR_W'(i)) : (wr_ptr_q == PTR_W'(i)));

    always_ff @(posedge clk) begin
      if (cmp_write) begin
        entry_q <= cmp_cpl;
      end else if (dec_write) begin
        entry_q <= dec_cpl;
      end
    end

    assign entries[i] = entry_q;
  end

  // ==========================================================================
  // Head
  // ==========================================================================

  assign head_valid = (count_q != '0);
  assign head       = entries[rd_ptr_q];

endmodule
