// ============================================================================
// ade_obuf_chk.sv : assertions for the open buffer and tag gate
// ============================================================================

module ade_obuf_chk
  import ade_pkg::*;
(
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  ctl_all_seal_slot,
    input logic                                  ctl_all_zeroize_valid,
    input logic      [CTX_W-1:0]                 ctl_all_zeroize_ctx,
    input logic                                  open_in_tvalid,
    input logic                                  open_in_tready,
    input logic      [     63:0]                 open_in_tdata,
    input logic      [      7:0]                 open_in_tkeep,
    input logic                                  open_in_tlast,
    input logic                                  ctl_obuf_job_valid,
    input logic                                  obuf_ctl_job_ready,
    input open_job_t                             ctl_obuf_job,
    input logic                                  obuf_aes_req_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the sideband of the blocks is checked
    input aes_req_t                              obuf_aes_req,
    input logic                                  aes_open_rsp_valid,
    input aes_rsp_t                              aes_open_rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                  ghash_obuf_tag_valid,
    input logic                                  obuf_lz4d_rel_valid,
    input logic                                  lz4d_obuf_rel_ready,
    input open_rel_t                             obuf_lz4d_rel,
    input logic                                  lz4d_obuf_rd_valid,
    input logic                                  lz4d_obuf_rd_buf,
    input logic                                  lz4d_obuf_free_valid,
    input logic                                  lz4d_obuf_free_buf,
    input logic                                  in_gate_take,
    input err_e                                  in_gate_take_err,
    input logic                                  gate_in_buf,
    input logic                                  in_gate_end,
    input logic                                  in_gate_end_opened,
    input logic      [      1:0]                 gate_verdict,
    input err_e                                  gate_verdict_err,
    input logic      [      1:0]                 gate_buf_busy,
    input logic      [      1:0]                 gate_buf_released,
    input logic      [      1:0][     BLK_W-1:0] gate_rx_tag,
    input logic      [      1:0][     BLK_W-1:0] gate_ghash_tag,
    input logic      [      1:0]                 gate_ghash_ok,
    input logic      [      1:0]                 ram_plain_wr,
    input logic      [      1:0]                 ram_rd_en,
    input logic      [      1:0]                 gate_ram_sweep_en,
    input logic      [      1:0][REC_ADDR_W-5:0] ram_addr,
    input logic      [      1:0][     BLK_W-1:0] ram_rd_data,
    input logic                                  ram_in_clear_done
);

  // ==========================================================================
  // Tracking
  // ==========================================================================

  logic       rel_fire;
  logic       rsp_last;
  logic       job_fire;
  logic       beat_fire;
  logic       packet_open_q;
  logic       current_buf_q;
  logic [1:0] passed_q;
  logic [3:0] released_count_q;

  assign rel_fire  = obuf_lz4d_rel_valid && lz4d_obuf_rel_ready;
  assign job_fire  = ctl_obuf_job_valid && obuf_ctl_job_ready;
  assign beat_fire = open_in_tvalid && open_in_tready;
  assign rsp_last  = aes_open_rsp_valid && aes_open_rsp.side.last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      packet_open_q    <= 1'b0;
      current_buf_q    <= 1'b0;
      passed_q         <= '0;
      released_count_q <= '0;
    end else begin
      if (job_fire) begin
        packet_open_q <= 1'b1;
      end else if (beat_fire && open_in_tlast) begin
        packet_open_q <= 1'b0;
      end

      if (in_gate_take) current_buf_q <= gate_in_buf;

      for (int b = 0; b < 2; b++) begin
        if (in_gate_take && (in_gate_take_err == ERR_OK) && (gate_in_buf == 1'(b))) begin
          passed_q[b] <= 1'b0;
        end else if (gate_verdict[b] && (gate_verdict_err == ERR_OK)) begin
          passed_q[b] <= 1'b1;
        end
      end

      if (rel_fire && !lz4d_obuf_free_valid) begin
        released_count_q <= released_count_q + 4'd1;
      end else if (!rel_fire && lz4d_obuf_free_valid) begin
        released_count_q <= released_count_q - 4'd1;
      end
    end
  end

  // Released records waiting for their free
  logic [3:0] handed_pass_q;
  logic [3:0] handed_buf_q;
  logic [1:0] handed_head_q;
  logic [1:0] handed_tail_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      handed_pass_q <= '0;
      handed_buf_q  <= '0;
      handed_head_q <= '0;
      handed_tail_q <= '0;
    end else begin
      if (rel_fire) begin
        handed_pass_q[handed_tail_q] <= (obuf_lz4d_rel.err == ERR_OK);
        handed_buf_q[handed_tail_q]  <= obuf_lz4d_rel.buf_sel;
        handed_tail_q                <= handed_tail_q + 2'd1;
      end
      if (lz4d_obuf_free_valid) handed_head_q <= handed_head_q + 2'd1;
    end
  end

  // Requests and record ends of the last cycles, for the fixed latencies
  localparam int VERDICT_AT = VERDICT_LAT - 2;

  logic [AES_LAT-1:0]                 req_history_q;
  logic [        1:0][VERDICT_AT-1:0] end_history_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_history_q <= '0;
      end_history_q <= '0;
    end else begin
      req_history_q <= {req_history_q[AES_LAT-2:0], obuf_aes_req_valid};
      for (int b = 0; b < 2; b++) begin
        end_history_q[b] <= {
          end_history_q[b][VERDICT_AT-2:0],
          in_gate_end && in_gate_end_opened && (current_buf_q == 1'(b))
        };
      end
    end
  end

  // Zeroized contexts of the last ZEROIZE_CYCLES cycles
  logic [ZEROIZE_CYCLES:1]            kill_valid_q;
  logic [ZEROIZE_CYCLES:1][CTX_W-1:0] kill_ctx_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kill_valid_q <= '0;
      kill_ctx_q   <= '0;
    end else begin
      kill_valid_q <= {kill_valid_q[ZEROIZE_CYCLES-1:1], ctl_all_zeroize_valid};
      kill_ctx_q   <= {kill_ctx_q[ZEROIZE_CYCLES-1:1], ctl_all_zeroize_ctx};
    end
  end

  // ==========================================================================
  // Handshakes
  // ==========================================================================

  a_in_hold :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    open_in_tvalid && !open_in_tready |=> open_in_tvalid
      && $stable(
      open_in_tdata
  ) && $stable(
      open_in_tkeep
  ) && $stable(
      open_in_tlast
  ));

  // A zeroize may turn a waiting job's code into ZEROIZED in its own cycle
  a_job_hold :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    ctl_obuf_job_valid && !obuf_ctl_job_ready |=>
      ctl_obuf_job_valid
      && ($stable(
      ctl_obuf_job
  ) || (ctl_all_zeroize_valid && ctl_all_zeroize_ctx == ctl_obuf_job.ctx &&
        ctl_obuf_job.err == ERR_ZEROIZED)));

  a_rel_hold :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    obuf_lz4d_rel_valid && !lz4d_obuf_rel_ready |=> obuf_lz4d_rel_valid && $stable(
      obuf_lz4d_rel
  ));

  a_ready_with_job :
  assert property (@(posedge clk) disable iff (!rst_n) open_in_tready |-> packet_open_q);

  a_job_between_packets :
  assert property (@(posedge clk) disable iff (!rst_n) obuf_ctl_job_ready |-> !packet_open_q);

  a_free_buffer :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    lz4d_obuf_free_valid && handed_pass_q[handed_head_q]
      |-> (lz4d_obuf_free_buf == handed_buf_q[handed_head_q])
  );

  a_free_paired :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    lz4d_obuf_free_valid |-> (released_count_q != '0)
  );

  // ==========================================================================
  // Cipher slots
  // ==========================================================================

  a_req_open_slot :
  assert property (@(posedge clk) disable iff (!rst_n) obuf_aes_req_valid |-> !ctl_all_seal_slot);

  a_rsp_latency :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    aes_open_rsp_valid |-> req_history_q[AES_LAT-1]
  );

  a_tag_latency :
  assert property (@(posedge clk) disable iff (!rst_n) ghash_obuf_tag_valid |-> $past(
      rsp_last, TAG_LAT
  ));

  // Only length blocks, which carry no keystream, may follow a zeroize
  for (genvar i = 1; i <= ZEROIZE_CYCLES; i++) begin : g_kill
    a_no_block_after_zeroize :
    assert property (
      @(posedge clk) disable iff (!rst_n)
      obuf_aes_req_valid && kill_valid_q[i] && (kill_ctx_q[i] == obuf_aes_req.side.ctx)
        |-> obuf_aes_req.side.pass
    );
  end

  // ==========================================================================
  // Tag gate
  // ==========================================================================

  for (genvar b = 0; b < 2; b++) begin : g_buf

    // The verdict comes exactly VERDICT_AT cycles after the last beat, and
    // never at any other time
    a_verdict_latency :
    assert property (
      @(posedge clk) disable iff (!rst_n)
      gate_verdict[b] == end_history_q[b][VERDICT_AT-1]
    );

    a_pass_needs_tag :
    assert property (
      @(posedge clk) disable iff (!rst_n)
      gate_verdict[b] && (gate_verdict_err == ERR_OK)
        |-> gate_ghash_ok[b] && (gate_ghash_tag[b] == gate_rx_tag[b])
    );

    a_sweep_before_reuse :
    assert property (
      @(posedge clk) disable iff (!rst_n)
      in_gate_take && (in_gate_take_err == ERR_OK) && (gate_in_buf == 1'(b))
        |-> !gate_buf_busy[b] && !gate_ram_sweep_en[b]
    );

    a_one_owner :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
        {ram_plain_wr[b], ram_rd_en[b], gate_ram_sweep_en[b]}
    ));

    a_write_owned :
    assert property (
      @(posedge clk) disable iff (!rst_n)
      ram_plain_wr[b] |-> gate_buf_busy[b] && !gate_buf_released[b]
    );

  end

  a_release_gate :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    rel_fire && (obuf_lz4d_rel.err == ERR_OK) |-> passed_q[obuf_lz4d_rel.buf_sel]
  );

  a_read_released :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    lz4d_obuf_rd_valid |-> gate_buf_released[lz4d_obuf_rd_buf]
  );

  // ==========================================================================
  // Clear after reset
  // ==========================================================================

  a_clear_first :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    !ram_in_clear_done |-> !(|ram_plain_wr) && !(|gate_ram_sweep_en) && !(|ram_rd_en)
      && !obuf_lz4d_rel_valid && !open_in_tready
  );

  a_clear_once :
  assert property (@(posedge clk) disable iff (!rst_n) ram_in_clear_done |=> ram_in_clear_done);

  // A word that no record has written since reset reads zero
  logic [1:0][REC_WORDS16-1:0] written_q;
  logic [1:0]                  unwritten_read_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q        <= '0;
      unwritten_read_q <= '0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        if (ram_plain_wr[b]) written_q[b][ram_addr[b]] <= 1'b1;
        unwritten_read_q[b] <= ram_rd_en[b] && !written_q[b][ram_addr[b]];
      end
    end
  end

  for (genvar b = 0; b < 2; b++) begin : g_clear
    a_unwritten_zero :
    assert property (@(posedge clk) disable iff (!rst_n) unwritten_read_q[b] |-> (ram_rd_data[b] == '0));
  end

endmodule

bind ade_obuf ade_obuf_chk u_chk (.*);
