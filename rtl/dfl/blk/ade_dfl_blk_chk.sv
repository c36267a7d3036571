// ============================================================================
// ade_dfl_blk_chk.sv : block buffer assertions, bound into ade_dfl_blk
// ============================================================================

module ade_dfl_blk_chk
  import ade_dfl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic     match_blk_valid,
    input logic     match_blk_ready,
    input mb_beat_t match_blk_beat,

    input logic      blk_tree_valid,
    input logic      blk_tree_ready,
    input blk_desc_t blk_tree_desc,

    input logic enc_blk_release,
    input logic enc_blk_release_buf,

    input logic                  enc_blk_seq_rd_en,
    input logic                  enc_blk_seq_rd_buf,
    input logic                  enc_blk_byte_rd_en,
    input logic                  enc_blk_byte_rd_buf,
    input logic                  fill_buf_q,
    input logic [           1:0] busy_q,
    input logic [SEQ_ADDR_W-1:0] seq_ptr_q,
    input logic                  desc_push,
    input logic                  desc_ready
);

  // ==========================================================================
  // Port handshakes
  // ==========================================================================

  a_beat_hold :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    match_blk_valid && !match_blk_ready |=> match_blk_valid && $stable(
      match_blk_beat
  ));

  a_desc_hold :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    blk_tree_valid && !blk_tree_ready |=> blk_tree_valid && $stable(
      blk_tree_desc
  ));

  // ==========================================================================
  // Matcher beats
  // ==========================================================================

  a_abort_alone :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    match_blk_valid && match_blk_beat.abort |->
      !match_blk_beat.win_valid && !match_blk_beat.seq_valid && !match_blk_beat.blk_end);

  a_bytes_in_range :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    match_blk_valid && match_blk_beat.blk_end |->
      match_blk_beat.blk_bytes <= BLK_LEN_W'(BLOCK_BYTES));

  a_match_min :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    match_blk_valid && match_blk_beat.seq_valid && (match_blk_beat.seq.match_len != '0) |->
      match_blk_beat.seq.match_len >= BLK_LEN_W'(3));

  a_seq_room :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    match_blk_valid && match_blk_ready && match_blk_beat.seq_valid |->
      seq_ptr_q < SEQ_ADDR_W'(SEQ_DEPTH));

  // ==========================================================================
  // Buffers
  // ==========================================================================

  a_desc_room :
  assert property (@(posedge clk) disable iff (!rst_n) desc_push |-> desc_ready);

  a_release_busy :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    enc_blk_release |-> busy_q[enc_blk_release_buf]);

  a_read_busy :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    (enc_blk_seq_rd_en |-> busy_q[enc_blk_seq_rd_buf]) and
    (enc_blk_byte_rd_en |-> busy_q[enc_blk_byte_rd_buf]));

  a_desc_buffer :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    blk_tree_valid && !blk_tree_desc.abort |-> busy_q[blk_tree_desc.buffer]);

  a_fill_free_after_end :
  assert property (@(posedge clk) disable iff (!rst_n) match_blk_ready |-> !busy_q[fill_buf_q]);

endmodule

bind ade_dfl_blk ade_dfl_blk_chk u_chk (.*);
