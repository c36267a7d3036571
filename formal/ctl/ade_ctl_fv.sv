// ============================================================================
// ade_ctl_fv.sv : job conservation proof wrapper
// ============================================================================

module ade_ctl_fv
  import ade_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // AXI4-Lite
    input logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input logic                   s_axil_awvalid,
    input logic [AXIL_DATA_W-1:0] s_axil_wdata,
    input logic [            3:0] s_axil_wstrb,
    input logic                   s_axil_wvalid,
    input logic                   s_axil_bready,
    input logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    input logic                   s_axil_arvalid,
    input logic                   s_axil_rready,

    // Job and key ports
    input logic      job_valid,
    input job_req_t  job_req,
    input logic      key_valid,
    input key_load_t key_load,

    // Units
    input logic lz4c_ctl_job_ready,
    input logic obuf_ctl_job_ready,
    input logic aes_ctl_key_ready,
    input logic ghash_ctl_setup_done,
    input logic aes_ctl_sweep_done,
    input logic ghash_ctl_sweep_done,
    input logic pack_ctl_cpl_valid,
    input cpl_t pack_ctl_cpl,
    input logic lz4d_ctl_cpl_valid,
    input cpl_t lz4d_ctl_cpl,

    // Free choice of the job and completion to follow
    input logic watch_seal_start,
    input logic watch_open_start,
    input logic watch_cpl_start,
    input logic watch_cpl_open
);

  localparam int RUN_W = 6;

  // ==========================================================================
  // Design
  // ==========================================================================

  logic                        s_axil_awready;
  logic                        s_axil_wready;
  logic      [            1:0] s_axil_bresp;
  logic                        s_axil_bvalid;
  logic                        s_axil_arready;
  logic      [AXIL_DATA_W-1:0] s_axil_rdata;
  logic      [            1:0] s_axil_rresp;
  logic                        s_axil_rvalid;
  logic                        job_ready;
  logic                        key_ready;
  logic                        irq;
  logic                        ctl_all_seal_slot;
  logic                        ctl_all_zeroize_valid;
  logic      [      CTX_W-1:0] ctl_all_zeroize_ctx;
  logic                        ctl_lz4c_job_valid;
  seal_job_t                   ctl_lz4c_job;
  logic                        ctl_obuf_job_valid;
  open_job_t                   ctl_obuf_job;
  logic                        ctl_aes_key_valid;
  aes_key_t                    ctl_aes_key;

  ade_ctl u_ctl (.*);

  // ==========================================================================
  // Reset
  // ==========================================================================

  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb begin
    if (!started_q)
      assume (!rst_n);
      else assume (rst_n);
  end

  // ==========================================================================
  // Transfers
  // ==========================================================================

  logic job_fire;
  logic seal_accept;
  logic open_accept;
  logic seal_dispatch;
  logic open_dispatch;

  assign job_fire      = job_valid && job_ready;
  assign seal_accept   = job_fire && (job_req.op == OP_SEAL);
  assign open_accept   = job_fire && (job_req.op == OP_OPEN);
  assign seal_dispatch = ctl_lz4c_job_valid && lz4c_ctl_job_ready;
  assign open_dispatch = ctl_obuf_job_valid && obuf_ctl_job_ready;

  // ==========================================================================
  // Downstream units
  // ==========================================================================

  // A completion comes only for a job that was dispatched and has not yet
  // completed. Its timing and contents are otherwise free.
  logic [RUN_W-1:0] seal_running_q;
  logic [RUN_W-1:0] open_running_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seal_running_q <= '0;
      open_running_q <= '0;
    end else begin
      seal_running_q <= seal_running_q + RUN_W'(seal_dispatch) - RUN_W'(pack_ctl_cpl_valid);
      open_running_q <= open_running_q + RUN_W'(open_dispatch) - RUN_W'(lz4d_ctl_cpl_valid);
    end
  end

  always_comb begin
    if (pack_ctl_cpl_valid) assume (seal_running_q != '0);
    if (lz4d_ctl_cpl_valid) assume (open_running_q != '0);
  end

  // ==========================================================================
  // Order per direction
  // ==========================================================================

  logic [QUEUE_DEPTH-1:0][JOB_CTX_W-1:0] seal_queue_ctx;
  logic [QUEUE_DEPTH-1:0][JOB_TAG_W-1:0] seal_queue_tag;
  logic [QUEUE_DEPTH-1:0][JOB_CTX_W-1:0] open_queue_ctx;
  logic [QUEUE_DEPTH-1:0][JOB_TAG_W-1:0] open_queue_tag;

  for (genvar i = 0; i < QUEUE_DEPTH; i++) begin : g_queue
    assign seal_queue_ctx[i] = u_ctl.u_seal_queue.jobs[i].ctx;
    assign seal_queue_tag[i] = u_ctl.u_seal_queue.jobs[i].tag;
    assign open_queue_ctx[i] = u_ctl.u_open_queue.jobs[i].ctx;
    assign open_queue_tag[i] = u_ctl.u_open_queue.jobs[i].tag;
  end

  ade_ctl_fv_order u_seal_order (
      .clk          (clk),
      .rst_n        (rst_n),
      .accept       (seal_accept),
      .accept_ctx   (job_req.ctx),
      .accept_tag   (job_req.tag),
      .dispatch     (seal_dispatch),
      .dispatch_ctx (ctl_lz4c_job.ctx),
      .dispatch_tag (ctl_lz4c_job.tag),
      .watch_start  (watch_seal_start),
      .dispatch_err (ctl_lz4c_job.err),
      .zeroize_valid(ctl_all_zeroize_valid),
      .zeroize_ctx  (JOB_CTX_W'(ctl_all_zeroize_ctx)),
      .waiting_valid(ctl_lz4c_job_valid),
      .waiting_ctx  (u_ctl.seal_job_q.ctx),
      .waiting_tag  (u_ctl.seal_job_q.tag),
      .waiting_err  (u_ctl.seal_job_q.err),
      .queue_rd_ptr (u_ctl.u_seal_queue.rd_ptr_q),
      .queue_wr_ptr (u_ctl.u_seal_queue.wr_ptr_q),
      .queue_count  (u_ctl.u_seal_queue.count_q),
      .queue_ctx    (seal_queue_ctx),
      .queue_tag    (seal_queue_tag),
      .queue_kill   (u_ctl.u_seal_queue.kills)
  );

  ade_ctl_fv_order u_open_order (
      .clk          (clk),
      .rst_n        (rst_n),
      .accept       (open_accept),
      .accept_ctx   (job_req.ctx),
      .accept_tag   (job_req.tag),
      .dispatch     (open_dispatch),
      .dispatch_ctx (ctl_obuf_job.ctx),
      .dispatch_tag (ctl_obuf_job.tag),
      .watch_start  (watch_open_start),
      .dispatch_err (ctl_obuf_job.err),
      .zeroize_valid(ctl_all_zeroize_valid),
      .zeroize_ctx  (JOB_CTX_W'(ctl_all_zeroize_ctx)),
      .waiting_valid(ctl_obuf_job_valid),
      .waiting_ctx  (u_ctl.open_job_q.ctx),
      .waiting_tag  (u_ctl.open_job_q.tag),
      .waiting_err  (u_ctl.open_job_q.err),
      .queue_rd_ptr (u_ctl.u_open_queue.rd_ptr_q),
      .queue_wr_ptr (u_ctl.u_open_queue.wr_ptr_q),
      .queue_count  (u_ctl.u_open_queue.count_q),
      .queue_ctx    (open_queue_ctx),
      .queue_tag    (open_queue_tag),
      .queue_kill   (u_ctl.u_open_queue.kills)
  );

  // ==========================================================================
  // Completion reservations
  // ==========================================================================

  // Accepted jobs that have not completed, wherever they are
  logic [RUN_W-1:0] unfinished_q;
  logic [RUN_W-1:0] reserved;
  logic [RUN_W-1:0] in_flight;
  logic [RUN_W-1:0] cpl_count;
  logic             cpl_pop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unfinished_q <= '0;
    end else begin
      unfinished_q <= unfinished_q + RUN_W'(job_fire) - RUN_W'(pack_ctl_cpl_valid) -
                      RUN_W'(lz4d_ctl_cpl_valid);
    end
  end

  assign reserved = RUN_W'(u_ctl.reserve_count_q);
  assign cpl_count = RUN_W'(u_ctl.u_cpl_queue.count_q);
  assign cpl_pop = u_ctl.cpl_pop;
  assign in_flight = RUN_W'(u_ctl.u_seal_queue.count_q) + RUN_W'(ctl_lz4c_job_valid) +
                     RUN_W'(u_ctl.u_open_queue.count_q) + RUN_W'(ctl_obuf_job_valid) +
                     seal_running_q + open_running_q;

  always_comb begin
    if (rst_n) begin
      // One reservation per job, from acceptance until its completion is read
      assert (reserved == unfinished_q + cpl_count);
      assert (reserved <= RUN_W'(CPL_DEPTH));
      assert (unfinished_q == in_flight);
      assert (unfinished_q <= RUN_W'(CPL_DEPTH));
      assert (cpl_count <= RUN_W'(CPL_DEPTH));
      assert (seal_running_q <= RUN_W'(CPL_DEPTH));
      assert (open_running_q <= RUN_W'(CPL_DEPTH));

      // A completion always finds its reserved entry
      if (pack_ctl_cpl_valid || lz4d_ctl_cpl_valid) begin
        assert (cpl_count + RUN_W'(pack_ctl_cpl_valid) + RUN_W'(lz4d_ctl_cpl_valid) <=
                RUN_W'(CPL_DEPTH));
      end
      if (cpl_pop) assert (cpl_count != '0);

      // The job context kept for each completion is pushed and popped once
      assert (RUN_W'(u_ctl.u_seal_ctx_fifo.count) ==
              RUN_W'(u_ctl.u_seal_queue.count_q) + RUN_W'(ctl_lz4c_job_valid) + seal_running_q);
      assert (RUN_W'(u_ctl.u_open_ctx_fifo.count) ==
              RUN_W'(u_ctl.u_open_queue.count_q) + RUN_W'(ctl_obuf_job_valid) + open_running_q);
      if (seal_accept) assert (u_ctl.u_seal_ctx_fifo.in_ready);
      if (open_accept) assert (u_ctl.u_open_ctx_fifo.in_ready);
    end
  end

  // ==========================================================================
  // Completion order
  // ==========================================================================

  // A watched completion is read exactly once, after those pushed before it.
  // The seal completion of a cycle is pushed ahead of the open one.
  localparam int CPL_PTR_W = $clog2(CPL_DEPTH);

  logic                 cpl_watch_take;
  cpl_t                 cpl_watch_value;
  logic [    RUN_W-1:0] cpl_watch_ahead;
  logic                 cpl_watching_q;
  logic [    RUN_W-1:0] cpl_ahead_q;
  cpl_t                 cpl_watched_q;
  logic                 cpl_watched_out;
  logic [CPL_PTR_W-1:0] cpl_index;
  cpl_t                 cpl_entry;

  assign cpl_watch_take  = !cpl_watching_q && watch_cpl_start &&
                           (watch_cpl_open ? lz4d_ctl_cpl_valid : pack_ctl_cpl_valid);
  assign cpl_watch_value = watch_cpl_open ? lz4d_ctl_cpl : pack_ctl_cpl;
  assign cpl_watch_ahead = cpl_count - RUN_W'(cpl_pop) +
                           RUN_W'(watch_cpl_open && pack_ctl_cpl_valid);
  assign cpl_watched_out = cpl_watching_q && cpl_pop && (cpl_ahead_q == '0);
  assign cpl_index = u_ctl.u_cpl_queue.rd_ptr_q + CPL_PTR_W'(cpl_ahead_q);

  // Each entry holds the job context above the completion
  assign cpl_entry = cpl_t'($bits(cpl_t)'(u_ctl.u_cpl_queue.entries[cpl_index]));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_watching_q <= 1'b0;
      cpl_ahead_q    <= '0;
      cpl_watched_q  <= '0;
    end else if (cpl_watch_take) begin
      cpl_watching_q <= 1'b1;
      cpl_ahead_q    <= cpl_watch_ahead;
      cpl_watched_q  <= cpl_watch_value;
    end else if (cpl_watched_out) begin
      cpl_watching_q <= 1'b0;
    end else if (cpl_watching_q && cpl_pop) begin
      cpl_ahead_q <= cpl_ahead_q - 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (u_ctl.u_cpl_queue.wr_ptr_q ==
              CPL_PTR_W'(u_ctl.u_cpl_queue.rd_ptr_q + CPL_PTR_W'(cpl_count)));
      if (cpl_watching_q) begin
        assert (cpl_ahead_q < cpl_count);
        assert (cpl_entry == cpl_watched_q);
      end
      if (cpl_watched_out) assert (u_ctl.cpl_head == cpl_watched_q);
    end
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================

  always_comb begin
    if (rst_n) begin
      cover (reserved == RUN_W'(CPL_DEPTH));
      cover (pack_ctl_cpl_valid && lz4d_ctl_cpl_valid && cpl_watch_take && watch_cpl_open);
      cover (cpl_watched_out && (cpl_count == RUN_W'(3)));
    end
  end

endmodule
