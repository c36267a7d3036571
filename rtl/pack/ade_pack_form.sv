// ============================================================================
// ade_pack_form.sv : LZ4 byte formation and staging word join
// ============================================================================

module ade_pack_form
  import ade_pkg::*;
  import ade_pack_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Decoded sequences
    input  logic     [1:0] win_valid,
    input  seq_dec_t       win_seq  [2],
    output logic     [1:0] win_take,

    // Literal window
    input  logic [BLK_W-1:0] lz4c_pack_lit_data,
    input  logic [      4:0] lz4c_pack_lit_avail,
    output logic [      4:0] pack_lz4c_lit_pop,

    // Records in formation order
    input  logic      form_rec_valid,
    input  form_rec_t form_rec,
    output logic      form_rec_pop,

    // Staging write
    output logic                stage_wr_en,
    output logic                stage_wr_buf,
    output logic [  WORD_W-1:0] stage_wr_addr,
    output logic [   BLK_W-1:0] stage_wr_data,
    output logic [REC_ID_W-1:0] stage_wr_rec,
    output logic                stage_wr_last
);

  // ==========================================================================
  // Segment sizes
  // ==========================================================================

  // A chunk of up to 16 bytes is cut from the head sequence, in order:
  // token, literal-length bytes, literals, offset and match-length bytes.
  // When the head is fresh and short, the next short sequence of the same
  // record follows it in the same chunk.

  logic                     started_q;
  logic     [    EXT_W-1:0] rem_ext_q;
  logic     [REC_LEN_W-1:0] rem_lit_q;
  logic     [   TAIL_W-1:0] rem_tail_q;
  logic                     rec_begun_q;
  logic                     bubble_q;

  // A chunk reads only the fields its segments need
  /* verilator lint_off UNUSEDSIGNAL */
  seq_dec_t                 head;
  seq_dec_t                 next;
  /* verilator lint_on UNUSEDSIGNAL */
  logic     [    EXT_W-1:0] cur_ext;
  logic     [REC_LEN_W-1:0] cur_lit;
  logic     [   TAIL_W-1:0] cur_tail;
  logic     [          5:0] ext_clip;
  logic     [          5:0] lit_clip;
  logic     [          5:0] tail_clip;
  logic     [          5:0] avail;
  logic     [          5:0] size_tok;
  logic     [          5:0] size_ext;
  logic     [          5:0] size_lit;
  logic     [          5:0] size_tail;
  logic     [          5:0] size_next_lit;
  logic     [          5:0] size_next_tail;
  logic                     ext_done;
  logic                     lit_done;
  logic                     head_done;
  logic                     pair;
  logic                     can_form;
  logic     [          5:0] chunk_len;
  logic                     fire;
  logic                     fire_last;

  assign head      = win_seq[0];
  assign next      = win_seq[1];

  assign cur_ext   = started_q ? rem_ext_q : head.lit_ext;
  assign cur_lit   = started_q ? rem_lit_q : head.lit_len;
  assign cur_tail  = started_q ? rem_tail_q : head.tail_len;

  assign ext_clip  = (32'(cur_ext) > 32'd16) ? 6'd16 : 6'(cur_ext);
  assign lit_clip  = (32'(cur_lit) > 32'd16) ? 6'd16 : 6'(cur_lit);
  assign tail_clip = (32'(cur_tail) > 32'd16) ? 6'd16 : 6'(cur_tail);
  assign avail     = 6'(lz4c_pack_lit_avail);

  function automatic logic [5:0] min6(logic [5:0] a, logic [5:0] b);
    return (a < b) ? a : b;
  endfunction

  always_comb begin
    size_tok  = started_q ? 6'd0 : 6'd1;
    size_ext  = min6(ext_clip, 6'd16 - size_tok);
    ext_done  = (32'(cur_ext) == 32'(size_ext));
    size_lit  = ext_done ? min6(min6(lit_clip, 6'd16 - size_tok - size_ext), avail) : 6'd0;
    lit_done  = ext_done && (32'(cur_lit) == 32'(size_lit));
    size_tail = lit_done ? min6(tail_clip, 6'd16 - size_tok - size_ext - size_lit) : 6'd0;
    head_done = lit_done && (32'(cur_tail) == 32'(size_tail));
  end

  // Pairing
  assign pair = !started_q && win_valid[1] && head.pairable && next.pairable && !head.last &&
                ((6'(head.pair_bytes) + 6'(next.pair_bytes)) <= 6'd16) &&
                ((6'(head.lit_len) + 6'(next.lit_len)) <= avail);

  assign size_next_lit = pair ? 6'(next.lit_len) : 6'd0;
  assign size_next_tail = pair ? 6'(next.tail_len) : 6'd0;

  assign chunk_len = size_tok + size_ext + size_lit + size_tail +
                     (pair ? 6'd1 : 6'd0) + size_next_lit + size_next_tail;

  assign can_form = win_valid[0] && form_rec_valid && !bubble_q;
  assign fire = can_form && (chunk_len != 6'd0);
  assign fire_last = fire && (pair ? next.last : (head_done && head.last));

  assign win_take = !fire ? 2'd0 : pair ? 2'd2 : head_done ? 2'd1 : 2'd0;
  assign pack_lz4c_lit_pop = fire ? 5'(size_lit + size_next_lit) : 5'd0;
  assign form_rec_pop = fire_last;

  // ==========================================================================
  // Progress
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q   <= 1'b0;
      rem_ext_q   <= '0;
      rem_lit_q   <= '0;
      rem_tail_q  <= '0;
      rec_begun_q <= 1'b0;
      bubble_q    <= 1'b0;
    end else begin
      if (fire) begin
        started_q  <= !(head_done || pair);
        rem_ext_q  <= cur_ext - EXT_W'(size_ext);
        rem_lit_q  <= cur_lit - REC_LEN_W'(size_lit);
        rem_tail_q <= cur_tail - TAIL_W'(size_tail);
      end
      if (fire) begin
        rec_begun_q <= !fire_last;
      end
      bubble_q <= fire_last;
    end
  end

  // ==========================================================================
  // Chunk bytes
  // ==========================================================================

  logic [     5:0] edge_ext;
  logic [     5:0] edge_lit;
  logic [     5:0] edge_tail;
  logic [     5:0] edge_next_tok;
  logic [     5:0] edge_next_lit;
  logic [     5:0] edge_next_tail;
  logic [     5:0] next_lit_shift;
  logic [TAIL_W:0] tail_done_base;
  logic [     7:0] chunk_byte     [16];

  assign edge_ext       = size_tok;
  assign edge_lit       = edge_ext + size_ext;
  assign edge_tail      = edge_lit + size_lit;
  assign edge_next_tok  = edge_tail + size_tail;
  assign edge_next_lit  = edge_next_tok + (pair ? 6'd1 : 6'd0);
  assign edge_next_tail = edge_next_lit + size_next_lit;
  assign next_lit_shift = edge_next_lit - size_lit;
  assign tail_done_base = (TAIL_W + 1)'(head.tail_len) - (TAIL_W + 1)'(cur_tail);

  // Literal bytes are picked by a shift of the literal word, not by an index
  // of a byte array. Synthesis cuts such an index read to the bytes that
  // edge_lit lets it reach and reads x above them, which the equivalence check
  // can only treat as a don't-care.
  always_comb begin
    for (int k = 0; k < 16; k++) begin
      logic [     5:0] pos;
      logic [TAIL_W:0] tail_index;
      logic [     5:0] next_index;
      pos        = 6'(k);
      tail_index = tail_done_base + (TAIL_W + 1)'(pos - edge_tail);
      next_index = pos - edge_next_tail;
      if (pos < edge_ext) begin
        chunk_byte[k] = head.token;
      end else if (pos < edge_lit) begin
        chunk_byte[k] = (ext_done && (pos - edge_ext == size_ext - 6'd1)) ? head.lit_rem : 8'hFF;
      end else if (pos < edge_tail) begin
        chunk_byte[k] = 8'(lz4c_pack_lit_data >> {4'(pos - edge_lit), 3'd0});
      end else if (pos < edge_next_tok) begin
        if (tail_index == '0) begin
          chunk_byte[k] = head.offset[7:0];
        end else if (tail_index == (TAIL_W + 1)'(1)) begin
          chunk_byte[k] = head.offset[15:8];
        end else if (tail_index == (TAIL_W + 1)'(head.tail_len) - (TAIL_W + 1)'(1)) begin
          chunk_byte[k] = head.match_rem;
        end else begin
          chunk_byte[k] = 8'hFF;
        end
      end else if (pos < edge_next_lit) begin
        chunk_byte[k] = next.token;
      end else if (pos < edge_next_tail) begin
        chunk_byte[k] = 8'(lz4c_pack_lit_data >> {4'(pos - next_lit_shift), 3'd0});
      end else if (next_index == 6'd0) begin
        chunk_byte[k] = next.offset[7:0];
      end else if (next_index == 6'd1) begin
        chunk_byte[k] = next.offset[15:8];
      end else if (next_index == 6'(next.tail_len) - 6'd1) begin
        chunk_byte[k] = next.match_rem;
      end else begin
        chunk_byte[k] = 8'hFF;
      end
    end
  end

  // ==========================================================================
  // Chunk register
  // ==========================================================================

  logic                chunk_valid_q;
  logic [         7:0] chunk_q       [16];
  logic [         4:0] chunk_len_q;
  logic                chunk_first_q;
  logic                chunk_last_q;
  logic                chunk_buf_q;
  logic [REC_ID_W-1:0] chunk_rec_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chunk_valid_q <= 1'b0;
    end else begin
      chunk_valid_q <= fire;
    end
  end

  always_ff @(posedge clk) begin
    if (fire) begin
      chunk_q       <= chunk_byte;
      chunk_len_q   <= 5'(chunk_len);
      chunk_first_q <= !rec_begun_q;
      chunk_last_q  <= fire_last;
      chunk_buf_q   <= form_rec.buf_sel;
      chunk_rec_q   <= form_rec.rec;
    end
  end

  // ==========================================================================
  // Leftover join
  // ==========================================================================

  // The unwritten upper part of the word being formed stays in the leftover
  // buffer and is joined below the next chunk in one cycle, as in the e203
  // fetch unit's leftover buffer (Hummingbird E200 RISC-V CPU, part 1:
  // instruction fetch, section IFU). A record starts with three placeholder
  // bytes where the prefix is inserted at output.

  logic [         7:0] left_q      [16];
  logic [         4:0] left_cnt_q;
  logic [  WORD_W-1:0] wptr_q;
  logic                flush_q;
  logic                flush_buf_q;
  logic [REC_ID_W-1:0] flush_rec_q;

  logic [         4:0] base_cnt;
  logic [  WORD_W-1:0] base_ptr;
  logic [         5:0] total;
  logic [         7:0] joined      [32];
  logic                full_word;

  assign base_cnt  = chunk_first_q ? 5'd3 : left_cnt_q;
  assign base_ptr  = chunk_first_q ? '0 : wptr_q;
  assign total     = 6'(base_cnt) + 6'(chunk_len_q);
  assign full_word = (total >= 6'd16);

  always_comb begin
    for (int i = 0; i < 32; i++) begin
      logic [5:0] src;
      src = 6'(i) - 6'(base_cnt);
      if (i < 16 && 5'(i) < base_cnt) begin
        joined[i] = left_q[i%16];
      end else if (6'(i) >= 6'(base_cnt) && src < 6'd16) begin
        joined[i] = chunk_q[4'(src)];
      end else begin
        joined[i] = 8'h00;
      end
    end
  end

  logic                wr_en_d;
  logic [  WORD_W-1:0] wr_addr_d;
  logic [         7:0] wr_word_d [16];
  logic                wr_last_d;
  logic                wr_buf_d;
  logic [REC_ID_W-1:0] wr_rec_d;

  always_comb begin
    wr_en_d   = 1'b0;
    wr_addr_d = base_ptr;
    wr_last_d = 1'b0;
    wr_buf_d  = chunk_buf_q;
    wr_rec_d  = chunk_rec_q;
    for (int i = 0; i < 16; i++) begin
      wr_word_d[i] = joined[i];
    end
    if (flush_q) begin
      wr_en_d   = 1'b1;
      wr_addr_d = wptr_q;
      wr_last_d = 1'b1;
      wr_buf_d  = flush_buf_q;
      wr_rec_d  = flush_rec_q;
      for (int i = 0; i < 16; i++) begin
        wr_word_d[i] = left_q[i];
      end
    end else if (chunk_valid_q) begin
      wr_en_d   = full_word || chunk_last_q;
      wr_last_d = chunk_last_q && (total <= 6'd16);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      left_cnt_q <= '0;
      wptr_q     <= '0;
      flush_q    <= 1'b0;
    end else begin
      flush_q <= chunk_valid_q && chunk_last_q && (total > 6'd16);
      if (chunk_valid_q) begin
        left_cnt_q <= full_word ? 5'(total - 6'd16) : 5'(total);
        wptr_q     <= full_word ? base_ptr + WORD_W'(1) : base_ptr;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (chunk_valid_q) begin
      for (int i = 0; i < 16; i++) begin
        left_q[i] <= full_word ? joined[i+16] : joined[i];
      end
      flush_buf_q <= chunk_buf_q;
      flush_rec_q <= chunk_rec_q;
    end
  end

  // ==========================================================================
  // Staging write
  // ==========================================================================

  logic                wr_en_q;
  logic                wr_buf_q;
  logic [  WORD_W-1:0] wr_addr_q;
  logic [   BLK_W-1:0] wr_data_q;
  logic [REC_ID_W-1:0] wr_rec_q;
  logic                wr_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_en_q <= 1'b0;
    end else begin
      wr_en_q <= wr_en_d;
    end
  end

  always_ff @(posedge clk) begin
    if (wr_en_d) begin
      wr_buf_q  <= wr_buf_d;
      wr_addr_q <= wr_addr_d;
      wr_rec_q  <= wr_rec_d;
      wr_last_q <= wr_last_d;
      for (int i = 0; i < 16; i++) begin
        wr_data_q[8*i+:8] <= wr_word_d[i];
      end
    end
  end

  assign stage_wr_en   = wr_en_q;
  assign stage_wr_buf  = wr_buf_q;
  assign stage_wr_addr = wr_addr_q;
  assign stage_wr_data = wr_data_q;
  assign stage_wr_rec  = wr_rec_q;
  assign stage_wr_last = wr_last_q;

endmodule
