// ============================================================================
// ade_aes_chk.sv : assertions bound into the AES core
// ============================================================================

module ade_aes_chk
  import ade_pkg::*;
#(
    parameter int KEYS = 15
) (
    input logic clk,
    input logic rst_n,

    input logic             ctl_all_seal_slot,
    input logic             ctl_all_zeroize_valid,
    input logic [CTX_W-1:0] ctl_all_zeroize_ctx,

    input logic     pack_aes_req_valid,
    input aes_req_t pack_aes_req,
    input logic     obuf_aes_req_valid,
    input aes_req_t obuf_aes_req,
    input logic     aes_seal_rsp_valid,
    input aes_rsp_t aes_seal_rsp,
    input logic     aes_open_rsp_valid,
    input aes_rsp_t aes_open_rsp,

    input logic     ctl_aes_key_valid,
    input logic     aes_ctl_key_ready,
    input aes_key_t ctl_aes_key,
    input logic     aes_ghash_h_valid,
    input ghash_h_t aes_ghash_h,
    input logic     aes_ctl_sweep_done,

    // Internal state
    input logic               entry_valid_q[   3],
    input logic               entry_kill_q [   3],
    input logic               mid_valid    [KEYS],
    input logic               mid_kill     [KEYS],
    input logic [  BLK_W-1:0] round_key    [KEYS],
    input logic               out_valid    [KEYS],
    input logic               out_kill     [KEYS],
    input logic [  BLK_W-1:0] out_state    [KEYS],
    input logic               clear_wr,
    input logic [  CTX_W-1:0] clear_ctx,
    input logic               kx_busy,
    input logic               kx_done,
    input logic [  CTX_W-1:0] kx_done_ctx,
    input logic [  BLK_W-1:0] kx_round_key,
    input logic [  BLK_W-1:0] hash_key,
    input logic [NUM_CTX-1:0] key_loaded_q,
    input logic [NUM_CTX-1:0] key_size_q
);

  // ==========================================================================
  // Request slots
  // ==========================================================================

  a_seal_slot :
  assert property (@(posedge clk) disable iff (!rst_n) pack_aes_req_valid |-> ctl_all_seal_slot);

  a_open_slot :
  assert property (@(posedge clk) disable iff (!rst_n) obuf_aes_req_valid |-> !ctl_all_seal_slot);

  a_one_response :
  assert property (@(posedge clk) disable iff (!rst_n) !(aes_seal_rsp_valid && aes_open_rsp_valid));

  // ==========================================================================
  // Shadow of the blocks in flight
  // ==========================================================================

  // Index i holds the request of i+1 cycles ago. A block is marked when its
  // context is zeroized between its request and the cycle before its response.
  logic                  shadow_valid_q [AES_LAT];
  logic                  shadow_seal_q  [AES_LAT];
  blk_side_t             shadow_side_q  [AES_LAT];
  logic      [BLK_W-1:0] shadow_data_q  [AES_LAT];
  logic                  shadow_zap_q   [AES_LAT];
  logic                  req_valid;
  blk_side_t             req_side;
  logic      [BLK_W-1:0] req_data;
  logic                  unused_req_ctr;

  assign unused_req_ctr = ^{pack_aes_req.ctr, obuf_aes_req.ctr};

  assign req_valid = ctl_all_seal_slot ? pack_aes_req_valid : obuf_aes_req_valid;
  assign req_side = ctl_all_seal_slot ? pack_aes_req.side : obuf_aes_req.side;
  assign req_data = ctl_all_seal_slot ? pack_aes_req.data : obuf_aes_req.data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < AES_LAT; i++) begin
        shadow_valid_q[i] <= 1'b0;
        shadow_seal_q[i]  <= 1'b0;
        shadow_side_q[i]  <= '0;
        shadow_data_q[i]  <= '0;
        shadow_zap_q[i]   <= 1'b0;
      end
    end else begin
      shadow_valid_q[0] <= req_valid;
      shadow_seal_q[0]  <= ctl_all_seal_slot;
      shadow_side_q[0]  <= req_side;
      shadow_data_q[0]  <= req_data;
      shadow_zap_q[0]   <= ctl_all_zeroize_valid && req_side.ctx == ctl_all_zeroize_ctx;
      for (int i = 1; i < AES_LAT; i++) begin
        shadow_valid_q[i] <= shadow_valid_q[i-1];
        shadow_seal_q[i] <= shadow_seal_q[i-1];
        shadow_side_q[i] <= shadow_side_q[i-1];
        shadow_data_q[i] <= shadow_data_q[i-1];
        shadow_zap_q[i]   <= shadow_zap_q[i-1] ||
            (ctl_all_zeroize_valid && shadow_side_q[i-1].ctx == ctl_all_zeroize_ctx);
      end
    end
  end

  logic                  due_valid;
  logic                  due_seal;
  blk_side_t             due_side;
  logic      [BLK_W-1:0] due_data;
  logic                  due_zap;
  logic                  rsp_valid;
  aes_rsp_t              rsp;

  assign due_valid = shadow_valid_q[AES_LAT-1];
  assign due_seal  = shadow_seal_q[AES_LAT-1];
  assign due_side  = shadow_side_q[AES_LAT-1];
  assign due_data  = shadow_data_q[AES_LAT-1];
  assign due_zap   = shadow_zap_q[AES_LAT-1];
  assign rsp_valid = aes_seal_rsp_valid || aes_open_rsp_valid;
  assign rsp       = aes_seal_rsp_valid ? aes_seal_rsp : aes_open_rsp;

  // ==========================================================================
  // Fixed latency
  // ==========================================================================

  a_response_due :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_valid == due_valid && (!due_valid || aes_seal_rsp_valid == due_seal));

  a_side_unchanged :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> rsp.side == due_side);

  a_din_unchanged :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_valid && !rsp.kill |-> rsp.din == due_data);

  a_killed_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_valid && rsp.kill |-> rsp.dout == '0 && rsp.din == '0);

  // ==========================================================================
  // Zeroize
  // ==========================================================================

  a_zeroized_block_killed :
  assert property (@(posedge clk) disable iff (!rst_n) due_valid && due_zap |-> rsp.kill);

  a_zeroize_clears_cache :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctl_all_zeroize_valid |=> clear_wr && clear_ctx == $past(
      ctl_all_zeroize_ctx
  ));

  a_zeroize_clears_size :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctl_all_zeroize_valid |=> !key_loaded_q[$past(
      ctl_all_zeroize_ctx
  )] && !key_size_q[$past(
      ctl_all_zeroize_ctx
  )]);

  a_zeroize_aborts_setup :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctl_all_zeroize_valid && kx_busy && kx_done_ctx == ctl_all_zeroize_ctx |=> ##1
      kx_round_key == '0 && hash_key == '0);

  a_zeroize_no_hash_key :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctl_all_zeroize_valid && aes_ghash_h_valid |-> aes_ghash_h.ctx != ctl_all_zeroize_ctx);

  // ==========================================================================
  // Cache output latches
  // ==========================================================================

  // The read port is taken from the RAM itself, so the check sees the read
  // the RAM was given.
  logic [KEYS-1:0]            latch_read;
  logic [KEYS-1:0][CTX_W-1:0] latch_read_ctx;
  logic [KEYS-1:0][BLK_W-1:0] latch_data;

  for (genvar r = 0; r < KEYS; r++) begin : g_latch_port
    assign latch_read[r]     = g_rkey[r].u_rkey.rd_en;
    assign latch_read_ctx[r] = g_rkey[r].u_rkey.rd_ctx;
    assign latch_data[r]     = g_rkey[r].u_rkey.rd_key;
  end

  ade_latch_chk #(
      .PORTS (KEYS),
      .DATA_W(BLK_W)
  ) u_latch (
      .clk          (clk),
      .rst_n        (rst_n),
      .zeroize_valid(ctl_all_zeroize_valid),
      .zeroize_ctx  (ctl_all_zeroize_ctx),
      .read_en      (latch_read),
      .read_ctx     (latch_read_ctx),
      .read_data    (latch_data)
  );

  // ==========================================================================
  // Round-key read registers
  // ==========================================================================

  // A key register holds a key only while the block that uses it is present.
  a_key0_empty_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      round_key[0] != '0 |-> entry_valid_q[2] && !entry_kill_q[2]);

  for (genvar r = 1; r < KEYS; r++) begin : g_key_empty
    a_key_empty_slot :
    assert property (@(posedge clk) disable iff (!rst_n)
        round_key[r] != '0 |-> mid_valid[r] && !mid_kill[r]);
  end

  // ==========================================================================
  // Round state
  // ==========================================================================

  // A round register is zero in an empty slot, and a killed block is cleared
  // by the stage after the one that saw the zeroize.
  logic mid_kill_prev_q[KEYS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int r = 0; r < KEYS; r++) mid_kill_prev_q[r] <= 1'b0;
    end else begin
      for (int r = 0; r < KEYS; r++) mid_kill_prev_q[r] <= mid_kill[r];
    end
  end

  for (genvar r = 1; r < KEYS; r++) begin : g_state
    a_state_empty_slot :
    assert property (@(posedge clk) disable iff (!rst_n) out_state[r] != '0 |-> out_valid[r]);

    a_state_killed_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_valid[r] && out_kill[r] && mid_kill_prev_q[r] |-> out_state[r] == '0);
  end

  // ==========================================================================
  // Key port and sweep
  // ==========================================================================

  a_key_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctl_aes_key_valid && !aes_ctl_key_ready |=> ctl_aes_key_valid &&
      $stable(
      ctl_aes_key
  ));

  a_key_ready_after_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) aes_ctl_key_ready |-> aes_ctl_sweep_done);

  a_sweep_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) aes_ctl_sweep_done |=> aes_ctl_sweep_done);

  a_hash_key_zero_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      !aes_ghash_h_valid && !kx_done |-> aes_ghash_h == '0);

  c_zeroize_in_flight :
  cover property (@(posedge clk) disable iff (!rst_n) due_valid && due_zap);

endmodule

bind ade_aes ade_aes_chk u_chk (.*);
