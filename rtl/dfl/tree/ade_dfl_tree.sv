// ============================================================================
// ade_dfl_tree.sv : DEFLATE tree builder, codes, header and block type
// ============================================================================

module ade_dfl_tree
  import ade_dfl_pkg::*;
  import ade_dfl_tree_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Block buffer
    input  logic                                   blk_tree_valid,
    output logic                                   blk_tree_ready,
    input  blk_desc_t                              blk_tree_desc,
    output logic                                   tree_blk_count_buf,
    input  logic      [LITLEN_SYMS-1:0][CNT_W-1:0] blk_tree_litlen_count,
    input  logic      [  DIST_SYMS-1:0][CNT_W-1:0] blk_tree_dist_count,

    // Encoder tables and descriptors
    output logic                        tree_enc_wr_en,
    output logic                        tree_enc_wr_set,
    output table_e                      tree_enc_wr_table,
    output logic      [            8:0] tree_enc_wr_addr,
    output logic      [     CODE_W-1:0] tree_enc_wr_code,
    output logic      [CODE_BITS_W-1:0] tree_enc_wr_bits,
    output logic                        tree_enc_valid,
    input  logic                        tree_enc_ready,
    output enc_desc_t                   tree_enc_desc,
    input  logic                        enc_tree_set_free,
    input  logic                        enc_tree_set_free_id
);

  // Steps
  state_e                            state;
  logic   [    SYM_W-1:0]            index;
  logic                              build_start;
  logic                              clen_start;
  logic                              replay;
  logic                              replay_start;
  logic                              table_set;
  logic   [          1:0]            set_busy;

  // Count reads and scan
  logic   [   DSYM_W-1:0]            dist_index;
  logic   [    CNT_W-1:0]            lit_count;
  logic   [    CNT_W-1:0]            dist_count;
  logic                              scan_valid;
  logic   [    SYM_W-1:0]            scan_sym;
  logic                              scan_prod_valid;
  logic   [   SIZE_W-1:0]            fixed_acc;
  logic   [   SIZE_W-1:0]            extra_acc;

  // Builders
  logic                              lit_done;
  logic                              dist_done;
  logic                              clen_done;
  logic   [    SYM_W-1:0]            lit_top;
  logic   [   DSYM_W-1:0]            dist_top;
  logic                              lit_walk;
  logic                              dist_walk;
  logic                              lit_code_valid;
  logic                              dist_code_valid;
  logic   [          3:0]            lit_len;
  logic   [          3:0]            dist_len;
  logic   [         14:0]            lit_code;
  logic   [         14:0]            dist_code;

  // Walk
  logic                              walk_out_valid;
  logic                              walk_out_dist;
  logic   [    SYM_W-1:0]            walk_out_sym;
  logic   [          3:0]            walk_len;
  logic   [         14:0]            walk_code;
  logic                              walk_last;
  logic   [   SIZE_W-1:0]            dyn_acc;
  logic   [          9:0]            hlit;
  logic   [          5:0]            hdist;

  // Run-length coding
  logic                              rle_len_valid;
  logic                              rle_flush;
  logic                              rle_idle;
  logic   [CLEN_SYMS-1:0][RLE_W-1:0] clen_count;
  logic   [    RLE_W-1:0]            rle_count;
  logic   [    RLE_W-1:0]            rle_out_index;
  logic                              rle_out_valid;
  logic   [          4:0]            rle_out_sym;
  logic   [          6:0]            rle_out_extra;

  // Code-length code and header
  logic   [          6:0]            run_code;
  logic   [          2:0]            run_len;
  logic   [          4:0]            hclen;
  logic   [   SIZE_W-1:0]            head_bits;
  logic   [          2:0]            order_len;
  logic   [          4:0]            hdr_order_index;
  logic                              hdr_valid;

  // ==========================================================================
  // Block steps and block type
  // ==========================================================================

  ade_dfl_tree_seq u_seq (
      .clk                 (clk),
      .rst_n               (rst_n),
      .blk_tree_valid      (blk_tree_valid),
      .blk_tree_ready      (blk_tree_ready),
      .blk_tree_desc       (blk_tree_desc),
      .tree_blk_count_buf  (tree_blk_count_buf),
      .tree_enc_valid      (tree_enc_valid),
      .tree_enc_ready      (tree_enc_ready),
      .tree_enc_desc       (tree_enc_desc),
      .enc_tree_set_free   (enc_tree_set_free),
      .enc_tree_set_free_id(enc_tree_set_free_id),
      .table_set           (table_set),
      .set_busy            (set_busy),
      .state               (state),
      .index               (index),
      .build_start         (build_start),
      .clen_start          (clen_start),
      .replay              (replay),
      .replay_start        (replay_start),
      .lit_done            (lit_done),
      .dist_done           (dist_done),
      .scan_prod_valid     (scan_prod_valid),
      .walk_last           (walk_last),
      .rle_idle            (rle_idle),
      .clen_done           (clen_done),
      .wr_en               (tree_enc_wr_en),
      .hdr_valid           (hdr_valid),
      .fixed_acc           (fixed_acc),
      .extra_acc           (extra_acc),
      .dyn_acc             (dyn_acc),
      .head_bits           (head_bits),
      .hclen               (hclen),
      .rle_count           (rle_count)
  );

  // ==========================================================================
  // Count reads and scan
  // ==========================================================================

  ade_dfl_tree_scan u_scan (
      .clk                  (clk),
      .rst_n                (rst_n),
      .state                (state),
      .index                (index),
      .build_start          (build_start),
      .blk_tree_litlen_count(blk_tree_litlen_count),
      .blk_tree_dist_count  (blk_tree_dist_count),
      .dist_index           (dist_index),
      .lit_count            (lit_count),
      .dist_count           (dist_count),
      .scan_valid           (scan_valid),
      .scan_sym             (scan_sym),
      .scan_prod_valid      (scan_prod_valid),
      .fixed_acc            (fixed_acc),
      .extra_acc            (extra_acc)
  );

  // ==========================================================================
  // Builders
  // ==========================================================================

  ade_dfl_tree_build #(
      .SYMS   (LITLEN_SYMS),
      .LIMIT  (LITLEN_MAX_BITS),
      .COUNT_W(CNT_W)
  ) u_lit (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (build_start),
      .scan_valid(scan_valid),
      .scan_sym  (scan_sym),
      .scan_count(lit_count),
      .done      (lit_done),
      .top_sym   (lit_top),
      .walk_valid(lit_walk),
      .walk_sym  (index),
      .code_valid(lit_code_valid),
      .code_len  (lit_len),
      .code_bits (lit_code)
  );

  ade_dfl_tree_build #(
      .SYMS   (DIST_SYMS),
      .LIMIT  (DIST_MAX_BITS),
      .COUNT_W(CNT_W)
  ) u_dist (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (build_start),
      .scan_valid(scan_valid && (scan_sym < SYM_W'(DIST_SYMS))),
      .scan_sym  (DSYM_W'(scan_sym)),
      .scan_count(dist_count),
      .done      (dist_done),
      .top_sym   (dist_top),
      .walk_valid(dist_walk),
      .walk_sym  (dist_index),
      .code_valid(dist_code_valid),
      .code_len  (dist_len),
      .code_bits (dist_code)
  );

  ade_dfl_tree_clen #(
      .RLE_W (RLE_W),
      .SIZE_W(SIZE_W)
  ) u_clen (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (clen_start),
      .clen_count (clen_count),
      .done       (clen_done),
      .hclen      (hclen),
      .head_bits  (head_bits),
      .order_index(hdr_order_index),
      .order_len  (order_len),
      .run_sym    (rle_out_sym),
      .run_code   (run_code),
      .run_len    (run_len)
  );

  // ==========================================================================
  // Walk and run-length coding
  // ==========================================================================

  ade_dfl_tree_walk u_walk (
      .clk           (clk),
      .rst_n         (rst_n),
      .state         (state),
      .index         (index),
      .dist_index    (dist_index),
      .build_start   (build_start),
      .replay        (replay),
      .lit_count     (lit_count),
      .dist_count    (dist_count),
      .lit_done      (lit_done),
      .dist_done     (dist_done),
      .lit_top       (lit_top),
      .dist_top      (dist_top),
      .lit_walk      (lit_walk),
      .dist_walk     (dist_walk),
      .lit_len       (lit_len),
      .dist_len      (dist_len),
      .lit_code      (lit_code),
      .dist_code     (dist_code),
      .walk_out_valid(walk_out_valid),
      .walk_out_dist (walk_out_dist),
      .walk_out_sym  (walk_out_sym),
      .walk_len      (walk_len),
      .walk_code     (walk_code),
      .walk_last     (walk_last),
      .rle_len_valid (rle_len_valid),
      .rle_flush     (rle_flush),
      .dyn_acc       (dyn_acc),
      .hlit          (hlit),
      .hdist         (hdist)
  );

  ade_dfl_tree_rle #(
      .RLE_W(RLE_W)
  ) u_rle (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (build_start || replay_start),
      .len_valid (rle_len_valid),
      .len       (walk_len),
      .flush     (rle_flush),
      .idle      (rle_idle),
      .clen_count(clen_count),
      .rle_count (rle_count),
      .out_valid (rle_out_valid),
      .out_index (rle_out_index),
      .out_sym   (rle_out_sym),
      .out_extra (rle_out_extra)
  );

  // ==========================================================================
  // Header and table writes
  // ==========================================================================

  ade_dfl_tree_write u_write (
      .clk              (clk),
      .rst_n            (rst_n),
      .state            (state),
      .index            (index),
      .replay           (replay),
      .table_set        (table_set),
      .walk_out_valid   (walk_out_valid),
      .walk_out_dist    (walk_out_dist),
      .walk_out_sym     (walk_out_sym),
      .walk_len         (walk_len),
      .walk_code        (walk_code),
      .hlit             (hlit),
      .hdist            (hdist),
      .hclen            (hclen),
      .hdr_order_index  (hdr_order_index),
      .order_len        (order_len),
      .hdr_valid        (hdr_valid),
      .rle_out_valid    (rle_out_valid),
      .rle_out_index    (rle_out_index),
      .rle_out_sym      (rle_out_sym),
      .rle_out_extra    (rle_out_extra),
      .run_code         (run_code),
      .run_len          (run_len),
      .tree_enc_wr_en   (tree_enc_wr_en),
      .tree_enc_wr_set  (tree_enc_wr_set),
      .tree_enc_wr_table(tree_enc_wr_table),
      .tree_enc_wr_addr (tree_enc_wr_addr),
      .tree_enc_wr_code (tree_enc_wr_code),
      .tree_enc_wr_bits (tree_enc_wr_bits)
  );

endmodule
