// ============================================================================
// ade_mec_xts_chk.sv : XTS unit assertions
// ============================================================================

// The reset that disables the assertions is the design's asynchronous reset
/* verilator lint_off SYNCASYNCNET */

module ade_mec_xts_chk
  import ade_mec_pkg::*;
#(
    parameter int RK_COUNT = 15
) (
    input logic clk,
    input logic rst_n,

    // Ports
    input logic                    ctl_zeroize,
    input logic                    ctl_xts_rk_write_valid,
    // The key value is not checked
    /* verilator lint_off UNUSEDSIGNAL */
    input rk_write_t               ctl_xts_rk_write,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                    ctl_xts_key_256,
    input logic                    xts_ctl_zeroized,
    input logic                    req_xts_rd_job_valid,
    input logic                    req_xts_rd_job_ready,
    input xts_job_t                req_xts_rd_job,
    input logic                    tree_xts_job_valid,
    input logic                    tree_xts_job_ready,
    input xts_job_t                tree_xts_job,
    input logic                    req_xts_wr_job_valid,
    input logic                    req_xts_wr_job_ready,
    input xts_job_t                req_xts_wr_job,
    input logic                    xts_req_tweak_done_valid,
    input logic       [ TAG_W-1:0] xts_req_tweak_done,
    input logic                    mem_xts_cipher_valid,
    input logic                    mem_xts_cipher_ready,
    input ctx_block_t              mem_xts_cipher,
    input logic                    xts_req_plain_valid,
    // Only the context of a result is checked
    /* verilator lint_off UNUSEDSIGNAL */
    input ctx_block_t              xts_req_plain,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                    xts_mem_wdata_valid,
    input logic       [DATA_W-1:0] xts_mem_wdata,
    input logic                    xts_mac_wr_block_valid,
    // Only the context and block of a result are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input ctx_block_t              xts_mac_wr_block,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                    xts_mac_pad_valid,

    // Internal
    input logic                            clear_q,
    input logic                            rd_take,
    input logic                            tree_take,
    input logic                            wr_take,
    input logic [REQ_DEPTH-1:0]            tweak_ready,
    input logic [ RK_COUNT-1:0][BLK_W-1:0] k1_keys,
    input logic [ RK_COUNT-1:0][BLK_W-1:0] k2_keys,
    input logic [ RK_COUNT-1:0][BLK_W-1:0] km_keys,
    input logic [REQ_DEPTH-1:0][BLK_W-1:0] tweak_q,
    input logic                            fwd_job_valid_q,
    input logic                            fwd_white_valid_q,
    input logic                            inv_long_valid_q,
    input logic                            inv_short_valid_q,
    input logic [    BLK_W-1:0]            inv_short_state_q,
    input logic                            inv_join_valid
);

  // A read beat waits for its tweak at most the forward pipeline's depth
  localparam int CIPHER_WAIT_MAX = 40;
  localparam int COUNT_W = 8;

  logic           any_job_take;
  // Only the kind and entry of a job are checked
  /* verilator lint_off UNUSEDSIGNAL */
  xts_job_t       taken_job;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           cipher_take;
  logic     [7:0] cipher_wait_q;

  assign any_job_take = !ctl_zeroize && (rd_take || tree_take || wr_take);
  assign taken_job = rd_take ? req_xts_rd_job : (tree_take ? tree_xts_job : req_xts_wr_job);
  assign cipher_take = mem_xts_cipher_valid && mem_xts_cipher_ready && !ctl_zeroize;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cipher_wait_q <= '0;
    end else if (!mem_xts_cipher_valid || mem_xts_cipher_ready) begin
      cipher_wait_q <= '0;
    end else if (cipher_wait_q != '1) begin
      cipher_wait_q <= cipher_wait_q + 8'd1;
    end
  end

  // Blocks in both pipelines
  logic [COUNT_W-1:0] fwd_busy_q;
  logic [COUNT_W-1:0] inv_busy_q;
  logic               fwd_out;

  assign fwd_out = xts_req_tweak_done_valid || xts_mac_pad_valid || xts_mem_wdata_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fwd_busy_q <= '0;
      inv_busy_q <= '0;
    end else if (ctl_zeroize) begin
      fwd_busy_q <= '0;
      inv_busy_q <= '0;
    end else begin
      fwd_busy_q <= fwd_busy_q + COUNT_W'(any_job_take) - COUNT_W'(fwd_out);
      inv_busy_q <= inv_busy_q + COUNT_W'(cipher_take) - COUNT_W'(xts_req_plain_valid);
    end
  end

  // ==========================================================================
  // Blocks in flight per entry
  // ==========================================================================

  // Tweaks in flight, and data jobs and read beats that read the table
  logic [REQ_DEPTH-1:0][COUNT_W-1:0] tweaks_q;
  logic [REQ_DEPTH-1:0][COUNT_W-1:0] readers_q;

  for (genvar entry = 0; entry < REQ_DEPTH; entry++) begin : g_entry
    logic tweak_in;
    logic tweak_out;
    logic reader_fwd_in;
    logic reader_inv_in;
    logic reader_fwd_out;
    logic reader_inv_out;

    assign tweak_in = any_job_take && taken_job.kind == XJOB_TWEAK &&
        taken_job.ctx[TAG_W-1:0] == TAG_W'(entry);
    assign tweak_out = xts_req_tweak_done_valid && xts_req_tweak_done == TAG_W'(entry);
    assign reader_fwd_in = any_job_take && taken_job.kind == XJOB_DATA &&
        taken_job.ctx[TAG_W-1:0] == TAG_W'(entry);
    assign reader_inv_in = cipher_take && mem_xts_cipher.ctx[TAG_W-1:0] == TAG_W'(entry);
    assign reader_fwd_out = xts_mem_wdata_valid && xts_mac_wr_block.ctx[TAG_W-1:0] == TAG_W'(entry);
    assign reader_inv_out = xts_req_plain_valid && xts_req_plain.ctx[TAG_W-1:0] == TAG_W'(entry);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tweaks_q[entry]  <= '0;
        readers_q[entry] <= '0;
      end else if (ctl_zeroize) begin
        tweaks_q[entry]  <= '0;
        readers_q[entry] <= '0;
      end else begin
        tweaks_q[entry] <= tweaks_q[entry] + COUNT_W'(tweak_in) - COUNT_W'(tweak_out);
        readers_q[entry] <= readers_q[entry] + COUNT_W'(reader_fwd_in) +
            COUNT_W'(reader_inv_in) - COUNT_W'(reader_fwd_out) - COUNT_W'(reader_inv_out);
      end
    end

    // A new tweak never replaces one that a block in flight still needs. A
    // block that leaves in the same cycle no longer reads the table.
    a_tweak_restart :
    assert property (@(posedge clk) disable iff (!rst_n)
      tweak_in |-> readers_q[entry] == COUNT_W'(reader_fwd_out) + COUNT_W'(reader_inv_out) &&
        tweaks_q[entry] == COUNT_W'(tweak_out));

    a_tweak_done_expected :
    assert property (@(posedge clk) disable iff (!rst_n) tweak_out |-> tweaks_q[entry] != '0);

    a_reader_has_tweak :
    assert property (@(posedge clk) disable iff (!rst_n)
      (reader_fwd_in || reader_inv_in) |-> tweak_ready[entry]);

    a_reader_expected :
    assert property (@(posedge clk) disable iff (!rst_n)
      (reader_fwd_out || reader_inv_out) |-> readers_q[entry] != '0);
  end

  // ==========================================================================
  // Handshakes
  // ==========================================================================

  a_rd_job_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_xts_rd_job_valid && !req_xts_rd_job_ready |=> req_xts_rd_job_valid && $stable(
      req_xts_rd_job
  ));

  a_tree_job_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    tree_xts_job_valid && !tree_xts_job_ready |=> tree_xts_job_valid && $stable(
      tree_xts_job
  ));

  a_wr_job_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_xts_wr_job_valid && !req_xts_wr_job_ready |=> req_xts_wr_job_valid && $stable(
      req_xts_wr_job
  ));

  a_cipher_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    mem_xts_cipher_valid && !mem_xts_cipher_ready |=> mem_xts_cipher_valid && $stable(
      mem_xts_cipher
  ));

  a_cipher_wait :
  assert property (@(posedge clk) disable iff (!rst_n) cipher_wait_q < 8'(CIPHER_WAIT_MAX));

  // ==========================================================================
  // Jobs and beats
  // ==========================================================================

  a_job_kind :
  assert property (@(posedge clk) disable iff (!rst_n) any_job_take |-> taken_job.kind != XJOB_RSVD);

  a_tree_job_node_pad :
  assert property (@(posedge clk) disable iff (!rst_n)
    tree_xts_job_valid |-> tree_xts_job.kind == XJOB_PAD && tree_xts_job.ctx[TAG_W]);

  a_entry_jobs :
  assert property (@(posedge clk) disable iff (!rst_n)
    any_job_take && taken_job.kind != XJOB_PAD |-> !taken_job.ctx[TAG_W]);

  a_cipher_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
    mem_xts_cipher_valid |-> !mem_xts_cipher.ctx[TAG_W]);

  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) !ctl_zeroize |-> $onehot0(
      {rd_take, tree_take, wr_take}
  ));

  a_grant_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    !ctl_zeroize |-> (!tree_take || !req_xts_rd_job_valid) &&
      (!wr_take || (!req_xts_rd_job_valid && !tree_xts_job_valid)));

  a_rk_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctl_xts_rk_write_valid |-> ctl_xts_rk_write.sel != RK_NONE &&
      32'(ctl_xts_rk_write.round) < RK_COUNT);

  // A key write during a zeroize or in the cycle after it would be dropped
  a_rk_write_outside_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctl_xts_rk_write_valid |-> !ctl_zeroize && !clear_q);

  a_key_size_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    (fwd_busy_q != '0 || inv_busy_q != '0) |-> $stable(
      ctl_xts_key_256
  ));

  // One job or beat per cycle, each leaving exactly once
  a_fwd_outputs :
  assert property (@(posedge clk) disable iff (!rst_n) fwd_out |-> fwd_busy_q != '0);

  a_inv_outputs :
  assert property (@(posedge clk) disable iff (!rst_n) xts_req_plain_valid |-> inv_busy_q != '0);

  // AES-128 beats join the inverse rounds at position 5, which AES-256 beats
  // reach from position 4
  a_inv_join :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(inv_short_valid_q && inv_join_valid) && (inv_short_valid_q || inv_short_state_q == '0));

  // ==========================================================================
  // Results
  // ==========================================================================

  a_one_result :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {xts_req_tweak_done_valid, xts_mac_pad_valid, xts_mem_wdata_valid}
  ));

  a_data_copies :
  assert property (@(posedge clk) disable iff (!rst_n)
    xts_mem_wdata_valid == xts_mac_wr_block_valid &&
      (!xts_mem_wdata_valid || xts_mem_wdata == xts_mac_wr_block.block));

  // ==========================================================================
  // Zeroize
  // ==========================================================================

  a_zeroized_in_zeroize :
  assert property (@(posedge clk) disable iff (!rst_n) xts_ctl_zeroized |-> ctl_zeroize);

  a_zeroized_soon :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctl_zeroize ##1 ctl_zeroize ##1 ctl_zeroize |-> xts_ctl_zeroized);

  a_zeroized_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
    xts_ctl_zeroized |-> k1_keys == '0 && k2_keys == '0 && km_keys == '0 && tweak_q == '0 &&
      tweak_ready == '0 && !fwd_job_valid_q && !fwd_white_valid_q && !inv_long_valid_q &&
      !inv_short_valid_q);

  a_zeroized_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    xts_ctl_zeroized |-> !xts_req_tweak_done_valid && !xts_req_plain_valid &&
      !xts_mem_wdata_valid && !xts_mac_pad_valid);

endmodule

bind ade_mec_xts ade_mec_xts_chk u_chk (
    .*,
    .tweak_q          (u_tweaks.tweak_q),
    .fwd_job_valid_q  (u_fwd.job_valid_q),
    .fwd_white_valid_q(u_fwd.white_valid_q),
    .inv_long_valid_q (u_inv.long_valid_q),
    .inv_short_valid_q(u_inv.short_valid_q),
    .inv_short_state_q(u_inv.short_state_q),
    .inv_join_valid   (u_inv.round_valid[4])
);
