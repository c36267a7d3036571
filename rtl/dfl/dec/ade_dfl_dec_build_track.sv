// ============================================================================
// ade_dfl_dec_build_track.sv : table builder pass ages for checks and proofs
// ============================================================================

// The reset that clears the ages is the design's asynchronous reset
/* verilator lint_off SYNCASYNCNET */

module ade_dfl_dec_build_track
  import ade_dfl_dec_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic       codes_start,
    input logic       fill_start,
    input logic [8:0] fill_syms,

    output logic [4:0] codes_age,
    output logic       codes_seen,
    output logic [8:0] fill_age,
    output logic [8:0] fill_need
);

  // Cycles since the last start of each pass, held at their limits. The
  // codes pass takes 16 cycles and a fill of n symbols ceil(n/2) + 3.
  localparam int CODES_CYCLES = MAX_LEN + 1;

  logic [4:0] codes_age_q;
  logic       codes_seen_q;
  logic [8:0] fill_age_q;
  logic [8:0] fill_need_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      codes_age_q  <= '0;
      codes_seen_q <= 1'b0;
      fill_age_q   <= '0;
      fill_need_q  <= '0;
    end else begin
      if (codes_start) begin
        codes_age_q  <= 5'd1;
        codes_seen_q <= 1'b1;
      end else if (codes_seen_q && (codes_age_q < 5'(CODES_CYCLES))) begin
        codes_age_q <= codes_age_q + 5'd1;
      end
      if (fill_start) begin
        fill_age_q  <= 9'd1;
        fill_need_q <= ((fill_syms == '0) ? 9'd1 : (fill_syms + 9'd1) >> 1) + 9'd3;
      end else if (fill_age_q < fill_need_q) begin
        fill_age_q <= fill_age_q + 9'd1;
      end
    end
  end

  assign codes_age  = codes_age_q;
  assign codes_seen = codes_seen_q;
  assign fill_age   = fill_age_q;
  assign fill_need  = fill_need_q;

endmodule
