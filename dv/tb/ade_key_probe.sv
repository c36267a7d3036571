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
  import "DPI-C" function void ade_probe_part(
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
  localparam int OpenBuffer = 23;
  localparam int OpenWatch = 24;
  localparam int JobCopy = 25;
  localparam int GhashStage = 26;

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
  // broadcast, bit 2 the open buffer ports and bit 3 both open buffers in
  // full. The mode is taken at the rising edge and used at the next falling
  // edge, so every read sees the registers of one cycle.
  bit read_storage_q;
  bit read_pipe_q;
  bit watch_open_q;
  bit dump_open_q;

  always @(posedge clk) begin
    bit [3:0] mode;
    mode = 4'(ade_probe_mode());
    read_storage_q <= mode[0];
    read_pipe_q    <= mode[1];
    watch_open_q   <= mode[2];
    dump_open_q    <= mode[3];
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

  // ==========================================================================
  // Salt and IV copies of jobs, GHASH multiplier stages
  // ==========================================================================

  // Each copy as {valid} above a 24-bit context above 160 bits of data
  function automatic bit [255:0] copy_word(logic valid, logic [CTX_W-1:0] ctx, logic [159:0] data);
    return {31'd0, valid === 1'b1, 8'd0, 24'(ctx), 32'd0, data};
  endfunction

  localparam int PACK_SLOTS = ade_pack_pkg::REC_SLOTS;
  localparam int OPEN_QUEUE_SLOTS = 4;  // issue queue of ade_obuf_in

  always @(negedge clk) begin
    if (read_storage_q) begin
      for (int i = 0; i < PACK_SLOTS; i++) begin
        ade_probe_word(JobCopy, 0, i, copy_word(
                       u_pack.u_sched.tbl_valid_q[i], u_pack.u_sched.tbl_q[i].job.ctx,
                       160'(u_pack.u_sched.tbl_q[i].job.iv)));
      end
      ade_probe_word(JobCopy, 1, 0, copy_word(
                     u_pack.u_sched.active_q, u_pack.u_sched.cur_ctx_q, 160'(u_pack.u_sched.cur_iv_q)));
      ade_probe_word(JobCopy, 2, 0, copy_word(
                     u_pack.u_sched.item_valid_q, u_pack.u_sched.item_q.ctx, 160'(u_pack.u_sched.item_q.iv)));
      ade_probe_word(JobCopy, 3, 0, copy_word(
                     u_pack.u_issue.s2_valid_q, u_pack.u_issue.s2_q.ctx, 160'(u_pack.u_issue.s2_q.iv)));
      ade_probe_word(JobCopy, 4, 0, copy_word(
                     u_pack.u_issue.s2_valid_q, u_pack.u_issue.s2_q.ctx, 160'(u_pack.u_issue.s2_ctr_q)));
      ade_probe_word(JobCopy, 5, 0, copy_word(
                     u_pack.u_issue.s3_valid_q, u_pack.u_issue.s3_q.ctx, 160'(u_pack.u_issue.s3_q.iv)));
      ade_probe_word(JobCopy, 6, 0, copy_word(
                     u_pack.u_issue.s3_valid_q, u_pack.u_issue.s3_q.ctx, 160'(u_pack.u_issue.s3_ctr_q)));
      ade_probe_word(JobCopy, 7, 0, copy_word(
                     u_pack.u_issue.req_valid_q, u_pack.u_issue.req_q.side.ctx, 160'(u_pack.u_issue.req_q.ctr)));

      ade_probe_word(JobCopy, 12, 0, copy_word(
                     u_ctl.seal_job_valid_q, u_ctl.seal_job_q.ctx, 160'(u_ctl.seal_job_q.iv)));
      ade_probe_word(JobCopy, 13, 0, copy_word(
                     u_lz4c.u_seal_in.held_valid_q, u_lz4c.u_seal_in.held_job_q.ctx,
                     160'(u_lz4c.u_seal_in.held_job_q.iv)));

      ade_probe_word(JobCopy, 8, 0, copy_word(
                     u_obuf.u_in.state_q != 0, u_obuf.u_in.ctx_q, 160'(u_obuf.u_in.salt_q)));
      ade_probe_word(JobCopy, 9, 0, copy_word(
                     u_obuf.u_in.state_q != 0, u_obuf.u_in.ctx_q, 160'(u_obuf.u_in.iv_q)));
      for (int i = 0; i < OPEN_QUEUE_SLOTS; i++) begin
        ade_probe_word(JobCopy, 10, i, copy_word(
                       u_obuf.u_in.queue_valid_q[i], u_obuf.u_in.queue_q[i].req.side.ctx,
                       160'(u_obuf.u_in.queue_q[i].req.ctr)));
      end
      ade_probe_word(JobCopy, 11, 0, copy_word(
                     u_obuf.u_in.req_valid_q, u_obuf.u_in.req_q.side.ctx, 160'(u_obuf.u_in.req_q.ctr)));

      // Operands sit beside the first tag stage, partial products beside the second
      ade_probe_word(GhashStage, 0, 0, copy_word(u_ghash.m1_valid_q, u_ghash.m1_ctx_q, 160'(u_ghash.mul_a_q)));
      ade_probe_word(GhashStage, 1, 0, copy_word(u_ghash.m1_valid_q, u_ghash.m1_ctx_q, 160'(u_ghash.mul_b_q)));
      for (int g = 0; g < 4; g++) begin
        ade_probe_word(GhashStage, 2 + g, 0, copy_word(
                       u_ghash.m2_valid_q, u_ghash.m2_ctx_q, 160'(u_ghash.u_mul.part_q[g])));
      end
    end
  end

  // ==========================================================================
  // Open buffers
  // ==========================================================================

  // The tile choice of the RAM wrapper, repeated here because the probe needs
  // the tile names. A wrong choice names no instance and stops elaboration.
  localparam int OPEN_WORDS = REC_WORDS16;
  localparam bit OPEN_FLOPS = BLK_W * OPEN_WORDS <= 4096;
  localparam int TileWidth[4] = '{256, 64, 32, 39};
  localparam int TileDepth[4] = '{256, 128, 256, 2048};
  localparam int TileArea[4] = '{279300, 36115, 35112, 338698};

  function automatic int open_tiles(int shape);
    return ((BLK_W + TileWidth[shape] - 1) / TileWidth[shape]) *
        ((OPEN_WORDS + TileDepth[shape] - 1) / TileDepth[shape]);
  endfunction

  function automatic int open_shape();
    int best;
    best = 0;
    for (int shape = 1; shape < 4; shape++) begin
      if (open_tiles(shape) * TileArea[shape] < open_tiles(best) * TileArea[best]) best = shape;
    end
    return best;
  endfunction

  localparam int OPEN_SHAPE = open_shape();
  localparam int OPEN_TILE_W = TileWidth[OPEN_SHAPE];
  localparam int OPEN_TILE_D = TileDepth[OPEN_SHAPE];
  localparam int OPEN_ROWS = (OPEN_WORDS + OPEN_TILE_D - 1) / OPEN_TILE_D;
  localparam int OPEN_COLS = (BLK_W + OPEN_TILE_W - 1) / OPEN_TILE_W;

  // Each buffer as {plain write, failed, killed, sweep, busy, allocated}
  // above a 24-bit context, then the port address
  always @(negedge clk) begin
    if (watch_open_q) begin
      for (int b = 0; b < 2; b++) begin
        ade_probe_word(OpenWatch, b, 0, 256'({
                       32'(u_obuf.ram_addr[b]), 2'd0, u_obuf.ram_plain_wr[b], u_obuf.u_gate.failed_q[b],
                       u_obuf.u_gate.killed_q[b], u_obuf.gate_ram_sweep_en[b], u_obuf.u_gate.busy_q[b],
                       u_obuf.u_gate.alloc && (u_obuf.u_gate.alloc_buf == 1'(b)),
                       24'(u_obuf.u_gate.buf_ctx_q[b])}));
      end
    end
  end

  // Both buffers are read in full on request, and while watched in the cycle
  // of an allocation, before the new record can write
  for (genvar b = 0; b < 2; b++) begin : g_open
    if (OPEN_FLOPS) begin : g_flops
      $error("ade_key_probe reads open buffers held in macro tiles only");
    end else begin : g_macros
      for (genvar row = 0; row < OPEN_ROWS; row++) begin : g_row
        for (genvar col = 0; col < OPEN_COLS; col++) begin : g_col
          if (OPEN_SHAPE == 1) begin : g_128x64
            always @(negedge clk) begin
              if (dump_open_q || (watch_open_q && u_obuf.u_gate.alloc)) begin
                for (int a = 0; a < OPEN_TILE_D && row * OPEN_TILE_D + a < OPEN_WORDS; a++) begin
                  ade_probe_part(OpenBuffer, b, row * OPEN_TILE_D + a, 256'(
                                 u_obuf.g_buf[b].u_ram.g_macros.g_row[row].g_col[col].g_128x64.u_macro.mem_q[a])
                                 << (col * OPEN_TILE_W));
                end
              end
            end
          end else if (OPEN_SHAPE == 2) begin : g_256x32
            always @(negedge clk) begin
              if (dump_open_q || (watch_open_q && u_obuf.u_gate.alloc)) begin
                for (int a = 0; a < OPEN_TILE_D && row * OPEN_TILE_D + a < OPEN_WORDS; a++) begin
                  ade_probe_part(OpenBuffer, b, row * OPEN_TILE_D + a, 256'(
                                 u_obuf.g_buf[b].u_ram.g_macros.g_row[row].g_col[col].g_256x32.u_macro.mem_q[a])
                                 << (col * OPEN_TILE_W));
                end
              end
            end
          end else begin : g_shape_check
            $error("ade_key_probe reads open buffer tiles of 128x64 and 256x32 only");
          end
        end
      end
    end
  end

endmodule

bind ade_cte_top ade_key_probe u_key_probe (.clk(clk));
