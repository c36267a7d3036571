// ============================================================================
// ade_dfl_enc.sv : DEFLATE block encoder and bit packer
// ============================================================================

module ade_dfl_enc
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

    input  logic      tree_enc_valid,
    output logic      tree_enc_ready,
    input  enc_desc_t tree_enc_desc,
    output logic      enc_tree_set_free,
    output logic      enc_tree_set_free_id,

    output logic                  enc_blk_seq_rd_en,
    output logic                  enc_blk_seq_rd_buf,
    output logic [SEQ_ADDR_W-1:0] enc_blk_seq_rd_addr,
    input  seq_t                  blk_enc_seq_rd_data,
    output logic                  enc_blk_byte_rd_en,
    output logic                  enc_blk_byte_rd_buf,
    output logic [BLK_WORD_W-1:0] enc_blk_byte_rd_addr,
    input  logic [          63:0] blk_enc_byte_rd_data,
    output logic                  enc_blk_release,
    output logic                  enc_blk_release_buf,

    output logic        deflate_out_tvalid,
    input  logic        deflate_out_tready,
    output logic [63:0] deflate_out_tdata,
    output logic [ 7:0] deflate_out_tkeep,
    output logic        deflate_out_tlast,
    output logic        deflate_out_tuser,

    output logic                 enc_ctl_done,
    output logic [OUT_CNT_W-1:0] enc_ctl_out_bytes
);

  localparam int OP_DEPTH = 6;
  localparam int WORD_DEPTH = 10;
  localparam int CHUNK_DEPTH = 12;
  localparam int CHUNK_CREDIT_W = 4;

  logic                                gen_op_valid;
  logic                                gen_op_ready;
  enc_op_t                             gen_op;
  logic                                op_valid;
  logic                                op_pop;
  logic    [$bits(enc_op_t)-1:0]       op_data;
  enc_op_t                             op_head;

  logic                                word_valid_q;
  logic                                word_wr_sel_q;
  logic                                word_rd_sel_q;
  logic    [                1:0]       word_push;
  logic    [                1:0]       word_in_ready;
  logic    [                1:0]       word_out_valid;
  logic    [                1:0]       word_out_pop;
  logic    [                1:0][63:0] word_out;
  logic    [                1:0]       words_popped;
  logic                                first_valid;
  logic                                second_valid;
  logic    [               63:0]       first_word;
  logic    [               63:0]       second_word;
  logic    [               63:0]       window_low;
  logic    [               63:0]       window_high;
  logic    [               63:0]       last_word_q;
  logic    [               31:0][ 7:0] window;
  logic    [                3:0][ 7:0] lits;

  logic    [ CHUNK_CREDIT_W-1:0]       chunk_credit_q;
  logic                                chunk_push;
  logic                                chunk_in_ready;
  chunk_t                              chunk_in;
  logic                                chunk_valid;
  logic                                chunk_pop;
  logic                                next_valid_q;
  chunk_t                              next_chunk_q;
  logic                                next_take;
  logic    [ $bits(chunk_t)-1:0]       chunk_data;

  // ==========================================================================
  // Op stream
  // ==========================================================================

  ade_dfl_enc_gen #(
      .WORD_CREDITS(WORD_DEPTH)
  ) u_gen (
      .clk                 (clk),
      .rst_n               (rst_n),
      .tree_enc_valid      (tree_enc_valid),
      .tree_enc_ready      (tree_enc_ready),
      .tree_enc_desc       (tree_enc_desc),
      .enc_blk_seq_rd_en   (enc_blk_seq_rd_en),
      .enc_blk_seq_rd_buf  (enc_blk_seq_rd_buf),
      .enc_blk_seq_rd_addr (enc_blk_seq_rd_addr),
      .blk_enc_seq_rd_data (blk_enc_seq_rd_data),
      .enc_blk_byte_rd_en  (enc_blk_byte_rd_en),
      .enc_blk_byte_rd_buf (enc_blk_byte_rd_buf),
      .enc_blk_byte_rd_addr(enc_blk_byte_rd_addr),
      .enc_blk_release     (enc_blk_release),
      .enc_blk_release_buf (enc_blk_release_buf),
      .words_popped        (words_popped),
      .op_valid            (gen_op_valid),
      .op_ready            (gen_op_ready),
      .op                  (gen_op)
  );

  ade_fifo #(
      .WIDTH($bits(enc_op_t)),
      .DEPTH(OP_DEPTH)
  ) u_op_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (gen_op_valid),
      .in_ready (gen_op_ready),
      .in_data  (gen_op),
      .out_valid(op_valid),
      .out_ready(op_pop),
      .out_data (op_data),
      // The FIFO checker covers the count.
      /* verilator lint_off PINCONNECTEMPTY */
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign op_head = enc_op_t'(op_data);

  // ==========================================================================
  // Byte store words
  // ==========================================================================

  // Read data is pushed in the cycle after each read, into two queues that
  // take alternate words, so an op can pop two. The generator holds a credit
  // for every word, so the queues never refuse one.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_valid_q  <= 1'b0;
      word_wr_sel_q <= 1'b0;
    end else begin
      word_valid_q <= enc_blk_byte_rd_en;
      if (word_valid_q) word_wr_sel_q <= !word_wr_sel_q;
    end
  end

  for (genvar queue = 0; queue < 2; queue++) begin : g_word
    assign word_push[queue] = word_valid_q && (word_wr_sel_q == queue[0]);

    ade_fifo #(
        .WIDTH(64),
        .DEPTH(WORD_DEPTH / 2 + 1)
    ) u_word_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (word_push[queue]),
        .in_ready (word_in_ready[queue]),
        .in_data  (blk_enc_byte_rd_data),
        .out_valid(word_out_valid[queue]),
        .out_ready(word_out_pop[queue]),
        .out_data (word_out[queue]),
        // The FIFO checker covers the count.
        /* verilator lint_off PINCONNECTEMPTY */
        .count    ()
        /* verilator lint_on PINCONNECTEMPTY */
    );
  end

  assign first_valid  = word_out_valid[word_rd_sel_q];
  assign second_valid = word_out_valid[!word_rd_sel_q];
  assign first_word   = word_out[word_rd_sel_q];
  assign second_word  = word_out[!word_rd_sel_q];

  // ==========================================================================
  // Op issue
  // ==========================================================================

  // An op leaves the queue when its words have arrived and the chunk FIFO
  // has a place for it, counted over the ops still in the symbol pipeline.
  always_comb begin
    case (op_head.new_words)
      2'd0:    op_pop = op_valid;
      2'd1:    op_pop = op_valid && first_valid;
      default: op_pop = op_valid && first_valid && second_valid;
    endcase
    if (chunk_credit_q == '0) op_pop = 1'b0;
  end

  assign words_popped = op_pop ? op_head.new_words : 2'd0;
  assign word_out_pop[0] = (words_popped == 2'd2) || ((words_popped == 2'd1) && !word_rd_sel_q);
  assign word_out_pop[1] = (words_popped == 2'd2) || ((words_popped == 2'd1) && word_rd_sel_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_rd_sel_q <= 1'b0;
    end else if (words_popped == 2'd1) begin
      word_rd_sel_q <= !word_rd_sel_q;
    end
  end

  always_ff @(posedge clk) begin
    if (words_popped == 2'd1) last_word_q <= first_word;
    if (words_popped == 2'd2) last_word_q <= second_word;
  end

  // Literal window: with two words popped, both of them, else the last word
  // read and the word popped, if any
  assign window_low  = (op_head.new_words == 2'd2) ? first_word : last_word_q;
  assign window_high = (op_head.new_words == 2'd2) ? second_word : first_word;
  assign window      = {128'd0, window_high, window_low};

  always_comb begin
    for (int lane = 0; lane < 4; lane++) begin
      lits[lane] = window[5'(op_head.lit_index)+5'(lane)];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chunk_credit_q <= CHUNK_CREDIT_W'(CHUNK_DEPTH);
    end else begin
      case ({
        op_pop, chunk_pop
      })
        2'b10:   chunk_credit_q <= chunk_credit_q - CHUNK_CREDIT_W'(1);
        2'b01:   chunk_credit_q <= chunk_credit_q + CHUNK_CREDIT_W'(1);
        default: ;
      endcase
    end
  end

  // ==========================================================================
  // Symbol pipeline
  // ==========================================================================

  ade_dfl_enc_sym u_sym (
      .clk              (clk),
      .rst_n            (rst_n),
      .tree_enc_wr_en   (tree_enc_wr_en),
      .tree_enc_wr_set  (tree_enc_wr_set),
      .tree_enc_wr_table(tree_enc_wr_table),
      .tree_enc_wr_addr (tree_enc_wr_addr),
      .tree_enc_wr_code (tree_enc_wr_code),
      .tree_enc_wr_bits (tree_enc_wr_bits),
      .in_valid         (op_pop),
      .in_op            (op_head),
      .in_lits          (lits),
      .in_word          (first_word),
      .chunk_valid      (chunk_push),
      .chunk            (chunk_in),
      .set_free         (enc_tree_set_free),
      .set_free_id      (enc_tree_set_free_id)
  );

  ade_fifo #(
      .WIDTH($bits(chunk_t)),
      .DEPTH(CHUNK_DEPTH)
  ) u_chunk_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (chunk_push),
      .in_ready (chunk_in_ready),
      .in_data  (chunk_in),
      .out_valid(chunk_valid),
      .out_ready(chunk_pop),
      .out_data (chunk_data),
      // The FIFO checker covers the count.
      /* verilator lint_off PINCONNECTEMPTY */
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // The packer takes its chunk from a register, so the queue's read mux is
  // not in front of the accumulator's shift.
  assign chunk_pop = chunk_valid && (!next_valid_q || next_take);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_valid_q <= 1'b0;
    end else if (!next_valid_q || next_take) begin
      next_valid_q <= chunk_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (chunk_pop) next_chunk_q <= chunk_t'(chunk_data);
  end

  // ==========================================================================
  // Packer
  // ==========================================================================

  ade_dfl_enc_pack u_pack (
      .clk               (clk),
      .rst_n             (rst_n),
      .chunk_valid       (next_valid_q),
      .chunk_ready       (next_take),
      .chunk             (next_chunk_q),
      .deflate_out_tvalid(deflate_out_tvalid),
      .deflate_out_tready(deflate_out_tready),
      .deflate_out_tdata (deflate_out_tdata),
      .deflate_out_tkeep (deflate_out_tkeep),
      .deflate_out_tlast (deflate_out_tlast),
      .deflate_out_tuser (deflate_out_tuser),
      .enc_ctl_done      (enc_ctl_done),
      .enc_ctl_out_bytes (enc_ctl_out_bytes)
  );

endmodule
