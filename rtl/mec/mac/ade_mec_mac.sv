// ============================================================================
// ade_mec_mac.sv : MAC unit with a read and a write GHASH lane
// ============================================================================

module ade_mec_mac
  import ade_mec_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Control
    input  logic        ctl_zeroize,
    input  logic        ctl_mac_hpow_write_valid,
    input  hpow_write_t ctl_mac_hpow_write,
    output logic        mac_ctl_zeroized,

    // Read lane
    input  logic       mem_mac_rd_block_valid,
    input  ctx_block_t mem_mac_rd_block,
    output logic       mac_req_rd_tag_valid,
    output mac_tag_t   mac_req_rd_tag,
    output logic       mac_tree_rd_tag_valid,
    output mac_tag_t   mac_tree_rd_tag,

    // Write lane
    input  logic       xts_mac_wr_block_valid,
    input  ctx_block_t xts_mac_wr_block,
    input  logic       tree_mac_wr_block_valid,
    output logic       tree_mac_wr_block_ready,
    input  ctx_block_t tree_mac_wr_block,
    output logic       mac_req_wr_tag_valid,
    output mac_tag_t   mac_req_wr_tag,
    output logic       mac_tree_wr_tag_valid,
    output mac_tag_t   mac_tree_wr_tag,

    // Pads of both lanes
    input logic     xts_mac_pad_valid,
    input mac_pad_t xts_mac_pad
);

  localparam int POWERS = 6;

  // ==========================================================================
  // Powers of H and length-block products
  // ==========================================================================

  logic [POWERS-1:0][BLK_W-1:0] power_q;

  for (genvar sel = 0; sel < POWERS; sel++) begin : g_power
    logic write_power;

    assign write_power = ctl_mac_hpow_write_valid && !ctl_zeroize &&
        ctl_mac_hpow_write.sel == hpow_sel_e'(sel);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        power_q[sel] <= '0;
      end else if (ctl_zeroize || write_power) begin
        power_q[sel] <= ctl_zeroize ? '0 : ctl_mac_hpow_write.value;
      end
    end
  end

  // Beat j takes H^(5-j)
  logic [LINE_BEATS-1:0][BLK_W-1:0] beat_powers;

  assign beat_powers[0] = power_q[HP_H5];
  assign beat_powers[1] = power_q[HP_H4];
  assign beat_powers[2] = power_q[HP_H3];
  assign beat_powers[3] = power_q[HP_H2];

  // ==========================================================================
  // Read lane
  // ==========================================================================

  logic     rd_data_tag_valid;
  logic     rd_node_tag_valid;
  mac_tag_t rd_tag;

  ade_mec_mac_lane #(
      .NODE_CTXS(WALKS)
  ) u_rd_lane (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (ctl_zeroize),
      .powers        (beat_powers),
      .len_line      (power_q[HP_LEN_LINE]),
      .len_node      (power_q[HP_LEN_NODE]),
      .block_valid   (mem_mac_rd_block_valid),
      .block         (mem_mac_rd_block),
      .pad_valid     (xts_mac_pad_valid && xts_mac_pad.lane == LANE_READ),
      .pad_ctx       (xts_mac_pad.ctx),
      .pad_value     (xts_mac_pad.pad),
      .data_tag_valid(rd_data_tag_valid),
      .node_tag_valid(rd_node_tag_valid),
      .tag           (rd_tag)
  );

  // No tag leaves during a zeroize
  assign mac_req_rd_tag_valid = rd_data_tag_valid && !ctl_zeroize;
  assign mac_tree_rd_tag_valid = rd_node_tag_valid && !ctl_zeroize;
  assign mac_req_rd_tag = rd_tag;
  assign mac_tree_rd_tag = rd_tag;

  // ==========================================================================
  // Write lane
  // ==========================================================================

  // Ciphertext from the XTS unit cannot wait, so node blocks from the tree
  // unit give way to it.
  logic       wr_block_valid;
  ctx_block_t wr_block;
  logic       wr_data_tag_valid;
  logic       wr_node_tag_valid;
  mac_tag_t   wr_tag;

  assign tree_mac_wr_block_ready = !xts_mac_wr_block_valid;
  assign wr_block_valid = xts_mac_wr_block_valid || tree_mac_wr_block_valid;
  assign wr_block = xts_mac_wr_block_valid ? xts_mac_wr_block : tree_mac_wr_block;

  ade_mec_mac_lane #(
      .NODE_CTXS(WB_DEPTH)
  ) u_wr_lane (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (ctl_zeroize),
      .powers        (beat_powers),
      .len_line      (power_q[HP_LEN_LINE]),
      .len_node      (power_q[HP_LEN_NODE]),
      .block_valid   (wr_block_valid),
      .block         (wr_block),
      .pad_valid     (xts_mac_pad_valid && xts_mac_pad.lane == LANE_WRITE),
      .pad_ctx       (xts_mac_pad.ctx),
      .pad_value     (xts_mac_pad.pad),
      .data_tag_valid(wr_data_tag_valid),
      .node_tag_valid(wr_node_tag_valid),
      .tag           (wr_tag)
  );

  assign mac_req_wr_tag_valid = wr_data_tag_valid && !ctl_zeroize;
  assign mac_tree_wr_tag_valid = wr_node_tag_valid && !ctl_zeroize;
  assign mac_req_wr_tag = wr_tag;
  assign mac_tree_wr_tag = wr_tag;

  // ==========================================================================
  // Zeroize acknowledge
  // ==========================================================================

  // Powers and accumulators clear at the first edge of the zeroize and the
  // multiplier registers by the second. The acknowledge follows at the third
  // and drops with the zeroize.
  logic [2:0] zeroize_age_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zeroize_age_q <= '0;
    end else if (ctl_zeroize || zeroize_age_q != '0) begin
      zeroize_age_q <= ctl_zeroize ? {zeroize_age_q[1:0], 1'b1} : '0;
    end
  end

  assign mac_ctl_zeroized = ctl_zeroize && zeroize_age_q[2];

endmodule
