// ============================================================================
// ade_mec_req_lbuf.sv : read and write line buffers with zeroize sweep
// ============================================================================

module ade_mec_req_lbuf
  import ade_mec_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Zeroize and its acknowledgement
    input  logic zeroize,
    output logic cleared,

    // Read buffer: plaintext beats in, release and merge reads out
    input  logic              plain_wr,
    input  logic [ TAG_W-1:0] plain_tag,
    input  logic [BEAT_W-1:0] plain_beat,
    input  logic [DATA_W-1:0] plain_data,
    input  logic              rbuf_rd,
    input  logic [ TAG_W-1:0] rbuf_rd_tag,
    input  logic [BEAT_W-1:0] rbuf_rd_beat,
    output logic [DATA_W-1:0] rbuf_rd_data,

    // Write buffer: whole lines in, one beat with its strobes out
    input  logic                              line_wr,
    input  logic [     TAG_W-1:0]             line_tag,
    input  logic [LINE_BEATS-1:0][DATA_W-1:0] line_data,
    input  logic [LINE_BEATS-1:0][STRB_W-1:0] line_strb,
    input  logic                              wbuf_rd,
    input  logic [     TAG_W-1:0]             wbuf_rd_tag,
    input  logic [    BEAT_W-1:0]             wbuf_rd_beat,
    output logic [    DATA_W-1:0]             wbuf_rd_data,
    output logic [    STRB_W-1:0]             wbuf_rd_strb
);

  // The read buffer has two banks by beat parity, so a zeroize sweeps it in
  // 2 x REQ_DEPTH cycles. The write buffer has a bank per beat, so a whole
  // line is written in one cycle.
  localparam int RBANKS = 2;
  localparam int RROWS = REQ_DEPTH * LINE_BEATS / RBANKS;
  localparam int RROW_W = $clog2(RROWS);
  localparam int WROW_W = TAG_W;
  localparam int WWORD_W = DATA_W + STRB_W;
  localparam int SWEEP_W = RROW_W;

  // ==========================================================================
  // Zeroize sweep
  // ==========================================================================

  typedef enum logic [1:0] {
    SWEEP_IDLE  = 2'd0,
    SWEEP_CLEAR = 2'd1,
    SWEEP_FLUSH = 2'd2,
    SWEEP_DONE  = 2'd3
  } sweep_e;

  sweep_e               sweep_q;
  logic   [SWEEP_W-1:0] sweep_row_q;
  logic                 sweep_wr;
  logic                 sweep_flush;

  assign sweep_wr    = (sweep_q == SWEEP_CLEAR);
  assign sweep_flush = (sweep_q == SWEEP_FLUSH);
  assign cleared     = (sweep_q == SWEEP_DONE);

  // The flush reads a cleared row into every bank's output register, which
  // otherwise keeps the last plaintext read.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_q     <= SWEEP_IDLE;
      sweep_row_q <= '0;
    end else if (!zeroize) begin
      sweep_q     <= SWEEP_IDLE;
      sweep_row_q <= '0;
    end else begin
      case (sweep_q)
        SWEEP_IDLE:  sweep_q <= SWEEP_CLEAR;
        SWEEP_CLEAR: begin
          sweep_row_q <= sweep_row_q + SWEEP_W'(1);
          if (sweep_row_q == SWEEP_W'(RROWS - 1)) sweep_q <= SWEEP_FLUSH;
        end
        SWEEP_FLUSH: sweep_q <= SWEEP_DONE;
        default:     sweep_q <= SWEEP_DONE;
      endcase
    end
  end

  // ==========================================================================
  // Read buffer
  // ==========================================================================

  logic [RBANKS-1:0]             rbank_wr;
  logic [RROW_W-1:0]             rbank_wr_row;
  logic [DATA_W-1:0]             rbank_wr_data;
  logic [RBANKS-1:0]             rbank_rd;
  logic [RROW_W-1:0]             rbank_rd_row;
  logic [RBANKS-1:0][DATA_W-1:0] rbank_rd_data;
  logic                          rbank_sel_q;

  // Plaintext and host reads stop while zeroize is high
  always_comb begin
    rbank_wr      = '0;
    rbank_wr_row  = {plain_tag, plain_beat[1]};
    rbank_wr_data = plain_data;
    if (sweep_wr) begin
      rbank_wr      = '1;
      rbank_wr_row  = RROW_W'(sweep_row_q);
      rbank_wr_data = '0;
    end else if (plain_wr && !zeroize) begin
      rbank_wr[plain_beat[0]] = 1'b1;
    end
  end

  always_comb begin
    rbank_rd     = '0;
    rbank_rd_row = {rbuf_rd_tag, rbuf_rd_beat[1]};
    if (sweep_flush) begin
      rbank_rd     = '1;
      rbank_rd_row = '0;
    end else if (rbuf_rd && !zeroize) begin
      rbank_rd[rbuf_rd_beat[0]] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rbank_sel_q <= 1'b0;
    end else if (rbuf_rd && !zeroize) begin
      rbank_sel_q <= rbuf_rd_beat[0];
    end
  end

  for (genvar bank = 0; bank < RBANKS; bank++) begin : g_rbank
    ade_ram_1r1w #(
        .WIDTH(DATA_W),
        .DEPTH(RROWS)
    ) u_ram (
        .clk    (clk),
        .wr_en  (rbank_wr[bank]),
        .wr_addr(rbank_wr_row),
        .wr_data(rbank_wr_data),
        .rd_en  (rbank_rd[bank]),
        .rd_addr(rbank_rd_row),
        .rd_data(rbank_rd_data[bank])
    );
  end

  assign rbuf_rd_data = rbank_rd_data[rbank_sel_q];

  // ==========================================================================
  // Write buffer
  // ==========================================================================

  logic                               wbank_wr;
  logic [    WROW_W-1:0]              wbank_wr_row;
  logic [LINE_BEATS-1:0][WWORD_W-1:0] wbank_wr_word;
  logic [LINE_BEATS-1:0]              wbank_rd;
  logic [    WROW_W-1:0]              wbank_rd_row;
  logic [LINE_BEATS-1:0][WWORD_W-1:0] wbank_rd_word;
  logic [    BEAT_W-1:0]              wbank_sel_q;

  // The sweep covers the write buffer in its first REQ_DEPTH steps
  always_comb begin
    wbank_wr     = 1'b0;
    wbank_wr_row = line_tag;
    for (int beat = 0; beat < LINE_BEATS; beat++) begin
      wbank_wr_word[beat] = {line_strb[beat], line_data[beat]};
    end
    if (sweep_wr) begin
      wbank_wr      = (sweep_row_q < SWEEP_W'(REQ_DEPTH));
      wbank_wr_row  = WROW_W'(sweep_row_q);
      wbank_wr_word = '0;
    end else if (line_wr && !zeroize) begin
      wbank_wr = 1'b1;
    end
  end

  always_comb begin
    wbank_rd     = '0;
    wbank_rd_row = wbuf_rd_tag;
    if (sweep_flush) begin
      wbank_rd     = '1;
      wbank_rd_row = '0;
    end else if (wbuf_rd && !zeroize) begin
      wbank_rd[wbuf_rd_beat] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wbank_sel_q <= '0;
    end else if (wbuf_rd && !zeroize) begin
      wbank_sel_q <= wbuf_rd_beat;
    end
  end

  for (genvar bank = 0; bank < LINE_BEATS; bank++) begin : g_wbank
    ade_ram_1r1w #(
        .WIDTH(WWORD_W),
        .DEPTH(REQ_DEPTH)
    ) u_ram (
        .clk    (clk),
        .wr_en  (wbank_wr),
        .wr_addr(wbank_wr_row),
        .wr_data(wbank_wr_word[bank]),
        .rd_en  (wbank_rd[bank]),
        .rd_addr(wbank_rd_row),
        .rd_data(wbank_rd_word[bank])
    );
  end

  assign {wbuf_rd_strb, wbuf_rd_data} = wbank_rd_word[wbank_sel_q];

endmodule
