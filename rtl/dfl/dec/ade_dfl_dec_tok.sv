// ============================================================================
// ade_dfl_dec_tok.sv : decoder token stage, token queue and stop
// ============================================================================

module ade_dfl_dec_tok
  import ade_dfl_pkg::*;
  import ade_dfl_dec_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Loop results
    input  logic                     res_valid,
    input  kind_e                    res_kind,
    input  logic                     res_dist,
    input  logic                     res_trunc,
    input  logic  [             8:0] res_sym,
    input  logic  [             3:0] res_clen,
    input  logic  [SYM_BITS_MAX-1:0] res_raw,
    input  logic                     res_symbols,
    input  logic                     res_lengths,
    output logic  [             6:0] res_repeat_extra,

    // Tokens of the decode control
    input  logic   ctl_tok_valid,
    input  token_t ctl_tok,
    output logic   tok_credit,
    output logic   tok_push,
    output logic   tok_room,

    // Copy engine
    output logic   dec_copy_valid,
    input  logic   dec_copy_ready,
    output token_t dec_copy_token,
    input  logic   copy_dec_stop,
    output logic   stop
);

  localparam int TOK_DEPTH = 8;
  localparam int TOK_W = $bits(token_t);
  localparam int TOK_CNT_W = $clog2(TOK_DEPTH + 1);

  // ==========================================================================
  // Lengths and distances
  // ==========================================================================

  logic [12:0] res_extra;
  logic [ 3:0] res_extra_bits;
  logic [ 8:0] res_length;
  logic [15:0] res_distance;

  assign res_extra_bits = extra_bits(
      res_dist ? MODE_DIST : (res_lengths ? MODE_CLEN : MODE_LITLEN), res_sym
  );
  assign res_extra = 13'(res_raw >> res_clen) & ((13'd1 << res_extra_bits) - 13'd1);
  assign res_length = length_base(res_sym[4:0]) + 9'(res_extra);
  assign res_distance = 16'(dist_base(res_sym[4:0])) + 16'(res_extra);
  assign res_repeat_extra = res_extra[6:0];

  // ==========================================================================
  // Token register
  // ==========================================================================

  logic                   tok_valid_q;
  token_t                 tok_q;
  logic   [          8:0] match_len_q;
  logic                   fifo_ready;
  logic   [TOK_CNT_W-1:0] fifo_count;
  logic                   res_lit;
  logic                   res_match;

  assign res_lit   = res_symbols && res_valid && !res_trunc && (res_kind == K_LIT) && !res_dist;
  assign res_match = res_symbols && res_valid && !res_trunc && (res_kind == K_LIT) && res_dist;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tok_valid_q <= 1'b0;
      tok_q       <= '0;
      match_len_q <= '0;
    end else begin
      tok_valid_q <= res_lit || res_match || ctl_tok_valid;
      if (res_lit) begin
        tok_q <= '{kind: TOK_LIT, count: 4'd1, data: 64'(res_sym[7:0])};
      end else if (res_match) begin
        tok_q <= '{kind: TOK_MATCH, count: 4'd0, data: {32'd0, res_distance, 7'd0, match_len_q}};
      end else if (ctl_tok_valid) begin
        tok_q <= ctl_tok;
      end
      if (res_symbols && res_valid && (res_kind == K_LEN)) match_len_q <= res_length;
    end
  end

  // ==========================================================================
  // Token queue
  // ==========================================================================

  ade_fifo #(
      .WIDTH(TOK_W),
      .DEPTH(TOK_DEPTH)
  ) u_tok_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (tok_valid_q),
      .in_ready (fifo_ready),
      .in_data  (tok_q),
      .out_valid(dec_copy_valid),
      .out_ready(dec_copy_ready),
      .out_data (dec_copy_token),
      .count    (fifo_count)
  );

  // Three tokens can be in flight behind the credit: the result, the token
  // register and the symbol decoded in this cycle.
  assign tok_credit = (fifo_count <= TOK_CNT_W'(TOK_DEPTH - 3));
  assign tok_push   = tok_valid_q;
  assign tok_room   = fifo_ready;

  // ==========================================================================
  // Stop
  // ==========================================================================

  // Take the stop only while no END sits in the token register or queue.
  // The copy engine holds the stop off once a job's END has left this queue,
  // so a stop that passes both belongs to the job being decoded.
  logic [TOK_CNT_W-1:0] ends_queued_q;
  logic                 end_push;
  logic                 end_pop;
  logic                 stop_q;

  assign end_push = tok_valid_q && (tok_q.kind == TOK_END);
  assign end_pop  = dec_copy_valid && dec_copy_ready && (dec_copy_token.kind == TOK_END);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ends_queued_q <= '0;
      stop_q        <= 1'b0;
    end else begin
      stop_q <= copy_dec_stop && (ends_queued_q == '0) && !end_push;
      if (end_push != end_pop) begin
        ends_queued_q <= end_push ? ends_queued_q + TOK_CNT_W'(1) : ends_queued_q - TOK_CNT_W'(1);
      end
    end
  end

  assign stop = stop_q;

endmodule
