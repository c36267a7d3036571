// ============================================================================
// ade_ghash.sv : GHASH of both streams with per-context H powers
// ============================================================================

module ade_ghash
  import ade_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic             ctl_all_seal_slot,
    input logic             ctl_all_zeroize_valid,
    input logic [CTX_W-1:0] ctl_all_zeroize_ctx,

    // Blocks leaving the AES core
    input logic     aes_seal_rsp_valid,
    input aes_rsp_t aes_seal_rsp,
    input logic     aes_open_rsp_valid,
    input aes_rsp_t aes_open_rsp,

    // Hash key from setup
    input logic     aes_ghash_h_valid,
    input ghash_h_t aes_ghash_h,

    // Tags
    output logic ghash_pack_tag_valid,
    output tag_t ghash_pack_tag,
    output logic ghash_obuf_tag_valid,
    output tag_t ghash_obuf_tag,

    output logic ghash_ctl_setup_done,
    output logic ghash_ctl_sweep_done
);

  localparam int LANES = GHASH_LANES;
  localparam int LANE_W = (LANES > 1) ? $clog2(LANES) : 1;

  // Input XOR register, partial products, lane write, tag register
  localparam int PIPE_LAT = 5;

  if (PIPE_LAT != TAG_LAT) begin : g_lat_check
    $error("TAG_LAT in ade_pkg does not match the GHASH pipeline");
  end

  // The multiplier result is usable three cycles after the input XOR, and a
  // stream brings a block every second cycle.
  if (LANES != 2) begin : g_lane_check
    $error("GHASH_LANES in ade_pkg does not match the multiplier depth");
  end

  logic             zeroize_valid;
  logic [CTX_W-1:0] zeroize_ctx;

  assign zeroize_valid = ctl_all_zeroize_valid;
  assign zeroize_ctx   = ctl_all_zeroize_ctx;

  // GCM keeps the coefficient of x^0 in the top bit of byte 0. The datapath
  // works with bit i holding x^i, so every byte is bit-reversed at the edges.
  function automatic logic [BLK_W-1:0] to_poly(logic [BLK_W-1:0] value);
    for (int byte_idx = 0; byte_idx < BLK_W / 8; byte_idx++) begin
      for (int bit_idx = 0; bit_idx < 8; bit_idx++) begin
        to_poly[8*byte_idx+bit_idx] = value[8*byte_idx+7-bit_idx];
      end
    end
  endfunction

  // ==========================================================================
  // Sweep and zeroize writes
  // ==========================================================================

  logic             sweep_done_q;
  logic             flush_valid_q;
  logic [CTX_W-1:0] flush_ctx_q;
  logic             clear_wr;
  logic [CTX_W-1:0] clear_ctx;

  // The delayed zeroize is used by the AES core only
  /* verilator lint_off PINCONNECTEMPTY */
  ade_slot_clear u_slot_clear (
      .clk          (clk),
      .rst_n        (rst_n),
      .zeroize_valid(zeroize_valid),
      .zeroize_ctx  (zeroize_ctx),
      .zero_wr_q    (),
      .zero_ctx_q   (),
      .clear_wr     (clear_wr),
      .clear_ctx    (clear_ctx),
      .flush_valid_q(flush_valid_q),
      .flush_ctx_q  (flush_ctx_q),
      .sweep_done_q (sweep_done_q)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign ghash_ctl_sweep_done = sweep_done_q;

  // ==========================================================================
  // Power setup
  // ==========================================================================

  logic              pw_wr_valid;
  logic [LANE_W-1:0] pw_wr_index;
  logic [ CTX_W-1:0] pw_wr_ctx;
  logic [ BLK_W-1:0] pw_wr_power;
  logic              pw_done;
  logic [ CTX_W-1:0] pw_done_ctx;

  ade_ghash_pow #(
      .LANES(LANES)
  ) u_pow (
      .clk          (clk),
      .rst_n        (rst_n),
      .hold         (clear_wr),
      .zeroize_valid(zeroize_valid),
      .zeroize_ctx  (zeroize_ctx),
      .h_valid      (aes_ghash_h_valid),
      .h_ctx        (aes_ghash_h.ctx),
      .h_value      (to_poly(aes_ghash_h.h)),
      .wr_valid     (pw_wr_valid),
      .wr_index     (pw_wr_index),
      .wr_ctx       (pw_wr_ctx),
      .wr_power     (pw_wr_power),
      .done         (pw_done),
      .done_ctx     (pw_done_ctx)
  );

  assign ghash_ctl_setup_done = pw_done && !(zeroize_valid && pw_done_ctx == zeroize_ctx);

  // ==========================================================================
  // Arrival
  // ==========================================================================

  // Seal blocks hash the AES output and open blocks the AES input. The two
  // streams never arrive in the same cycle.
  logic                  arr_valid;
  logic                  arr_seal;
  aes_rsp_t              arr_rsp;
  logic                  arr_hashed;
  logic                  arr_kill;
  logic     [ BLK_W-1:0] arr_text;
  logic                  seal_arr_set;
  logic                  open_arr_set;
  logic     [LANE_W-1:0] seal_arr_lane;
  logic     [LANE_W-1:0] open_arr_lane;

  // The stream is told by which response is valid, and the slot is left to
  // the checker.
  logic                  unused_seal_slot;

  assign unused_seal_slot = ctl_all_seal_slot;

  assign arr_seal = aes_seal_rsp_valid;
  assign arr_valid = aes_seal_rsp_valid || aes_open_rsp_valid;
  assign arr_rsp = aes_seal_rsp_valid ? aes_seal_rsp : aes_open_rsp;
  assign arr_hashed = arr_rsp.side.hpow != '0;
  assign arr_kill   = arr_rsp.kill || !(32'(arr_rsp.side.ctx) < NUM_CTX) ||
      (zeroize_valid && arr_rsp.side.ctx == zeroize_ctx);
  assign arr_text = arr_seal ? arr_rsp.dout : arr_rsp.din;

  // ==========================================================================
  // Power caches
  // ==========================================================================

  logic [LANE_W-1:0] arr_index;
  logic              arr_read;
  logic [ BLK_W-1:0] power_rd  [LANES];

  assign arr_index = LANE_W'(arr_rsp.side.hpow - 1'b1);
  assign arr_read  = arr_valid && arr_hashed && !arr_kill;

  for (genvar index = 0; index < LANES; index++) begin : g_power
    logic read_block;

    // An idle read port re-reads an entry cleared in the cycle before, so the
    // macro's output latch never keeps a zeroized power.
    assign read_block = arr_read && arr_index == LANE_W'(index);

    ade_ram_1r1w #(
        .WIDTH(BLK_W),
        .DEPTH(NUM_CTX)
    ) u_ram (
        .clk    (clk),
        .wr_en  (clear_wr || (pw_wr_valid && pw_wr_index == LANE_W'(index))),
        .wr_addr(clear_wr ? clear_ctx : pw_wr_ctx),
        .wr_data(clear_wr ? '0 : pw_wr_power),
        .rd_en  (read_block || flush_valid_q),
        .rd_addr(read_block ? arr_rsp.side.ctx : flush_ctx_q),
        .rd_data(power_rd[index])
    );
  end

  // ==========================================================================
  // Input XOR stage
  // ==========================================================================

  logic              x_valid_q;
  logic              x_seal_q;
  logic              x_hashed_q;
  logic              x_last_q;
  logic              x_kill_q;
  logic [ CTX_W-1:0] x_ctx_q;
  logic              x_set_q;
  logic [LANE_W-1:0] x_lane_q;
  logic [LANE_W-1:0] x_index_q;
  logic [ BLK_W-1:0] x_text_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      x_valid_q  <= 1'b0;
      x_seal_q   <= 1'b0;
      x_hashed_q <= 1'b0;
      x_last_q   <= 1'b0;
      x_kill_q   <= 1'b0;
      x_ctx_q    <= '0;
      x_set_q    <= 1'b0;
      x_lane_q   <= '0;
      x_index_q  <= '0;
      x_text_q   <= '0;
    end else begin
      x_valid_q  <= arr_valid;
      x_seal_q   <= arr_valid && arr_seal;
      x_hashed_q <= arr_valid && arr_hashed;
      x_last_q   <= arr_valid && arr_rsp.side.last;
      x_kill_q   <= arr_valid && arr_kill;
      x_ctx_q    <= arr_valid ? arr_rsp.side.ctx : '0;
      x_set_q    <= arr_seal ? seal_arr_set : open_arr_set;
      x_lane_q   <= arr_seal ? seal_arr_lane : open_arr_lane;
      x_index_q  <= arr_read ? arr_index : '0;
      x_text_q   <= arr_read ? to_poly(arr_text) : '0;
    end
  end

  logic             x_kill_now;
  logic             x_keep;
  logic [BLK_W-1:0] seal_rd_acc;
  logic [BLK_W-1:0] open_rd_acc;
  logic [BLK_W-1:0] x_acc;
  logic [BLK_W-1:0] mul_a_q;
  logic [BLK_W-1:0] mul_b_q;

  assign x_kill_now = x_kill_q || (zeroize_valid && x_valid_q && x_ctx_q == zeroize_ctx);
  assign x_keep = x_valid_q && x_hashed_q && !x_kill_now;
  assign x_acc = x_seal_q ? seal_rd_acc : open_rd_acc;

  // Operand registers, which are also the power read register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mul_a_q <= '0;
      mul_b_q <= '0;
    end else begin
      mul_a_q <= x_keep ? x_acc ^ x_text_q : '0;
      mul_b_q <= x_keep ? power_rd[x_index_q] : '0;
    end
  end

  // ==========================================================================
  // Multiplier
  // ==========================================================================

  logic              m1_valid_q;
  logic              m1_seal_q;
  logic              m1_hashed_q;
  logic              m1_last_q;
  logic              m1_kill_q;
  logic [ CTX_W-1:0] m1_ctx_q;
  logic              m1_set_q;
  logic [LANE_W-1:0] m1_lane_q;
  logic              m1_keep;
  logic              m2_valid_q;
  logic              m2_seal_q;
  logic              m2_hashed_q;
  logic              m2_last_q;
  logic              m2_kill_q;
  logic [ CTX_W-1:0] m2_ctx_q;
  logic              m2_set_q;
  logic [LANE_W-1:0] m2_lane_q;
  logic              m2_kill_now;
  logic [ BLK_W-1:0] product;

  assign m1_keep = m1_valid_q && m1_hashed_q && !m1_kill_q &&
      !(zeroize_valid && m1_ctx_q == zeroize_ctx);

  ade_ghash_mul u_mul (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (m1_keep),
      .in_a       (mul_a_q),
      .in_b       (mul_b_q),
      .out_product(product)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m1_valid_q  <= 1'b0;
      m1_seal_q   <= 1'b0;
      m1_hashed_q <= 1'b0;
      m1_last_q   <= 1'b0;
      m1_kill_q   <= 1'b0;
      m1_ctx_q    <= '0;
      m1_set_q    <= 1'b0;
      m1_lane_q   <= '0;
      m2_valid_q  <= 1'b0;
      m2_seal_q   <= 1'b0;
      m2_hashed_q <= 1'b0;
      m2_last_q   <= 1'b0;
      m2_kill_q   <= 1'b0;
      m2_ctx_q    <= '0;
      m2_set_q    <= 1'b0;
      m2_lane_q   <= '0;
    end else begin
      m1_valid_q  <= x_valid_q;
      m1_seal_q   <= x_seal_q;
      m1_hashed_q <= x_hashed_q;
      m1_last_q   <= x_last_q;
      m1_kill_q   <= x_valid_q && x_kill_now;
      m1_ctx_q    <= x_ctx_q;
      m1_set_q    <= x_set_q;
      m1_lane_q   <= x_lane_q;
      m2_valid_q  <= m1_valid_q;
      m2_seal_q   <= m1_seal_q;
      m2_hashed_q <= m1_hashed_q;
      m2_last_q   <= m1_last_q;
      m2_kill_q   <= m1_valid_q && !m1_keep && m1_hashed_q;
      m2_ctx_q    <= m1_ctx_q;
      m2_set_q    <= m1_set_q;
      m2_lane_q   <= m1_lane_q;
    end
  end

  assign m2_kill_now = m2_kill_q || (zeroize_valid && m2_ctx_q == zeroize_ctx);

  // ==========================================================================
  // Lanes of each stream
  // ==========================================================================

  logic fin_valid_q;
  logic fin_seal_q;
  logic fin_set_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fin_valid_q <= 1'b0;
      fin_seal_q  <= 1'b0;
      fin_set_q   <= 1'b0;
    end else begin
      fin_valid_q <= m2_valid_q && m2_last_q;
      fin_seal_q  <= m2_seal_q;
      fin_set_q   <= m2_set_q;
    end
  end

  logic             seal_tag_valid;
  logic             seal_tag_kill;
  logic [BLK_W-1:0] seal_tag_value;
  logic             open_tag_valid;
  logic             open_tag_kill;
  logic [BLK_W-1:0] open_tag_value;
  logic [BLK_W-1:0] arr_mask_value;

  assign arr_mask_value = to_poly(arr_rsp.dout ^ arr_rsp.din);

  ade_ghash_lanes #(
      .LANES(LANES)
  ) u_seal_lanes (
      .clk           (clk),
      .rst_n         (rst_n),
      .zeroize_valid (zeroize_valid),
      .zeroize_ctx   (zeroize_ctx),
      .arr_valid     (aes_seal_rsp_valid),
      .arr_mask      (arr_rsp.side.mask),
      .arr_hashed    (arr_hashed),
      .arr_kill      (arr_kill),
      .arr_ctx       (arr_rsp.side.ctx),
      .arr_mask_value(arr_mask_value),
      .arr_set       (seal_arr_set),
      .arr_lane      (seal_arr_lane),
      .rd_set        (x_set_q),
      .rd_lane       (x_lane_q),
      .rd_acc        (seal_rd_acc),
      .wr_valid      (m2_valid_q && m2_hashed_q && m2_seal_q),
      .wr_kill       (m2_kill_now),
      .wr_set        (m2_set_q),
      .wr_lane       (m2_lane_q),
      .wr_product    (product),
      .fin_valid     (fin_valid_q && fin_seal_q),
      .fin_set       (fin_set_q),
      .tag_valid     (seal_tag_valid),
      .tag_kill      (seal_tag_kill),
      .tag_value     (seal_tag_value)
  );

  ade_ghash_lanes #(
      .LANES(LANES)
  ) u_open_lanes (
      .clk           (clk),
      .rst_n         (rst_n),
      .zeroize_valid (zeroize_valid),
      .zeroize_ctx   (zeroize_ctx),
      .arr_valid     (aes_open_rsp_valid && !aes_seal_rsp_valid),
      .arr_mask      (arr_rsp.side.mask),
      .arr_hashed    (arr_hashed),
      .arr_kill      (arr_kill),
      .arr_ctx       (arr_rsp.side.ctx),
      .arr_mask_value(arr_mask_value),
      .arr_set       (open_arr_set),
      .arr_lane      (open_arr_lane),
      .rd_set        (x_set_q),
      .rd_lane       (x_lane_q),
      .rd_acc        (open_rd_acc),
      .wr_valid      (m2_valid_q && m2_hashed_q && !m2_seal_q),
      .wr_kill       (m2_kill_now),
      .wr_set        (m2_set_q),
      .wr_lane       (m2_lane_q),
      .wr_product    (product),
      .fin_valid     (fin_valid_q && !fin_seal_q),
      .fin_set       (fin_set_q),
      .tag_valid     (open_tag_valid),
      .tag_kill      (open_tag_kill),
      .tag_value     (open_tag_value)
  );

  // ==========================================================================
  // Tags
  // ==========================================================================

  assign ghash_pack_tag_valid = seal_tag_valid;
  assign ghash_pack_tag.kill  = seal_tag_kill;
  assign ghash_pack_tag.tag   = to_poly(seal_tag_value);
  assign ghash_obuf_tag_valid = open_tag_valid;
  assign ghash_obuf_tag.kill  = open_tag_kill;
  assign ghash_obuf_tag.tag   = to_poly(open_tag_value);

endmodule
