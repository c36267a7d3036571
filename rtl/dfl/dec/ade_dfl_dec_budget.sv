// ============================================================================
// ade_dfl_dec_budget.sv : decompress job cycles against the bound
// ============================================================================

// The reset that clears the count is the design's asynchronous reset
/* verilator lint_off SYNCASYNCNET */

module ade_dfl_dec_budget
  import ade_dfl_pkg::*;
#(
    parameter int BASE     = 1024,
    parameter int PER_BYTE = 128
) (
    input logic clk,
    input logic rst_n,

    input logic             job_take,
    input logic [LEN_W-1:0] job_in_len,
    input logic             beat_take,
    input logic             in_wait,
    input logic             copy_wait,
    input logic             done,

    output logic        counting,
    output logic [31:0] cycles,
    output logic [31:0] bound
);

  // Cycles count from the job's first input beat. A cycle in which the
  // decoder waits for an input beat that is not offered, or a token waits
  // for the copy engine, is not the decoder's own and is left out.
  logic             job_q;
  logic             counting_q;
  logic [LEN_W-1:0] in_len_q;
  logic [     31:0] cycles_q;
  logic [     31:0] beats_q;
  logic             first_beat;

  assign first_beat = job_q && !counting_q && beat_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_q      <= 1'b0;
      counting_q <= 1'b0;
      in_len_q   <= '0;
      cycles_q   <= '0;
      beats_q    <= '0;
    end else if (job_take) begin
      job_q      <= 1'b1;
      counting_q <= 1'b0;
      in_len_q   <= job_in_len;
      cycles_q   <= '0;
      beats_q    <= '0;
    end else if (done) begin
      job_q      <= 1'b0;
      counting_q <= 1'b0;
    end else begin
      if (first_beat) counting_q <= 1'b1;
      if (job_q && beat_take) beats_q <= beats_q + 32'd1;
      if ((counting_q || first_beat) && !in_wait && !copy_wait) cycles_q <= cycles_q + 32'd1;
    end
  end

  assign counting = counting_q;
  assign cycles   = cycles_q;
  assign bound    = 32'(BASE) + 32'(PER_BYTE) * 32'(in_len_q) + beats_q;

endmodule
