// ============================================================================
// ade_dfl_enc_gen.sv : encoder block sequencing, store reads and op stream
// ============================================================================

module ade_dfl_enc_gen
  import ade_dfl_pkg::*;
  import ade_dfl_enc_pkg::*;
#(
    parameter int SEQ_FIFO_DEPTH = 8,
    parameter int WORD_CREDITS   = 6
) (
    input logic clk,
    input logic rst_n,

    input  logic      tree_enc_valid,
    output logic      tree_enc_ready,
    input  enc_desc_t tree_enc_desc,

    output logic                  enc_blk_seq_rd_en,
    output logic                  enc_blk_seq_rd_buf,
    output logic [SEQ_ADDR_W-1:0] enc_blk_seq_rd_addr,
    input  seq_t                  blk_enc_seq_rd_data,
    output logic                  enc_blk_byte_rd_en,
    output logic                  enc_blk_byte_rd_buf,
    output logic [BLK_WORD_W-1:0] enc_blk_byte_rd_addr,
    output logic                  enc_blk_release,
    output logic                  enc_blk_release_buf,

    input  logic [1:0] words_popped,
    output logic    op_valid,
    input  logic    op_ready,
    output enc_op_t op
);

  localparam int SEQ_ENTRY_W = 3 * BLK_LEN_W + DIST_W;
  localparam int CREDIT_W = 4;
  localparam int ADDR_DEPTH = WORD_CREDITS / 2 + 1;

  typedef enum logic [3:0] {
    GEN_IDLE,
    GEN_ABORT,
    GEN_HEAD,
    GEN_STORED_LEN,
    GEN_STORED_DATA,
    GEN_HDR,
    GEN_SEQ,
    GEN_EOB,
    GEN_DONE
  } gen_state_e;

  typedef struct packed {
    logic [BLK_LEN_W-1:0] start;
    logic [BLK_LEN_W-1:0] lit_len;
    logic [BLK_LEN_W-1:0] match_len;
    logic [DIST_W-1:0]    distance;
  } seq_entry_t;

  gen_state_e                   state_q;
  // The abort flag and sequence count are used at acceptance only.
  /* verilator lint_off UNUSEDSIGNAL */
  enc_desc_t                    desc_q;
  /* verilator lint_on UNUSEDSIGNAL */

  // Sequence fetch
  logic                         fetch_active_q;
  logic       [ SEQ_ADDR_W-1:0] fetch_addr_q;
  logic       [  SEQ_CNT_W-1:0] fetch_left_q;
  logic       [   CREDIT_W-1:0] seq_credit_q;
  logic                         seqf_pop_q;
  logic                         fetch_issue;
  logic                         r1_valid_q;
  logic                         r2_valid_q;
  seq_t                         r2_seq_q;
  logic       [  BLK_LEN_W-1:0] r2_span_q;
  logic       [  BLK_LEN_W-1:0] start_q;
  logic                         seqf_in_ready;
  logic                         seqf_valid;
  logic                         seqf_pop;
  logic       [SEQ_ENTRY_W-1:0] seqf_data;
  seq_entry_t                   seqf_head;

  // Sequence split
  logic                         seq_active_q;
  logic                         seq_finish;
  logic       [  BLK_LEN_W-1:0] off_q;
  logic       [  BLK_LEN_W-1:0] lit_left_q;
  logic       [  BLK_LEN_W-1:0] match_left_q;
  logic       [     DIST_W-1:0] dist_q;
  logic       [  SEQ_CNT_W-1:0] seq_left_q;

  logic                         src_valid;
  logic       [  BLK_LEN_W-1:0] src_off;
  logic       [  BLK_LEN_W-1:0] src_lit;
  logic       [  BLK_LEN_W-1:0] src_match;
  logic       [     DIST_W-1:0] src_dist;
  logic       [            2:0] lit_count;
  logic                         group_last;
  logic       [            8:0] piece_len;
  logic       [  BLK_LEN_W-1:0] match_next;
  logic       [ BLK_WORD_W-1:0] first_word;
  logic                         spans;
  logic                         have_first;
  logic       [            1:0] seq_new_words;

  // Word reads
  logic       [   CREDIT_W-1:0] word_credit_q;
  logic       [            1:0] word_issue;
  logic       [ BLK_WORD_W-1:0] word_addr       [2];
  logic       [            1:0] addr_push;
  logic       [            1:0] addr_ready;
  logic       [            1:0] addr_valid;
  logic       [            1:0] addr_pop;
  logic       [   BLK_WORD_W:0] addr_in         [2];
  logic       [   BLK_WORD_W:0] addr_out        [2];
  logic                         addr_wr_sel_q;
  logic                         addr_rd_sel_q;
  logic                         read_now;
  logic                         fetched_valid_q;
  logic       [ BLK_WORD_W-1:0] fetched_q;
  logic       [ BLK_WORD_W-1:0] stored_word_q;
  logic       [  BLK_LEN_W-1:0] stored_left_q;
  logic       [   HDR_ADDR_W:0] hdr_addr_q;

  logic                         push;
  logic                         step;

  // ==========================================================================
  // Descriptors
  // ==========================================================================

  assign tree_enc_ready = (state_q == GEN_IDLE);

  always_ff @(posedge clk) begin
    if (tree_enc_valid && tree_enc_ready) desc_q <= tree_enc_desc;
  end

  // ==========================================================================
  // Sequence fetch
  // ==========================================================================

  // Reads run ahead of the split while the sequence FIFO has room for every
  // read in flight. Offsets are summed from the registered lengths, so the
  // running sum is a single add.
  assign fetch_issue = fetch_active_q && (fetch_left_q != '0) && (seq_credit_q != '0);

  assign enc_blk_seq_rd_en = fetch_issue;
  assign enc_blk_seq_rd_buf = desc_q.buffer;
  assign enc_blk_seq_rd_addr = fetch_addr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_active_q <= 1'b0;
      fetch_addr_q   <= '0;
      fetch_left_q   <= '0;
      seq_credit_q   <= CREDIT_W'(SEQ_FIFO_DEPTH);
      seqf_pop_q     <= 1'b0;
      r1_valid_q     <= 1'b0;
      r2_valid_q     <= 1'b0;
      start_q        <= '0;
    end else begin
      if (tree_enc_valid && tree_enc_ready) begin
        fetch_active_q <= !tree_enc_desc.abort && (tree_enc_desc.btype != BTYPE_STORED);
        fetch_addr_q   <= '0;
        fetch_left_q   <= tree_enc_desc.seq_count;
        start_q        <= '0;
      end else begin
        if (fetch_issue) begin
          fetch_addr_q <= fetch_addr_q + SEQ_ADDR_W'(1);
          fetch_left_q <= fetch_left_q - SEQ_CNT_W'(1);
        end
        if (r2_valid_q) start_q <= start_q + r2_span_q;
      end

      // A pop returns its credit a cycle late, which keeps the split logic
      // out of the credit's path.
      seqf_pop_q <= seqf_pop;
      case ({
        fetch_issue, seqf_pop_q
      })
        2'b10:   seq_credit_q <= seq_credit_q - CREDIT_W'(1);
        2'b01:   seq_credit_q <= seq_credit_q + CREDIT_W'(1);
        default: ;
      endcase

      r1_valid_q <= fetch_issue;
      r2_valid_q <= r1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (r1_valid_q) begin
      r2_seq_q  <= blk_enc_seq_rd_data;
      r2_span_q <= blk_enc_seq_rd_data.lit_len + blk_enc_seq_rd_data.match_len;
    end
  end

  // The credits keep the FIFO from filling, so only the checker reads its
  // ready.
  ade_fifo #(
      .WIDTH(SEQ_ENTRY_W),
      .DEPTH(SEQ_FIFO_DEPTH)
  ) u_seq_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (r2_valid_q),
      .in_ready (seqf_in_ready),
      .in_data  ({start_q, r2_seq_q.lit_len, r2_seq_q.match_len, r2_seq_q.distance}),
      .out_valid(seqf_valid),
      .out_ready(seqf_pop),
      .out_data (seqf_data),
      // The FIFO checker covers the count.
      /* verilator lint_off PINCONNECTEMPTY */
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign seqf_head = seq_entry_t'(seqf_data);

  // ==========================================================================
  // Sequence split
  // ==========================================================================

  // A sequence leaves as groups of four literals, the last group carrying the
  // first match piece, and then one piece per op. Pieces follow the split of
  // 258-byte pieces with a rest from 3 to 258. The split works on registers,
  // which are loaded from the FIFO as the previous sequence finishes.
  assign src_valid = seq_active_q;
  assign src_off = off_q;
  assign src_lit = lit_left_q;
  assign src_match = match_left_q;
  assign src_dist = dist_q;

  assign group_last = (src_lit <= BLK_LEN_W'(4));
  assign lit_count = group_last ? 3'(src_lit) : 3'd4;

  always_comb begin
    if (src_match <= BLK_LEN_W'(258)) begin
      piece_len = 9'(src_match);
    end else if (src_match >= BLK_LEN_W'(261)) begin
      piece_len = 9'd258;
    end else begin
      piece_len = 9'(src_match - BLK_LEN_W'(3));
    end
  end

  assign match_next    = src_match - BLK_LEN_W'(group_last ? piece_len : 9'd0);

  // Literal bytes come from at most two words. The word holding the first
  // literal is read unless it was the last one read, and a group that runs
  // into the next word reads that one too.
  assign first_word    = src_off[BLK_LEN_W-2:3];
  assign spans         = (4'(src_off[2:0]) + 4'(lit_count)) > 4'd8;
  assign have_first    = fetched_valid_q && (fetched_q == first_word);
  assign seq_new_words = (lit_count == '0) ? 2'd0 : 2'(!have_first) + 2'(spans);

  // ==========================================================================
  // Op stream
  // ==========================================================================

  always_comb begin
    op           = '0;
    op.set       = desc_q.set;
    push         = 1'b0;
    word_issue   = '0;
    word_addr[0] = stored_word_q;
    word_addr[1] = first_word + BLK_WORD_W'(1);
    step         = 1'b0;

    case (state_q)
      GEN_ABORT: begin
        op.kind     = OP_ABORT;
        op.set_free = 1'b1;
        push        = 1'b1;
      end
      GEN_HEAD: begin
        op.kind     = OP_BITS;
        op.bits     = 32'({desc_q.btype, desc_q.final_blk});
        op.bits_len = 6'd3;
        push        = 1'b1;
      end
      GEN_STORED_LEN: begin
        op.kind     = OP_BITS;
        op.bits     = {~16'(desc_q.bytes), 16'(desc_q.bytes)};
        op.bits_len = 6'd32;
        op.align    = 1'b1;
        push        = 1'b1;
      end
      GEN_STORED_DATA: begin
        op.kind       = OP_WORD;
        op.new_words  = 2'd1;
        op.word_bytes = (stored_left_q >= BLK_LEN_W'(8)) ? 4'd8 : 4'(stored_left_q);
        push          = (word_credit_q != '0);
        word_issue    = {1'b0, push};
      end
      GEN_HDR: begin
        op.kind     = OP_HDR;
        op.hdr_addr = HDR_ADDR_W'(hdr_addr_q);
        push        = 1'b1;
      end
      GEN_SEQ: begin
        op.kind      = OP_SEQ;
        op.new_words = seq_new_words;
        op.lit_index = {(seq_new_words == 2'd1) && !spans, src_off[2:0]};
        op.lit_count = lit_count;
        op.piece     = group_last && (src_match != '0);
        op.piece_len = piece_len;
        op.distance  = src_dist;
        push         = src_valid && (word_credit_q >= CREDIT_W'(seq_new_words));
        step         = push;
        // The first read is the word of the first literal, or the next one
        // when that word is held.
        word_issue   = {push && (seq_new_words == 2'd2), push && (seq_new_words != '0)};
        word_addr[0] = have_first ? first_word + BLK_WORD_W'(1) : first_word;
      end
      GEN_EOB: begin
        op.kind     = OP_EOB;
        op.set_free = 1'b1;
        push        = 1'b1;
      end
      GEN_DONE: begin
        op.kind = desc_q.final_blk ? OP_END : OP_NOP;
        push    = (addr_valid == '0);
        if (desc_q.btype == BTYPE_STORED) op.set_free = 1'b1;
      end
      default: ;
    endcase

    // Without the op queue's room nothing moves.
    if (!op_ready) begin
      push       = 1'b0;
      word_issue = '0;
      step       = 1'b0;
    end
  end

  assign seq_finish = step && group_last && (match_next == '0);
  assign seqf_pop = seqf_valid && (!seq_active_q || seq_finish);

  assign op_valid = push;

  // ==========================================================================
  // Word reads
  // ==========================================================================

  // An op may need two words, but the store reads one per cycle, so the
  // addresses wait in two queues that take alternate entries. Reads leave
  // from flops, one per cycle. The word credits bound both queues, so only
  // the checker reads their ready.
  assign addr_push[0] = addr_wr_sel_q ? word_issue[1] : word_issue[0];
  assign addr_push[1] = addr_wr_sel_q ? word_issue[0] : word_issue[1];
  assign addr_in[0] = {desc_q.buffer, addr_wr_sel_q ? word_addr[1] : word_addr[0]};
  assign addr_in[1] = {desc_q.buffer, addr_wr_sel_q ? word_addr[0] : word_addr[1]};

  for (genvar queue = 0; queue < 2; queue++) begin : g_addr
    ade_fifo #(
        .WIDTH(BLK_WORD_W + 1),
        .DEPTH(ADDR_DEPTH)
    ) u_addr_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (addr_push[queue]),
        .in_ready (addr_ready[queue]),
        .in_data  (addr_in[queue]),
        .out_valid(addr_valid[queue]),
        .out_ready(addr_pop[queue]),
        .out_data (addr_out[queue]),
        // The FIFO checker covers the count.
        /* verilator lint_off PINCONNECTEMPTY */
        .count    ()
        /* verilator lint_on PINCONNECTEMPTY */
    );
  end

  assign read_now    = addr_valid[addr_rd_sel_q];
  assign addr_pop[0] = read_now && !addr_rd_sel_q;
  assign addr_pop[1] = read_now && addr_rd_sel_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      addr_wr_sel_q      <= 1'b0;
      addr_rd_sel_q      <= 1'b0;
      enc_blk_byte_rd_en <= 1'b0;
    end else begin
      if (word_issue[0] != word_issue[1]) addr_wr_sel_q <= !addr_wr_sel_q;
      if (read_now) addr_rd_sel_q <= !addr_rd_sel_q;
      enc_blk_byte_rd_en <= read_now;
    end
  end

  always_ff @(posedge clk) begin
    if (read_now) begin
      {enc_blk_byte_rd_buf, enc_blk_byte_rd_addr} <= addr_out[addr_rd_sel_q];
    end
  end

  // ==========================================================================
  // Block sequencing
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q         <= GEN_IDLE;
      seq_left_q      <= '0;
      fetched_valid_q <= 1'b0;
      fetched_q       <= '0;
      stored_word_q   <= '0;
      stored_left_q   <= '0;
      hdr_addr_q      <= '0;
      word_credit_q   <= CREDIT_W'(WORD_CREDITS);
      enc_blk_release <= 1'b0;
    end else begin
      enc_blk_release <= 1'b0;

      word_credit_q <= word_credit_q - CREDIT_W'(word_issue[0]) - CREDIT_W'(word_issue[1])
          + CREDIT_W'(words_popped);

      if (word_issue[1]) begin
        fetched_valid_q <= 1'b1;
        fetched_q       <= word_addr[1];
      end else if (word_issue[0]) begin
        fetched_valid_q <= 1'b1;
        fetched_q       <= word_addr[0];
      end

      case (state_q)
        GEN_IDLE: begin
          if (tree_enc_valid) begin
            state_q         <= tree_enc_desc.abort ? GEN_ABORT : GEN_HEAD;
            seq_left_q      <= tree_enc_desc.seq_count;
            stored_word_q   <= '0;
            stored_left_q   <= tree_enc_desc.bytes;
            hdr_addr_q      <= '0;
            fetched_valid_q <= 1'b0;
          end
        end
        GEN_ABORT: begin
          if (push) state_q <= GEN_IDLE;
        end
        GEN_HEAD: begin
          if (push) begin
            case (desc_q.btype)
              BTYPE_STORED:  state_q <= GEN_STORED_LEN;
              BTYPE_DYNAMIC: state_q <= (desc_q.hdr_count != '0) ? GEN_HDR : GEN_SEQ;
              default:       state_q <= GEN_SEQ;
            endcase
          end
        end
        GEN_STORED_LEN: begin
          if (push) state_q <= (desc_q.bytes != '0) ? GEN_STORED_DATA : GEN_DONE;
        end
        GEN_STORED_DATA: begin
          if (push) begin
            stored_word_q <= stored_word_q + BLK_WORD_W'(1);
            stored_left_q <= stored_left_q - BLK_LEN_W'(op.word_bytes);
            if (stored_left_q <= BLK_LEN_W'(8)) state_q <= GEN_DONE;
          end
        end
        GEN_HDR: begin
          if (push) begin
            hdr_addr_q <= hdr_addr_q + (HDR_ADDR_W + 1)'(1);
            if (hdr_addr_q + (HDR_ADDR_W + 1)'(1) == desc_q.hdr_count) state_q <= GEN_SEQ;
          end
        end
        GEN_SEQ: begin
          if (seq_finish) seq_left_q <= seq_left_q - SEQ_CNT_W'(1);
          if (seq_left_q == '0) state_q <= GEN_EOB;
        end
        GEN_EOB: begin
          if (push) state_q <= GEN_DONE;
        end
        GEN_DONE: begin
          if (push) begin
            state_q         <= GEN_IDLE;
            enc_blk_release <= 1'b1;
          end
        end
        default: state_q <= GEN_IDLE;
      endcase
    end
  end

  // Sequence registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_active_q <= 1'b0;
    end else if (seqf_pop) begin
      seq_active_q <= 1'b1;
    end else if (seq_finish) begin
      seq_active_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (seqf_pop) begin
      off_q        <= seqf_head.start;
      lit_left_q   <= seqf_head.lit_len;
      match_left_q <= seqf_head.match_len;
      dist_q       <= seqf_head.distance;
    end else if (step && !group_last) begin
      off_q      <= src_off + BLK_LEN_W'(4);
      lit_left_q <= src_lit - BLK_LEN_W'(4);
    end else if (step) begin
      lit_left_q   <= '0;
      match_left_q <= match_next;
    end
  end

  always_ff @(posedge clk) begin
    enc_blk_release_buf <= desc_q.buffer;
  end

endmodule
