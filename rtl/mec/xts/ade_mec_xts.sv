// ============================================================================
// ade_mec_xts.sv : XTS unit with forward and inverse AES pipelines
// ============================================================================

module ade_mec_xts
  import ade_mec_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Control
    input  logic      ctl_zeroize,
    input  logic      ctl_xts_rk_write_valid,
    input  rk_write_t ctl_xts_rk_write,
    input  logic      ctl_xts_key_256,
    output logic      xts_ctl_zeroized,

    // Forward jobs, highest priority first
    input  logic     req_xts_rd_job_valid,
    output logic     req_xts_rd_job_ready,
    input  xts_job_t req_xts_rd_job,
    input  logic     tree_xts_job_valid,
    output logic     tree_xts_job_ready,
    input  xts_job_t tree_xts_job,
    input  logic     req_xts_wr_job_valid,
    output logic     req_xts_wr_job_ready,
    input  xts_job_t req_xts_wr_job,

    output logic             xts_req_tweak_done_valid,
    output logic [TAG_W-1:0] xts_req_tweak_done,

    // Read data beats
    input  logic       mem_xts_cipher_valid,
    output logic       mem_xts_cipher_ready,
    input  ctx_block_t mem_xts_cipher,

    output logic       xts_req_plain_valid,
    output ctx_block_t xts_req_plain,

    // Forward results
    output logic                    xts_mem_wdata_valid,
    output logic       [DATA_W-1:0] xts_mem_wdata,
    output logic                    xts_mac_wr_block_valid,
    output ctx_block_t              xts_mac_wr_block,
    output logic                    xts_mac_pad_valid,
    output mac_pad_t                xts_mac_pad
);

  localparam int RK_COUNT = 15;
  localparam int TWEAK_READS = 4;

  // ==========================================================================
  // Zeroize
  // ==========================================================================

  // Jobs and beats are dropped from the first cycle of a zeroize and no
  // result leaves while it is high. The stores and stages clear from a
  // register one cycle later, which takes the large fanout off the port.
  logic clear_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_q <= 1'b0;
    end else if (clear_q != ctl_zeroize) begin
      clear_q <= ctl_zeroize;
    end
  end

  // ==========================================================================
  // Round keys
  // ==========================================================================

  logic [RK_COUNT-1:0][BLK_W-1:0] k1_keys;
  logic [RK_COUNT-1:0][BLK_W-1:0] k2_keys;
  logic [RK_COUNT-1:0][BLK_W-1:0] km_keys;

  ade_mec_xts_keys #(
      .RK_COUNT(RK_COUNT)
  ) u_keys (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (clear_q),
      .rk_write_valid(ctl_xts_rk_write_valid),
      .rk_write      (ctl_xts_rk_write),
      .k1_keys       (k1_keys),
      .k2_keys       (k2_keys),
      .km_keys       (km_keys)
  );

  // ==========================================================================
  // Forward arbitration
  // ==========================================================================

  // Read-class jobs, then node pads, then write-class jobs. A data job waits
  // until the tweak of its entry is in the table. During a zeroize every job
  // is taken and dropped, and in the cycle after it none is taken while the
  // stages still clear.
  logic     [REQ_DEPTH-1:0] tweak_ready;
  logic                     wr_tweak_ready;
  logic                     rd_take;
  logic                     tree_take;
  logic                     wr_take;
  logic                     job_valid;
  xts_job_t                 job;

  assign wr_tweak_ready = req_xts_wr_job.kind != XJOB_DATA ||
      tweak_ready[req_xts_wr_job.ctx[TAG_W-1:0]];

  assign req_xts_rd_job_ready = ctl_zeroize || !clear_q;
  assign tree_xts_job_ready = ctl_zeroize || (!clear_q && !req_xts_rd_job_valid);
  assign req_xts_wr_job_ready = ctl_zeroize ||
      (!clear_q && !req_xts_rd_job_valid && !tree_xts_job_valid && wr_tweak_ready);

  assign rd_take = req_xts_rd_job_valid && req_xts_rd_job_ready;
  assign tree_take = tree_xts_job_valid && tree_xts_job_ready;
  assign wr_take = req_xts_wr_job_valid && req_xts_wr_job_ready;

  assign job_valid = !ctl_zeroize && (rd_take || tree_take || wr_take);

  always_comb begin
    if (req_xts_rd_job_valid) job = req_xts_rd_job;
    else if (tree_xts_job_valid) job = tree_xts_job;
    else job = req_xts_wr_job;
  end

  // ==========================================================================
  // Tweak table
  // ==========================================================================

  logic [            1:0]             tweak_start_valid;
  logic [            1:0][ TAG_W-1:0] tweak_start_tag;
  logic                               tweak_write_valid;
  logic [      TAG_W-1:0]             tweak_write_tag;
  logic [      BLK_W-1:0]             tweak_write_value;
  logic [TWEAK_READS-1:0][ TAG_W-1:0] tweak_read_tag;
  logic [TWEAK_READS-1:0][BEAT_W-1:0] tweak_read_beat;
  logic [TWEAK_READS-1:0][ BLK_W-1:0] tweak_read_value;

  assign tweak_start_valid[0] = rd_take && req_xts_rd_job.kind == XJOB_TWEAK;
  assign tweak_start_tag[0]   = req_xts_rd_job.ctx[TAG_W-1:0];
  assign tweak_start_valid[1] = wr_take && req_xts_wr_job.kind == XJOB_TWEAK;
  assign tweak_start_tag[1]   = req_xts_wr_job.ctx[TAG_W-1:0];

  ade_mec_xts_tweaks #(
      .READS(TWEAK_READS)
  ) u_tweaks (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (clear_q),
      .start_valid(tweak_start_valid),
      .start_tag  (tweak_start_tag),
      .write_valid(tweak_write_valid),
      .write_tag  (tweak_write_tag),
      .write_value(tweak_write_value),
      .ready_mask (tweak_ready),
      .read_tag   (tweak_read_tag),
      .read_beat  (tweak_read_beat),
      .read_tweak (tweak_read_value)
  );

  // ==========================================================================
  // Forward pipeline
  // ==========================================================================

  logic                   fwd_done_valid;
  logic                   fwd_pad_valid;
  logic                   fwd_data_valid;
  mac_lane_e              fwd_lane;
  logic      [ CTX_W-1:0] fwd_ctx;
  logic      [BEAT_W-1:0] fwd_beat;
  logic      [ BLK_W-1:0] fwd_block;

  ade_mec_xts_fwd #(
      .RK_COUNT(RK_COUNT)
  ) u_fwd (
      .clk              (clk),
      .rst_n            (rst_n),
      .clear            (clear_q),
      .key_256_in       (ctl_xts_key_256),
      .k1_keys          (k1_keys),
      .k2_keys          (k2_keys),
      .km_keys          (km_keys),
      .job_valid        (job_valid),
      .job              (job),
      .tweak_tag        (tweak_read_tag[1:0]),
      .tweak_beat       (tweak_read_beat[1:0]),
      .tweak_value      (tweak_read_value[1:0]),
      .tweak_write_valid(tweak_write_valid),
      .tweak_write_tag  (tweak_write_tag),
      .tweak_write_value(tweak_write_value),
      .done_valid       (fwd_done_valid),
      .done_tag         (xts_req_tweak_done),
      .pad_valid        (fwd_pad_valid),
      .data_valid       (fwd_data_valid),
      .out_lane         (fwd_lane),
      .out_ctx          (fwd_ctx),
      .out_beat         (fwd_beat),
      .out_block        (fwd_block)
  );

  assign xts_req_tweak_done_valid = fwd_done_valid && !ctl_zeroize;
  assign xts_mem_wdata_valid      = fwd_data_valid && !ctl_zeroize;
  assign xts_mem_wdata            = fwd_block;
  assign xts_mac_wr_block_valid   = fwd_data_valid && !ctl_zeroize;
  assign xts_mac_wr_block         = ctx_block_t'{fwd_ctx, fwd_beat, fwd_block};
  assign xts_mac_pad_valid        = fwd_pad_valid && !ctl_zeroize;
  assign xts_mac_pad              = mac_pad_t'{fwd_lane, fwd_ctx, fwd_block};

  // ==========================================================================
  // Inverse pipeline
  // ==========================================================================

  logic cipher_take;
  logic inv_plain_valid;

  // The ready bits are clear in the cycle after a zeroize
  assign mem_xts_cipher_ready = ctl_zeroize || tweak_ready[mem_xts_cipher.ctx[TAG_W-1:0]];
  assign cipher_take = mem_xts_cipher_valid && mem_xts_cipher_ready && !ctl_zeroize;

  ade_mec_xts_inv #(
      .RK_COUNT(RK_COUNT)
  ) u_inv (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear_q),
      .key_256_in  (ctl_xts_key_256),
      .k1_keys     (k1_keys),
      .cipher_valid(cipher_take),
      .cipher      (mem_xts_cipher),
      .tweak_tag   (tweak_read_tag[3:2]),
      .tweak_beat  (tweak_read_beat[3:2]),
      .tweak_value (tweak_read_value[3:2]),
      .plain_valid (inv_plain_valid),
      .plain       (xts_req_plain)
  );

  assign xts_req_plain_valid = inv_plain_valid && !ctl_zeroize;

  // ==========================================================================
  // Zeroize acknowledge
  // ==========================================================================

  // Keys, tweaks and every stage clear at the second edge of the zeroize,
  // and the acknowledge follows them.
  logic cleared_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cleared_q <= 1'b0;
    end else if (cleared_q != (ctl_zeroize && clear_q)) begin
      cleared_q <= ctl_zeroize && clear_q;
    end
  end

  assign xts_ctl_zeroized = ctl_zeroize && cleared_q;

endmodule
