// ============================================================================
// ade_dfl_copy.sv : DEFLATE copy engine
// ============================================================================

module ade_dfl_copy
  import ade_dfl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Tokens from the decoder
    input  logic   dec_copy_valid,
    output logic   dec_copy_ready,
    input  token_t dec_copy_token,
    output logic   copy_dec_stop,

    // Inflate output
    output logic        inflate_out_tvalid,
    input  logic        inflate_out_tready,
    output logic [63:0] inflate_out_tdata,
    output logic [ 7:0] inflate_out_tkeep,
    output logic        inflate_out_tlast,
    output logic        inflate_out_tuser,

    // Completion
    output logic                    copy_ctl_done,
    output status_e                 copy_ctl_status,
    output logic    [OUT_CNT_W-1:0] copy_ctl_out_bytes,
    output logic    [         31:0] copy_ctl_crc
);

  // ==========================================================================
  // Parameters
  // ==========================================================================

  localparam int POS_W = INF_WINDOW_LOG;
  localparam int TOKEN_W = $bits(token_t);
  localparam int TOKEN_DEPTH = 2;
  localparam int TOKEN_CNT_W = $clog2(TOKEN_DEPTH + 1);
  localparam int LANES = 8;
  localparam int LEN_LIMIT_W = MLEN_W;

  // Matches up to this distance take their bytes from the recent-byte ring.
  // Farther ones read the history banks, which by then hold every source
  // byte, because a word reaches the banks three cycles after it is planned.
  localparam int NEAR_MAX = 32;

  // Lane offset within the repeating pattern of a match with distance below
  // eight. This is a six-input table, the loop only describes it.
  function automatic logic [2:0] pattern_lane(logic [2:0] lane, logic [2:0] distance);
    logic [2:0] rest;
    rest = lane;
    for (int k = 0; k < 7; k++) begin
      if (rest >= distance) rest = rest - distance;
    end
    return rest;
  endfunction

  // ==========================================================================
  // Token intake
  // ==========================================================================

  logic   tok_valid;
  logic   tok_pop;
  token_t tok;

  // Only the queue output feeds the checks, so no decoder path reaches them
  /* verilator lint_off PINCONNECTEMPTY */
  ade_fifo #(
      .WIDTH(TOKEN_W),
      .DEPTH(TOKEN_DEPTH)
  ) u_token_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (dec_copy_valid),
      .in_ready (dec_copy_ready),
      .in_data  (dec_copy_token),
      .out_valid(tok_valid),
      .out_ready(tok_pop),
      .out_data (tok),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ==========================================================================
  // Checks
  // ==========================================================================

  logic    [      LEN_W-1:0] accepted_q;
  logic    [      LEN_W-1:0] remaining_q;
  status_e                   error_q;
  logic                      stop_q;

  logic                      advance;
  logic                      cur_free;
  logic                      load;
  logic                      is_start;
  logic                      is_lit;
  logic                      is_match;
  logic                      is_end;
  logic                      drop;
  logic    [LEN_LIMIT_W-1:0] match_len;
  logic    [     DIST_W-1:0] match_dist;
  logic                      dist_bad;
  logic                      len_over;
  logic                      lit_over;
  logic    [            3:0] lit_take;
  logic    [LEN_LIMIT_W-1:0] take_bytes;
  logic                      error_now;
  status_e                   error_code;

  assign is_start = tok.kind == TOK_START;
  assign is_lit = tok.kind == TOK_LIT;
  assign is_match = tok.kind == TOK_MATCH;
  assign is_end = tok.kind == TOK_END;
  assign match_len = tok.data[LEN_LIMIT_W-1:0];
  assign match_dist = tok.data[16+:DIST_W];

  // Distance zero never comes from the decoder and is refused like a long one
  assign dist_bad = (match_dist == '0) || (32'(match_dist) > 32'(INF_WINDOW)) ||
      ((accepted_q[LEN_W-1:DIST_W] == '0) && (match_dist > accepted_q[DIST_W-1:0]));
  assign len_over = (remaining_q[LEN_W-1:LEN_LIMIT_W] == '0) &&
      (match_len > remaining_q[LEN_LIMIT_W-1:0]);
  assign lit_over = (remaining_q[LEN_W-1:4] == '0) && (tok.count > remaining_q[3:0]);
  assign lit_take = lit_over ? remaining_q[3:0] : tok.count;

  assign drop = stop_q && (is_lit || is_match);
  assign load = tok_valid && cur_free && !drop && !is_start;
  assign tok_pop = tok_valid && (is_start || drop || load);

  always_comb begin
    error_now  = 1'b0;
    error_code = ST_OK;
    take_bytes = '0;
    if (load && is_lit) begin
      error_now  = lit_over;
      error_code = ST_OVERRUN;
      take_bytes = LEN_LIMIT_W'(lit_take);
    end else if (load && is_match) begin
      error_now  = dist_bad || len_over;
      error_code = dist_bad ? ST_DISTANCE : ST_OVERRUN;
      take_bytes = error_now ? '0 : match_len;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accepted_q  <= '0;
      remaining_q <= '0;
      error_q     <= ST_OK;
      stop_q      <= 1'b0;
    end else if (tok_pop && is_start) begin
      accepted_q  <= '0;
      remaining_q <= tok.data[LEN_W-1:0];
      error_q     <= ST_OK;
      stop_q      <= 1'b0;
    end else if (load) begin
      accepted_q  <= accepted_q + LEN_W'(take_bytes);
      remaining_q <= remaining_q - LEN_W'(take_bytes);
      if (error_now) begin
        error_q <= error_code;
        stop_q  <= 1'b1;
      end else if (is_end) begin
        stop_q <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Stop to the decoder
  // ==========================================================================

  // Hold the stop off while an END waits in the token queue. The failing
  // job's END has then left the decoder, which may already be decoding the
  // next job, and every token before that END is dropped here anyway.
  logic [TOKEN_CNT_W-1:0] ends_held_q;
  logic                   end_taken;
  logic                   end_checked;

  assign end_taken   = dec_copy_valid && dec_copy_ready && (dec_copy_token.kind == TOK_END);
  assign end_checked = tok_pop && is_end;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ends_held_q <= '0;
    end else if (end_taken != end_checked) begin
      ends_held_q <= end_taken ? ends_held_q + TOKEN_CNT_W'(1) : ends_held_q - TOKEN_CNT_W'(1);
    end
  end

  assign copy_dec_stop = stop_q && (ends_held_q == '0);

  // ==========================================================================
  // Current token
  // ==========================================================================

  typedef enum logic [1:0] {
    SRC_LIT  = 2'd0,
    SRC_RING = 2'd1,
    SRC_BANK = 2'd2
  } source_e;

  logic                      cur_valid_q;
  logic                      cur_end_q;
  source_e                   cur_source_q;
  status_e                   cur_status_q;
  logic    [           63:0] cur_lit_q;
  logic    [LEN_LIMIT_W-1:0] cur_rem_q;
  logic    [      POS_W-1:0] cur_pos_q;
  logic    [      POS_W-1:0] cur_src_q;
  logic                      cur_short_q;
  logic    [            2:0] cur_dist_low_q;

  logic                      cur_last;
  logic    [            3:0] chunk_bytes;
  logic                      load_valid;
  logic                      load_lit;
  source_e                   load_source;
  status_e                   load_status;

  assign cur_last = cur_end_q || (cur_rem_q <= LEN_LIMIT_W'(LANES));
  assign chunk_bytes = cur_end_q ? 4'd0 : cur_last ? 4'(cur_rem_q) : 4'(LANES);
  assign cur_free = !cur_valid_q || (advance && cur_last);

  // A literal cut to zero bytes by the limit, or a failed match, leaves
  // nothing to plan
  assign load_valid = load && (is_end || (take_bytes != '0));
  assign load_lit = is_lit;
  assign load_source = load_lit ? SRC_LIT :
      (32'(match_dist) <= 32'(NEAR_MAX)) ? SRC_RING : SRC_BANK;
  assign load_status = (error_q != ST_OK) ? error_q : status_e'(tok.data[3:0]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_valid_q <= 1'b0;
    end else if (load) begin
      cur_valid_q <= load_valid;
    end else if (cur_free) begin
      cur_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_end_q      <= 1'b0;
      cur_source_q   <= SRC_LIT;
      cur_status_q   <= ST_OK;
      cur_lit_q      <= '0;
      cur_rem_q      <= '0;
      cur_pos_q      <= '0;
      cur_src_q      <= '0;
      cur_short_q    <= 1'b0;
      cur_dist_low_q <= '0;
    end else if (load) begin
      cur_end_q      <= is_end;
      cur_source_q   <= load_source;
      cur_status_q   <= load_status;
      cur_lit_q      <= tok.data;
      cur_rem_q      <= is_end ? '0 : take_bytes;
      cur_pos_q      <= accepted_q[POS_W-1:0];
      cur_src_q      <= accepted_q[POS_W-1:0] - match_dist[POS_W-1:0];
      cur_short_q    <= match_dist < DIST_W'(LANES);
      cur_dist_low_q <= match_dist[2:0];
    end else if (advance && cur_valid_q) begin
      cur_rem_q <= cur_rem_q - LEN_LIMIT_W'(LANES);
      cur_pos_q <= cur_pos_q + POS_W'(LANES);
      cur_src_q <= cur_src_q + POS_W'(LANES);
    end
  end

  // ==========================================================================
  // Chunk plan
  // ==========================================================================

  logic                  plan_valid;
  logic [LANES-1:0][4:0] plan_ring_index;

  assign plan_valid = cur_valid_q;

  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      logic [2:0] lane_offset;
      lane_offset = cur_short_q ? pattern_lane(3'(i), cur_dist_low_q) : 3'(i);
      plan_ring_index[i] = cur_src_q[4:0] + 5'(lane_offset);
    end
  end

  // ==========================================================================
  // Lanes, history and output
  // ==========================================================================

  logic           beat_valid;
  logic           beat_ready;
  logic    [63:0] beat_data;
  logic    [ 7:0] beat_keep;
  logic           beat_last;
  logic           beat_user;
  status_e        beat_status;

  ade_dfl_copy_lane u_lane (
      .clk             (clk),
      .rst_n           (rst_n),
      .lane_advance    (advance),
      .plan_valid      (plan_valid),
      .plan_end        (cur_end_q),
      .plan_status     (cur_status_q),
      .plan_lit        (cur_source_q == SRC_LIT),
      .plan_bank       (cur_source_q == SRC_BANK),
      .plan_bytes      (chunk_bytes),
      .plan_pos        (cur_pos_q),
      .plan_src        (cur_src_q),
      .plan_lit_data   (cur_lit_q),
      .plan_ring_index (plan_ring_index),
      .lane_beat_valid (beat_valid),
      .lane_beat_ready (beat_ready),
      .lane_beat_data  (beat_data),
      .lane_beat_keep  (beat_keep),
      .lane_beat_last  (beat_last),
      .lane_beat_user  (beat_user),
      .lane_beat_status(beat_status)
  );

  ade_dfl_copy_out u_out (
      .clk               (clk),
      .rst_n             (rst_n),
      .beat_valid        (beat_valid),
      .beat_ready        (beat_ready),
      .beat_data         (beat_data),
      .beat_keep         (beat_keep),
      .beat_last         (beat_last),
      .beat_user         (beat_user),
      .beat_status       (beat_status),
      .inflate_out_tvalid(inflate_out_tvalid),
      .inflate_out_tready(inflate_out_tready),
      .inflate_out_tdata (inflate_out_tdata),
      .inflate_out_tkeep (inflate_out_tkeep),
      .inflate_out_tlast (inflate_out_tlast),
      .inflate_out_tuser (inflate_out_tuser),
      .copy_ctl_done     (copy_ctl_done),
      .copy_ctl_status   (copy_ctl_status),
      .copy_ctl_out_bytes(copy_ctl_out_bytes),
      .copy_ctl_crc      (copy_ctl_crc)
  );

endmodule
