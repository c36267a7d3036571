// ============================================================================
// ade_dfl_tree_chk.sv : tree builder assertions, bound into ade_dfl_tree
// ============================================================================

module ade_dfl_tree_chk
  import ade_dfl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic      blk_tree_valid,
    input logic      blk_tree_ready,
    input blk_desc_t blk_tree_desc,

    input logic                        tree_enc_wr_en,
    input logic                        tree_enc_wr_set,
    input table_e                      tree_enc_wr_table,
    input logic      [            8:0] tree_enc_wr_addr,
    input logic      [CODE_BITS_W-1:0] tree_enc_wr_bits,
    input logic                        tree_enc_valid,
    input logic                        tree_enc_ready,
    input enc_desc_t                   tree_enc_desc,
    input logic                        enc_tree_set_free,
    input logic                        enc_tree_set_free_id,

    input logic [1:0] set_busy,
    input logic       table_set,

    input logic lit_code_valid,
    input logic dist_code_valid,
    input logic walk_out_valid,
    input logic walk_out_dist
);

  localparam int BUDGET = 1536;

  logic        block_open_q;
  logic        block_abort_q;
  logic        offered_q;
  logic [10:0] block_cycles_q;
  logic        expect_set_q;

  // ==========================================================================
  // Block tracking
  // ==========================================================================

  // Cycles from taking a descriptor to offering its encoder descriptor, not
  // counting the cycles in which the named set is still busy.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_open_q   <= 1'b0;
      block_abort_q  <= 1'b0;
      offered_q      <= 1'b0;
      block_cycles_q <= '0;
      expect_set_q   <= 1'b0;
    end else begin
      if (blk_tree_valid && blk_tree_ready) begin
        block_open_q   <= 1'b1;
        block_abort_q  <= blk_tree_desc.abort;
        offered_q      <= 1'b0;
        block_cycles_q <= '0;
      end else if (block_open_q && !offered_q && !set_busy[table_set] && block_cycles_q != '1) begin
        block_cycles_q <= block_cycles_q + 1'b1;
      end
      if (tree_enc_valid) offered_q <= 1'b1;
      if (tree_enc_valid && tree_enc_ready) begin
        block_open_q <= 1'b0;
        expect_set_q <= !expect_set_q;
      end
    end
  end

  a_budget :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    tree_enc_valid && !offered_q |-> block_cycles_q <= 11'(BUDGET)
  );

  a_abort_no_write :
  assert property (@(posedge clk) disable iff (!rst_n) block_open_q && block_abort_q |-> !tree_enc_wr_en);

  a_abort_passes :
  assert property (
    @(posedge clk) disable iff (!rst_n) tree_enc_valid |-> tree_enc_desc.abort == block_abort_q
  );

  a_set_in_turn :
  assert property (@(posedge clk) disable iff (!rst_n) tree_enc_valid |-> tree_enc_desc.set == expect_set_q);

  a_one_block :
  assert property (@(posedge clk) disable iff (!rst_n) blk_tree_ready |-> !block_open_q);

  // ==========================================================================
  // Handshakes
  // ==========================================================================

  a_desc_stable :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    tree_enc_valid && !tree_enc_ready |=> tree_enc_valid && $stable(
      tree_enc_desc
  ));

  a_blk_desc_stable :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    blk_tree_valid && !blk_tree_ready |=> blk_tree_valid && $stable(
      blk_tree_desc
  ));

  // ==========================================================================
  // Table sets
  // ==========================================================================

  a_write_free_set :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    tree_enc_wr_en |-> tree_enc_wr_set == table_set && !set_busy[tree_enc_wr_set]
  );

  a_offer_free_set :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    tree_enc_valid |-> tree_enc_desc.set == table_set && !set_busy[table_set] && !tree_enc_wr_en
  );

  a_free_busy_set :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    enc_tree_set_free |-> set_busy[enc_tree_set_free_id]
  );

  // ==========================================================================
  // Table entries
  // ==========================================================================

  a_write_addr :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    tree_enc_wr_en |->
      (tree_enc_wr_table == TBL_LITLEN && tree_enc_wr_addr < 9'(LITLEN_SYMS)) ||
      (tree_enc_wr_table == TBL_DIST && tree_enc_wr_addr < 9'(DIST_SYMS)) ||
      (tree_enc_wr_table == TBL_HEADER && tree_enc_wr_addr < 9'(HDR_DEPTH))
  );

  a_write_bits :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    tree_enc_wr_en && tree_enc_wr_table != TBL_HEADER |-> tree_enc_wr_bits <= 5'd15
  );

  a_offer_header :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    tree_enc_valid |-> (tree_enc_desc.btype == BTYPE_DYNAMIC) == (tree_enc_desc.hdr_count != '0)
  );

  // ==========================================================================
  // Walk alignment
  // ==========================================================================

  a_lit_walk :
  assert property (
    @(posedge clk) disable iff (!rst_n) lit_code_valid == (walk_out_valid && !walk_out_dist)
  );

  a_dist_walk :
  assert property (
    @(posedge clk) disable iff (!rst_n) dist_code_valid == (walk_out_valid && walk_out_dist)
  );

endmodule

bind ade_dfl_tree ade_dfl_tree_chk u_chk (.*);
