// ============================================================================
// ade_mec_ctl_chk.sv : control unit assertions
// ============================================================================

// The reset that disables the assertions is the design's asynchronous reset
/* verilator lint_off SYNCASYNCNET */

module ade_mec_ctl_chk
  import ade_mec_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Ports
    input logic        s_axil_awready,
    input logic        s_axil_wready,
    input logic        s_axil_arready,
    input logic        key_valid,
    input logic        key_ready,
    input mec_state_e  ctl_state,
    input mec_cfg_t    ctl_cfg,
    input logic        ctl_zeroize,
    input logic        ctl_xts_rk_write_valid,
    // Only the selects and rounds of the setup writes are checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input rk_write_t   ctl_xts_rk_write,
    input hpow_write_t ctl_mac_hpow_write,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        ctl_xts_key_256,
    input logic        ctl_mac_hpow_write_valid,
    input logic        ctl_tree_init_start,
    input logic        tree_ctl_init_done,
    input logic        ctl_tree_flush_start,
    input logic        tree_ctl_flush_done,
    input logic        xts_ctl_zeroized,
    input logic        mac_ctl_zeroized,
    input logic        req_ctl_zeroized,
    input logic        tree_ctl_zeroized,
    input logic        host_ctl_err_valid,
    input logic        req_ctl_err_valid,
    input logic        tree_ctl_err_valid,
    // Only the codes of the error events are checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input err_event_t  host_ctl_err,
    input err_event_t  req_ctl_err,
    input err_event_t  tree_ctl_err,
    /* verilator lint_on UNUSEDSIGNAL */

    // Internal
    input logic                   ports_enable_q,
    input mec_state_e             state_q,
    input logic                   zeroize_q,
    input logic                   zeroize_done_q,
    input logic                   zeroize_start,
    input logic                   zeroize_done_set,
    input logic                   zeroize_end,
    input logic                   hold,
    input logic                   open,
    input logic                   cmd_zeroize,
    input logic                   lock_now,
    input logic                   init_request,
    input logic                   init_accept,
    input logic                   init_finish,
    input logic                   init_busy,
    input logic                   flush_go,
    input logic       [KEY_W-1:0] k1,
    input logic       [KEY_W-1:0] k2,
    input logic       [KEY_W-1:0] k3,
    input logic       [BLK_W-1:0] nonce,
    input logic       [      3:0] loaded,
    input logic       [      1:0] key_errors
);

  localparam int AGE_W = $clog2(ZEROIZE_CYCLES + 1);

  function automatic logic step_allowed(mec_state_e from, mec_state_e to);
    case (from)
      ST_OFF:    return to == ST_INIT;
      ST_INIT:   return (to == ST_READY) || (to == ST_LOCKED) || (to == ST_OFF);
      ST_READY:  return (to == ST_FLUSH) || (to == ST_LOCKED) || (to == ST_OFF);
      ST_FLUSH:  return (to == ST_READY) || (to == ST_LOCKED) || (to == ST_OFF);
      ST_LOCKED: return to == ST_OFF;
      default:   return 1'b0;
    endcase
  endfunction

  // ==========================================================================
  // Reset and ports
  // ==========================================================================

  a_closed_in_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
    !ports_enable_q |-> !key_ready && !s_axil_awready && !s_axil_wready && !s_axil_arready);

  a_key_always_ready :
  assert property (@(posedge clk) disable iff (!rst_n) ports_enable_q |-> key_ready);

  // ==========================================================================
  // Block state
  // ==========================================================================

  a_state_known :
  assert property (@(posedge clk) disable iff (!rst_n)
    (state_q inside {ST_OFF, ST_INIT, ST_READY, ST_FLUSH, ST_LOCKED}) && (ctl_state == state_q));

  a_state_step :
  assert property (@(posedge clk) disable iff (!rst_n) (state_q != $past(
      state_q
  )) |-> step_allowed(
      $past(state_q), state_q
  ));

  a_off_by_zeroize :
  assert property (@(posedge clk) disable iff (!rst_n) (state_q == ST_OFF) && ($past(
      state_q
  ) != ST_OFF) |-> $past(
      zeroize_end
  ));

  a_init_by_accept :
  assert property (@(posedge clk) disable iff (!rst_n) (state_q == ST_INIT) && ($past(
      state_q
  ) != ST_INIT) |-> $past(
      init_accept
  ));

  a_cfg_stable :
  assert property (@(posedge clk) disable iff (!rst_n) !$stable(ctl_cfg) |-> $past(open));

  a_lock_taken :
  assert property (@(posedge clk) disable iff (!rst_n) lock_now |=> state_q == ST_LOCKED);

  // Every lock cause in a live state locks, unless a zeroize holds the state
  a_lock_causes :
  assert property (@(posedge clk) disable iff (!rst_n)
    !hold && (state_q inside {ST_INIT, ST_READY, ST_FLUSH}) &&
      ((tree_ctl_err_valid && (tree_ctl_err.code inside {ERR_PARENT, ERR_MEM_WRITE})) ||
       (req_ctl_err_valid && (req_ctl_err.code == ERR_MEM_WRITE)) ||
       (ctl_cfg.lock_on_fail && req_ctl_err_valid && (req_ctl_err.code == ERR_DATA_MAC)) ||
       (ctl_cfg.lock_on_fail && tree_ctl_err_valid && (tree_ctl_err.code == ERR_NODE_MAC)))
    |=> state_q == ST_LOCKED);

  a_flush_start :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctl_tree_flush_start |-> (state_q == ST_FLUSH) && $past(
      flush_go
  ));

  a_init_start :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctl_tree_init_start |-> (state_q == ST_INIT) && !init_busy);

  // ==========================================================================
  // INIT admission
  // ==========================================================================

  a_init_only_open :
  assert property (@(posedge clk) disable iff (!rst_n)
    init_accept |-> init_request && open && !cmd_zeroize);

  // The area sums of the INIT check lag the configuration by a cycle, which
  // the register port's gap between two writes covers.
  a_cfg_settled :
  assert property (@(posedge clk) disable iff (!rst_n) !$stable(ctl_cfg) |-> !init_request);

  a_init_clears_marks :
  assert property (@(posedge clk) disable iff (!rst_n) init_accept |=> loaded == 4'h0);

  a_init_refusal_logged :
  assert property (@(posedge clk) disable iff (!rst_n)
    init_request && !init_accept |=> key_errors != 2'd0);

  a_setup_in_init :
  assert property (@(posedge clk) disable iff (!rst_n)
    (ctl_xts_rk_write_valid || ctl_mac_hpow_write_valid) |-> (state_q == ST_INIT) && !zeroize_q);

  a_setup_busy_in_init :
  assert property (@(posedge clk) disable iff (!rst_n) init_busy |-> (state_q == ST_INIT) || $past(
      state_q == ST_INIT
  ));

  // Round keys of one schedule arrive in round order, 0 to the last round,
  // and every schedule and every power is written before the tree starts.
  logic [3:0] rk_next_q[3];
  logic [5:0] hpow_seen_q;
  logic [3:0] last_round;

  assign last_round = ctl_xts_key_256 ? 4'd14 : 4'd10;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int sel = 0; sel < 3; sel++) rk_next_q[sel] <= '0;
      hpow_seen_q <= '0;
    end else if (init_accept || zeroize_start) begin
      for (int sel = 0; sel < 3; sel++) rk_next_q[sel] <= '0;
      hpow_seen_q <= '0;
    end else begin
      if (ctl_xts_rk_write_valid && (ctl_xts_rk_write.sel != RK_NONE)) begin
        rk_next_q[ctl_xts_rk_write.sel] <= ctl_xts_rk_write.round + 4'd1;
      end
      if (ctl_mac_hpow_write_valid) hpow_seen_q[ctl_mac_hpow_write.sel] <= 1'b1;
    end
  end

  a_rk_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctl_xts_rk_write_valid |-> (ctl_xts_rk_write.sel != RK_NONE) &&
      (ctl_xts_rk_write.round == rk_next_q[ctl_xts_rk_write.sel]) &&
      (ctl_xts_rk_write.round <= last_round));

  a_hpow_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctl_mac_hpow_write_valid |-> (ctl_mac_hpow_write.sel inside {HP_H2, HP_H3, HP_H4, HP_H5,
                                                                  HP_LEN_LINE, HP_LEN_NODE}) &&
      !hpow_seen_q[ctl_mac_hpow_write.sel]);

  a_setup_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctl_tree_init_start |-> (rk_next_q[RK_K1] == last_round + 4'd1) &&
      (rk_next_q[RK_K2] == last_round + 4'd1) && (rk_next_q[RK_KM] == last_round + 4'd1) &&
      (hpow_seen_q == 6'h3f));

  // The key store is empty once the setup has used it
  a_keys_consumed :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      init_finish
  ) |-> (k1 == '0) && (k2 == '0) && (k3 == '0) && (nonce == '0));

  // ==========================================================================
  // Zeroize
  // ==========================================================================

  logic [AGE_W-1:0] age_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_q <= '0;
    end else if (zeroize_start) begin
      age_q <= AGE_W'(1);
    end else if (zeroize_q && !zeroize_done_q && (age_q != '1)) begin
      age_q <= age_q + 1'b1;
    end
  end

  // ZEROIZE_DONE is set within ZEROIZE_CYCLES of the cycle the command takes
  // effect, counting that cycle.
  a_zeroize_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    zeroize_q && !zeroize_done_q |-> (age_q < AGE_W'(ZEROIZE_CYCLES - 1)) || zeroize_done_set);

  a_zeroize_level :
  assert property (@(posedge clk) disable iff (!rst_n)
    (ctl_zeroize == zeroize_q) && (!zeroize_q || !open));

  a_zeroize_frozen :
  assert property (@(posedge clk) disable iff (!rst_n) hold && !zeroize_end |=> state_q == $past(
      state_q
  ));

  // The marks go in the first cycle of a zeroize, the key values in the next
  a_zeroize_clears_marks :
  assert property (@(posedge clk) disable iff (!rst_n)
    zeroize_q |-> (loaded == 4'h0) && !ctl_xts_key_256);

  a_zeroize_clears_keys :
  assert property (@(posedge clk) disable iff (!rst_n) zeroize_q && $past(
      zeroize_q
  ) |-> (k1 == '0) && (k2 == '0) && (k3 == '0) && (nonce == '0));

  a_zeroize_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    zeroize_q |-> !ctl_xts_rk_write_valid && !ctl_mac_hpow_write_valid &&
      !ctl_tree_init_start && !ctl_tree_flush_start);

  a_setup_stopped :
  assert property (@(posedge clk) disable iff (!rst_n) zeroize_q && $past(
      zeroize_q
  ) |-> !init_busy);

  // ==========================================================================
  // Unit reports
  // ==========================================================================

  a_acks_in_zeroize :
  assert property (@(posedge clk) disable iff (!rst_n)
    (xts_ctl_zeroized || mac_ctl_zeroized || req_ctl_zeroized || tree_ctl_zeroized) |->
      ctl_zeroize);

  a_host_codes :
  assert property (@(posedge clk) disable iff (!rst_n)
    host_ctl_err_valid |-> host_ctl_err.code inside {ERR_BURST, ERR_STATE});

  a_req_codes :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_ctl_err_valid |->
      req_ctl_err.code inside {ERR_DATA_MAC, ERR_COUNTER, ERR_MEM_READ, ERR_MEM_WRITE});

  a_tree_codes :
  assert property (@(posedge clk) disable iff (!rst_n)
    tree_ctl_err_valid |->
      tree_ctl_err.code inside {ERR_NODE_MAC, ERR_PARENT, ERR_MEM_READ, ERR_MEM_WRITE});

  // Line errors carry a line index, node errors a node index and level, and
  // STATE carries no index
  a_host_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
    host_ctl_err_valid |-> !host_ctl_err.node && (host_ctl_err.level == '0) &&
      ((host_ctl_err.code != ERR_STATE) || (host_ctl_err.index == '0)));

  a_req_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_ctl_err_valid |-> !req_ctl_err.node && (req_ctl_err.level == '0));

  a_tree_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
    tree_ctl_err_valid |-> tree_ctl_err.node &&
      (tree_ctl_err.level < LEVEL_W'(MAX_LEVELS)));

  // A done pulse answers a start of its engine, once
  logic init_owed_q;
  logic flush_owed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_owed_q  <= 1'b0;
      flush_owed_q <= 1'b0;
    end else if (zeroize_end) begin
      init_owed_q  <= 1'b0;
      flush_owed_q <= 1'b0;
    end else begin
      if (ctl_tree_init_start) init_owed_q <= 1'b1;
      else if (tree_ctl_init_done) init_owed_q <= 1'b0;
      if (ctl_tree_flush_start) flush_owed_q <= 1'b1;
      else if (tree_ctl_flush_done) flush_owed_q <= 1'b0;
    end
  end

  a_init_done_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
    tree_ctl_init_done |-> init_owed_q && ((state_q inside {ST_INIT, ST_LOCKED}) || zeroize_q));

  a_flush_done_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
    tree_ctl_flush_done |-> flush_owed_q && ((state_q inside {ST_FLUSH, ST_LOCKED}) || zeroize_q));

  a_key_drop_logged :
  assert property (@(posedge clk) disable iff (!rst_n)
    key_valid && key_ready && !open |=> key_errors != 2'd0);

endmodule

bind ade_mec_ctl ade_mec_ctl_chk u_chk (.*);
