// ============================================================================
// ade_ghash_chk.sv : assertions bound into the GHASH unit
// ============================================================================

module ade_ghash_chk
  import ade_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic             ctl_all_seal_slot,
    input logic             ctl_all_zeroize_valid,
    input logic [CTX_W-1:0] ctl_all_zeroize_ctx,

    input logic     aes_seal_rsp_valid,
    input aes_rsp_t aes_seal_rsp,
    input logic     aes_open_rsp_valid,
    input aes_rsp_t aes_open_rsp,
    input logic     aes_ghash_h_valid,
    input ghash_h_t aes_ghash_h,

    input logic ghash_pack_tag_valid,
    input tag_t ghash_pack_tag,
    input logic ghash_obuf_tag_valid,
    input tag_t ghash_obuf_tag,
    input logic ghash_ctl_setup_done,
    input logic ghash_ctl_sweep_done,

    // Internal state
    input logic             seal_arr_set,
    input logic             open_arr_set,
    input logic             fin_valid_q,
    input logic             fin_seal_q,
    input logic             fin_set_q,
    input logic             clear_wr,
    input logic [CTX_W-1:0] clear_ctx,
    input logic [BLK_W-1:0] mul_a_q,
    input logic [BLK_W-1:0] mul_b_q,
    input logic             m1_valid_q,
    input logic             m1_hashed_q,
    input logic             m1_kill_q
);

  // ==========================================================================
  // Arrival
  // ==========================================================================

  a_seal_slot :
  assert property (@(posedge clk) disable iff (!rst_n) aes_seal_rsp_valid |-> ctl_all_seal_slot);

  a_open_slot :
  assert property (@(posedge clk) disable iff (!rst_n) aes_open_rsp_valid |-> !ctl_all_seal_slot);

  // ==========================================================================
  // Tag timing
  // ==========================================================================

  a_seal_tag_due :
  assert property (@(posedge clk) disable iff (!rst_n)
      aes_seal_rsp_valid && aes_seal_rsp.side.last |-> ##TAG_LAT ghash_pack_tag_valid);

  a_open_tag_due :
  assert property (@(posedge clk) disable iff (!rst_n)
      aes_open_rsp_valid && aes_open_rsp.side.last |-> ##TAG_LAT ghash_obuf_tag_valid);

  a_seal_tag_cause :
  assert property (@(posedge clk) disable iff (!rst_n) ghash_pack_tag_valid |-> $past(
      aes_seal_rsp_valid && aes_seal_rsp.side.last, TAG_LAT
  ));

  a_open_tag_cause :
  assert property (@(posedge clk) disable iff (!rst_n) ghash_obuf_tag_valid |-> $past(
      aes_open_rsp_valid && aes_open_rsp.side.last, TAG_LAT
  ));

  a_seal_tag_killed_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      !ghash_pack_tag_valid || ghash_pack_tag.kill |-> ghash_pack_tag.tag == '0);

  a_open_tag_killed_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      !ghash_obuf_tag_valid || ghash_obuf_tag.kill |-> ghash_obuf_tag.tag == '0);

  // ==========================================================================
  // Lane sets
  // ==========================================================================

  // Stream 0 is seal and stream 1 is open. Each record opens the set that the
  // previous record of its stream did not use, and is marked when its context
  // is zeroized before its tag leaves.
  logic                 last_set_q[2];
  logic     [CTX_W-1:0] set_ctx_q [2] [2];
  logic                 set_zap_q [2] [2];
  logic                 open_new  [2];
  logic                 new_set   [2];
  aes_rsp_t             new_rsp   [2];

  assign open_new[0] = aes_seal_rsp_valid && aes_seal_rsp.side.mask;
  assign open_new[1] = aes_open_rsp_valid && aes_open_rsp.side.mask;
  assign new_set[0]  = seal_arr_set;
  assign new_set[1]  = open_arr_set;
  assign new_rsp[0]  = aes_seal_rsp;
  assign new_rsp[1]  = aes_open_rsp;

  for (genvar stream = 0; stream < 2; stream++) begin : g_stream
    a_set_alternates :
    assert property (@(posedge clk) disable iff (!rst_n)
        open_new[stream] |-> new_set[stream] != last_set_q[stream]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        last_set_q[stream] <= 1'b0;
        for (int set = 0; set < 2; set++) begin
          set_ctx_q[stream][set] <= '0;
          set_zap_q[stream][set] <= 1'b0;
        end
      end else begin
        if (open_new[stream]) last_set_q[stream] <= new_set[stream];
        for (int set = 0; set < 2; set++) begin
          if (open_new[stream] && new_set[stream] == 1'(set)) begin
            set_ctx_q[stream][set] <= new_rsp[stream].side.ctx;
            set_zap_q[stream][set] <= new_rsp[stream].kill || (ctl_all_zeroize_valid &&
                new_rsp[stream].side.ctx == ctl_all_zeroize_ctx);
          end else if (ctl_all_zeroize_valid && set_ctx_q[stream][set] == ctl_all_zeroize_ctx) begin
            set_zap_q[stream][set] <= 1'b1;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Setup and sweep
  // ==========================================================================

  logic             setup_busy_q;
  logic [CTX_W-1:0] setup_ctx_q;
  logic             unused_hash_key;

  assign unused_hash_key = ^aes_ghash_h.h;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      setup_busy_q <= 1'b0;
      setup_ctx_q  <= '0;
    end else if (aes_ghash_h_valid) begin
      setup_busy_q <= 1'b1;
      setup_ctx_q  <= aes_ghash_h.ctx;
    end else if (ghash_ctl_setup_done ||
        (ctl_all_zeroize_valid && setup_ctx_q == ctl_all_zeroize_ctx)) begin
      setup_busy_q <= 1'b0;
    end
  end

  a_one_setup :
  assert property (@(posedge clk) disable iff (!rst_n) aes_ghash_h_valid |-> !setup_busy_q);

  a_sweep_sticky :
  assert property (@(posedge clk) disable iff (!rst_n)
      ghash_ctl_sweep_done |=> ghash_ctl_sweep_done);

  // ==========================================================================
  // Zeroize
  // ==========================================================================

  logic fin_zap;

  assign fin_zap = fin_seal_q ? set_zap_q[0][fin_set_q] : set_zap_q[1][fin_set_q];

  a_zeroized_seal_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      fin_valid_q && fin_seal_q && (fin_zap || (ctl_all_zeroize_valid &&
      set_ctx_q[0][fin_set_q] == ctl_all_zeroize_ctx)) |=> ghash_pack_tag.kill);

  a_zeroized_open_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      fin_valid_q && !fin_seal_q && (fin_zap || (ctl_all_zeroize_valid &&
      set_ctx_q[1][fin_set_q] == ctl_all_zeroize_ctx)) |=> ghash_obuf_tag.kill);

  a_zeroize_clears_powers :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctl_all_zeroize_valid |=> clear_wr && clear_ctx == $past(
      ctl_all_zeroize_ctx
  ));

  a_zeroize_no_setup_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctl_all_zeroize_valid && ghash_ctl_setup_done |-> setup_ctx_q != ctl_all_zeroize_ctx);

  // ==========================================================================
  // Power cache output latches
  // ==========================================================================

  // The read port is taken from the RAM itself, so the check sees the read
  // the RAM was given.
  logic [GHASH_LANES-1:0]            latch_read;
  logic [GHASH_LANES-1:0][CTX_W-1:0] latch_read_ctx;
  logic [GHASH_LANES-1:0][BLK_W-1:0] latch_data;

  for (genvar index = 0; index < GHASH_LANES; index++) begin : g_latch_port
    assign latch_read[index]     = g_power[index].u_ram.rd_en;
    assign latch_read_ctx[index] = g_power[index].u_ram.rd_addr;
    assign latch_data[index]     = g_power[index].u_ram.rd_data;
  end

  ade_latch_chk #(
      .PORTS (GHASH_LANES),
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
  // Operand registers
  // ==========================================================================

  // The operand registers, the power read register among them, hold data
  // only for a block being hashed.
  a_power_empty_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      mul_b_q != '0 |-> m1_valid_q && m1_hashed_q && !m1_kill_q);

  a_operand_empty_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      mul_a_q != '0 |-> m1_valid_q && m1_hashed_q && !m1_kill_q);

  c_zeroized_tag :
  cover property (@(posedge clk) disable iff (!rst_n) ghash_pack_tag_valid && ghash_pack_tag.kill);

endmodule

bind ade_ghash ade_ghash_chk u_chk (.*);
