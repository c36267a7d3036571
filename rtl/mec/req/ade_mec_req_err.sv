// ============================================================================
// ade_mec_req_err.sv : request errors onto the one error port
// ============================================================================

module ade_mec_req_err
  import ade_mec_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // No error is raised while locked or zeroizing
    input logic quiet,

    // Read response decided with an error
    input  logic                   rd_valid,
    input  err_code_e              rd_code,
    input  logic      [LINE_W-1:0] rd_line,
    output logic                   rd_busy,

    // B decided with an error
    input  logic                   wr_valid,
    input  err_code_e              wr_code,
    input  logic      [LINE_W-1:0] wr_line,
    output logic                   wr_busy,

    // Failed memory write
    input  logic              mw_valid,
    input  logic [LINE_W-1:0] mw_line,
    output logic              mw_take,

    output logic       err_valid,
    output err_event_t err
);

  // Each source keeps one event. Of the events waiting in a cycle the lowest
  // code goes first, and a read goes before a write of the same code.
  logic                   rd_pend_q;
  err_code_e              rd_code_q;
  logic      [LINE_W-1:0] rd_line_q;
  logic                   wr_pend_q;
  err_code_e              wr_code_q;
  logic      [LINE_W-1:0] wr_line_q;

  logic                   pick_rd;
  logic                   pick_wr;
  logic                   pick_mw;

  assign rd_busy = rd_pend_q;
  assign wr_busy = wr_pend_q;

  // ==========================================================================
  // Choice
  // ==========================================================================

  always_comb begin
    pick_rd = 1'b0;
    pick_wr = 1'b0;
    pick_mw = 1'b0;
    if (!quiet) begin
      if (rd_pend_q && (!wr_pend_q || (rd_code_q <= wr_code_q)) &&
          (!mw_valid || (rd_code_q <= ERR_MEM_WRITE))) begin
        pick_rd = 1'b1;
      end else if (wr_pend_q && (!mw_valid || (wr_code_q <= ERR_MEM_WRITE))) begin
        pick_wr = 1'b1;
      end else if (mw_valid) begin
        pick_mw = 1'b1;
      end
    end
  end

  assign mw_take = pick_mw;

  // ==========================================================================
  // Pending events
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_pend_q <= 1'b0;
      wr_pend_q <= 1'b0;
    end else if (quiet) begin
      rd_pend_q <= 1'b0;
      wr_pend_q <= 1'b0;
    end else begin
      if (rd_valid && !rd_pend_q) rd_pend_q <= 1'b1;
      else if (pick_rd) rd_pend_q <= 1'b0;
      if (wr_valid && !wr_pend_q) wr_pend_q <= 1'b1;
      else if (pick_wr) wr_pend_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_valid && !rd_pend_q) begin
      rd_code_q <= rd_code;
      rd_line_q <= rd_line;
    end
    if (wr_valid && !wr_pend_q) begin
      wr_code_q <= wr_code;
      wr_line_q <= wr_line;
    end
  end

  // ==========================================================================
  // Output
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_valid <= 1'b0;
      err       <= '0;
    end else begin
      err_valid <= pick_rd || pick_wr || pick_mw;
      err.node  <= 1'b0;
      err.level <= '0;
      if (pick_rd) begin
        err.code  <= rd_code_q;
        err.index <= rd_line_q;
      end else if (pick_wr) begin
        err.code  <= wr_code_q;
        err.index <= wr_line_q;
      end else if (pick_mw) begin
        err.code  <= ERR_MEM_WRITE;
        err.index <= mw_line;
      end
    end
  end

endmodule
