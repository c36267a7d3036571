// ============================================================================
// ade_dfl_enc_sym.sv : code tables and the op to bit chunk pipeline
// ============================================================================

module ade_dfl_enc_sym
  import ade_dfl_pkg::*;
  import ade_dfl_enc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                     tree_enc_wr_en,
    input logic                     tree_enc_wr_set,
    input table_e                   tree_enc_wr_table,
    input logic   [            8:0] tree_enc_wr_addr,
    input logic   [     CODE_W-1:0] tree_enc_wr_code,
    input logic   [CODE_BITS_W-1:0] tree_enc_wr_bits,

    input logic                in_valid,
    input enc_op_t             in_op,
    input logic    [ 3:0][7:0] in_lits,
    input logic    [63:0]      in_word,

    output logic   chunk_valid,
    output chunk_t chunk,

    output logic set_free,
    output logic set_free_id
);

  localparam int ENTRY_W = CODE_W + CODE_BITS_W;

  // ==========================================================================
  // Length and distance codes
  // ==========================================================================

  // Length 3..258 to its symbol less 256, extra bits and extra value
  function automatic logic [12:0] len_code(input logic [8:0] len);
    logic [7:0] base;
    logic [4:0] sym;
    logic [2:0] extra_bits;
    logic [4:0] extra;
    base       = 8'(len - 9'd3);
    sym        = 5'd1 + 5'(base[2:0]);
    extra_bits = '0;
    extra      = '0;
    if (len == 9'd258) begin
      sym = 5'd29;
    end else if (base >= 8'd8) begin
      for (int msb = 3; msb <= 7; msb++) begin
        if (base[msb]) begin
          sym        = 5'(5 + 4 * (msb - 2)) + 5'((base >> (msb - 2)) & 8'd3);
          extra_bits = 3'(msb - 2);
          extra      = 5'(base & ((8'd1 << (msb - 2)) - 8'd1));
        end
      end
    end
    return {sym, extra_bits, extra};
  endfunction

  // Distance 1..32768 to its symbol, extra bits and extra value
  function automatic logic [21:0] dist_code(input logic [DIST_W-1:0] distance);
    logic [DIST_W-1:0] base;
    logic [       4:0] sym;
    logic [       3:0] extra_bits;
    logic [      12:0] extra;
    base       = distance - DIST_W'(1);
    sym        = 5'(base[1:0]);
    extra_bits = '0;
    extra      = '0;
    for (int msb = 2; msb < DIST_W - 1; msb++) begin
      if (base[msb]) begin
        sym        = 5'(2 * msb) + 5'(base[msb-1]);
        extra_bits = 4'(msb - 1);
        extra      = 13'(base & ((DIST_W'(1) << (msb - 1)) - DIST_W'(1)));
      end
    end
    return {sym, extra_bits, extra};
  endfunction

  // A code masked to its length, so an unused lane adds nothing
  function automatic logic [14:0] lane_code(input logic [CODE_W-1:0] code, input logic [4:0] len);
    return 15'(code & ~(CODE_W'('1) << len));
  endfunction

  // ==========================================================================
  // Tables
  // ==========================================================================

  logic [1:0][LITLEN_SYMS-1:0][ENTRY_W-1:0] litlen_q;
  logic [1:0][  DIST_SYMS-1:0][ENTRY_W-1:0] dist_q;
  logic [1:0][  HDR_DEPTH-1:0][ENTRY_W-1:0] hdr_q;

  // Written by the tree builder before the descriptor that names the set, so
  // the tables need no reset.
  always_ff @(posedge clk) begin
    if (tree_enc_wr_en) begin
      case (tree_enc_wr_table)
        TBL_LITLEN: begin
          if (tree_enc_wr_addr < 9'(LITLEN_SYMS)) begin
            litlen_q[tree_enc_wr_set][tree_enc_wr_addr] <= {tree_enc_wr_bits, tree_enc_wr_code};
          end
        end
        TBL_DIST: begin
          if (tree_enc_wr_addr < 9'(DIST_SYMS)) begin
            dist_q[tree_enc_wr_set][tree_enc_wr_addr] <= {tree_enc_wr_bits, tree_enc_wr_code};
          end
        end
        TBL_HEADER: begin
          if (tree_enc_wr_addr < 9'(HDR_DEPTH)) begin
            hdr_q[tree_enc_wr_set][tree_enc_wr_addr] <= {tree_enc_wr_bits, tree_enc_wr_code};
          end
        end
        default: ;
      endcase
    end
  end

  // ==========================================================================
  // Stage 1: op intake
  // ==========================================================================

  logic                s1_valid_q;
  enc_op_t             s1_op_q;
  logic    [ 3:0][7:0] s1_lits_q;
  logic    [63:0]      s1_word_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      s1_op_q   <= in_op;
      s1_lits_q <= in_lits;
      s1_word_q <= in_word;
    end
  end

  // ==========================================================================
  // Stage 2: length and distance codes
  // ==========================================================================

  logic                                                  s2_valid_q;
  // Only the fields read after stage 1 are used from here on.
  /* verilator lint_off UNUSEDSIGNAL */
  enc_op_t                                               s2_op_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic    [        3:0][              7:0]              s2_lits_q;
  logic    [       63:0]                                 s2_word_q;
  logic    [        4:0]                                 s2_len_sym_q;
  logic    [        2:0]                                 s2_len_extra_bits_q;
  logic    [        4:0]                                 s2_len_extra_q;
  logic    [        4:0]                                 s2_dist_sym_q;
  logic    [        3:0]                                 s2_dist_extra_bits_q;
  logic    [       12:0]                                 s2_dist_extra_q;
  logic    [ENTRY_W-1:0]                                 s2_hdr_entry_q;

  // The header entry is read a stage early, since its table is the largest.
  logic    [        1:0][2**HDR_ADDR_W-1:0][ENTRY_W-1:0] hdr_view;
  logic    [        1:0][      ENTRY_W-1:0]              hdr_read;

  always_comb begin
    for (int set = 0; set < 2; set++) begin
      for (int entry = 0; entry < 2 ** HDR_ADDR_W; entry++) begin
        hdr_view[set][entry] = (entry < HDR_DEPTH) ? hdr_q[set][entry] : '0;
      end
      hdr_read[set] = hdr_view[set][s1_op_q.hdr_addr];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid_q) begin
      s2_op_q <= s1_op_q;
      s2_lits_q <= s1_lits_q;
      s2_word_q <= s1_word_q;
      {s2_len_sym_q, s2_len_extra_bits_q, s2_len_extra_q} <= len_code(s1_op_q.piece_len);
      {s2_dist_sym_q, s2_dist_extra_bits_q, s2_dist_extra_q} <= dist_code(s1_op_q.distance);
      // End of block takes the length lane as symbol 256.
      if (s1_op_q.kind == OP_EOB) s2_len_sym_q <= '0;
      s2_hdr_entry_q <= hdr_read[s1_op_q.set];
    end
  end

  // ==========================================================================
  // Stage 3: table reads
  // ==========================================================================

  logic                                             s3_valid_q;
  op_kind_e                                         s3_kind_q;
  logic     [        3:0][ CODE_W-1:0]              s3_lit_code_q;
  logic     [        3:0][        4:0]              s3_lit_len_q;
  logic     [       31:0]                           s3_head_code_q;
  logic     [        5:0]                           s3_head_len_q;
  logic     [        4:0]                           s3_head_extra_q;
  logic     [        2:0]                           s3_head_extra_bits_q;
  logic     [ CODE_W-1:0]                           s3_dist_code_q;
  logic     [        4:0]                           s3_dist_len_q;
  logic     [       12:0]                           s3_dist_extra_q;
  logic     [        3:0]                           s3_dist_extra_bits_q;
  logic     [       63:0]                           s3_word_q;
  logic     [        3:0]                           s3_word_bytes_q;
  logic                                             s3_align_q;

  logic     [ENTRY_W-1:0]                           head_entry;
  logic     [ENTRY_W-1:0]                           dist_entry;
  logic     [        3:0][ENTRY_W-1:0]              lit_entry;

  // Both sets are read and the set picks late, so the set flop drives only
  // the last mux. The length view is padded to a power of two, so no read
  // passes the table's end.
  logic     [        1:0][        3:0][ENTRY_W-1:0] lit_read;
  logic     [        1:0][ENTRY_W-1:0]              len_read;
  logic     [        1:0][ENTRY_W-1:0]              dist_read;
  logic     [        1:0][       31:0][ENTRY_W-1:0] dist_view;
  logic     [        1:0][       31:0][ENTRY_W-1:0] len_view;

  always_comb begin
    dist_view = '0;
    len_view  = '0;
    for (int set = 0; set < 2; set++) begin
      for (int sym = 0; sym < DIST_SYMS; sym++) dist_view[set][sym] = dist_q[set][sym];
      for (int sym = EOB_SYM; sym < LITLEN_SYMS; sym++) begin
        len_view[set][sym-EOB_SYM] = litlen_q[set][sym];
      end
      for (int lane = 0; lane < 4; lane++) begin
        lit_read[set][lane] = litlen_q[set][s2_lits_q[lane]];
      end
      len_read[set]  = len_view[set][s2_len_sym_q];
      dist_read[set] = dist_view[set][s2_dist_sym_q];
    end

    lit_entry  = lit_read[s2_op_q.set];
    dist_entry = dist_read[s2_op_q.set];
    head_entry = (s2_op_q.kind == OP_HDR) ? s2_hdr_entry_q : len_read[s2_op_q.set];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid_q <= 1'b0;
      set_free   <= 1'b0;
    end else begin
      s3_valid_q <= s2_valid_q;
      set_free   <= s2_valid_q && s2_op_q.set_free;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid_q) begin
      s3_kind_q       <= s2_op_q.kind;
      set_free_id     <= s2_op_q.set;
      s3_word_q       <= s2_word_q;
      s3_word_bytes_q <= s2_op_q.word_bytes;
      s3_align_q      <= s2_op_q.align;

      for (int lane = 0; lane < 4; lane++) begin
        s3_lit_code_q[lane] <= lit_entry[lane][CODE_W-1:0];
        s3_lit_len_q[lane]  <= (s2_op_q.kind == OP_SEQ && 3'(lane) < s2_op_q.lit_count) ?
            lit_entry[lane][ENTRY_W-1:CODE_W] : 5'd0;
      end

      s3_head_code_q       <= 32'(head_entry[CODE_W-1:0]);
      s3_head_len_q        <= 6'(head_entry[ENTRY_W-1:CODE_W]);
      s3_head_extra_q      <= s2_len_extra_q;
      s3_head_extra_bits_q <= '0;
      s3_dist_code_q       <= dist_entry[CODE_W-1:0];
      s3_dist_len_q        <= '0;
      s3_dist_extra_q      <= s2_dist_extra_q;
      s3_dist_extra_bits_q <= '0;

      case (s2_op_q.kind)
        OP_SEQ: begin
          if (s2_op_q.piece) begin
            s3_head_extra_bits_q <= s2_len_extra_bits_q;
            s3_dist_len_q        <= dist_entry[ENTRY_W-1:CODE_W];
            s3_dist_extra_bits_q <= s2_dist_extra_bits_q;
          end else begin
            s3_head_len_q <= '0;
          end
        end
        OP_BITS: begin
          s3_head_code_q <= s2_op_q.bits;
          s3_head_len_q  <= s2_op_q.bits_len;
        end
        OP_HDR, OP_EOB: ;
        default: s3_head_len_q <= '0;
      endcase
    end
  end

  // ==========================================================================
  // Stage 4: lane pairs
  // ==========================================================================

  logic            s4_valid_q;
  op_kind_e        s4_kind_q;
  logic     [29:0] s4_low_q;
  logic     [ 4:0] s4_low_len_q;
  logic     [29:0] s4_high_q;
  logic     [ 4:0] s4_high_len_q;
  logic     [36:0] s4_head_q;
  logic     [ 5:0] s4_head_len_q;
  logic     [27:0] s4_dist_q;
  logic     [ 5:0] s4_dist_len_q;
  logic     [63:0] s4_word_q;
  logic     [ 3:0] s4_word_bytes_q;
  logic            s4_align_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s4_valid_q <= 1'b0;
    end else begin
      s4_valid_q <= s3_valid_q;
    end
  end

  // Each part is masked to its length, so parts are joined by OR.
  logic [29:0] low_pair;
  logic [29:0] high_pair;
  logic [36:0] head_part;
  logic [27:0] dist_part;

  always_comb begin
    low_pair = 30'(lane_code(s3_lit_code_q[0], s3_lit_len_q[0])) |
        (30'(lane_code(s3_lit_code_q[1], s3_lit_len_q[1])) << s3_lit_len_q[0]);
    high_pair = 30'(lane_code(s3_lit_code_q[2], s3_lit_len_q[2])) |
        (30'(lane_code(s3_lit_code_q[3], s3_lit_len_q[3])) << s3_lit_len_q[2]);
    head_part = 37'(s3_head_code_q & 32'(~(33'h1_FFFF_FFFF << s3_head_len_q))) |
        (37'(s3_head_extra_q & 5'(~(8'hFF << s3_head_extra_bits_q))) << s3_head_len_q);
    dist_part = 28'(lane_code(s3_dist_code_q, s3_dist_len_q)) |
        (28'(s3_dist_extra_q & 13'(~(16'hFFFF << s3_dist_extra_bits_q))) << s3_dist_len_q);
  end

  always_ff @(posedge clk) begin
    if (s3_valid_q) begin
      s4_kind_q       <= s3_kind_q;
      s4_word_q       <= s3_word_q;
      s4_word_bytes_q <= s3_word_bytes_q;
      s4_align_q      <= s3_align_q;
      s4_low_q        <= low_pair;
      s4_low_len_q    <= s3_lit_len_q[0] + s3_lit_len_q[1];
      s4_high_q       <= high_pair;
      s4_high_len_q   <= s3_lit_len_q[2] + s3_lit_len_q[3];
      s4_head_q       <= head_part;
      s4_head_len_q   <= s3_head_len_q + 6'(s3_head_extra_bits_q);
      s4_dist_q       <= dist_part;
      s4_dist_len_q   <= 6'(s3_dist_len_q) + 6'(s3_dist_extra_bits_q);
    end
  end


  // ==========================================================================
  // Stage 5: halves
  // ==========================================================================

  logic            s5_valid_q;
  op_kind_e        s5_kind_q;
  logic     [59:0] s5_lits_q;
  logic     [ 5:0] s5_lits_len_q;
  logic     [63:0] s5_tail_q;
  logic     [ 6:0] s5_tail_len_q;
  logic     [63:0] s5_word_q;
  logic     [ 3:0] s5_word_bytes_q;
  logic            s5_align_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s5_valid_q <= 1'b0;
    end else begin
      s5_valid_q <= s4_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (s4_valid_q) begin
      s5_kind_q       <= s4_kind_q;
      s5_word_q       <= s4_word_q;
      s5_word_bytes_q <= s4_word_bytes_q;
      s5_align_q      <= s4_align_q;
      s5_lits_q       <= 60'(s4_low_q) | (60'(s4_high_q) << s4_low_len_q);
      s5_lits_len_q   <= 6'(s4_low_len_q) + 6'(s4_high_len_q);
      s5_tail_q       <= 64'(s4_head_q) | (64'(s4_dist_q) << s4_head_len_q);
      s5_tail_len_q   <= 7'(s4_head_len_q) + 7'(s4_dist_len_q);
    end
  end

  // ==========================================================================
  // Stage 6: chunk
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chunk_valid <= 1'b0;
    end else begin
      chunk_valid <= s5_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (s5_valid_q) begin
      chunk.align <= s5_align_q || (s5_kind_q == OP_END);
      chunk.flush <= (s5_kind_q == OP_END);
      chunk.fail  <= (s5_kind_q == OP_ABORT);
      if (s5_kind_q == OP_WORD) begin
        chunk.data <= CHUNK_W'(s5_word_q);
        chunk.len  <= {1'b0, s5_word_bytes_q, 3'd0};
      end else begin
        chunk.data <= CHUNK_W'(s5_lits_q) | (CHUNK_W'(s5_tail_q) << s5_lits_len_q);
        chunk.len  <= CHUNK_LEN_W'(s5_lits_len_q) + CHUNK_LEN_W'(s5_tail_len_q);
      end
    end
  end

endmodule
