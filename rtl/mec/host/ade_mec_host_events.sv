// ============================================================================
// ade_mec_host_events.sv : refused-burst events held until their response
// ============================================================================

module ade_mec_host_events
  import ade_mec_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Handoff of a burst to the request unit
    input  logic                     handoff,
    input  logic                     handoff_event,
    input  host_check_e              handoff_check,
    input  logic        [LINE_W-1:0] handoff_index,
    output logic                     room,

    // Response of a burst sent on the host port
    input logic      response,
    input axi_resp_e response_resp,
    input logic      zeroize,
    input logic      locked,

    // Event due for the control unit
    output logic                     due_valid,
    output host_check_e              due_check,
    output logic        [LINE_W-1:0] due_index,
    output logic                     due_keep,
    input  logic                     due_pop
);

  // ==========================================================================
  // Parameters
  // ==========================================================================

  localparam int DEPTH = 4;
  localparam int PTR_W = $clog2(DEPTH);

  // Bursts between handoff and response stay below half of this range
  localparam int SEQ_W = 8;

  // ==========================================================================
  // Burst numbers
  // ==========================================================================

  logic [SEQ_W-1:0] handed_q;
  logic [SEQ_W-1:0] answered_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      handed_q <= '0;
    end else if (handoff) begin
      handed_q <= handed_q + SEQ_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      answered_q <= '0;
    end else if (response) begin
      answered_q <= answered_q + SEQ_W'(1);
    end
  end

  // ==========================================================================
  // Queue
  // ==========================================================================

  // Three pointers walk one ring: events are written at handoff, matched to
  // their response in order, and leave when the control unit takes them.
  logic        [ SEQ_W-1:0] seq_q       [DEPTH];
  host_check_e              check_q     [DEPTH];
  logic        [LINE_W-1:0] index_q     [DEPTH];
  logic                     keep_q      [DEPTH];
  logic        [   PTR_W:0] wr_ptr_q;
  logic        [   PTR_W:0] match_ptr_q;
  logic        [   PTR_W:0] pop_ptr_q;
  logic                     push;
  logic                     match;
  logic                     keep_now;
  host_check_e              match_check;

  assign room = (wr_ptr_q - pop_ptr_q) != (PTR_W + 1)'(DEPTH);
  assign push = handoff && handoff_event;

  assign match_check = check_q[match_ptr_q[PTR_W-1:0]];
  assign match = response && (match_ptr_q != wr_ptr_q) &&
      (seq_q[match_ptr_q[PTR_W-1:0]] == answered_q);

  // Lock and zeroize answer SLVERR with no error, and DECERR is counted only
  // when the burst was answered DECERR.
  always_comb begin
    case (match_check)
      HCHK_DECERR: keep_now = response_resp == RESP_DECERR;
      HCHK_STATE:  keep_now = (response_resp == RESP_SLVERR) && !zeroize;
      default:     keep_now = (response_resp == RESP_SLVERR) && !zeroize && !locked;
    endcase
  end

  always_ff @(posedge clk) begin
    if (push) begin
      seq_q[wr_ptr_q[PTR_W-1:0]]   <= handed_q;
      check_q[wr_ptr_q[PTR_W-1:0]] <= handoff_check;
      index_q[wr_ptr_q[PTR_W-1:0]] <= handoff_index;
    end
    if (match) keep_q[match_ptr_q[PTR_W-1:0]] <= keep_now;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
    end else if (push) begin
      wr_ptr_q <= wr_ptr_q + (PTR_W + 1)'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      match_ptr_q <= '0;
    end else if (match) begin
      match_ptr_q <= match_ptr_q + (PTR_W + 1)'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pop_ptr_q <= '0;
    end else if (due_pop) begin
      pop_ptr_q <= pop_ptr_q + (PTR_W + 1)'(1);
    end
  end

  // Due events
  assign due_valid = pop_ptr_q != match_ptr_q;
  assign due_check = check_q[pop_ptr_q[PTR_W-1:0]];
  assign due_index = index_q[pop_ptr_q[PTR_W-1:0]];
  assign due_keep  = keep_q[pop_ptr_q[PTR_W-1:0]];

endmodule
