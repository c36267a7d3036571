// ============================================================================
// ade_mec_ctl.sv : memory-encryption controller control unit
// ============================================================================

module ade_mec_ctl
  import ade_mec_pkg::*;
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

    // Key port
    input  logic             key_valid,
    output logic             key_ready,
    input  logic [      1:0] key_sel,
    input  logic             key_256,
    input  logic [KEY_W-1:0] key_data,

    output logic irq,

    // Control broadcast
    output mec_state_e ctl_state,
    output mec_cfg_t   ctl_cfg,
    output logic       ctl_zeroize,

    // Round keys and powers of H
    output logic        ctl_xts_rk_write_valid,
    output rk_write_t   ctl_xts_rk_write,
    output logic        ctl_xts_key_256,
    output logic        ctl_mac_hpow_write_valid,
    output hpow_write_t ctl_mac_hpow_write,

    // Tree engines
    output logic ctl_tree_init_start,
    input  logic tree_ctl_init_done,
    output logic ctl_tree_flush_start,
    input  logic tree_ctl_flush_done,

    // Zeroize acknowledgements
    input logic xts_ctl_zeroized,
    input logic mac_ctl_zeroized,
    input logic req_ctl_zeroized,
    input logic tree_ctl_zeroized,
    input logic mem_ctl_idle,

    // Errors and traffic
    input logic       host_ctl_err_valid,
    input err_event_t host_ctl_err,
    input logic       host_ctl_decerr,
    input logic       req_ctl_err_valid,
    input err_event_t req_ctl_err,
    input logic       tree_ctl_err_valid,
    input err_event_t tree_ctl_err,
    input logic       host_ctl_read_done,
    input logic       host_ctl_write_done,
    input logic       tree_ctl_walk,
    input logic       tree_ctl_writeback,
    input logic       tree_ctl_hit
);

  // ==========================================================================
  // Reset release
  // ==========================================================================

  // Every ready stays low for a cycle after the reset ends
  logic ports_enable_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ports_enable_q <= 1'b0;
    end else begin
      ports_enable_q <= 1'b1;
    end
  end

  // ==========================================================================
  // Commands and lock causes
  // ==========================================================================

  mec_state_e state_q;
  logic       zeroize_q;
  logic       zeroize_done_q;
  mec_cfg_t   cfg;

  logic       cmd_init;
  logic       cmd_flush;
  logic       cmd_zeroize;

  logic       open;
  logic       zeroize_start;
  logic       hold;
  logic       lock_cause;
  logic       lock_now;
  logic       flush_go;
  logic       init_request;
  logic       init_accept;
  logic       init_finish;
  logic       setup_abort;
  logic       keys_release;
  logic       init_done;
  logic       flush_done;

  function automatic logic locks(logic valid, err_code_e code, logic lock_on_fail);
    logic mac_fail;
    mac_fail = (code == ERR_DATA_MAC) || (code == ERR_NODE_MAC);
    return valid && ((code == ERR_PARENT) || (code == ERR_MEM_WRITE) || (lock_on_fail && mac_fail));
  endfunction

  // Key writes, configuration writes and INIT act only while STATE reads
  // OFF with no zeroize in progress.
  assign open = (state_q == ST_OFF) && !zeroize_q;

  // A zeroize freezes the state from the cycle its command takes effect, and
  // INIT and FLUSH in the same command are ignored.
  assign zeroize_start = cmd_zeroize && !zeroize_q;
  assign hold = zeroize_q || cmd_zeroize;

  logic host_locks;
  logic req_locks;
  logic tree_locks;

  assign host_locks = locks(host_ctl_err_valid, host_ctl_err.code, cfg.lock_on_fail);
  assign req_locks = locks(req_ctl_err_valid, req_ctl_err.code, cfg.lock_on_fail);
  assign tree_locks = locks(tree_ctl_err_valid, tree_ctl_err.code, cfg.lock_on_fail);
  assign lock_cause = host_locks || req_locks || tree_locks;

  assign lock_now = !hold && lock_cause &&
                    ((state_q == ST_INIT) || (state_q == ST_READY) || (state_q == ST_FLUSH));

  // Secrets are wiped a cycle after the zeroize command, from a register, so
  // the command decode and the lock causes drive no wide clear. A lock during
  // INIT ends the key setup as a zeroize does.
  logic wipe_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wipe_q <= 1'b0;
    end else begin
      wipe_q <= zeroize_start;
    end
  end

  assign setup_abort = wipe_q || (state_q == ST_LOCKED);
  assign keys_release = setup_abort || init_finish;

  assign init_request = cmd_init && !cmd_zeroize;
  assign flush_go = cmd_flush && !hold && !lock_now && (state_q == ST_READY);
  assign init_done = tree_ctl_init_done && !hold && !lock_now && (state_q == ST_INIT);
  assign flush_done = tree_ctl_flush_done && !hold && !lock_now && (state_q == ST_FLUSH);

  // ==========================================================================
  // Block state
  // ==========================================================================

  logic zeroize_acks;
  logic zeroize_done_set;
  logic zeroize_end;

  // The unit's own secrets are gone once the wipe register has acted
  assign zeroize_acks = xts_ctl_zeroized && mac_ctl_zeroized && req_ctl_zeroized &&
                        tree_ctl_zeroized;
  assign zeroize_done_set = zeroize_q && !wipe_q && !zeroize_done_q && zeroize_acks;
  assign zeroize_end = zeroize_q && (zeroize_done_q || zeroize_done_set) && mem_ctl_idle;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_OFF;
    end else if (zeroize_end) begin
      state_q <= ST_OFF;
    end else if (!hold) begin
      if (lock_now) state_q <= ST_LOCKED;
      else if (init_accept) state_q <= ST_INIT;
      else if (init_done || flush_done) state_q <= ST_READY;
      else if (flush_go) state_q <= ST_FLUSH;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zeroize_q      <= 1'b0;
      zeroize_done_q <= 1'b0;
    end else if (zeroize_end) begin
      zeroize_q      <= 1'b0;
      zeroize_done_q <= 1'b0;
    end else begin
      if (zeroize_start) zeroize_q <= 1'b1;
      if (zeroize_done_set) zeroize_done_q <= 1'b1;
    end
  end

  // Engine starts, one cycle after the decision
  logic init_start_q;
  logic flush_start_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_start_q  <= 1'b0;
      flush_start_q <= 1'b0;
    end else begin
      init_start_q  <= init_finish && !hold && (state_q == ST_INIT);
      flush_start_q <= flush_go;
    end
  end

  // ==========================================================================
  // Keys and INIT admission
  // ==========================================================================

  logic [KEY_W-1:0] k1;
  logic [KEY_W-1:0] k2;
  logic [KEY_W-1:0] k3;
  logic [BLK_W-1:0] nonce;
  logic             keys_256;
  logic [      3:0] loaded;
  logic [      1:0] key_errors;

  ade_mec_ctl_keys u_keys (
      .clk         (clk),
      .rst_n       (rst_n),
      .ports_enable(ports_enable_q),
      .key_valid   (key_valid),
      .key_ready   (key_ready),
      .key_sel     (key_sel),
      .key_256     (key_256),
      .key_data    (key_data),
      .open        (open),
      .clear       (zeroize_start),
      .wipe        (keys_release),
      .data_base   (cfg.data_base),
      .meta_base   (cfg.meta_base),
      .lines_log   (cfg.lines_log),
      .init_request(init_request),
      .init_accept (init_accept),
      .k1          (k1),
      .k2          (k2),
      .k3          (k3),
      .nonce       (nonce),
      .keys_256    (keys_256),
      .loaded      (loaded),
      .key_errors  (key_errors)
  );

  // ==========================================================================
  // INIT key setup
  // ==========================================================================

  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic init_busy;
  /* verilator lint_on UNUSEDSIGNAL */

  // Setup writes leave only in INIT with no zeroize, so none lands after a
  // unit has cleared its keys.
  logic setup_live;
  logic init_rk_valid;
  logic init_hpow_valid;

  assign setup_live = (state_q == ST_INIT) && !zeroize_q;

  ade_mec_ctl_init u_init (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear           (setup_abort),
      .start           (init_accept),
      .keys_256        (keys_256),
      .k1              (k1),
      .k2              (k2),
      .k3              (k3),
      .nonce           (nonce),
      .rk_write_valid  (init_rk_valid),
      .rk_write        (ctl_xts_rk_write),
      .hpow_write_valid(init_hpow_valid),
      .hpow_write      (ctl_mac_hpow_write),
      .busy            (init_busy),
      .finish          (init_finish)
  );

  // ==========================================================================
  // Registers
  // ==========================================================================

  ade_mec_ctl_regs u_regs (
      .clk           (clk),
      .rst_n         (rst_n),
      .ports_enable  (ports_enable_q),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .cfg_open      (open),
      .cfg           (cfg),
      .cmd_init      (cmd_init),
      .cmd_flush     (cmd_flush),
      .cmd_zeroize   (cmd_zeroize),
      .state         (state_q),
      .zeroize_active(zeroize_q),
      .loaded        (loaded),
      .keys_256      (keys_256),
      .init_done     (init_done),
      .flush_done    (flush_done),
      .zeroize_done  (zeroize_done_set),
      .locked        (lock_now),
      .host_err_valid(host_ctl_err_valid),
      .host_err      (host_ctl_err),
      .host_decerr   (host_ctl_decerr),
      .req_err_valid (req_ctl_err_valid),
      .req_err       (req_ctl_err),
      .tree_err_valid(tree_ctl_err_valid),
      .tree_err      (tree_ctl_err),
      .key_errors    (key_errors),
      .traffic_clear (init_accept),
      .read_done     (host_ctl_read_done),
      .write_done    (host_ctl_write_done),
      .walk          (tree_ctl_walk),
      .writeback     (tree_ctl_writeback),
      .hit           (tree_ctl_hit),
      .irq           (irq)
  );

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign ctl_xts_rk_write_valid   = init_rk_valid && setup_live;
  assign ctl_mac_hpow_write_valid = init_hpow_valid && setup_live;

  assign ctl_state                = state_q;
  assign ctl_cfg                  = cfg;
  assign ctl_zeroize              = zeroize_q;
  assign ctl_xts_key_256          = keys_256;
  assign ctl_tree_init_start      = init_start_q;
  assign ctl_tree_flush_start     = flush_start_q;

endmodule
