// ============================================================================
// ade_dfl_blk.sv : DEFLATE block buffers and symbol counts
// ============================================================================

module ade_dfl_blk
  import ade_dfl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic     match_blk_valid,
    output logic     match_blk_ready,
    input  mb_beat_t match_blk_beat,

    output logic                                   blk_tree_valid,
    input  logic                                   blk_tree_ready,
    output blk_desc_t                              blk_tree_desc,
    input  logic                                   tree_blk_count_buf,
    output logic      [LITLEN_SYMS-1:0][CNT_W-1:0] blk_tree_litlen_count,
    output logic      [  DIST_SYMS-1:0][CNT_W-1:0] blk_tree_dist_count,

    input  logic                  enc_blk_seq_rd_en,
    input  logic                  enc_blk_seq_rd_buf,
    input  logic [SEQ_ADDR_W-1:0] enc_blk_seq_rd_addr,
    output seq_t                  blk_enc_seq_rd_data,
    input  logic                  enc_blk_byte_rd_en,
    input  logic                  enc_blk_byte_rd_buf,
    input  logic [BLK_WORD_W-1:0] enc_blk_byte_rd_addr,
    output logic [          63:0] blk_enc_byte_rd_data,
    input  logic                  enc_blk_release,
    input  logic                  enc_blk_release_buf
);

  localparam int DESC_DEPTH = 4;
  localparam int PENDING_W = 3;

  logic                              beat_take;
  logic                              beat_end;

  logic                              fill_buf_q;
  logic      [                  1:0] busy_q;
  logic      [       BLK_WORD_W-1:0] word_ptr_q;
  logic      [       SEQ_ADDR_W-1:0] seq_ptr_q;

  logic                              p1_valid_q;
  logic                              p1_buf_q;
  logic                              p1_win_q;
  logic      [                  7:0] p1_lit_q;
  logic      [                 63:0] p1_data_q;
  logic      [       BLK_WORD_W-1:0] p1_word_q;
  logic                              p1_seq_q;
  seq_t                              p1_seq_data_q;
  logic      [       SEQ_ADDR_W-1:0] p1_seq_addr_q;
  logic                              p1_end_q;
  blk_desc_t                         p1_desc_q;
  blk_desc_t                         beat_desc;

  logic                              desc_push;
  logic                              desc_ready;
  logic      [        PENDING_W-1:0] pending_q;
  blk_desc_t                         desc_in;
  logic      [$bits(blk_desc_t)-1:0] desc_out;

  logic                              seq_rd_buf_q;
  logic                              byte_rd_buf_q;
  seq_t                              seq_rd_data   [2];
  logic      [                 63:0] byte_rd_data  [2];

  // ==========================================================================
  // Beat intake
  // ==========================================================================

  // The matcher waits only while the buffer it would fill next still holds an
  // earlier block. The descriptor count also bounds the queue, but aborts are
  // one per job, so it never binds in practice.
  assign match_blk_ready = !busy_q[fill_buf_q] && (pending_q < PENDING_W'(DESC_DEPTH));
  assign beat_take       = match_blk_valid && match_blk_ready;
  assign beat_end        = match_blk_beat.blk_end || match_blk_beat.abort;

  // An abort drops the partial block and holds no buffer. The buffer is
  // filled again by the next job.
  always_comb begin
    beat_desc           = '0;
    beat_desc.buffer    = fill_buf_q;
    beat_desc.final_blk = match_blk_beat.blk_final && !match_blk_beat.abort;
    beat_desc.abort     = match_blk_beat.abort;
    if (!match_blk_beat.abort) begin
      beat_desc.bytes     = match_blk_beat.blk_bytes;
      beat_desc.seq_count = SEQ_CNT_W'(seq_ptr_q) + SEQ_CNT_W'(match_blk_beat.seq_valid);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_buf_q <= 1'b0;
      word_ptr_q <= '0;
      seq_ptr_q  <= '0;
    end else if (beat_take) begin
      if (beat_end) begin
        if (!match_blk_beat.abort) fill_buf_q <= !fill_buf_q;
        word_ptr_q <= '0;
        seq_ptr_q  <= '0;
      end else begin
        if (match_blk_beat.win_valid) word_ptr_q <= word_ptr_q + BLK_WORD_W'(1);
        if (match_blk_beat.seq_valid) seq_ptr_q <= seq_ptr_q + SEQ_ADDR_W'(1);
      end
    end
  end

  // Buffer occupancy
  for (genvar buffer = 0; buffer < 2; buffer++) begin : g_busy
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        busy_q[buffer] <= 1'b0;
      end else if (beat_take && match_blk_beat.blk_end && !match_blk_beat.abort &&
                   (fill_buf_q == buffer[0])) begin
        busy_q[buffer] <= 1'b1;
      end else if (enc_blk_release && (enc_blk_release_buf == buffer[0])) begin
        busy_q[buffer] <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Stage 1
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_valid_q <= 1'b0;
      p1_win_q   <= 1'b0;
      p1_seq_q   <= 1'b0;
      p1_end_q   <= 1'b0;
    end else begin
      p1_valid_q <= beat_take;
      p1_win_q   <= beat_take && match_blk_beat.win_valid && !match_blk_beat.abort;
      p1_seq_q   <= beat_take && match_blk_beat.seq_valid && !match_blk_beat.abort;
      p1_end_q   <= beat_take && beat_end;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_take) begin
      p1_buf_q <= fill_buf_q;
      p1_lit_q <= match_blk_beat.win_valid && !match_blk_beat.abort ? match_blk_beat.win_lit : 8'd0;
      p1_data_q <= match_blk_beat.win_data;
      p1_word_q <= word_ptr_q;
      p1_seq_data_q <= match_blk_beat.seq;
      p1_seq_addr_q <= seq_ptr_q;
      p1_desc_q <= beat_desc;
    end
  end

  // ==========================================================================
  // Stores
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (enc_blk_seq_rd_en) seq_rd_buf_q <= enc_blk_seq_rd_buf;
    if (enc_blk_byte_rd_en) byte_rd_buf_q <= enc_blk_byte_rd_buf;
  end

  for (genvar buffer = 0; buffer < 2; buffer++) begin : g_store

    ade_ram_1r1w #(
        .WIDTH(64),
        .DEPTH(BLOCK_WORDS)
    ) u_byte_ram (
        .clk    (clk),
        .wr_en  (p1_win_q && (p1_buf_q == buffer[0])),
        .wr_addr(p1_word_q),
        .wr_data(p1_data_q),
        .rd_en  (enc_blk_byte_rd_en && (enc_blk_byte_rd_buf == buffer[0])),
        .rd_addr(enc_blk_byte_rd_addr),
        .rd_data(byte_rd_data[buffer])
    );

    ade_ram_1r1w #(
        .WIDTH(SEQ_W),
        .DEPTH(SEQ_DEPTH)
    ) u_seq_ram (
        .clk    (clk),
        .wr_en  (p1_seq_q && (p1_buf_q == buffer[0])),
        .wr_addr(p1_seq_addr_q),
        .wr_data(p1_seq_data_q),
        .rd_en  (enc_blk_seq_rd_en && (enc_blk_seq_rd_buf == buffer[0])),
        .rd_addr(enc_blk_seq_rd_addr),
        .rd_data(seq_rd_data[buffer])
    );

  end

  assign blk_enc_seq_rd_data  = seq_rd_data[seq_rd_buf_q];
  assign blk_enc_byte_rd_data = byte_rd_data[byte_rd_buf_q];

  // ==========================================================================
  // Symbol counts
  // ==========================================================================

  ade_dfl_blk_count u_count (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (p1_valid_q),
      .in_buf      (p1_buf_q),
      .in_lit      (p1_lit_q),
      .in_data     (p1_data_q),
      .in_match    (p1_seq_q && (p1_seq_data_q.match_len != '0)),
      .in_match_len(p1_seq_data_q.match_len),
      .in_dist     (p1_seq_data_q.distance),
      .in_end      (p1_end_q),
      .in_desc     (p1_desc_q),
      .release_en  (enc_blk_release),
      .release_buf (enc_blk_release_buf),
      .view_buf    (tree_blk_count_buf),
      .litlen_count(blk_tree_litlen_count),
      .dist_count  (blk_tree_dist_count),
      .desc_push   (desc_push),
      .desc_out    (desc_in)
  );

  // ==========================================================================
  // Descriptors
  // ==========================================================================

  // Descriptors in the count pipeline and the queue
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else if ((beat_take && beat_end) != (blk_tree_valid && blk_tree_ready)) begin
      pending_q <= (beat_take && beat_end) ? pending_q + PENDING_W'(1) : pending_q - PENDING_W'(1);
    end
  end

  ade_fifo #(
      .WIDTH($bits(blk_desc_t)),
      .DEPTH(DESC_DEPTH)
  ) u_desc_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (desc_push),
      .in_ready (desc_ready),
      .in_data  (desc_in),
      .out_valid(blk_tree_valid),
      .out_ready(blk_tree_ready),
      .out_data (desc_out),
      // The FIFO checker covers the count.
      /* verilator lint_off PINCONNECTEMPTY */
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign blk_tree_desc = blk_desc_t'(desc_out);

endmodule
