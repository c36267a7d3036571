// ============================================================================
// ade_dfl_dec_seq_track.sv : decode control waits for checks and proofs
// ============================================================================

// The reset that clears the counts is the design's asynchronous reset
/* verilator lint_off SYNCASYNCNET */

module ade_dfl_dec_seq_track (
    input logic clk,
    input logic rst_n,

    input logic [4:0] state_q,
    input logic [2:0] win_pad,
    input logic [5:0] hclen_bits_q,
    input logic       pkt_done,

    output logic       field_state,
    output logic [6:0] field_need,
    output logic [7:0] clen_wait,
    output logic [7:0] table_wait,
    output logic [7:0] drain_wait
);

  // Decode control states
  localparam logic [4:0] C_HDR = 5'd2;
  localparam logic [4:0] C_STORED = 5'd3;
  localparam logic [4:0] C_FIXED = 5'd5;
  localparam logic [4:0] C_DYN = 5'd6;
  localparam logic [4:0] C_CLEN = 5'd7;
  localparam logic [4:0] C_CLEN_CODES = 5'd8;
  localparam logic [4:0] C_CLEN_FILL = 5'd9;
  localparam logic [4:0] C_CODES_GO = 5'd11;
  localparam logic [4:0] C_CODES = 5'd12;
  localparam logic [4:0] C_FILL = 5'd13;
  localparam logic [4:0] C_DRAIN = 5'd17;

  // ==========================================================================
  // Header fields
  // ==========================================================================

  always_comb begin
    field_state = 1'b1;
    case (state_q)
      C_HDR:    field_need = 7'd3;
      C_STORED: field_need = 7'd32 + 7'(win_pad);
      C_DYN:    field_need = 7'd14;
      C_CLEN:   field_need = 7'(hclen_bits_q);
      default: begin
        field_state = 1'b0;
        field_need  = '0;
      end
    endcase
  end

  // ==========================================================================
  // Waits
  // ==========================================================================

  // Cycles in the code-length build, in the table build and in a drain with
  // the packet taken, counting the current cycle
  logic       clen_build;
  logic       table_build;
  logic [7:0] clen_wait_q;
  logic [7:0] table_wait_q;
  logic [7:0] drain_wait_q;

  assign clen_build = (state_q == C_CLEN_CODES) || (state_q == C_CLEN_FILL);
  assign table_build = (state_q == C_FIXED) || (state_q == C_CODES_GO) || (state_q == C_CODES) ||
                       (state_q == C_FILL);
  assign clen_wait = clen_build ? clen_wait_q + 8'd1 : '0;
  assign table_wait = table_build ? table_wait_q + 8'd1 : '0;
  assign drain_wait = ((state_q == C_DRAIN) && pkt_done) ? drain_wait_q + 8'd1 : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clen_wait_q  <= '0;
      table_wait_q <= '0;
      drain_wait_q <= '0;
    end else begin
      clen_wait_q  <= clen_wait;
      table_wait_q <= table_wait;
      drain_wait_q <= drain_wait;
    end
  end

endmodule
