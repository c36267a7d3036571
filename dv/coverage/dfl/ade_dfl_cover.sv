// ============================================================================
// ade_dfl_cover.sv : DEFLATE test plan cover points at the top level
// ============================================================================

module ade_dfl_cover
  import ade_dfl_pkg::*;
(
    input logic clk,
    input logic rst_sync_n,

    input logic      tree_enc_valid,
    input logic      tree_enc_ready,
    input enc_desc_t tree_enc_desc,

    input logic                 enc_ctl_done,
    input logic [OUT_CNT_W-1:0] enc_ctl_out_bytes,

    input logic    copy_ctl_done,
    input status_e copy_ctl_status,

    input logic deflate_out_tvalid,
    input logic deflate_out_tready,
    input logic inflate_out_tvalid,
    input logic inflate_out_tready
);

  // ==========================================================================
  // Derived events
  // ==========================================================================

  logic block_chosen;
  logic both_stalled;

  assign block_chosen = tree_enc_valid && tree_enc_ready && !tree_enc_desc.abort;
  assign both_stalled = deflate_out_tvalid && !deflate_out_tready &&
                        inflate_out_tvalid && !inflate_out_tready;

  // ==========================================================================
  // Block type choice
  // ==========================================================================

  cc_block_stored :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
    block_chosen && (tree_enc_desc.btype == BTYPE_STORED));

  cc_block_fixed :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
    block_chosen && (tree_enc_desc.btype == BTYPE_FIXED));

  cc_block_dynamic :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
    block_chosen && (tree_enc_desc.btype == BTYPE_DYNAMIC));

  // ==========================================================================
  // Decompress status codes
  // ==========================================================================

  cc_status_ok :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
    copy_ctl_done && (copy_ctl_status == ST_OK));

  cc_status_length :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
    copy_ctl_done && (copy_ctl_status == ST_LENGTH));

  cc_status_framing :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
    copy_ctl_done && (copy_ctl_status == ST_FRAMING));

  cc_status_block_type :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
    copy_ctl_done && (copy_ctl_status == ST_BLOCK_TYPE));

  cc_status_stored :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
    copy_ctl_done && (copy_ctl_status == ST_STORED));

  cc_status_header :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
    copy_ctl_done && (copy_ctl_status == ST_HEADER));

  cc_status_symbol :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
    copy_ctl_done && (copy_ctl_status == ST_SYMBOL));

  cc_status_distance :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
    copy_ctl_done && (copy_ctl_status == ST_DISTANCE));

  cc_status_overrun :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
    copy_ctl_done && (copy_ctl_status == ST_OVERRUN));

  cc_status_truncated :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
    copy_ctl_done && (copy_ctl_status == ST_TRUNCATED));

  cc_status_trailing :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
    copy_ctl_done && (copy_ctl_status == ST_TRAILING));

  // ==========================================================================
  // Both directions
  // ==========================================================================

  cc_both_outputs_stalled :
  cover property (@(posedge clk) disable iff (!rst_sync_n) both_stalled);

  // ==========================================================================
  // Design review cases
  // ==========================================================================

  // A block with at least one match, besides its final sequence, sent stored
  df03_stored_block_with_match :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
    block_chosen && (tree_enc_desc.btype == BTYPE_STORED) &&
    (tree_enc_desc.seq_count > SEQ_CNT_W'(1)));

  df05_output_past_24_bits :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
    enc_ctl_done && enc_ctl_out_bytes[LEN_W]);

endmodule
