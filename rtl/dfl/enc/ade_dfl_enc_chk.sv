// ============================================================================
// ade_dfl_enc_chk.sv : encoder assertions, bound into ade_dfl_enc
// ============================================================================

module ade_dfl_enc_chk
  import ade_dfl_pkg::*;
  import ade_dfl_enc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic      tree_enc_valid,
    input logic      tree_enc_ready,
    input enc_desc_t tree_enc_desc,
    input logic      tree_enc_wr_en,
    input logic      tree_enc_wr_set,

    input logic        deflate_out_tvalid,
    input logic        deflate_out_tready,
    input logic [63:0] deflate_out_tdata,
    input logic [ 7:0] deflate_out_tkeep,
    input logic        deflate_out_tlast,
    input logic        deflate_out_tuser,

    input logic enc_tree_set_free,
    input logic enc_tree_set_free_id,
    input logic enc_blk_release,

    input logic [1:0] word_push,
    input logic [1:0] word_in_ready,
    input logic       chunk_push,
    input logic       chunk_in_ready,
    input logic       op_pop,
    input logic [1:0] word_out_pop,
    input logic [1:0] word_out_valid,

    input logic [3:0] chunk_credit_q,
    input logic [8:0] pack_fill_q,
    input logic [1:0] pack_state_q,
    input logic [1:0] addr_push,
    input logic [1:0] addr_ready,
    input logic       seqf_push,
    input logic       seqf_in_ready,
    input logic       enc_ctl_done
);

  localparam int CHUNK_DEPTH = 12;

  logic [2:0] open_blocks_q;

  logic [1:0] set_busy_q;
  logic       expect_set_q;
  logic       partial_q;

  // ==========================================================================
  // Port handshakes
  // ==========================================================================

  a_desc_hold :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    tree_enc_valid && !tree_enc_ready |=> tree_enc_valid && $stable(
      tree_enc_desc
  ));

  a_out_hold :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    deflate_out_tvalid && !deflate_out_tready |=>
      deflate_out_tvalid && $stable(
      deflate_out_tdata
  ) && $stable(
      deflate_out_tkeep
  ) && $stable(
      deflate_out_tlast
  ) && $stable(
      deflate_out_tuser
  ));

  // ==========================================================================
  // Output beats
  // ==========================================================================

  a_keep_contiguous :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    deflate_out_tvalid |-> ((deflate_out_tkeep & (deflate_out_tkeep + 8'd1)) == 8'd0));

  // Only the beat before the error beat may be partial without tlast.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      partial_q <= 1'b0;
    end else if (deflate_out_tvalid && deflate_out_tready) begin
      partial_q <= !deflate_out_tlast && (deflate_out_tkeep != 8'hFF);
    end
  end

  a_partial_then_error :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    deflate_out_tvalid && partial_q |-> deflate_out_tuser);

  a_error_beat :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    deflate_out_tvalid && deflate_out_tuser |->
      deflate_out_tlast && (deflate_out_tkeep == '0) && (deflate_out_tdata == '0));

  a_empty_only_error :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    deflate_out_tvalid && (deflate_out_tkeep == '0) |-> deflate_out_tuser);

  // ==========================================================================
  // Internal queues
  // ==========================================================================

  a_word_room :
  assert property (@(posedge clk) disable iff (!rst_n) (word_push & ~word_in_ready) == '0);

  a_chunk_room :
  assert property (@(posedge clk) disable iff (!rst_n) chunk_push |-> chunk_in_ready);

  a_word_present :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    (word_out_pop != '0) |-> op_pop && ((word_out_pop & ~word_out_valid) == '0));

  // ==========================================================================
  // Table sets
  // ==========================================================================

  // A set is busy from its descriptor until its free pulse, and the tree
  // builder writes only free sets. Descriptors name the sets in turn.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      set_busy_q   <= '0;
      expect_set_q <= 1'b0;
    end else begin
      if (tree_enc_valid && tree_enc_ready) begin
        set_busy_q[tree_enc_desc.set] <= 1'b1;
        expect_set_q                  <= !expect_set_q;
      end
      if (enc_tree_set_free) set_busy_q[enc_tree_set_free_id] <= 1'b0;
    end
  end

  a_desc_set_turn :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    tree_enc_valid |-> tree_enc_desc.set == expect_set_q);

  a_write_free_set :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    tree_enc_wr_en |-> !set_busy_q[tree_enc_wr_set]);

  a_free_busy_set :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    enc_tree_set_free |-> set_busy_q[enc_tree_set_free_id]);

  a_release_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) enc_blk_release |=> !enc_blk_release);

  // ==========================================================================
  // Credits and packer
  // ==========================================================================

  a_chunk_credit_range :
  assert property (@(posedge clk) disable iff (!rst_n) chunk_credit_q <= 4'(CHUNK_DEPTH));

  a_addr_room :
  assert property (@(posedge clk) disable iff (!rst_n) (addr_push & ~addr_ready) == '0);

  a_seq_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) seqf_push |-> seqf_in_ready);

  a_fill_range :
  assert property (@(posedge clk) disable iff (!rst_n) pack_fill_q <= 9'd256);

  // The flush pads to a byte before its last beat.
  a_flush_whole_bytes :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    (pack_state_q == 2'd1) |-> (pack_fill_q[2:0] == 3'd0));

  a_done_after_last :
  assert property (@(posedge clk) disable iff (!rst_n) enc_ctl_done |-> $past(
      deflate_out_tvalid && deflate_out_tready && deflate_out_tlast, 2
  ));

  // ==========================================================================
  // Block buffer releases
  // ==========================================================================

  // Every descriptor without abort is released exactly once, and an abort
  // descriptor never is.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_blocks_q <= '0;
    end else begin
      case ({
        tree_enc_valid && tree_enc_ready && !tree_enc_desc.abort, enc_blk_release
      })
        2'b10:   open_blocks_q <= open_blocks_q + 3'd1;
        2'b01:   open_blocks_q <= open_blocks_q - 3'd1;
        default: ;
      endcase
    end
  end

  a_release_open :
  assert property (@(posedge clk) disable iff (!rst_n) enc_blk_release |-> (open_blocks_q != '0));

  a_one_block_open :
  assert property (@(posedge clk) disable iff (!rst_n) open_blocks_q <= 3'd1);

endmodule

bind ade_dfl_enc ade_dfl_enc_chk u_chk (
    .*,
    .pack_fill_q  (u_pack.fill_q),
    .pack_state_q (u_pack.state_q),
    .addr_push    (u_gen.addr_push),
    .addr_ready   (u_gen.addr_ready),
    .seqf_push    (u_gen.r2_valid_q),
    .seqf_in_ready(u_gen.seqf_in_ready)
);
