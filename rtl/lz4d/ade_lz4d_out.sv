// ============================================================================
// ade_lz4d_out.sv : open output queue and completion
// ============================================================================

module ade_lz4d_out
  import ade_pkg::*;
  import ade_lz4d_pkg::*;
#(
    parameter int DEPTH = 4
) (
    input logic clk,
    input logic rst_n,

    // Beats from the copy engine
    input  logic  copy_out_push_valid,
    input  beat_t copy_out_push,
    input  err_e  copy_out_push_err,
    output logic  out_copy_room,

    // Record fields for the completion
    input logic [    CTX_W-1:0] ctl_out_ctx,
    input logic [JOB_TAG_W-1:0] ctl_out_tag,
    input logic [REC_LEN_W-1:0] ctl_out_len,

    // Open output stream
    output logic        open_out_tvalid,
    input  logic        open_out_tready,
    output logic [63:0] open_out_tdata,
    output logic [ 7:0] open_out_tkeep,
    output logic        open_out_tlast,
    output logic        open_out_tuser,

    // Completion
    output logic lz4d_ctl_cpl_valid,
    output cpl_t lz4d_ctl_cpl
);

  localparam int PTR_W = $clog2(DEPTH);
  localparam int CNT_W = $clog2(DEPTH + 1);

  // ==========================================================================
  // Beat queue
  // ==========================================================================

  beat_t             beat_q   [DEPTH];
  logic  [PTR_W-1:0] wr_ptr_q;
  logic  [PTR_W-1:0] rd_ptr_q;
  logic  [CNT_W-1:0] count_q;
  logic              pop;
  beat_t             head;

  assign out_copy_room = (count_q < CNT_W'(DEPTH));
  assign pop           = open_out_tvalid && open_out_tready;
  assign head          = beat_q[rd_ptr_q];

  always_ff @(posedge clk) begin
    if (copy_out_push_valid) beat_q[wr_ptr_q] <= copy_out_push;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (copy_out_push_valid) wr_ptr_q <= wr_ptr_q + PTR_W'(1);
      if (pop) rd_ptr_q <= rd_ptr_q + PTR_W'(1);
      count_q <= count_q + CNT_W'(copy_out_push_valid) - CNT_W'(pop);
    end
  end

  assign open_out_tvalid = (count_q != '0);
  assign open_out_tdata  = head.data;
  assign open_out_tkeep  = head.keep;
  assign open_out_tlast  = head.last;
  assign open_out_tuser  = head.user;

  // ==========================================================================
  // Completion
  // ==========================================================================

  err_e final_err_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      final_err_q <= ERR_OK;
    end else if (copy_out_push_valid && copy_out_push.last) begin
      final_err_q <= copy_out_push_err;
    end
  end

  // The last beat leaves at least one cycle after it was queued, so the
  // captured code is always the record's own.
  always_comb begin
    lz4d_ctl_cpl_valid = pop && head.last;
    lz4d_ctl_cpl       = '0;
    lz4d_ctl_cpl.op    = OP_OPEN;
    lz4d_ctl_cpl.ctx   = ctl_out_ctx;
    lz4d_ctl_cpl.tag   = ctl_out_tag;
    lz4d_ctl_cpl.err   = final_err_q;
    lz4d_ctl_cpl.len   = (final_err_q == ERR_OK) ? JOB_LEN_W'(ctl_out_len) : '0;
  end

endmodule
