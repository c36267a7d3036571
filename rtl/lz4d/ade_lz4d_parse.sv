// ============================================================================
// ade_lz4d_parse.sv : payload fetch and LZ4 sequence parser
// ============================================================================

module ade_lz4d_parse
  import ade_pkg::*;
  import ade_lz4d_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Record start and abort
    input  logic                 ctl_parse_start,
    input  logic                 ctl_parse_raw,
    input  logic [REC_LEN_W-1:0] ctl_parse_len,
    input  logic [REC_LEN_W-1:0] ctl_parse_stored,
    input  logic                 ctl_parse_buf,
    input  logic                 ctl_parse_abort,
    output logic                 parse_ctl_idle,

    // Open buffer read port
    output logic                  lz4d_obuf_rd_valid,
    output logic                  lz4d_obuf_rd_buf,
    output logic [REC_ADDR_W-5:0] lz4d_obuf_rd_addr,
    input  logic [     BLK_W-1:0] obuf_lz4d_rd_data,

    // Segment queue
    input  logic segq_parse_room,
    output logic parse_segq_push0_valid,
    output seg_t parse_segq_push0,
    output logic parse_segq_push1_valid,
    output seg_t parse_segq_push1,

    // Far-match read-ahead queue
    input  logic   fetch_parse_room,
    output logic   parse_fetch_push_valid,
    output fetch_t parse_fetch_push,

    // Observed by the checker
    output logic [REC_ADDR_W-4:0] parse_words_stored
);

  // ==========================================================================
  // Parameters and types
  // ==========================================================================

  localparam int WORD_W = REC_ADDR_W - 4;
  localparam int WORD_CNT_W = WORD_W + 1;
  localparam int RING_WORDS = 8;
  localparam int WIN_BYTES = 17;
  localparam int FAST_NEED = 17;

  localparam logic [ACC_W-1:0] ACC_LIMIT = ACC_W'(MAX_REC_BYTES + 1);

  typedef enum logic [2:0] {
    PARSE_IDLE      = 3'd0,
    PARSE_TOKEN     = 3'd1,
    PARSE_LIT_EXT   = 3'd2,
    PARSE_LIT_COPY  = 3'd3,
    PARSE_OFFSET    = 3'd4,
    PARSE_MATCH_EXT = 3'd5,
    PARSE_RAW       = 3'd6,
    PARSE_DONE      = 3'd7
  } parse_state_e;

  // ==========================================================================
  // Record registers
  // ==========================================================================

  parse_state_e                   state_q;
  parse_state_e                   state_d;
  logic         [      POS_W-1:0] pos_q;
  logic         [      POS_W-1:0] pos_d;
  logic         [  REC_LEN_W-1:0] stored_q;
  logic         [  REC_LEN_W-1:0] out_q;
  logic         [  REC_LEN_W-1:0] out_d;
  logic         [  REC_LEN_W-1:0] rem_q;
  logic         [  REC_LEN_W-1:0] rem_d;
  logic         [      ACC_W-1:0] lit_q;
  logic         [      ACC_W-1:0] lit_d;
  logic         [      ACC_W-1:0] match_q;
  logic         [      ACC_W-1:0] match_d;
  logic         [            3:0] token_match_q;
  logic         [            3:0] token_match_d;
  logic         [           15:0] offset_q;
  logic         [           15:0] offset_d;
  logic                           buf_q;
  logic                           active;
  logic                           step;

  // ==========================================================================
  // Fetch
  // ==========================================================================

  logic         [ WORD_CNT_W-1:0] words_stored_q;
  logic         [ WORD_CNT_W-1:0] rd_next_q;
  logic         [ WORD_CNT_W-1:0] recv_q;
  logic         [OBUF_RD_LAT-1:0] inflight_q;
  logic         [      BLK_W-1:0] ring_q         [RING_WORDS];
  logic                           rd_issue;
  logic                           rd_return;
  logic         [      POS_W-1:0] pos_word;
  logic         [      POS_W-1:0] recv_bytes;
  logic                           all_loaded;

  assign active = (state_q != PARSE_IDLE) && (state_q != PARSE_DONE);
  assign pos_word = pos_q >> 4;
  assign recv_bytes = POS_W'(recv_q) << 4;
  assign all_loaded = (recv_q == words_stored_q);

  // A word may be fetched once the word eight slots below it is consumed
  assign rd_issue  = active && (rd_next_q < words_stored_q) &&
                     (POS_W'(rd_next_q) <= pos_word + POS_W'(RING_WORDS - 1));
  assign rd_return = inflight_q[OBUF_RD_LAT-1];

  assign lz4d_obuf_rd_valid = rd_issue;
  assign lz4d_obuf_rd_buf = buf_q;
  assign lz4d_obuf_rd_addr = rd_next_q[WORD_W-1:0];
  assign parse_words_stored = words_stored_q;
  assign parse_ctl_idle = !active && (inflight_q == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_next_q  <= '0;
      recv_q     <= '0;
      inflight_q <= '0;
    end else begin
      inflight_q <= {inflight_q[OBUF_RD_LAT-2:0], rd_issue};
      if (ctl_parse_start) begin
        rd_next_q <= '0;
        recv_q    <= '0;
      end else begin
        if (rd_issue) rd_next_q <= rd_next_q + 1'b1;
        if (rd_return) recv_q <= recv_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rd_return) ring_q[recv_q[2:0]] <= obuf_lz4d_rd_data;
  end

  // ==========================================================================
  // Byte window at pos
  // ==========================================================================

  logic [            2:0] slot_lo;
  logic [            2:0] slot_hi;
  logic [    2*BLK_W-1:0] word_pair;
  logic [8*WIN_BYTES-1:0] win;

  assign slot_lo   = pos_word[2:0];
  assign slot_hi   = pos_word[2:0] + 3'd1;
  assign word_pair = {ring_q[slot_hi], ring_q[slot_lo]};
  assign win       = (8 * WIN_BYTES)'(word_pair >> {pos_q[3:0], 3'b000});

  function automatic logic bytes_ready(logic [POS_W-1:0] pos, logic [POS_W-1:0] recv, logic loaded,
                                       logic [4:0] need);
    return loaded || (pos + POS_W'(need) <= recv);
  endfunction

  // ==========================================================================
  // Token decode
  // ==========================================================================

  logic [          7:0] token;
  logic [          3:0] token_lit;
  logic [          3:0] token_mlen;
  logic [    POS_W-1:0] stored_pos;
  logic [    POS_W-1:0] lit_end_fast;
  logic [    POS_W-1:0] off_end_fast;
  logic [         15:0] offset_fast;
  logic [         15:0] offset_here;
  logic [REC_LEN_W-1:0] out_plus_lit;
  logic [          5:0] seq_len_fast;

  assign token        = win[7:0];
  assign token_lit    = token[7:4];
  assign token_mlen   = token[3:0];
  assign stored_pos   = POS_W'(stored_q);
  assign lit_end_fast = pos_q + POS_W'(token_lit) + POS_W'(1);
  assign off_end_fast = pos_q + POS_W'(token_lit) + POS_W'(3);
  assign out_plus_lit = out_q + REC_LEN_W'(token_lit);
  assign seq_len_fast = 6'(token_lit) + 6'(token_mlen) + 6'd4;
  assign offset_here  = win[15:0];

  always_comb begin
    offset_fast = '0;
    for (int lit = 0; lit < 15; lit++) begin
      if (token_lit == 4'(lit)) offset_fast = win[8*(lit+1)+:16];
    end
  end

  // ==========================================================================
  // Extension bytes and chunk sizes
  // ==========================================================================

  logic [          7:0] ext_byte;
  logic [    ACC_W-1:0] lit_sum;
  logic [    ACC_W-1:0] match_sum;
  logic [    POS_W-1:0] lit_end_slow;
  logic [          4:0] chunk;
  logic [REC_LEN_W-1:0] chunk_left;

  assign ext_byte     = win[7:0];
  assign lit_sum      = lit_q + ACC_W'(ext_byte);
  assign match_sum    = match_q + ACC_W'(ext_byte);
  assign lit_end_slow = pos_q + POS_W'(lit_sum) + POS_W'(1);

  always_comb begin
    if (state_q == PARSE_RAW) begin
      chunk_left = rem_q;
    end else begin
      chunk_left = REC_LEN_W'(lit_q);
    end
    chunk = (chunk_left >= REC_LEN_W'(LIT_BYTES)) ? 5'(LIT_BYTES) : 5'(chunk_left);
  end

  // ==========================================================================
  // Sequence step
  // ==========================================================================

  function automatic seg_t seg_lit(logic [REC_LEN_W-1:0] len, logic [8*LIT_BYTES-1:0] data);
    seg_t seg;
    seg      = '0;
    seg.kind = SEG_LIT;
    seg.len  = len;
    seg.err  = ERR_OK;
    seg.data = data;
    return seg;
  endfunction

  function automatic seg_t seg_match(logic [REC_LEN_W-1:0] len, logic [15:0] offset);
    seg_t seg;
    seg        = '0;
    seg.kind   = SEG_MATCH;
    seg.len    = len;
    seg.offset = offset;
    seg.err    = ERR_OK;
    return seg;
  endfunction

  function automatic seg_t seg_end(err_e err);
    seg_t seg;
    seg      = '0;
    seg.kind = SEG_END;
    seg.err  = err;
    return seg;
  endfunction

  assign step = active && segq_parse_room && fetch_parse_room && !ctl_parse_abort;

  // Far matches also go to the read-ahead queue, one cycle later
  logic                      far_push;
  seg_kind_e                 far_kind;
  logic      [         15:0] far_offset;
  logic      [REC_LEN_W-1:0] far_len;
  logic      [REC_LEN_W-1:0] match_start;
  logic                      far_valid_q;
  logic      [REC_LEN_W-1:0] far_start_q;
  logic      [REC_LEN_W-1:0] far_offset_q;
  logic      [REC_LEN_W-1:0] far_len_q;

  assign far_kind = parse_segq_push1_valid ? parse_segq_push1.kind : parse_segq_push0.kind;
  assign far_offset = parse_segq_push1_valid ? parse_segq_push1.offset : parse_segq_push0.offset;
  assign far_len = parse_segq_push1_valid ? parse_segq_push1.len : parse_segq_push0.len;
  assign far_push    = (parse_segq_push0_valid || parse_segq_push1_valid) &&
                       (far_kind == SEG_MATCH) && (far_offset > 16'(NEAR_MAX));
  assign match_start = (state_q == PARSE_TOKEN) ? out_plus_lit : out_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      far_valid_q <= 1'b0;
    end else begin
      far_valid_q <= far_push;
    end
  end

  always_ff @(posedge clk) begin
    if (far_push) begin
      far_start_q  <= match_start;
      far_offset_q <= REC_LEN_W'(far_offset);
      far_len_q    <= far_len;
    end
  end

  assign parse_fetch_push_valid = far_valid_q;
  assign parse_fetch_push.src   = far_start_q - far_offset_q;
  assign parse_fetch_push.len   = far_len_q;

  always_comb begin
    state_d                = state_q;
    pos_d                  = pos_q;
    out_d                  = out_q;
    rem_d                  = rem_q;
    lit_d                  = lit_q;
    match_d                = match_q;
    token_match_d          = token_match_q;
    offset_d               = offset_q;

    parse_segq_push0_valid = 1'b0;
    parse_segq_push1_valid = 1'b0;
    parse_segq_push0       = seg_end(ERR_LZ4);
    parse_segq_push1       = seg_end(ERR_LZ4);

    if (step) begin
      case (state_q)

        // Token, short literal run, offset and short match in one cycle
        PARSE_TOKEN: begin
          if (bytes_ready(pos_q, recv_bytes, all_loaded, 5'(FAST_NEED))) begin
            if (pos_q >= stored_pos) begin
              parse_segq_push0_valid = 1'b1;
              state_d                = PARSE_DONE;
            end else if (token_lit == 4'd15) begin
              lit_d         = ACC_W'(15);
              token_match_d = token_mlen;
              pos_d         = pos_q + POS_W'(1);
              state_d       = PARSE_LIT_EXT;
            end else if ((lit_end_fast > stored_pos) || (REC_LEN_W'(token_lit) > rem_q)) begin
              parse_segq_push0_valid = 1'b1;
              state_d                = PARSE_DONE;
            end else begin
              parse_segq_push0 = seg_lit(REC_LEN_W'(token_lit), win[8+:8*LIT_BYTES]);
              if (REC_LEN_W'(token_lit) == rem_q) begin
                parse_segq_push0_valid = (token_lit != 4'd0);
                parse_segq_push1_valid = 1'b1;
                parse_segq_push1       = seg_end(ERR_OK);
                state_d                = PARSE_DONE;
              end else if ((off_end_fast > stored_pos) || (offset_fast == 16'd0) ||
                           (offset_fast > 16'(out_plus_lit))) begin
                parse_segq_push0_valid = (token_lit != 4'd0);
                parse_segq_push1_valid = 1'b1;
                state_d                = PARSE_DONE;
              end else if (token_mlen == 4'd15) begin
                parse_segq_push0_valid = (token_lit != 4'd0);
                offset_d               = offset_fast;
                match_d                = ACC_W'(19);
                out_d                  = out_plus_lit;
                rem_d                  = rem_q - REC_LEN_W'(token_lit);
                pos_d                  = off_end_fast;
                state_d                = PARSE_MATCH_EXT;
              end else if (REC_LEN_W'(seq_len_fast) > rem_q) begin
                parse_segq_push0_valid = (token_lit != 4'd0);
                parse_segq_push1_valid = 1'b1;
                state_d                = PARSE_DONE;
              end else begin
                parse_segq_push0_valid = (token_lit != 4'd0);
                parse_segq_push1_valid = 1'b1;
                parse_segq_push1 = seg_match(REC_LEN_W'(token_mlen) + REC_LEN_W'(4), offset_fast);
                out_d = out_q + REC_LEN_W'(seq_len_fast);
                rem_d = rem_q - REC_LEN_W'(seq_len_fast);
                pos_d = off_end_fast;
              end
            end
          end
        end

        // Literal length extension, one byte per cycle
        PARSE_LIT_EXT: begin
          if (bytes_ready(pos_q, recv_bytes, all_loaded, 5'd1)) begin
            if ((pos_q >= stored_pos) || (lit_sum >= ACC_LIMIT)) begin
              parse_segq_push0_valid = 1'b1;
              state_d                = PARSE_DONE;
            end else if (ext_byte != 8'hff) begin
              if ((lit_end_slow > stored_pos) || (lit_sum > ACC_W'(rem_q))) begin
                parse_segq_push0_valid = 1'b1;
                state_d                = PARSE_DONE;
              end else begin
                lit_d   = lit_sum;
                pos_d   = pos_q + POS_W'(1);
                state_d = PARSE_LIT_COPY;
              end
            end else begin
              lit_d = lit_sum;
              pos_d = pos_q + POS_W'(1);
            end
          end
        end

        // Long literal run and raw payload, sixteen bytes per cycle
        PARSE_LIT_COPY, PARSE_RAW: begin
          // An empty raw record ends when its first payload word arrives,
          // the cycle in which a longer one sends its first bytes
          if ((state_q == PARSE_RAW) && (rem_q == '0)) begin
            if (bytes_ready(pos_q, recv_bytes, all_loaded, 5'd1)) begin
              parse_segq_push0_valid = 1'b1;
              parse_segq_push0       = seg_end(ERR_OK);
              state_d                = PARSE_DONE;
            end
          end else if (bytes_ready(pos_q, recv_bytes, all_loaded, chunk)) begin
            parse_segq_push0_valid = 1'b1;
            parse_segq_push0       = seg_lit(REC_LEN_W'(chunk), win[0+:8*LIT_BYTES]);
            pos_d                  = pos_q + POS_W'(chunk);
            out_d                  = out_q + REC_LEN_W'(chunk);
            rem_d                  = rem_q - REC_LEN_W'(chunk);
            lit_d                  = lit_q - ACC_W'(chunk);
            if (chunk_left == REC_LEN_W'(chunk)) begin
              if (rem_q == REC_LEN_W'(chunk)) begin
                parse_segq_push1_valid = 1'b1;
                parse_segq_push1       = seg_end(ERR_OK);
                state_d                = PARSE_DONE;
              end else if (state_q == PARSE_LIT_COPY) begin
                state_d = PARSE_OFFSET;
              end
            end
          end
        end

        // Offset after a long literal run
        PARSE_OFFSET: begin
          if (bytes_ready(pos_q, recv_bytes, all_loaded, 5'd2)) begin
            if ((pos_q + POS_W'(2) > stored_pos) || (offset_here == 16'd0) ||
                (offset_here > 16'(out_q))) begin
              parse_segq_push0_valid = 1'b1;
              state_d                = PARSE_DONE;
            end else if (token_match_q == 4'd15) begin
              offset_d = offset_here;
              match_d  = ACC_W'(19);
              pos_d    = pos_q + POS_W'(2);
              state_d  = PARSE_MATCH_EXT;
            end else if (REC_LEN_W'(token_match_q) + REC_LEN_W'(4) > rem_q) begin
              parse_segq_push0_valid = 1'b1;
              state_d                = PARSE_DONE;
            end else begin
              parse_segq_push0_valid = 1'b1;
              parse_segq_push0 = seg_match(REC_LEN_W'(token_match_q) + REC_LEN_W'(4), offset_here);
              out_d = out_q + REC_LEN_W'(token_match_q) + REC_LEN_W'(4);
              rem_d = rem_q - REC_LEN_W'(token_match_q) - REC_LEN_W'(4);
              pos_d = pos_q + POS_W'(2);
              state_d = PARSE_TOKEN;
            end
          end
        end

        // Match length extension, one byte per cycle
        PARSE_MATCH_EXT: begin
          if (bytes_ready(pos_q, recv_bytes, all_loaded, 5'd1)) begin
            if ((pos_q >= stored_pos) || (match_sum >= ACC_LIMIT)) begin
              parse_segq_push0_valid = 1'b1;
              state_d                = PARSE_DONE;
            end else if (ext_byte != 8'hff) begin
              if (match_sum > ACC_W'(rem_q)) begin
                parse_segq_push0_valid = 1'b1;
                state_d                = PARSE_DONE;
              end else begin
                parse_segq_push0_valid = 1'b1;
                parse_segq_push0       = seg_match(REC_LEN_W'(match_sum), offset_q);
                out_d                  = out_q + REC_LEN_W'(match_sum);
                rem_d                  = rem_q - REC_LEN_W'(match_sum);
                pos_d                  = pos_q + POS_W'(1);
                state_d                = PARSE_TOKEN;
              end
            end else begin
              match_d = match_sum;
              pos_d   = pos_q + POS_W'(1);
            end
          end
        end

        default: ;
      endcase
    end
  end

  // ==========================================================================
  // State registers
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q        <= PARSE_IDLE;
      pos_q          <= '0;
      stored_q       <= '0;
      out_q          <= '0;
      rem_q          <= '0;
      lit_q          <= '0;
      match_q        <= '0;
      token_match_q  <= '0;
      offset_q       <= '0;
      buf_q          <= 1'b0;
      words_stored_q <= '0;
    end else if (ctl_parse_start) begin
      state_q        <= ctl_parse_raw ? PARSE_RAW : PARSE_TOKEN;
      pos_q          <= '0;
      stored_q       <= ctl_parse_stored;
      out_q          <= '0;
      rem_q          <= ctl_parse_len;
      lit_q          <= '0;
      match_q        <= '0;
      token_match_q  <= '0;
      offset_q       <= '0;
      buf_q          <= ctl_parse_buf;
      words_stored_q <= WORD_CNT_W'((POS_W'(ctl_parse_stored) + POS_W'(15)) >> 4);
    end else if (ctl_parse_abort && active) begin
      state_q <= PARSE_DONE;
    end else if (step) begin
      state_q       <= state_d;
      pos_q         <= pos_d;
      out_q         <= out_d;
      rem_q         <= rem_d;
      lit_q         <= lit_d;
      match_q       <= match_d;
      token_match_q <= token_match_d;
      offset_q      <= offset_d;
    end
  end

endmodule
