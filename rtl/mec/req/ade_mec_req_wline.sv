// ============================================================================
// ade_mec_req_wline.sv : W beat placement and line assembly
// ============================================================================

module ade_mec_req_wline
  import ade_mec_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic clear,

    // Accepted beat of a write that is served
    input logic              beat_valid,
    input logic [DATA_W-1:0] beat_data,
    input logic [STRB_W-1:0] beat_strb,
    input logic [STRB_W-1:0] beat_lanes,
    input logic [BEAT_W-1:0] beat_chunk,
    input logic              beat_last,

    // Whole line, written into the write slot with the last beat
    output logic                              line_valid,
    output logic [LINE_BEATS-1:0][DATA_W-1:0] line_data,
    output logic [LINE_BEATS-1:0][STRB_W-1:0] line_strb,
    output logic                              line_full
);

  logic [LINE_BEATS-1:0][DATA_W-1:0] acc_data_q;
  logic [LINE_BEATS-1:0][STRB_W-1:0] acc_strb_q;
  logic [    STRB_W-1:0]             beat_take;

  // ==========================================================================
  // Merge
  // ==========================================================================

  // Strobes outside the beat's byte lanes are dropped
  assign beat_take = beat_strb & beat_lanes;

  always_comb begin
    for (int chunk = 0; chunk < LINE_BEATS; chunk++) begin
      line_data[chunk] = acc_data_q[chunk];
      line_strb[chunk] = acc_strb_q[chunk];
      if (beat_valid && (beat_chunk == BEAT_W'(chunk))) begin
        line_strb[chunk] = acc_strb_q[chunk] | beat_take;
        for (int lane = 0; lane < STRB_W; lane++) begin
          if (beat_take[lane]) line_data[chunk][8*lane+:8] = beat_data[8*lane+:8];
        end
      end
    end
  end

  assign line_valid = beat_valid && beat_last;
  assign line_full  = &line_strb;

  // ==========================================================================
  // Accumulator
  // ==========================================================================

  // The strobes restart with every burst. Zeroize also clears the data,
  // because the accumulator holds host plaintext.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_strb_q <= '0;
    end else if (clear || line_valid) begin
      acc_strb_q <= '0;
    end else if (beat_valid) begin
      acc_strb_q <= line_strb;
    end
  end

  always_ff @(posedge clk) begin
    if (clear) begin
      acc_data_q <= '0;
    end else if (beat_valid) begin
      acc_data_q <= line_data;
    end
  end

endmodule
