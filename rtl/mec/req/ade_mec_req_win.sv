// ============================================================================
// ade_mec_req_win.sv : W beat intake into the write line buffer
// ============================================================================

module ade_mec_req_win
  import ade_mec_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic zeroize,

    // Accepted AW, in AW order
    input logic                   aw_push,
    input logic       [TAG_W-1:0] aw_tag,
    input logic       [      5:0] aw_offset,
    input logic       [      7:0] aw_len,
    input logic       [      2:0] aw_size,
    input axi_burst_e             aw_burst,
    input logic                   aw_refused,

    // Host W beats
    input  logic              w_valid,
    output logic              w_ready,
    input  logic [DATA_W-1:0] w_data,
    input  logic [STRB_W-1:0] w_strb,

    // Line into the write slot
    output logic                              line_wr,
    output logic [     TAG_W-1:0]             line_tag,
    output logic [LINE_BEATS-1:0][DATA_W-1:0] line_data,
    output logic [LINE_BEATS-1:0][STRB_W-1:0] line_strb,

    // Last beat of a burst taken
    output logic             wlast_valid,
    output logic [TAG_W-1:0] wlast_tag,
    output logic             wlast_full,
    output logic             wlast_refused
);

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [5:0]       offset;
    logic [7:0]       len;
    logic [2:0]       size;
    axi_burst_e       burst;
    logic             refused;
  } wburst_t;

  localparam int WQ_DEPTH = REQ_DEPTH / 2;

  // ==========================================================================
  // Bursts awaiting their beats
  // ==========================================================================

  wburst_t aw_entry;
  wburst_t head;
  logic    head_valid;
  logic    take;
  logic    last_beat;

  assign aw_entry = '{
          tag: aw_tag,
          offset: aw_offset,
          len: aw_len,
          size: aw_size,
          burst: aw_burst,
          refused: aw_refused
      };

  // Writes hold at most half the entries, so the queue never refuses an AW
  /* verilator lint_off PINCONNECTEMPTY */
  ade_fifo #(
      .WIDTH($bits(wburst_t)),
      .DEPTH(WQ_DEPTH)
  ) u_bursts (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (aw_push),
      .in_ready (),
      .in_data  (aw_entry),
      .out_valid(head_valid),
      .out_ready(take && last_beat),
      .out_data (head),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign w_ready = head_valid;
  assign take    = w_valid && w_ready;

  // ==========================================================================
  // Beat count and address
  // ==========================================================================

  logic              first_q;
  logic [       7:0] beat_q;
  logic [       5:0] offset_q;
  logic [       5:0] offset;
  logic [BEAT_W-1:0] chunk;
  logic [STRB_W-1:0] lanes;
  logic [       5:0] next_offset;

  // The beat count follows awlen, and wlast is not used
  assign offset    = first_q ? head.offset : offset_q;
  assign last_beat = (beat_q == head.len);

  ade_mec_req_beat u_beat (
      .len_low    (head.len[3:0]),
      .size       (head.size),
      .burst      (head.burst),
      .offset     (offset),
      .chunk      (chunk),
      .lanes      (lanes),
      .next_offset(next_offset)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_q  <= 1'b1;
      beat_q   <= '0;
      offset_q <= '0;
    end else if (take) begin
      first_q  <= last_beat;
      beat_q   <= last_beat ? '0 : beat_q + 8'd1;
      offset_q <= next_offset;
    end
  end

  // ==========================================================================
  // Line assembly
  // ==========================================================================

  logic line_valid;

  ade_mec_req_wline u_wline (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (zeroize),
      .beat_valid(take && !head.refused && !zeroize),
      .beat_data (w_data),
      .beat_strb (w_strb),
      .beat_lanes(lanes),
      .beat_chunk(chunk),
      .beat_last (last_beat),
      .line_valid(line_valid),
      .line_data (line_data),
      .line_strb (line_strb),
      .line_full (wlast_full)
  );

  assign line_wr       = line_valid;
  assign line_tag      = head.tag;
  assign wlast_valid   = take && last_beat;
  assign wlast_tag     = head.tag;
  assign wlast_refused = head.refused;

endmodule
