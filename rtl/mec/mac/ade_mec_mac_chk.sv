// ============================================================================
// ade_mec_mac_chk.sv : MAC unit assertions
// ============================================================================

// The reset that disables the assertions is the design's asynchronous reset
/* verilator lint_off SYNCASYNCNET */

module ade_mec_mac_chk
  import ade_mec_pkg::*;
#(
    parameter int POWERS = 6
) (
    input logic clk,
    input logic rst_n,

    // Ports
    input logic        ctl_zeroize,
    input logic        ctl_mac_hpow_write_valid,
    // Only the select of a write is checked
    /* verilator lint_off UNUSEDSIGNAL */
    input hpow_write_t ctl_mac_hpow_write,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        mac_ctl_zeroized,
    input logic        mac_req_rd_tag_valid,
    input logic        mac_tree_rd_tag_valid,
    input logic        mac_req_wr_tag_valid,
    input logic        mac_tree_wr_tag_valid,
    input logic        xts_mac_wr_block_valid,
    // Only the context of a data block is checked
    /* verilator lint_off UNUSEDSIGNAL */
    input ctx_block_t  xts_mac_wr_block,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        tree_mac_wr_block_valid,
    input logic        tree_mac_wr_block_ready,
    input ctx_block_t  tree_mac_wr_block,

    // Internal
    input logic [POWERS-1:0][BLK_W-1:0] power_q
);

  // ==========================================================================
  // Handshakes and sources
  // ==========================================================================

  a_tree_block_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    tree_mac_wr_block_valid && !tree_mac_wr_block_ready |=> tree_mac_wr_block_valid && $stable(
      tree_mac_wr_block
  ));

  a_tree_gives_way :
  assert property (@(posedge clk) disable iff (!rst_n)
    xts_mac_wr_block_valid |-> !tree_mac_wr_block_ready);

  a_tree_block_node :
  assert property (@(posedge clk) disable iff (!rst_n)
    tree_mac_wr_block_valid |-> tree_mac_wr_block.ctx[TAG_W]);

  a_xts_block_data :
  assert property (@(posedge clk) disable iff (!rst_n)
    xts_mac_wr_block_valid |-> !xts_mac_wr_block.ctx[TAG_W]);

  a_hpow_sel :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctl_mac_hpow_write_valid |-> ctl_mac_hpow_write.sel <= HP_LEN_NODE);

  // ==========================================================================
  // Zeroize
  // ==========================================================================

  a_zeroized_in_zeroize :
  assert property (@(posedge clk) disable iff (!rst_n) mac_ctl_zeroized |-> ctl_zeroize);

  a_zeroized_soon :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctl_zeroize ##1 ctl_zeroize ##1 ctl_zeroize ##1 ctl_zeroize |-> mac_ctl_zeroized);

  a_zeroized_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
    mac_ctl_zeroized |-> power_q == '0 && !mac_req_rd_tag_valid && !mac_tree_rd_tag_valid &&
      !mac_req_wr_tag_valid && !mac_tree_wr_tag_valid);

endmodule

bind ade_mec_mac ade_mec_mac_chk u_chk (.*);
