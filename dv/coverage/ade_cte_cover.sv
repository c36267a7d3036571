// ============================================================================
// ade_cte_cover.sv : test plan cover points at the top level
// ============================================================================

module ade_cte_cover
  import ade_pkg::*;
(
    input logic clk,
    input logic rst_sync_n,

    input logic                 job_valid,
    input logic                 job_ready,
    input logic                 job_op,
    input logic [JOB_LEN_W-1:0] job_len,

    input logic key_valid,
    input logic key_ready,
    input logic key_open_only,

    input logic open_out_tvalid,
    input logic open_out_tready,
    input logic open_out_tuser,
    input logic open_out_tlast,

    input logic                  ctl_all_zeroize_valid,
    input logic      [CTX_W-1:0] ctl_all_zeroize_ctx,
    input logic                  ctl_lz4c_job_valid,
    input logic                  lz4c_ctl_job_ready,
    input seal_job_t             ctl_lz4c_job,
    input logic                  ctl_obuf_job_valid,
    input logic                  obuf_ctl_job_ready,
    input open_job_t             ctl_obuf_job,

    input logic      lz4c_pack_end_valid,
    input seal_rec_t lz4c_pack_end_rec,
    input logic      lz4c_pack_seq_valid,
    input logic      pack_lz4c_seq_ready,
    input lz4_seq_t  lz4c_pack_seq,

    input logic lz4d_ctl_cpl_valid,
    input cpl_t lz4d_ctl_cpl
);

  // ==========================================================================
  // Derived events
  // ==========================================================================

  logic seal_accept;
  logic open_accept;
  logic seal_dispatch;
  logic open_dispatch;

  assign seal_accept   = job_valid && job_ready && (job_op == OP_SEAL);
  assign open_accept   = job_valid && job_ready && (job_op == OP_OPEN);
  assign seal_dispatch = ctl_lz4c_job_valid && lz4c_ctl_job_ready;
  assign open_dispatch = ctl_obuf_job_valid && obuf_ctl_job_ready;

  // Raw body plus the 3-byte inner length and flag, rounded to the granule
  logic [REC_LEN_W+1:0] raw_bytes;
  logic [REC_LEN_W+1:0] granule;
  logic                 raw_next_bucket;

  assign raw_bytes = (REC_LEN_W + 2)'(lz4c_pack_end_rec.job.len);
  assign granule = (REC_LEN_W + 2)'(gran_bytes(lz4c_pack_end_rec.job.gran));
  assign raw_next_bucket = lz4c_pack_end_valid && !lz4c_pack_end_rec.compressed &&
                           (raw_bytes != '0) &&
                           (((raw_bytes + 3 + granule - 1) / granule) > ((raw_bytes + granule - 1) / granule));

  // Context of the last seal dispatched within four numbers of the wrap
  logic             near_wrap;
  logic             wrap_seen_q;
  logic [CTX_W-1:0] wrap_ctx_q;

  assign near_wrap = seal_dispatch && (&ctl_lz4c_job.seq[SEQ_W-1:2]);

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      wrap_seen_q <= 1'b0;
      wrap_ctx_q  <= '0;
    end else if (near_wrap) begin
      wrap_seen_q <= 1'b1;
      wrap_ctx_q  <= ctl_lz4c_job.ctx;
    end
  end

  // Context of the previous seal dispatch
  logic             seal_seen_q;
  logic [CTX_W-1:0] seal_ctx_q;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      seal_seen_q <= 1'b0;
      seal_ctx_q  <= '0;
    end else if (seal_dispatch) begin
      seal_seen_q <= 1'b1;
      seal_ctx_q  <= ctl_lz4c_job.ctx;
    end
  end

  // Error beat of the open output held by backpressure
  logic error_stalled_q;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      error_stalled_q <= 1'b0;
    end else if (open_out_tvalid && open_out_tready && open_out_tlast) begin
      error_stalled_q <= 1'b0;
    end else if (open_out_tvalid && open_out_tuser && !open_out_tready) begin
      error_stalled_q <= 1'b1;
    end
  end

  // Sequences per record, and whether the previous record held a long literal run
  logic                 seq_fire;
  logic                 long_run;
  logic [REC_LEN_W-1:0] seq_count_q;
  logic                 long_run_q;
  logic                 prev_long_run_q;

  assign seq_fire = lz4c_pack_seq_valid && pack_lz4c_seq_ready;
  assign long_run = lz4c_pack_seq.lit_len >= REC_LEN_W'(MAX_REC_BYTES / 2);

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      seq_count_q     <= '0;
      long_run_q      <= 1'b0;
      prev_long_run_q <= 1'b0;
    end else if (seq_fire && lz4c_pack_seq.last) begin
      seq_count_q     <= '0;
      long_run_q      <= 1'b0;
      prev_long_run_q <= long_run_q || long_run;
    end else if (seq_fire) begin
      seq_count_q <= seq_count_q + 1'b1;
      long_run_q  <= long_run_q || long_run;
    end
  end

  // Zeroizes since reset
  logic [4:0] zeroize_count_q;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      zeroize_count_q <= '0;
    end else if (ctl_all_zeroize_valid && !(&zeroize_count_q)) begin
      zeroize_count_q <= zeroize_count_q + 5'd1;
    end
  end

  // ==========================================================================
  // Corner cases
  // ==========================================================================

  cc_seal_zero_bytes :
  cover property (@(posedge clk) disable iff (!rst_sync_n) seal_accept && (job_len == '0));

  cc_seal_one_byte :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
    seal_accept && (job_len == JOB_LEN_W'(1)));

  cc_raw_next_bucket :
  cover property (@(posedge clk) disable iff (!rst_sync_n) raw_next_bucket);

  cc_auth_fail :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
    lz4d_ctl_cpl_valid && (lz4d_ctl_cpl.err == ERR_AUTH));

  cc_auth_fail_backpressured :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
    lz4d_ctl_cpl_valid && (lz4d_ctl_cpl.err == ERR_AUTH) &&
    (error_stalled_q || (open_out_tvalid && open_out_tuser && !open_out_tready)));

  cc_lz4_error :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
    lz4d_ctl_cpl_valid && (lz4d_ctl_cpl.err == ERR_LZ4));

  cc_seal_near_wrap :
  cover property (@(posedge clk) disable iff (!rst_sync_n) near_wrap);

  cc_open_after_near_wrap :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
    open_dispatch && wrap_seen_q && (ctl_obuf_job.ctx == wrap_ctx_q));

  cc_seal_locked :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
    seal_dispatch && (ctl_lz4c_job.err == ERR_LOCKED));

  // ==========================================================================
  // Design review cases
  // ==========================================================================

  dr01_long_literal_run :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
    lz4c_pack_seq_valid && (lz4c_pack_seq.lit_len >= REC_LEN_W'(MAX_REC_BYTES / 2)));

  dr02_short_records_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
    (lz4c_pack_end_valid && (lz4c_pack_end_rec.job.gran == GRAN_64)) ##[1:40]
    (lz4c_pack_end_valid && (lz4c_pack_end_rec.job.gran == GRAN_64)));

  dr03_context_change :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
    seal_dispatch && seal_seen_q && (ctl_lz4c_job.ctx != seal_ctx_q));

  dr04_key_load_held :
  cover property (@(posedge clk) disable iff (!rst_sync_n) (key_valid && !key_ready) [* 32]);

  dr05_zeroize_with_dispatch :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
    ctl_all_zeroize_valid &&
    ((ctl_lz4c_job_valid && (ctl_lz4c_job.ctx == ctl_all_zeroize_ctx)) ||
     (ctl_obuf_job_valid && (ctl_obuf_job.ctx == ctl_all_zeroize_ctx))));

  dr14_completions_full :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
    job_valid && !job_ready && (int'(u_ctl.reserve_count_q) >= CPL_DEPTH));

  dr15_open_framing :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
    lz4d_ctl_cpl_valid && (lz4d_ctl_cpl.err == ERR_FRAMING));

  dr16_open_past_full_seal_queue :
  cover property (@(posedge clk) disable iff (!rst_sync_n) open_accept && !u_ctl.seal_room);

  dr17_dense_after_long_run :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
    seq_fire && lz4c_pack_seq.last && prev_long_run_q &&
    (seq_count_q >= REC_LEN_W'(MAX_REC_BYTES / 64)));

  dr20_open_only_load :
  cover property (@(posedge clk) disable iff (!rst_sync_n) key_valid && key_ready && key_open_only);

  dr21_sixteen_zeroizes :
  cover property (@(posedge clk) disable iff (!rst_sync_n) zeroize_count_q >= 5'd16);

endmodule
