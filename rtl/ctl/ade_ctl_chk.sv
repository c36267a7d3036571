// ============================================================================
// ade_ctl_chk.sv : assertions for job and context control
// ============================================================================

module ade_ctl_chk
  import ade_pkg::*;
#(
    parameter int QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1),
    parameter int CPL_COUNT_W   = $clog2(CPL_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // Ports
    input logic                        job_valid,
    input logic                        job_ready,
    // Only the op, context and tag of a job are tracked
    /* verilator lint_off UNUSEDSIGNAL */
    input job_req_t                    job_req,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                        key_ready,
    input logic                        s_axil_awready,
    input logic                        s_axil_wready,
    input logic                        s_axil_arready,
    input logic                        s_axil_bvalid,
    input logic                        s_axil_bready,
    input logic      [            1:0] s_axil_bresp,
    input logic                        s_axil_rvalid,
    input logic                        s_axil_rready,
    input logic      [AXIL_DATA_W-1:0] s_axil_rdata,
    input logic      [            1:0] s_axil_rresp,
    input logic                        ctl_all_seal_slot,
    input logic                        ctl_all_zeroize_valid,
    input logic      [      CTX_W-1:0] ctl_all_zeroize_ctx,
    input logic                        ctl_lz4c_job_valid,
    input logic                        lz4c_ctl_job_ready,
    input seal_job_t                   ctl_lz4c_job,
    input logic                        ctl_obuf_job_valid,
    input logic                        obuf_ctl_job_ready,
    input open_job_t                   ctl_obuf_job,
    input logic                        ctl_aes_key_valid,
    input logic                        aes_ctl_key_ready,
    input aes_key_t                    ctl_aes_key,
    input logic                        aes_ctl_sweep_done,
    input logic                        ghash_ctl_sweep_done,
    input logic                        pack_ctl_cpl_valid,
    input cpl_t                        pack_ctl_cpl,
    input logic                        lz4d_ctl_cpl_valid,
    input cpl_t                        lz4d_ctl_cpl,

    // Internal
    input logic                           seal_push,
    input logic                           seal_pop,
    input logic                           seal_head_mark,
    input logic       [QUEUE_COUNT_W-1:0] seal_queue_count,
    input logic                           open_push,
    input logic                           open_pop,
    input logic                           open_head_mark,
    input logic       [QUEUE_COUNT_W-1:0] open_queue_count,
    input logic       [  CPL_COUNT_W-1:0] cpl_count,
    input logic                           cpl_pop,
    input cpl_t                           cpl_head,
    input logic       [  CPL_COUNT_W-1:0] reserve_count_q,
    input logic                           load_held,
    input ctx_state_e                     seal_state,
    input logic                           seal_in_range,
    input ctx_state_e                     open_state,
    input logic                           open_in_range,
    input logic       [  CPL_COUNT_W-1:0] load_older,
    input logic       [  CPL_COUNT_W-1:0] load_outstanding
);

  localparam int SHADOW_DEPTH = 16;
  localparam int SHADOW_PTR_W = $clog2(SHADOW_DEPTH);

  // ==========================================================================
  // Observed events
  // ==========================================================================

  logic             job_fire;
  logic [      1:0] accept;
  logic [      1:0] dispatch;
  logic [      1:0] complete;
  logic [      1:0] dispatch_waiting;
  logic [CTX_W-1:0] dispatch_ctx     [2];
  logic [      7:0] dispatch_tag     [2];
  err_e             dispatch_err     [2];
  logic [      4:0] held_count       [2];

  assign job_fire            = job_valid && job_ready;
  assign accept[0]           = job_fire && (job_req.op == OP_SEAL);
  assign accept[1]           = job_fire && (job_req.op == OP_OPEN);
  assign dispatch[0]         = ctl_lz4c_job_valid && lz4c_ctl_job_ready;
  assign dispatch[1]         = ctl_obuf_job_valid && obuf_ctl_job_ready;
  assign complete[0]         = pack_ctl_cpl_valid;
  assign complete[1]         = lz4d_ctl_cpl_valid;

  assign dispatch_waiting[0] = ctl_lz4c_job_valid;
  assign dispatch_waiting[1] = ctl_obuf_job_valid;
  assign dispatch_ctx[0]     = ctl_lz4c_job.ctx;
  assign dispatch_ctx[1]     = ctl_obuf_job.ctx;
  assign dispatch_tag[0]     = ctl_lz4c_job.tag;
  assign dispatch_tag[1]     = ctl_obuf_job.tag;
  assign dispatch_err[0]     = ctl_lz4c_job.err;
  assign dispatch_err[1]     = ctl_obuf_job.err;
  assign held_count[0]       = 5'(seal_queue_count) + 5'(ctl_lz4c_job_valid);
  assign held_count[1]       = 5'(open_queue_count) + 5'(ctl_obuf_job_valid);

  // ==========================================================================
  // Shadow job order per direction
  // ==========================================================================

  // Jobs are tracked from acceptance to dispatch with their own kill bit, so
  // the checks do not rely on the marks kept by the design.
  for (genvar d = 0; d < 2; d++) begin : g_dir
    logic [   JOB_CTX_W-1:0] ctx_q     [SHADOW_DEPTH];
    logic [             7:0] tag_q     [SHADOW_DEPTH];
    logic [SHADOW_DEPTH-1:0] kill_q;
    logic [SHADOW_PTR_W-1:0] rd_ptr_q;
    logic [SHADOW_PTR_W-1:0] wr_ptr_q;
    logic [             4:0] count_q;
    logic [            31:0] running_q;
    logic                    head_kill;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        kill_q    <= '0;
        rd_ptr_q  <= '0;
        wr_ptr_q  <= '0;
        count_q   <= '0;
        running_q <= '0;
      end else begin
        for (int i = 0; i < SHADOW_DEPTH; i++) begin
          if (ctl_all_zeroize_valid && (ctx_q[i] == JOB_CTX_W'(ctl_all_zeroize_ctx))) begin
            kill_q[i] <= 1'b1;
          end
        end
        if (accept[d]) begin
          ctx_q[wr_ptr_q]  <= job_req.ctx;
          tag_q[wr_ptr_q]  <= job_req.tag;
          kill_q[wr_ptr_q] <= 1'b0;
          wr_ptr_q         <= wr_ptr_q + 1'b1;
        end
        if (dispatch[d]) rd_ptr_q <= rd_ptr_q + 1'b1;
        count_q   <= count_q + 5'(accept[d]) - 5'(dispatch[d]);
        running_q <= running_q + 32'(dispatch[d]) - 32'(complete[d]);
      end
    end

    assign head_kill = kill_q[rd_ptr_q] ||
                       (ctl_all_zeroize_valid &&
                        (ctx_q[rd_ptr_q] == JOB_CTX_W'(ctl_all_zeroize_ctx)));

    // Every accepted job is dispatched once, in order
    a_conserve :
    assert property (@(posedge clk) disable iff (!rst_n) count_q == held_count[d]);

    a_order :
    assert property (@(posedge clk) disable iff (!rst_n)
      dispatch[d] |-> (count_q != 0) && (dispatch_tag[d] == tag_q[rd_ptr_q]) &&
                      (dispatch_ctx[d] == ctx_q[rd_ptr_q][CTX_W-1:0]));

    // A killed job never leaves with OK
    a_killed :
    assert property (@(posedge clk) disable iff (!rst_n)
      dispatch[d] && head_kill |-> dispatch_err[d] != ERR_OK);

    // No completion without a dispatched job
    a_complete :
    assert property (@(posedge clk) disable iff (!rst_n) complete[d] |-> running_q != 0);

    // A waiting dispatch keeps its valid
    a_dispatch_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
      dispatch_waiting[d] && !dispatch[d] |=> dispatch_waiting[d]);
  end

  // ==========================================================================
  // Queues
  // ==========================================================================

  a_seal_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    seal_push |-> seal_queue_count < QUEUE_COUNT_W'(QUEUE_DEPTH));

  a_seal_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) seal_pop |-> seal_queue_count != '0);

  a_open_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    open_push |-> open_queue_count < QUEUE_COUNT_W'(QUEUE_DEPTH));

  a_open_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) open_pop |-> open_queue_count != '0);

  // Marked jobs wait for the end of the load
  a_seal_mark :
  assert property (@(posedge clk) disable iff (!rst_n) seal_pop |-> !seal_head_mark);

  a_open_mark :
  assert property (@(posedge clk) disable iff (!rst_n) open_pop |-> !open_head_mark);

  // ==========================================================================
  // Completion reservations
  // ==========================================================================

  logic [31:0] unfinished_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unfinished_q <= '0;
    end else begin
      unfinished_q <= unfinished_q + 32'(job_fire) - 32'(pack_ctl_cpl_valid) -
                      32'(lz4d_ctl_cpl_valid);
    end
  end

  a_reserve_sum :
  assert property (@(posedge clk) disable iff (!rst_n)
    32'(reserve_count_q) == unfinished_q + 32'(cpl_count));

  a_reserve_bound :
  assert property (@(posedge clk) disable iff (!rst_n) reserve_count_q <= CPL_COUNT_W'(CPL_DEPTH));

  a_cpl_no_drop :
  assert property (@(posedge clk) disable iff (!rst_n)
    pack_ctl_cpl_valid || lz4d_ctl_cpl_valid |->
      6'(cpl_count) + 6'(pack_ctl_cpl_valid) + 6'(lz4d_ctl_cpl_valid) <= 6'(CPL_DEPTH));

  a_cpl_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_pop |-> cpl_count != '0);

  // ==========================================================================
  // Key load
  // ==========================================================================

  a_key_zero :
  assert property (@(posedge clk) disable iff (!rst_n) !ctl_aes_key_valid |-> ctl_aes_key == '0);

  // Jobs of a context in setup are all marked, so dispatch never sees LOADING
  a_seal_not_loading :
  assert property (@(posedge clk) disable iff (!rst_n)
    seal_pop && seal_in_range |-> seal_state != CTX_LOADING);

  a_open_not_loading :
  assert property (@(posedge clk) disable iff (!rst_n)
    open_pop && open_in_range |-> open_state != CTX_LOADING);

  a_older :
  assert property (@(posedge clk) disable iff (!rst_n)
    load_held |-> load_older <= load_outstanding);

  // ==========================================================================
  // Readiness after the sweep
  // ==========================================================================

  logic sweep_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_done_q <= 1'b0;
    end else begin
      sweep_done_q <= aes_ctl_sweep_done && ghash_ctl_sweep_done;
    end
  end

  a_job_ready_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) job_ready |-> sweep_done_q);

  a_key_ready_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) key_ready |-> sweep_done_q);

  a_axil_ready_sweep :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_awready || s_axil_wready || s_axil_arready |-> sweep_done_q);

  // ==========================================================================
  // Handshake stability
  // ==========================================================================

  // Only the error code of a waiting job may change, and only to ZEROIZED. A
  // seal job's IV may then also clear.
  function automatic seal_job_t seal_fields(seal_job_t job);
    seal_job_t fields;
    fields     = job;
    fields.err = ERR_OK;
    fields.iv  = '0;
    return fields;
  endfunction

  function automatic open_job_t open_fields(open_job_t job);
    open_job_t fields;
    fields     = job;
    fields.err = ERR_OK;
    return fields;
  endfunction

  a_seal_job_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctl_lz4c_job_valid && !lz4c_ctl_job_ready |=>
      $stable(
      seal_fields(ctl_lz4c_job)
  ) && ($stable(
      ctl_lz4c_job.err
  ) || (ctl_lz4c_job.err == ERR_ZEROIZED)) && ($stable(
      ctl_lz4c_job.iv
  ) || ((ctl_lz4c_job.err == ERR_ZEROIZED) && (ctl_lz4c_job.iv == '0))));

  a_open_job_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctl_obuf_job_valid && !obuf_ctl_job_ready |=>
      $stable(
      open_fields(ctl_obuf_job)
  ) && ($stable(
      ctl_obuf_job.err
  ) || (ctl_obuf_job.err == ERR_ZEROIZED)));

  // A waiting key is withdrawn only by a zeroize of its context
  a_key_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctl_aes_key_valid && !aes_ctl_key_ready |=>
      ctl_aes_key_valid ||
      (ctl_all_zeroize_valid && (ctl_all_zeroize_ctx == $past(
      ctl_aes_key.ctx
  ))));

  a_key_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctl_aes_key_valid && !aes_ctl_key_ready |=> !ctl_aes_key_valid || $stable(
      ctl_aes_key
  ));

  a_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ));

  a_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_rvalid && !s_axil_rready |=>
      s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ));

  a_b_okay :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid |-> s_axil_bresp == 2'b00);

  a_r_okay :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> s_axil_rresp == 2'b00);

  // ==========================================================================
  // Slot phase
  // ==========================================================================

  a_slot_toggle :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> ctl_all_seal_slot != $past(
      ctl_all_seal_slot
  ));

  // ==========================================================================
  // Completion order
  // ==========================================================================

  // A shadow of the completion queue: every pop shows the oldest push, and a
  // seal completion is pushed ahead of an open one in the same cycle.
  localparam int CPL_PTR_W = $clog2(CPL_DEPTH);

  cpl_t                 cpl_shadow_q    [CPL_DEPTH];
  logic [CPL_PTR_W-1:0] cpl_shadow_rd_q;
  logic [CPL_PTR_W-1:0] cpl_shadow_wr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_shadow_rd_q <= '0;
      cpl_shadow_wr_q <= '0;
    end else begin
      if (pack_ctl_cpl_valid) cpl_shadow_q[cpl_shadow_wr_q] <= pack_ctl_cpl;
      if (lz4d_ctl_cpl_valid) begin
        cpl_shadow_q[cpl_shadow_wr_q+CPL_PTR_W'(pack_ctl_cpl_valid)] <= lz4d_ctl_cpl;
      end
      cpl_shadow_wr_q <= cpl_shadow_wr_q + CPL_PTR_W'(pack_ctl_cpl_valid) +
                         CPL_PTR_W'(lz4d_ctl_cpl_valid);
      if (cpl_pop) cpl_shadow_rd_q <= cpl_shadow_rd_q + 1'b1;
    end
  end

  a_cpl_order :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    cpl_pop |-> cpl_head == cpl_shadow_q[cpl_shadow_rd_q]);

endmodule

bind ade_ctl ade_ctl_chk u_chk (.*);
