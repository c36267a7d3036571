// ============================================================================
// ade_mec_req_err.sv : request errors onto the control port
// ============================================================================

module ade_mec_req_err
  import ade_mec_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Nothing is raised during a zeroize or in LOCKED
    input logic quiet,
    input logic failmode,

    // Read response decided with an error
    input  logic                    rd_valid,
    input  err_code_e               rd_code,
    input  logic                    rd_node,
    input  logic      [LEVEL_W-1:0] rd_level,
    input  logic      [ LINE_W-1:0] rd_line,
    output logic                    rd_busy,

    // B decided with an error
    input  logic                    wr_valid,
    input  err_code_e               wr_code,
    input  logic                    wr_node,
    input  logic      [LEVEL_W-1:0] wr_level,
    input  logic      [ LINE_W-1:0] wr_line,
    output logic                    wr_busy,

    // Failed memory write
    input  logic              mw_valid,
    input  logic [LINE_W-1:0] mw_line,
    output logic              mw_take,

    output logic       err_valid,
    output err_event_t err
);

  typedef struct packed {
    err_code_e          code;
    logic               node;
    logic [LEVEL_W-1:0] level;
    logic [LINE_W-1:0]  line;
  } event_t;

  // Node errors name the node above the line at the failing level
  function automatic logic [LINE_W-1:0] node_index(logic [LINE_W-1:0] line,
                                                   logic [LEVEL_W-1:0] level);
    logic [LINE_W-1:0] index;
    index = line >> 3;
    for (int step = 1; step <= MAX_LEVELS; step++) begin
      if (level >= LEVEL_W'(step)) index = index >> 3;
    end
    return index;
  endfunction

  // ==========================================================================
  // Pending events
  // ==========================================================================

  // Each source keeps one event. Of the events waiting in a cycle the lowest
  // code goes first, and a read goes before a write of the same code.
  logic   rd_pend_q;
  logic   wr_pend_q;
  event_t rd_event_q;
  event_t wr_event_q;
  event_t mw_event;
  logic   pick_rd;
  logic   pick_wr;
  logic   pick_mw;

  assign rd_busy  = rd_pend_q;
  assign wr_busy  = wr_pend_q;

  assign mw_event = '{code: ERR_MEM_WRITE, node: 1'b0, level: '0, line: mw_line};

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
      rd_event_q <= '{code: rd_code, node: rd_node, level: rd_level, line: rd_line};
    end
    if (wr_valid && !wr_pend_q) begin
      wr_event_q <= '{code: wr_code, node: wr_node, level: wr_level, line: wr_line};
    end
  end

  // ==========================================================================
  // Choice
  // ==========================================================================

  always_comb begin
    pick_rd = 1'b0;
    pick_wr = 1'b0;
    pick_mw = 1'b0;
    if (!quiet) begin
      if (rd_pend_q && (!wr_pend_q || (rd_event_q.code <= wr_event_q.code)) &&
          (!mw_valid || (rd_event_q.code <= ERR_MEM_WRITE))) begin
        pick_rd = 1'b1;
      end else if (wr_pend_q && (!mw_valid || (wr_event_q.code <= ERR_MEM_WRITE))) begin
        pick_wr = 1'b1;
      end else if (mw_valid) begin
        pick_mw = 1'b1;
      end
    end
  end

  assign mw_take = pick_mw;

  // ==========================================================================
  // Output
  // ==========================================================================

  event_t pick;

  always_comb begin
    pick = mw_event;
    if (pick_rd) pick = rd_event_q;
    else if (pick_wr) pick = wr_event_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_valid <= 1'b0;
      err       <= '0;
    end else begin
      // The rules of a lock apply at the port, so the choice above starts
      // from registers only
      err_valid <= (pick_rd || pick_wr || pick_mw) && !failmode;
      if (pick_rd || pick_wr || pick_mw) begin
        err.code  <= pick.code;
        err.node  <= pick.node;
        err.level <= pick.node ? pick.level : '0;
        err.index <= pick.node ? node_index(pick.line, pick.level) : pick.line;
      end
    end
  end

endmodule
