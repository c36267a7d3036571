// ============================================================================
// ade_ctl_cplq.sv : completion queue with two push ports
// ============================================================================

module ade_ctl_cplq
  import ade_pkg::*;
#(
    parameter int DEPTH = CPL_DEPTH
) (
    input logic clk,
    input logic rst_n,

    input logic                 seal_valid,
    input cpl_t                 seal_cpl,
    input logic [JOB_CTX_W-1:0] seal_ctx,
    input logic                 open_valid,
    input cpl_t                 open_cpl,
    input logic [JOB_CTX_W-1:0] open_ctx,

    input  logic                       pop,
    output logic                       head_valid,
    output cpl_t                       head,
    output logic [      JOB_CTX_W-1:0] head_ctx,
    output logic [$clog2(DEPTH+1)-1:0] count
);

  localparam int PTR_W = $clog2(DEPTH);
  localparam int CNT_W = $clog2(DEPTH + 1);

  // ==========================================================================
  // Pointers
  // ==========================================================================

  logic [PTR_W-1:0] rd_ptr_q;
  logic [PTR_W-1:0] wr_ptr_q;
  logic [PTR_W-1:0] wr_ptr_second;
  logic [CNT_W-1:0] count_q;
  logic [      1:0] push_count;

  function automatic logic [PTR_W-1:0] ptr_next(logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  assign wr_ptr_second = ptr_next(wr_ptr_q);
  assign push_count    = {1'b0, seal_valid} + {1'b0, open_valid};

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
        count_q <= count_q + CNT_W'(push_count) - CNT_W'(pop);
      end
    end
  end

  assign count = count_q;

  // ==========================================================================
  // Entries
  // ==========================================================================

  // The seal completion takes the first free slot when both arrive together
  cpl_t                 entries    [DEPTH];
  logic [JOB_CTX_W-1:0] entries_ctx[DEPTH];

  for (genvar i = 0; i < DEPTH; i++) begin : g_entry
    cpl_t                 entry_q;
    logic [JOB_CTX_W-1:0] entry_ctx_q;
    logic                 seal_write;
    logic                 open_write;

    assign seal_write = seal_valid && (wr_ptr_q == PTR_W'(i));
    assign open_write = open_valid &&
                        (seal_valid ? (wr_ptr_second == PTR_W'(i)) : (wr_ptr_q == PTR_W'(i)));

    always_ff @(posedge clk) begin
      if (seal_write) begin
        entry_q     <= seal_cpl;
        entry_ctx_q <= seal_ctx;
      end else if (open_write) begin
        entry_q     <= open_cpl;
        entry_ctx_q <= open_ctx;
      end
    end

    assign entries[i]     = entry_q;
    assign entries_ctx[i] = entry_ctx_q;
  end

  // ==========================================================================
  // Head
  // ==========================================================================

  assign head_valid = (count_q != '0);
  assign head       = entries[rd_ptr_q];
  assign head_ctx   = entries_ctx[rd_ptr_q];

endmodule
