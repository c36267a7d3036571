// ============================================================================
// ade_dfl_blk_count.sv : symbol count pipeline of both block buffers
// ============================================================================

module ade_dfl_blk_count
  import ade_dfl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                      in_valid,
    input logic                      in_buf,
    input logic      [          7:0] in_lit,
    input logic      [         63:0] in_data,
    input logic                      in_match,
    input logic      [BLK_LEN_W-1:0] in_match_len,
    input logic      [   DIST_W-1:0] in_dist,
    input logic                      in_end,
    input blk_desc_t                 in_desc,

    input  logic                                   release_en,
    input  logic                                   release_buf,
    input  logic                                   view_buf,
    output logic      [LITLEN_SYMS-1:0][CNT_W-1:0] litlen_count,
    output logic      [  DIST_SYMS-1:0][CNT_W-1:0] dist_count,
    output logic                                   desc_push,
    output blk_desc_t                              desc_out
);

  // ==========================================================================
  // Constants
  // ==========================================================================

  localparam int LEN_SYMS = LITLEN_SYMS - EOB_SYM - 1;
  localparam int PIECE_W = 7;
  localparam int LIT_INC_W = 4;

  // The piece count floor((M - 3) / 258) is a multiply by a rounded-up
  // reciprocal, checked below over every length a block can hold.
  localparam int RECIP_SHIFT = 22;
  localparam int RECIP_MULT = ((1 << RECIP_SHIFT) + 257) / 258;
  localparam int PROD_W = BLK_LEN_W + 15;

  // The product can only run ahead of the quotient, so the last value of
  // each quotient (258k + 257) is the one to check.
  function automatic bit recip_exact();
    for (longint quot = 0; quot * 258 <= longint'(BLOCK_BYTES); quot++) begin
      if (((quot * 258 + 257) * RECIP_MULT) >> RECIP_SHIFT != quot) return 1'b0;
    end
    return 1'b1;
  endfunction

  if (!recip_exact()) begin : g_bad_recip
    $error("ade_dfl_blk_count: reciprocal of 258 is not exact over the block");
  end

  // Length 3..258 to its symbol less 257
  function automatic logic [4:0] len_sym(input logic [8:0] len);
    logic [7:0] base;
    logic [4:0] sym;
    base = 8'(len - 9'd3);
    sym  = 5'(base);
    if (len == 9'd258) begin
      sym = 5'd28;
    end else if (base >= 8'd8) begin
      for (int msb = 3; msb <= 7; msb++) begin
        if (base[msb]) sym = 5'(4 + 4 * (msb - 2)) + 5'((base >> (msb - 2)) & 8'd3);
      end
    end
    return sym;
  endfunction

  // Distance 1..32768 to its symbol
  function automatic logic [4:0] dist_sym(input logic [DIST_W-1:0] distance);
    logic [DIST_W-1:0] base;
    logic [4:0] sym;
    base = distance - DIST_W'(1);
    sym  = 5'(base[1:0]);
    for (int msb = 2; msb < DIST_W - 1; msb++) begin
      if (base[msb]) sym = 5'(2 * msb) + 5'(base[msb-1]);
    end
    return sym;
  endfunction

  // ==========================================================================
  // Pipeline registers
  // ==========================================================================

  logic                                                p2_valid_q;
  logic                                                p2_buf_q;
  logic      [          7:0]                           p2_lit_q;
  logic      [         63:0]                           p2_data_q;
  logic                                                p2_match_q;
  logic      [BLK_LEN_W-1:0]                           p2_less3_q;
  logic      [          4:0]                           p2_dsym_q;
  logic                                                p2_end_q;
  blk_desc_t                                           p2_desc_q;

  logic                                                p3_valid_q;
  logic                                                p3_buf_q;
  logic      [          7:0]                           p3_lit_q;
  logic      [         63:0]                           p3_data_q;
  logic                                                p3_match_q;
  logic      [BLK_LEN_W-1:0]                           p3_less3_q;
  logic      [  PIECE_W-1:0]                           p3_pieces_q;
  logic      [          4:0]                           p3_dsym_q;
  logic                                                p3_end_q;
  blk_desc_t                                           p3_desc_q;

  logic                                                p4_valid_q;
  logic                                                p4_buf_q;
  logic      [        255:0][LIT_INC_W-1:0]            p4_lit_inc_q;
  logic                                                p4_match_q;
  logic      [  PIECE_W-1:0]                           p4_pieces_q;
  logic      [          4:0]                           p4_lsym_q;
  logic                                                p4_split_q;
  logic      [          4:0]                           p4_dsym_q;
  logic                                                p4_end_q;
  blk_desc_t                                           p4_desc_q;

  logic      [        255:0][LIT_INC_W-1:0]            lit_inc;
  logic      [   PROD_W-1:0]                           recip_prod;
  logic      [BLK_LEN_W-1:0]                           rest;
  logic      [          8:0]                           rest_len;
  logic                                                rest_split;

  logic      [          1:0][        255:0][CNT_W-1:0] lit_q;
  logic      [          1:0][ LEN_SYMS-1:0][CNT_W-1:0] len_q;
  logic      [          1:0][DIST_SYMS-1:0][CNT_W-1:0] dist_q;

  // ==========================================================================
  // Stage 2: length less three and distance symbol
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p2_valid_q <= 1'b0;
      p2_match_q <= 1'b0;
      p2_end_q   <= 1'b0;
    end else begin
      p2_valid_q <= in_valid;
      p2_match_q <= in_valid && in_match;
      p2_end_q   <= in_valid && in_end;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      p2_buf_q   <= in_buf;
      p2_lit_q   <= in_lit;
      p2_data_q  <= in_data;
      p2_less3_q <= in_match_len - BLK_LEN_W'(3);
      p2_dsym_q  <= dist_sym(in_dist);
      p2_desc_q  <= in_desc;
    end
  end

  // ==========================================================================
  // Stage 3: pieces of 258
  // ==========================================================================

  assign recip_prod = PROD_W'(p2_less3_q) * PROD_W'(RECIP_MULT);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p3_valid_q <= 1'b0;
      p3_match_q <= 1'b0;
      p3_end_q   <= 1'b0;
    end else begin
      p3_valid_q <= p2_valid_q;
      p3_match_q <= p2_match_q;
      p3_end_q   <= p2_end_q;
    end
  end

  always_ff @(posedge clk) begin
    if (p2_valid_q) begin
      p3_buf_q    <= p2_buf_q;
      p3_lit_q    <= p2_lit_q;
      p3_data_q   <= p2_data_q;
      p3_less3_q  <= p2_less3_q;
      p3_pieces_q <= PIECE_W'(recip_prod >> RECIP_SHIFT);
      p3_dsym_q   <= p2_dsym_q;
      p3_desc_q   <= p2_desc_q;
    end
  end

  // ==========================================================================
  // Stage 4: last piece and literal increments
  // ==========================================================================

  // The rest after the pieces of 258 lies from 3 to 260. A rest of 259 or 260
  // is sent as r - 3 (symbol 284) and a piece of 3 (symbol 257).
  assign rest = p3_less3_q + BLK_LEN_W'(3) - BLK_LEN_W'({p3_pieces_q, 8'd0})
      - BLK_LEN_W'({p3_pieces_q, 1'b0});
  assign rest_split = (rest > BLK_LEN_W'(258));
  assign rest_len = rest_split ? 9'd257 : 9'(rest);

  always_comb begin
    for (int sym = 0; sym < 256; sym++) begin
      lit_inc[sym] = '0;
      for (int lane = 0; lane < 8; lane++) begin
        lit_inc[sym] += LIT_INC_W'(p3_lit_q[lane] && (p3_data_q[8*lane+:8] == 8'(sym)));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p4_valid_q <= 1'b0;
      p4_match_q <= 1'b0;
      p4_end_q   <= 1'b0;
    end else begin
      p4_valid_q <= p3_valid_q;
      p4_match_q <= p3_match_q;
      p4_end_q   <= p3_end_q;
    end
  end

  always_ff @(posedge clk) begin
    if (p3_valid_q) begin
      p4_buf_q     <= p3_buf_q;
      p4_lit_inc_q <= lit_inc;
      p4_pieces_q  <= p3_pieces_q;
      p4_lsym_q    <= len_sym(rest_len);
      p4_split_q   <= rest_split;
      p4_dsym_q    <= p3_dsym_q;
      p4_desc_q    <= p3_desc_q;
    end
  end

  // ==========================================================================
  // Counters
  // ==========================================================================

  // End of block always counts one, so symbol 256 has no counter.
  for (genvar buffer = 0; buffer < 2; buffer++) begin : g_buffer

    logic update;
    logic clear;

    assign update = p4_valid_q && (p4_buf_q == buffer[0]);
    // A release clears the counts for the next block, and an abort clears
    // the partial block's counts in order with the next job's updates.
    assign clear = (release_en && (release_buf == buffer[0])) ||
        (p4_end_q && p4_desc_q.abort && (p4_buf_q == buffer[0]));

    for (genvar sym = 0; sym < 256; sym++) begin : g_lit
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          lit_q[buffer][sym] <= '0;
        end else if (clear) begin
          lit_q[buffer][sym] <= '0;
        end else if (update) begin
          lit_q[buffer][sym] <= lit_q[buffer][sym] + CNT_W'(p4_lit_inc_q[sym]);
        end
      end
    end

    for (genvar sym = 0; sym < LEN_SYMS; sym++) begin : g_len
      logic [PIECE_W:0] inc;

      always_comb begin
        inc = '0;
        if (sym == LEN_SYMS - 1) inc = {1'b0, p4_pieces_q};
        if (p4_lsym_q == 5'(sym)) inc = inc + (PIECE_W + 1)'(1);
        if (sym == 0 && p4_split_q) inc = inc + (PIECE_W + 1)'(1);
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          len_q[buffer][sym] <= '0;
        end else if (clear) begin
          len_q[buffer][sym] <= '0;
        end else if (update && p4_match_q) begin
          len_q[buffer][sym] <= len_q[buffer][sym] + CNT_W'(inc);
        end
      end
    end

    for (genvar sym = 0; sym < DIST_SYMS; sym++) begin : g_dist
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          dist_q[buffer][sym] <= '0;
        end else if (clear) begin
          dist_q[buffer][sym] <= '0;
        end else if (update && p4_match_q && (p4_dsym_q == 5'(sym))) begin
          dist_q[buffer][sym] <= dist_q[buffer][sym] + CNT_W'(p4_pieces_q) + CNT_W'(1)
              + CNT_W'(p4_split_q);
        end
      end
    end

  end

  // Count view
  assign litlen_count = {len_q[view_buf], CNT_W'(1), lit_q[view_buf]};
  assign dist_count = dist_q[view_buf];

  // ==========================================================================
  // Descriptor
  // ==========================================================================

  // The descriptor leaves with the last count update of its block, so the
  // counts are complete when it is offered.
  assign desc_push = p4_end_q;
  assign desc_out = p4_desc_q;

endmodule
