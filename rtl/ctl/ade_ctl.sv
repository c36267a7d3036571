// ============================================================================
// ade_ctl.sv : job and context control
// ============================================================================

module ade_ctl
  import ade_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // AXI4-Lite registers
    input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic                   s_axil_awvalid,
    output logic                   s_axil_awready,
    input  logic [AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic [            3:0] s_axil_wstrb,
    input  logic                   s_axil_wvalid,
    output logic                   s_axil_wready,
    output logic [            1:0] s_axil_bresp,
    output logic                   s_axil_bvalid,
    input  logic                   s_axil_bready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic                   s_axil_arvalid,
    output logic                   s_axil_arready,
    output logic [AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [            1:0] s_axil_rresp,
    output logic                   s_axil_rvalid,
    input  logic                   s_axil_rready,

    // Job and key ports
    input  logic      job_valid,
    output logic      job_ready,
    input  job_req_t  job_req,
    input  logic      key_valid,
    output logic      key_ready,
    input  key_load_t key_load,
    output logic      irq,

    // Broadcasts
    output logic             ctl_all_seal_slot,
    output logic             ctl_all_zeroize_valid,
    output logic [CTX_W-1:0] ctl_all_zeroize_ctx,

    // Dispatch
    output logic      ctl_lz4c_job_valid,
    input  logic      lz4c_ctl_job_ready,
    output seal_job_t ctl_lz4c_job,
    output logic      ctl_obuf_job_valid,
    input  logic      obuf_ctl_job_ready,
    output open_job_t ctl_obuf_job,

    // Key setup
    output logic     ctl_aes_key_valid,
    input  logic     aes_ctl_key_ready,
    output aes_key_t ctl_aes_key,
    input  logic     ghash_ctl_setup_done,
    input  logic     aes_ctl_sweep_done,
    input  logic     ghash_ctl_sweep_done,

    // Completions
    input logic pack_ctl_cpl_valid,
    input cpl_t pack_ctl_cpl,
    input logic lz4d_ctl_cpl_valid,
    input cpl_t lz4d_ctl_cpl
);

  localparam int QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int CPL_COUNT_W = $clog2(CPL_DEPTH + 1);

  localparam logic [JOB_CTX_W-1:0] JOB_CTX_LIMIT = JOB_CTX_W'(NUM_CTX);
  localparam logic [JOB_LEN_W-1:0] SEAL_LEN_MAX = JOB_LEN_W'(MAX_REC_BYTES);
  localparam logic [9:0] CODE_MAX = 10'(BUCKET_CODE_MAX);

  // ==========================================================================
  // Reset sweep and slot phase
  // ==========================================================================

  // Every ready is held low until both sweeps have ended
  logic ports_enable_q;
  logic seal_slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ports_enable_q <= 1'b0;
      seal_slot_q    <= 1'b1;
    end else begin
      ports_enable_q <= aes_ctl_sweep_done && ghash_ctl_sweep_done;
      seal_slot_q    <= !seal_slot_q;
    end
  end

  assign ctl_all_seal_slot = seal_slot_q;

  // ==========================================================================
  // Shared signals
  // ==========================================================================

  logic                        seal_enable;
  logic                        open_enable;
  logic                        zeroize_valid;
  logic      [      CTX_W-1:0] zeroize_ctx;
  logic                        zeroize_busy;
  logic      [  JOB_CTX_W-1:0] zeroize_job_ctx;

  logic                        load_held;
  logic      [      CTX_W-1:0] load_ctx;
  logic                        load_start;
  key_size_e                   load_size;
  logic      [     SALT_W-1:0] load_salt;
  logic      [      SEQ_W-1:0] load_seq;
  logic                        load_done;
  logic                        load_open_only;
  logic                        load_end;
  logic                        mark_valid;
  logic      [      CTX_W-1:0] mark_ctx;
  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [CPL_COUNT_W-1:0] load_older;
  logic      [CPL_COUNT_W-1:0] load_outstanding;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                        cpl_head_valid;
  cpl_t                        cpl_head;
  logic      [CPL_COUNT_W-1:0] cpl_count;
  logic                        cpl_pop;

  assign ctl_all_zeroize_valid = zeroize_valid;
  assign ctl_all_zeroize_ctx   = zeroize_ctx;
  assign zeroize_job_ctx       = JOB_CTX_W'(zeroize_ctx);

  // ==========================================================================
  // Job intake
  // ==========================================================================

  logic                     job_fire;
  logic                     job_mark;
  logic                     seal_push;
  logic                     open_push;
  logic                     seal_room;
  logic                     open_room;
  logic [QUEUE_COUNT_W-1:0] seal_queue_count;
  logic [QUEUE_COUNT_W-1:0] open_queue_count;
  logic [  CPL_COUNT_W-1:0] reserve_count_q;

  // Ready follows the op of the offered job, so a full queue never blocks the
  // other direction.
  assign seal_room = (seal_queue_count < QUEUE_COUNT_W'(QUEUE_DEPTH));
  assign open_room = (open_queue_count < QUEUE_COUNT_W'(QUEUE_DEPTH));
  assign job_ready = ports_enable_q && (reserve_count_q < CPL_COUNT_W'(CPL_DEPTH)) &&
                     ((job_req.op == OP_SEAL) ? seal_room : open_room);

  assign job_fire = job_valid && job_ready;
  assign seal_push = job_fire && (job_req.op == OP_SEAL);
  assign open_push = job_fire && (job_req.op == OP_OPEN);
  assign job_mark = mark_valid && (mark_ctx == job_req.ctx[CTX_W-1:0]);

  // Completion entries reserved from acceptance until the host pops them
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserve_count_q <= '0;
    end else if (job_fire != cpl_pop) begin
      reserve_count_q <= job_fire ? reserve_count_q + 1'b1 : reserve_count_q - 1'b1;
    end
  end

  // ==========================================================================
  // Queues
  // ==========================================================================

  // The op of a queued job is implied by its queue, and an open job has no
  // granule
  /* verilator lint_off UNUSEDSIGNAL */
  job_req_t seal_head;
  job_req_t open_head;
  /* verilator lint_on UNUSEDSIGNAL */

  logic     seal_pop;
  logic     seal_head_valid;
  logic     seal_head_mark;
  logic     seal_head_kill;
  logic     open_pop;
  logic     open_head_valid;
  logic     open_head_mark;
  logic     open_head_kill;

  ade_ctl_jobq u_seal_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(seal_push),
      .push_job  (job_req),
      .push_mark (job_mark),
      .pop       (seal_pop),
      .head_valid(seal_head_valid),
      .head_job  (seal_head),
      .head_mark (seal_head_mark),
      .head_kill (seal_head_kill),
      .kill_valid(zeroize_valid),
      .kill_ctx  (zeroize_job_ctx),
      .mark_clear(load_end),
      .count     (seal_queue_count)
  );

  ade_ctl_jobq u_open_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(open_push),
      .push_job  (job_req),
      .push_mark (job_mark),
      .pop       (open_pop),
      .head_valid(open_head_valid),
      .head_job  (open_head),
      .head_mark (open_head_mark),
      .head_kill (open_head_kill),
      .kill_valid(zeroize_valid),
      .kill_ctx  (zeroize_job_ctx),
      .mark_clear(load_end),
      .count     (open_queue_count)
  );

  // ==========================================================================
  // Context table
  // ==========================================================================

  ctx_state_e              seal_state;
  logic       [SALT_W-1:0] seal_salt;
  logic       [ SEQ_W-1:0] seal_seq;
  gran_e                   seal_floor;
  logic                    seal_take;
  ctx_state_e              open_state;
  logic       [SALT_W-1:0] open_salt;

  logic       [ CTX_W-1:0] window_ctx;
  ctx_state_e              window_state;
  key_size_e               window_size;
  logic       [ SEQ_W-1:0] window_seq;
  gran_e                   window_gran;
  logic                    window_load_pending;
  logic                    gran_write_valid;
  gran_e                   gran_write_value;

  ade_ctl_ctx u_ctx (
      .clk             (clk),
      .rst_n           (rst_n),
      .seal_ctx        (seal_head.ctx[CTX_W-1:0]),
      .seal_state      (seal_state),
      .seal_salt       (seal_salt),
      .seal_seq        (seal_seq),
      .seal_gran       (seal_floor),
      .seal_take       (seal_take),
      .open_ctx        (open_head.ctx[CTX_W-1:0]),
      .open_state      (open_state),
      .open_salt       (open_salt),
      .window_ctx      (window_ctx),
      .window_state    (window_state),
      .window_size     (window_size),
      .window_seq      (window_seq),
      .window_gran     (window_gran),
      .gran_write_valid(gran_write_valid),
      .gran_write_value(gran_write_value),
      .load_ctx        (load_ctx),
      .load_start      (load_start),
      .load_size       (load_size),
      .load_salt       (load_salt),
      .load_seq        (load_seq),
      .load_done       (load_done),
      .load_open_only  (load_open_only),
      .zeroize_valid   (zeroize_valid),
      .zeroize_ctx     (zeroize_ctx)
  );

  assign window_load_pending = load_held && (load_ctx == window_ctx);

  // ==========================================================================
  // Seal dispatch
  // ==========================================================================

  // A killed job skips the state checks, because its context is EMPTY from
  // the zeroize on and it must still end ZEROIZED.
  logic      seal_in_range;
  err_e      seal_err;
  seal_job_t seal_job;
  logic      seal_iv_clear;
  seal_job_t seal_job_q;
  logic      seal_job_valid_q;
  logic      seal_out_kill;

  assign seal_in_range = (seal_head.ctx < JOB_CTX_LIMIT);

  always_comb begin
    if (!seal_in_range || ((seal_state == CTX_EMPTY) && !seal_head_kill)) begin
      seal_err = ERR_NO_KEY;
    end else if ((seal_state == CTX_LOCKED) && !seal_head_kill) begin
      seal_err = ERR_LOCKED;
    end else if (seal_head.len > SEAL_LEN_MAX) begin
      seal_err = ERR_LENGTH;
    end else if (seal_head_kill) begin
      seal_err = ERR_ZEROIZED;
    end else begin
      seal_err = ERR_OK;
    end
  end

  always_comb begin
    seal_job      = '0;
    seal_job.ctx  = seal_head.ctx[CTX_W-1:0];
    seal_job.tag  = seal_head.tag;
    seal_job.len  = seal_head.len[REC_LEN_W-1:0];
    seal_job.gran = gran_max(seal_head.gran, seal_floor);
    seal_job.err  = seal_err;
    if (seal_err == ERR_OK) begin
      seal_job.seq = seal_seq;
      seal_job.iv  = gcm_iv(seal_salt, seal_seq);
    end
  end

  assign seal_pop  = seal_head_valid && !seal_head_mark && seal_enable &&
                     (!seal_job_valid_q || lz4c_ctl_job_ready);
  assign seal_take = seal_pop && (seal_err == ERR_OK);

  assign seal_iv_clear = zeroize_valid && (seal_job_q.ctx == zeroize_ctx);

  // A zeroize of the waiting job's context turns it into a ZEROIZED job
  assign seal_out_kill = seal_job_valid_q && zeroize_valid &&
                         (seal_job_q.ctx == zeroize_ctx) && (seal_job_q.err == ERR_OK);

  always_comb begin
    ctl_lz4c_job = seal_job_q;
    if (seal_out_kill) begin
      ctl_lz4c_job.err = ERR_ZEROIZED;
      ctl_lz4c_job.iv  = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seal_job_valid_q <= 1'b0;
      seal_job_q       <= '0;
    end else begin
      if (seal_pop) begin
        seal_job_valid_q <= 1'b1;
      end else if (lz4c_ctl_job_ready) begin
        seal_job_valid_q <= 1'b0;
      end
      if (seal_pop || seal_out_kill) seal_job_q <= seal_pop ? seal_job : ctl_lz4c_job;

      // The IV carries the context's salt, so a zeroize clears it also in a
      // job that the compressor has already taken.
      if (!seal_pop && seal_iv_clear) seal_job_q.iv <= '0;
    end
  end

  assign ctl_lz4c_job_valid = seal_job_valid_q;

  // ==========================================================================
  // Open dispatch
  // ==========================================================================

  logic      open_in_range;
  logic      open_len_ok;
  err_e      open_err;
  open_job_t open_job;
  open_job_t open_job_q;
  logic      open_job_valid_q;
  logic      open_out_kill;

  // Sealed length 64k + 32 with k from 1 to BUCKET_CODE_MAX
  assign open_in_range = (open_head.ctx < JOB_CTX_LIMIT);
  assign open_len_ok   = (open_head.len[5:0] == 6'd32) &&
                         (open_head.len[15:6] != 10'd0) &&
                         (open_head.len[15:6] <= CODE_MAX);

  always_comb begin
    if (!open_in_range || ((open_state == CTX_EMPTY) && !open_head_kill)) begin
      open_err = ERR_NO_KEY;
    end else if (!open_len_ok) begin
      open_err = ERR_LENGTH;
    end else if (open_head_kill) begin
      open_err = ERR_ZEROIZED;
    end else begin
      open_err = ERR_OK;
    end
  end

  always_comb begin
    open_job            = '0;
    open_job.ctx        = open_head.ctx[CTX_W-1:0];
    open_job.tag        = open_head.tag;
    open_job.sealed_len = open_head.len;
    open_job.err        = open_err;
    if (open_err == ERR_OK) open_job.salt = open_salt;
  end

  assign open_pop = open_head_valid && !open_head_mark && open_enable &&
                    (!open_job_valid_q || obuf_ctl_job_ready);

  assign open_out_kill = open_job_valid_q && zeroize_valid &&
                         (open_job_q.ctx == zeroize_ctx) && (open_job_q.err == ERR_OK);

  always_comb begin
    ctl_obuf_job = open_job_q;
    if (open_out_kill) ctl_obuf_job.err = ERR_ZEROIZED;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_job_valid_q <= 1'b0;
      open_job_q       <= '0;
    end else begin
      if (open_pop) begin
        open_job_valid_q <= 1'b1;
      end else if (obuf_ctl_job_ready) begin
        open_job_valid_q <= 1'b0;
      end
      if (open_pop || open_out_kill) open_job_q <= open_pop ? open_job : ctl_obuf_job;
    end
  end

  assign ctl_obuf_job_valid = open_job_valid_q;

  // ==========================================================================
  // Key load
  // ==========================================================================

  ade_ctl_key u_key (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ports_enable        (ports_enable_q),
      .key_valid           (key_valid),
      .key_ready           (key_ready),
      .key_load            (key_load),
      .job_fire            (job_fire),
      .job_ctx             (job_req.ctx[CTX_W-1:0]),
      .cpl_seal_valid      (pack_ctl_cpl_valid),
      .cpl_seal_ctx        (pack_ctl_cpl.ctx),
      .cpl_open_valid      (lz4d_ctl_cpl_valid),
      .cpl_open_ctx        (lz4d_ctl_cpl.ctx),
      .zeroize_valid       (zeroize_valid),
      .zeroize_ctx         (zeroize_ctx),
      .zeroize_busy        (zeroize_busy),
      .ctl_aes_key_valid   (ctl_aes_key_valid),
      .aes_ctl_key_ready   (aes_ctl_key_ready),
      .ctl_aes_key         (ctl_aes_key),
      .ghash_ctl_setup_done(ghash_ctl_setup_done),
      .load_held           (load_held),
      .load_ctx            (load_ctx),
      .load_start          (load_start),
      .load_size           (load_size),
      .load_salt           (load_salt),
      .load_seq            (load_seq),
      .load_done           (load_done),
      .load_open_only      (load_open_only),
      .load_end            (load_end),
      .mark_valid          (mark_valid),
      .mark_ctx            (mark_ctx),
      .load_older          (load_older),
      .load_outstanding    (load_outstanding)
  );

  // ==========================================================================
  // Completions
  // ==========================================================================

  // The units carry CTX_W context bits, so the full job context of each
  // outstanding job waits here, in job order per direction, for its completion.
  logic [JOB_CTX_W-1:0] seal_cpl_ctx;
  logic [JOB_CTX_W-1:0] open_cpl_ctx;
  logic [JOB_CTX_W-1:0] cpl_head_ctx;

  /* verilator lint_off PINCONNECTEMPTY */
  ade_fifo #(
      .WIDTH(JOB_CTX_W),
      .DEPTH(CPL_DEPTH)
  ) u_seal_ctx_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (seal_push),
      .in_ready (),
      .in_data  (job_req.ctx),
      .out_valid(),
      .out_ready(pack_ctl_cpl_valid),
      .out_data (seal_cpl_ctx),
      .count    ()
  );

  ade_fifo #(
      .WIDTH(JOB_CTX_W),
      .DEPTH(CPL_DEPTH)
  ) u_open_ctx_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (open_push),
      .in_ready (),
      .in_data  (job_req.ctx),
      .out_valid(),
      .out_ready(lz4d_ctl_cpl_valid),
      .out_data (open_cpl_ctx),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // The seal completion takes the first free slot when both arrive together
  localparam int CPL_ENTRY_W = JOB_CTX_W + $bits(cpl_t);

  logic [            1:0][CPL_ENTRY_W-1:0] cpl_push_data;
  logic [CPL_ENTRY_W-1:0]                  cpl_head_entry;

  assign cpl_push_data = {{open_cpl_ctx, lz4d_ctl_cpl}, {seal_cpl_ctx, pack_ctl_cpl}};
  assign {cpl_head_ctx, cpl_head} = cpl_head_entry;

  ade_cplq #(
      .WIDTH (CPL_ENTRY_W),
      .DEPTH (CPL_DEPTH),
      .PUSHES(2)
  ) u_cpl_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid({lz4d_ctl_cpl_valid, pack_ctl_cpl_valid}),
      .push_data (cpl_push_data),
      .pop       (cpl_pop),
      .head_valid(cpl_head_valid),
      .head      (cpl_head_entry),
      .count     (cpl_count)
  );

  // ==========================================================================
  // Registers
  // ==========================================================================

  ade_ctl_regs u_regs (
      .clk                (clk),
      .rst_n              (rst_n),
      .ports_enable       (ports_enable_q),
      .s_axil_awaddr      (s_axil_awaddr),
      .s_axil_awvalid     (s_axil_awvalid),
      .s_axil_awready     (s_axil_awready),
      .s_axil_wdata       (s_axil_wdata),
      .s_axil_wstrb       (s_axil_wstrb),
      .s_axil_wvalid      (s_axil_wvalid),
      .s_axil_wready      (s_axil_wready),
      .s_axil_bresp       (s_axil_bresp),
      .s_axil_bvalid      (s_axil_bvalid),
      .s_axil_bready      (s_axil_bready),
      .s_axil_araddr      (s_axil_araddr),
      .s_axil_arvalid     (s_axil_arvalid),
      .s_axil_arready     (s_axil_arready),
      .s_axil_rdata       (s_axil_rdata),
      .s_axil_rresp       (s_axil_rresp),
      .s_axil_rvalid      (s_axil_rvalid),
      .s_axil_rready      (s_axil_rready),
      .seal_enable        (seal_enable),
      .open_enable        (open_enable),
      .irq                (irq),
      .key_busy           (load_held),
      .seal_queue_count   (seal_queue_count),
      .open_queue_count   (open_queue_count),
      .setup_done         (ghash_ctl_setup_done),
      .cpl_seal_valid     (pack_ctl_cpl_valid),
      .cpl_seal_err       (pack_ctl_cpl.err),
      .cpl_open_valid     (lz4d_ctl_cpl_valid),
      .cpl_open_err       (lz4d_ctl_cpl.err),
      .cpl_head_valid     (cpl_head_valid),
      .cpl_head           (cpl_head),
      .cpl_head_ctx       (cpl_head_ctx),
      .cpl_count          (cpl_count),
      .cpl_pop            (cpl_pop),
      .window_ctx         (window_ctx),
      .window_state       (window_state),
      .window_size        (window_size),
      .window_seq         (window_seq),
      .window_gran        (window_gran),
      .window_load_pending(window_load_pending),
      .gran_write_valid   (gran_write_valid),
      .gran_write_value   (gran_write_value),
      .zeroize_valid      (zeroize_valid),
      .zeroize_ctx        (zeroize_ctx),
      .zeroize_busy       (zeroize_busy)
  );

endmodule
