// ============================================================================
// ade_pack_chk.sv : packer and output schedule assertions
// ============================================================================

module ade_pack_chk
  import ade_pkg::*;
  import ade_pack_pkg::*;
// The checker reads only the fields it checks
/* verilator lint_off UNUSEDSIGNAL */
(
    input logic clk,
    input logic rst_n,

    input logic                  ctl_all_seal_slot,
    input logic                  ctl_all_zeroize_valid,
    input logic      [CTX_W-1:0] ctl_all_zeroize_ctx,
    input logic                  lz4c_pack_start_valid,
    input seal_job_t             lz4c_pack_start_job,
    input logic                  lz4c_pack_start_buf,
    input logic                  lz4c_pack_end_valid,
    input logic                  lz4c_pack_seq_valid,
    input logic                  pack_lz4c_seq_ready,
    input logic      [      4:0] lz4c_pack_lit_avail,
    input logic      [      4:0] pack_lz4c_lit_pop,
    input logic                  pack_lz4c_hist_free,
    input logic                  pack_lz4c_hist_free_buf,

    input logic     pack_aes_req_valid,
    input aes_req_t pack_aes_req,
    input logic     ghash_pack_tag_valid,

    input logic pack_ctl_cpl_valid,
    input cpl_t pack_ctl_cpl,

    input logic        seal_out_tvalid,
    input logic        seal_out_tready,
    input logic [63:0] seal_out_tdata,
    input logic [ 7:0] seal_out_tkeep,
    input logic        seal_out_tlast,
    input logic        seal_out_tuser,

    input logic                stage_wr_en,
    input logic                stage_wr_buf,
    input logic [  WORD_W-1:0] stage_wr_addr,
    input logic [REC_ID_W-1:0] stage_wr_rec,
    input logic                stage_wr_last,
    input logic                stage_rd_en,
    input logic                stage_rd_buf,
    input logic [  WORD_W-1:0] stage_rd_word,
    input logic [REC_ID_W-1:0] stage_rd_rec,
    input logic                out_push,
    input logic                out_push_ready,
    input logic                final_slot,
    input logic                phase_active,
    input logic                phase_due
);
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // seal_out stream
  // ==========================================================================

  a_out_hold :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    seal_out_tvalid && !seal_out_tready |=> seal_out_tvalid &&
      $stable(
      {seal_out_tdata, seal_out_tkeep, seal_out_tlast, seal_out_tuser}
  ));

  a_out_keep :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    seal_out_tvalid |-> (seal_out_tkeep == 8'hFF) || (seal_out_tkeep == 8'h00)
  );

  a_out_error_beat :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    seal_out_tvalid |-> (seal_out_tkeep == 8'h00) == seal_out_tuser
  );

  a_out_error_last :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    seal_out_tvalid && seal_out_tuser |-> seal_out_tlast && (seal_out_tdata == 64'h0)
  );

  a_out_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) out_push |-> out_push_ready);

  // ==========================================================================
  // Schedule
  // ==========================================================================

  a_req_seal_slot :
  assert property (@(posedge clk) disable iff (!rst_n) pack_aes_req_valid |-> ctl_all_seal_slot);

  a_tag_in_slot :
  assert property (@(posedge clk) disable iff (!rst_n) ghash_pack_tag_valid |-> final_slot);

  // A record whose start time has come must find the schedule idle and be at
  // the head of the record table, and its first output entry must find the
  // output FIFO empty. Either may wait only when seal_out held a beat in or
  // after the cycle the record's first beat was taken.
  logic                 out_stall;
  logic [REC_SLOTS-1:0] late_allowed_q;
  logic [REC_SLOTS-1:0] rec_due;
  logic [REC_SLOTS-1:0] rec_waiting;

  assign out_stall = seal_out_tvalid && !seal_out_tready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_allowed_q <= '0;
    end else begin
      for (int i = 0; i < REC_SLOTS; i++) begin
        if (out_stall) begin
          late_allowed_q[i] <= 1'b1;
        end else if (lz4c_pack_start_valid && (u_sched.alloc_ptr_q == REC_ID_W'(i))) begin
          late_allowed_q[i] <= 1'b0;
        end
      end
    end
  end

  for (genvar i = 0; i < REC_SLOTS; i++) begin : g_rec_due
    assign rec_due[i] = u_sched.tbl_valid_q[i] && u_sched.tbl_q[i].ended &&
                        (u_sched.tbl_q[i].job.err == ERR_OK) && !u_sched.tbl_q[i].killed &&
                        !(ctl_all_zeroize_valid && (ctl_all_zeroize_ctx == u_sched.tbl_q[i].job.ctx)) &&
                        (u_sched.wait_q[i] == '0);
    assign rec_waiting[i] = rec_due[i] && (phase_active || (u_sched.head_ptr_q != REC_ID_W'(i)));
  end

  a_no_overlap :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    phase_due && phase_active |-> late_allowed_q[u_sched.head_ptr_q]
  );

  a_due_waits :
  assert property (@(posedge clk) disable iff (!rst_n) (rec_waiting & ~late_allowed_q) == '0);

  // An error item is decided after the record's end pulse, or in the pulse
  // cycle for a record that failed at dispatch, and never in a slot in which
  // the next record is due.
  logic                head_ends;
  logic [REC_ID_W-1:0] next_ptr;

  assign head_ends = lz4c_pack_end_valid && (u_sched.end_ptr_q == u_sched.head_ptr_q);
  assign next_ptr  = u_sched.head_ptr_q + 1'b1;

  a_mark_ended :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    u_sched.mark_head |-> u_sched.head.ended || (head_ends && !u_sched.head.has_seqs)
  );

  a_mark_alone :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    u_sched.mark_head |-> !rec_due[next_ptr] || late_allowed_q[next_ptr]
  );

  // Output entries are pushed in record order, one final entry per record
  localparam int OUT_TRACK = 16;

  logic [        OUT_TRACK-1:0] out_late_q;
  logic [$clog2(OUT_TRACK)-1:0] out_wr_q;
  logic [$clog2(OUT_TRACK)-1:0] out_rd_q;
  logic                         out_begun_q;
  logic                         out_final;

  assign out_final = out_push && (u_out.fifo_in.kind != OUT_DATA);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_late_q  <= '0;
      out_wr_q    <= '0;
      out_rd_q    <= '0;
      out_begun_q <= 1'b0;
    end else begin
      for (int i = 0; i < OUT_TRACK; i++) begin
        if (out_stall) begin
          out_late_q[i] <= 1'b1;
        end else if (lz4c_pack_start_valid && (out_wr_q == $clog2(OUT_TRACK)'(i))) begin
          out_late_q[i] <= 1'b0;
        end
      end
      if (lz4c_pack_start_valid) begin
        out_wr_q <= out_wr_q + 1'b1;
      end
      if (out_final) begin
        out_rd_q    <= out_rd_q + 1'b1;
        out_begun_q <= 1'b0;
      end else if (out_push) begin
        out_begun_q <= 1'b1;
      end
    end
  end

  a_out_no_queue :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    out_push && !out_final && !out_begun_q && (u_out.out_count != '0) |-> out_late_q[out_rd_q]
  );

  // Hash powers: LANES for every block until the last LANES - 1, which count
  // down to 1 on the length block, and bucket/16 + 2 hashed blocks in all.
  logic [  BKT_BLK_W:0] hashed_q;
  logic [   HPOW_W-1:0] hpow_prev_q;
  logic [BKT_LEN_W-1:0] len_block_bucket;
  logic                 hashed_req;

  assign hashed_req = pack_aes_req_valid && (pack_aes_req.side.hpow != '0);
  assign len_block_bucket = BKT_LEN_W'({pack_aes_req.data[111:104], pack_aes_req.data[119:112],
                                        pack_aes_req.data[127:120]} >> 3);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hashed_q    <= '0;
      hpow_prev_q <= '0;
    end else if (pack_aes_req_valid && pack_aes_req.side.mask) begin
      hashed_q    <= '0;
      hpow_prev_q <= '0;
    end else if (hashed_req) begin
      hashed_q    <= hashed_q + 1'b1;
      hpow_prev_q <= pack_aes_req.side.hpow;
    end
  end

  a_j0_unhashed :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    pack_aes_req_valid && pack_aes_req.side.mask |-> pack_aes_req.side.hpow == '0
  );

  a_hpow_first :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    hashed_req && (hashed_q == '0) |-> pack_aes_req.side.hpow == HPOW_W'(GHASH_LANES)
  );

  a_hpow_step :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    hashed_req && (hashed_q != '0) |->
      (pack_aes_req.side.hpow == hpow_prev_q - 1'b1) ||
      ((hpow_prev_q == HPOW_W'(GHASH_LANES)) && (pack_aes_req.side.hpow == hpow_prev_q))
  );

  a_hpow_last :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    hashed_req |-> pack_aes_req.side.last == (pack_aes_req.side.hpow == HPOW_W'(1))
  );

  a_hashed_count :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    hashed_req && pack_aes_req.side.last |->
      (hashed_q + 1'b1) == (BKT_BLK_W + 1)'(len_block_bucket >> 4) + (BKT_BLK_W + 1)'(2)
  );

  // ==========================================================================
  // Packer progress
  // ==========================================================================

  // The output phase may read a staging word only after the former wrote it
  // for the same record.
  logic [REC_ID_W-1:0] word_rec_q  [2];
  logic [    WORD_W:0] word_count_q[2];
  logic                word_done_q [2];
  logic                word_seen_q [2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int b = 0; b < 2; b++) begin
        word_rec_q[b]   <= '0;
        word_count_q[b] <= '0;
        word_done_q[b]  <= 1'b0;
        word_seen_q[b]  <= 1'b0;
      end
    end else if (stage_wr_en) begin
      word_rec_q[stage_wr_buf]   <= stage_wr_rec;
      word_count_q[stage_wr_buf] <= (WORD_W + 1)'(stage_wr_addr) + 1'b1;
      word_done_q[stage_wr_buf]  <= stage_wr_last;
      word_seen_q[stage_wr_buf]  <= 1'b1;
    end
  end

  a_stage_write_order :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    stage_wr_en && (stage_wr_addr != '0) |->
      word_seen_q[stage_wr_buf] && (word_rec_q[stage_wr_buf] == stage_wr_rec) &&
      ((WORD_W + 1)'(stage_wr_addr) == word_count_q[stage_wr_buf])
  );

  a_stage_read_written :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    stage_rd_en |->
      word_seen_q[stage_rd_buf] && (word_rec_q[stage_rd_buf] == stage_rd_rec) &&
      (((WORD_W + 1)'(stage_rd_word) < word_count_q[stage_rd_buf]) || word_done_q[stage_rd_buf])
  );

  // The local sequence banks always have room, so the compressor's sequence
  // queue never holds more than the entry on offer.
  a_seq_taken :
  assert property (@(posedge clk) disable iff (!rst_n) lz4c_pack_seq_valid |-> pack_lz4c_seq_ready);

  a_lit_pop :
  assert property (@(posedge clk) disable iff (!rst_n) pack_lz4c_lit_pop <= lz4c_pack_lit_avail);

  // ==========================================================================
  // Records
  // ==========================================================================

  // History buffers: freed once for every record that took one
  logic [1:0] hist_held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_held_q <= '0;
    end else begin
      if (pack_lz4c_hist_free) begin
        hist_held_q[pack_lz4c_hist_free_buf] <= 1'b0;
      end
      if (lz4c_pack_start_valid && (lz4c_pack_start_job.err == ERR_OK)) begin
        hist_held_q[lz4c_pack_start_buf] <= 1'b1;
      end
    end
  end

  a_hist_free_held :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    pack_lz4c_hist_free |-> hist_held_q[pack_lz4c_hist_free_buf]
  );

  a_hist_take_free :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    lz4c_pack_start_valid && (lz4c_pack_start_job.err == ERR_OK) |->
      !hist_held_q[lz4c_pack_start_buf]
  );

  // One completion per record, in record order
  localparam int CPL_TRACK = 16;

  logic [        JOB_TAG_W-1:0] track_tag_q   [CPL_TRACK];
  logic [$clog2(CPL_TRACK)-1:0] track_wr_q;
  logic [$clog2(CPL_TRACK)-1:0] track_rd_q;
  logic [  $clog2(CPL_TRACK):0] track_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_wr_q    <= '0;
      track_rd_q    <= '0;
      track_count_q <= '0;
    end else begin
      if (lz4c_pack_start_valid) begin
        track_tag_q[track_wr_q] <= lz4c_pack_start_job.tag;
        track_wr_q              <= track_wr_q + 1'b1;
      end
      if (pack_ctl_cpl_valid) begin
        track_rd_q <= track_rd_q + 1'b1;
      end
      track_count_q <= track_count_q + ($clog2(
          CPL_TRACK
      ) + 1)'(lz4c_pack_start_valid) - ($clog2(
          CPL_TRACK
      ) + 1)'(pack_ctl_cpl_valid);
    end
  end

  a_cpl_once :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    pack_ctl_cpl_valid |-> (track_count_q != '0) && (pack_ctl_cpl.tag == track_tag_q[track_rd_q])
  );

  a_cpl_seal :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    pack_ctl_cpl_valid |-> (pack_ctl_cpl.op == OP_SEAL) &&
      ((pack_ctl_cpl.err == ERR_OK) == (pack_ctl_cpl.len != '0))
  );

  // ==========================================================================
  // IV copies after zeroize
  // ==========================================================================

  // Every register of the packer that holds an IV or a counter made from it,
  // with the context it carries. A register never written reads x in a
  // four-state simulator, so only a known non-zero value counts as a copy.
  localparam int IV_COPIES = REC_SLOTS + 7;

  logic [CTX_W-1:0] copy_ctx     [     IV_COPIES];
  logic             copy_held    [     IV_COPIES];
  logic [CTX_W-1:0] zap_history_q[ZEROIZE_CYCLES];

  for (genvar i = 0; i < REC_SLOTS; i++) begin : g_slot_copy
    assign copy_ctx[i]  = u_sched.tbl_q[i].job.ctx;
    assign copy_held[i] = (u_sched.tbl_q[i].job.iv != '0) === 1'b1;
  end

  assign copy_ctx[REC_SLOTS]    = u_sched.cur_ctx_q;
  assign copy_held[REC_SLOTS]   = (u_sched.cur_iv_q != '0) === 1'b1;
  assign copy_ctx[REC_SLOTS+1]  = u_sched.item_q.ctx;
  assign copy_held[REC_SLOTS+1] = (u_sched.item_q.iv != '0) === 1'b1;
  assign copy_ctx[REC_SLOTS+2]  = u_issue.s2_q.ctx;
  assign copy_held[REC_SLOTS+2] = (u_issue.s2_q.iv != '0) === 1'b1;
  assign copy_ctx[REC_SLOTS+3]  = u_issue.s2_q.ctx;
  assign copy_held[REC_SLOTS+3] = (u_issue.s2_ctr_q != '0) === 1'b1;
  assign copy_ctx[REC_SLOTS+4]  = u_issue.s3_q.ctx;
  assign copy_held[REC_SLOTS+4] = (u_issue.s3_q.iv != '0) === 1'b1;
  assign copy_ctx[REC_SLOTS+5]  = u_issue.s3_q.ctx;
  assign copy_held[REC_SLOTS+5] = (u_issue.s3_ctr_q != '0) === 1'b1;
  assign copy_ctx[REC_SLOTS+6]  = u_issue.req_q.side.ctx;
  assign copy_held[REC_SLOTS+6] = (u_issue.req_q.ctr != '0) === 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < ZEROIZE_CYCLES; i++) zap_history_q[i] <= '0;
    end else begin
      zap_history_q[0] <= ctl_all_zeroize_ctx;
      for (int i = 1; i < ZEROIZE_CYCLES; i++) zap_history_q[i] <= zap_history_q[i-1];
    end
  end

  for (genvar i = 0; i < IV_COPIES; i++) begin : g_iv_copy
    a_iv_cleared :
    assert property (@(posedge clk) disable iff (!rst_n)
        ctl_all_zeroize_valid |-> ##ZEROIZE_CYCLES
        !(copy_held[i] && copy_ctx[i] == zap_history_q[ZEROIZE_CYCLES-1]));
  end

endmodule

bind ade_pack ade_pack_chk u_chk (.*);
