// ============================================================================
// ade_key_probe.sv : key storage read-out for the testbench
// ============================================================================

module ade_key_probe
  import ade_pkg::*;
(
    input logic clk
);

  import "DPI-C" function int ade_probe_mode();
  import "DPI-C" function void ade_probe_word(
    input int storage,
    input int unit_index,
    input int entry,
    input bit [255:0] value
  );

  // ==========================================================================
  // Storage numbers, the same as in tb_probe.h
  // ==========================================================================

  localparam int RoundKeyCache = 0;
  localparam int PowerCache = 1;
  localparam int ContextSalt = 2;
  localparam int KeyFlags = 3;
  localparam int RoundKeyRead = 10;
  localparam int RoundKeyLatch = 11;
  localparam int PowerLatch = 12;
  localparam int PowerOperand = 13;
  localparam int PortKey = 14;
  localparam int PortSalt = 15;
  localparam int Expansion = 16;
  localparam int HashSubkey = 17;
  localparam int PowerSetup = 18;
  localparam int LaneSet = 19;
  localparam int PipeStage = 20;
  localparam int Broadcast = 21;
  localparam int SetupState = 22;

  localparam int ROUND_KEYS = 15;
  localparam int ENTRY_STAGES = 3;
  localparam bit MACRO_RAM = NUM_CTX * BLK_W > 4096;

  // Above 4,096 bits the RAM wrapper tiles two 64x64 register files in one row
  if (MACRO_RAM && NUM_CTX > 64) begin : g_shape_check
    $error("ade_key_probe reads one row of 64x64 tiles only");
  end

  // ==========================================================================
  // Mode
  // ==========================================================================

  // Bit 0 reads the storage, bit 1 the AES pipeline, the setup state and the
  // broadcast. The mode is taken at the rising edge and used at the next
  // falling edge, so every read sees the registers of one cycle.
  bit read_storage_q;
  bit read_pipe_q;

  always @(posedge clk) begin
    bit [1:0] mode;
    mode = 2'(ade_probe_mode());
    read_storage_q <= mode[0];
    read_pipe_q    <= mode[1];
  end

  // ==========================================================================
  // Round-key caches and read registers
  // ==========================================================================

  for (genvar r = 0; r < ROUND_KEYS; r++) begin : g_round_key
    if (MACRO_RAM) begin : g_macros
      always @(negedge clk) begin
        if (read_storage_q) begin
          for (int e = 0; e < NUM_CTX; e++) begin
            ade_probe_word(RoundKeyCache, r, e, 256'({
                           u_aes.g_rkey[r].u_rkey.u_ram.g_macros.g_row[0].g_col[1].g_64x64.u_macro.mem_q[e],
                           u_aes.g_rkey[r].u_rkey.u_ram.g_macros.g_row[0].g_col[0].g_64x64.u_macro.mem_q[e]}));
          end
          ade_probe_word(RoundKeyLatch, r, 0, 256'(
                         u_aes.g_rkey[r].u_rkey.u_ram.g_macros.g_row[0].g_col[0].g_64x64.u_macro.rdata_out));
          ade_probe_word(RoundKeyLatch, r, 1, 256'(
                         u_aes.g_rkey[r].u_rkey.u_ram.g_macros.g_row[0].g_col[1].g_64x64.u_macro.rdata_out));
        end
      end
    end else begin : g_flops
      always @(negedge clk) begin
        if (read_storage_q) begin
          for (int e = 0; e < NUM_CTX; e++) begin
            ade_probe_word(RoundKeyCache, r, e, 256'(u_aes.g_rkey[r].u_rkey.u_ram.g_flops.mem_q[e]));
          end
          ade_probe_word(RoundKeyLatch, r, 0, 256'(u_aes.g_rkey[r].u_rkey.u_ram.g_flops.rd_data_q));
        end
      end
    end

    always @(negedge clk) begin
      if (read_storage_q) ade_probe_word(RoundKeyRead, r, 0, 256'(u_aes.g_rkey[r].u_rkey.round_key));
    end
  end

  // ==========================================================================
  // Hash key powers
  // ==========================================================================

  for (genvar index = 0; index < GHASH_LANES; index++) begin : g_power
    if (MACRO_RAM) begin : g_macros
      always @(negedge clk) begin
        if (read_storage_q) begin
          for (int e = 0; e < NUM_CTX; e++) begin
            ade_probe_word(PowerCache, index, e, 256'({
                           u_ghash.g_power[index].u_ram.g_macros.g_row[0].g_col[1].g_64x64.u_macro.mem_q[e],
                           u_ghash.g_power[index].u_ram.g_macros.g_row[0].g_col[0].g_64x64.u_macro.mem_q[e]}));
          end
          ade_probe_word(PowerLatch, index, 0, 256'(
                         u_ghash.g_power[index].u_ram.g_macros.g_row[0].g_col[0].g_64x64.u_macro.rdata_out));
          ade_probe_word(PowerLatch, index, 1, 256'(
                         u_ghash.g_power[index].u_ram.g_macros.g_row[0].g_col[1].g_64x64.u_macro.rdata_out));
        end
      end
    end else begin : g_flops
      always @(negedge clk) begin
        if (read_storage_q) begin
          for (int e = 0; e < NUM_CTX; e++) begin
            ade_probe_word(PowerCache, index, e, 256'(u_ghash.g_power[index].u_ram.g_flops.mem_q[e]));
          end
          ade_probe_word(PowerLatch, index, 0, 256'(u_ghash.g_power[index].u_ram.g_flops.rd_data_q));
        end
      end
    end
  end

  // ==========================================================================
  // Context table, setup and operand registers
  // ==========================================================================

  always @(negedge clk) begin
    if (read_storage_q) begin
      for (int e = 0; e < NUM_CTX; e++) begin
        ade_probe_word(ContextSalt, 0, e, 256'(u_ctl.u_ctx.salts[e]));
        // Context state, key size in the table, then key size and loaded flag in the core
        ade_probe_word(KeyFlags, 0, e, 256'({
                       2'(u_ctl.u_ctx.states[e]), u_ctl.u_ctx.sizes[e] == KEY_256, u_aes.key_size_q[e],
                       u_aes.key_loaded_q[e]}));
      end

      ade_probe_word(PortKey, 0, 0, 256'(u_ctl.u_key.key_q));
      ade_probe_word(PortSalt, 0, 0, 256'(u_ctl.u_key.salt_q));

      ade_probe_word(Expansion, 0, 0, 256'(u_aes.u_keyexp.prev_q));
      ade_probe_word(Expansion, 0, 1, 256'(u_aes.u_keyexp.cur_q));
      ade_probe_word(Expansion, 0, 2, 256'(u_aes.u_keyexp.last_q));
      ade_probe_word(Expansion, 0, 3, 256'(u_aes.u_keyexp.mix_q));
      ade_probe_word(HashSubkey, 0, 0, 256'(u_aes.u_hcalc.h));

      ade_probe_word(PowerSetup, 0, 0, 256'(u_ghash.u_pow.base_q));
      ade_probe_word(PowerSetup, 0, 1, 256'(u_ghash.u_pow.cur_q));
      ade_probe_word(PowerSetup, 0, 2, 256'(u_ghash.u_pow.acc_q));
      ade_probe_word(PowerOperand, 0, 0, 256'(u_ghash.mul_b_q));
    end
  end

  // Lane sets: status, tag mask and both accumulators of each set
  for (genvar set = 0; set < 2; set++) begin : g_lane_set
    always @(negedge clk) begin
      if (read_storage_q) begin
        ade_probe_word(LaneSet, set, 0, 256'({
                       u_ghash.u_seal_lanes.set_kill_q[set], u_ghash.u_seal_lanes.set_busy_q[set],
                       24'(u_ghash.u_seal_lanes.set_ctx_q[set])}));
        ade_probe_word(LaneSet, set, 1, 256'(u_ghash.u_seal_lanes.set_mask_q[set]));
        ade_probe_word(LaneSet, set, 2, 256'({
                       u_ghash.u_seal_lanes.acc_q[set][1], u_ghash.u_seal_lanes.acc_q[set][0]}));
        ade_probe_word(LaneSet, 2 + set, 0, 256'({
                       u_ghash.u_open_lanes.set_kill_q[set], u_ghash.u_open_lanes.set_busy_q[set],
                       24'(u_ghash.u_open_lanes.set_ctx_q[set])}));
        ade_probe_word(LaneSet, 2 + set, 1, 256'(u_ghash.u_open_lanes.set_mask_q[set]));
        ade_probe_word(LaneSet, 2 + set, 2, 256'({
                       u_ghash.u_open_lanes.acc_q[set][1], u_ghash.u_open_lanes.acc_q[set][0]}));
      end
    end
  end

  // ==========================================================================
  // AES pipeline, setup state and zeroize broadcast
  // ==========================================================================

  // Each stage as {seal, kill, valid} above a 24-bit context
  function automatic bit [255:0] stage_word(logic valid, logic kill, logic seal, logic [CTX_W-1:0] ctx);
    return 256'({seal === 1'b1, kill === 1'b1, valid === 1'b1, 24'(ctx)});
  endfunction

  always @(negedge clk) begin
    if (read_pipe_q) begin
      ade_probe_word(Broadcast, 0, 0, 256'({u_ctl.ctl_all_zeroize_valid === 1'b1, 24'(u_ctl.ctl_all_zeroize_ctx)}));

      // Expansion as {step, done, busy} and powers as {state} above a 24-bit context
      ade_probe_word(SetupState, 0, 0, 256'({
                     u_aes.u_keyexp.step_q, u_aes.u_keyexp.done_q, u_aes.u_keyexp.busy_q,
                     24'(u_aes.u_keyexp.ctx_q)}));
      ade_probe_word(SetupState, 1, 0, 256'({6'(u_ghash.u_pow.state_q), 24'(u_ghash.u_pow.ctx_q)}));

      for (int s = 0; s < ENTRY_STAGES; s++) begin
        ade_probe_word(PipeStage, 0, s, stage_word(
                       u_aes.entry_valid_q[s], u_aes.entry_kill_q[s], u_aes.entry_seal_q[s],
                       u_aes.entry_side_q[s].ctx));
      end
    end
  end

  always @(negedge clk) begin
    if (read_pipe_q) begin
      ade_probe_word(PipeStage, 0, 2 * ROUND_KEYS + 1, stage_word(
                     u_aes.rsp_valid_q, u_aes.rsp_q.kill, u_aes.rsp_seal_q, u_aes.rsp_q.side.ctx));
    end
  end

  // Round r has its middle stage at 2r + 1 and its output stage at 2r + 2
  for (genvar r = 1; r < ROUND_KEYS; r++) begin : g_stage
    always @(negedge clk) begin
      if (read_pipe_q) begin
        ade_probe_word(PipeStage, 0, 2 * r + 1, stage_word(
                       u_aes.mid_valid[r], u_aes.mid_kill[r], 1'b0, u_aes.mid_side[r].ctx));
        ade_probe_word(PipeStage, 0, 2 * r + 2, stage_word(
                       u_aes.out_valid[r], u_aes.out_kill[r], u_aes.out_seal[r], u_aes.out_side[r].ctx));
      end
    end
  end

endmodule

bind ade_cte_top ade_key_probe u_key_probe (.clk(clk));
