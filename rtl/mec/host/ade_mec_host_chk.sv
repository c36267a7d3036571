// ============================================================================
// ade_mec_host_chk.sv : host port assertions
// ============================================================================

// The reset that disables the assertions is the design's asynchronous reset
/* verilator lint_off SYNCASYNCNET */

module ade_mec_host_chk
  import ade_mec_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input mec_state_e ctl_state,
    input logic       ctl_zeroize,

    // Host port
    input logic [   ID_W-1:0] host_awid,
    input logic [HADDR_W-1:0] host_awaddr,
    input logic [        7:0] host_awlen,
    input logic [        2:0] host_awsize,
    input logic [        1:0] host_awburst,
    input logic               host_awvalid,
    input logic               host_awready,
    input logic [ DATA_W-1:0] host_wdata,
    input logic [ STRB_W-1:0] host_wstrb,
    input logic               host_wlast,
    input logic               host_wvalid,
    input logic               host_wready,
    input logic [   ID_W-1:0] host_bid,
    input logic [        1:0] host_bresp,
    input logic               host_bvalid,
    input logic               host_bready,
    input logic [   ID_W-1:0] host_arid,
    input logic [HADDR_W-1:0] host_araddr,
    input logic [        7:0] host_arlen,
    input logic [        2:0] host_arsize,
    input logic [        1:0] host_arburst,
    input logic               host_arvalid,
    input logic               host_arready,
    input logic [   ID_W-1:0] host_rid,
    input logic [ DATA_W-1:0] host_rdata,
    input logic [        1:0] host_rresp,
    input logic               host_rlast,
    input logic               host_rvalid,
    input logic               host_rready,

    // Request unit
    input logic        host_req_ar_valid,
    input logic        host_req_ar_ready,
    input host_req_t   host_req_ar,
    input logic        host_req_aw_valid,
    input logic        host_req_aw_ready,
    input host_req_t   host_req_aw,
    input logic        host_req_w_valid,
    input logic        host_req_w_ready,
    input host_wbeat_t host_req_w,

    // Errors; the level of a host event is not read
    input logic       host_ctl_err_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input err_event_t host_ctl_err,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       host_ctl_decerr
);

  typedef struct packed {
    logic [ID_W-1:0]    id;
    logic [HADDR_W-1:0] addr;
    logic [7:0]         len;
    logic               in_flush;
    int                 epoch;
    longint unsigned    time_stamp;
  } burst_rec_t;

  // Bursts accepted and not yet answered stay far below this
  localparam int OUTSTANDING_MAX = 4 * REQ_DEPTH + 8;

  logic ar_accept;
  logic aw_accept;
  logic w_accept;
  logic r_beat;
  logic b_beat;
  logic ar_handoff;
  logic aw_handoff;
  logic w_handoff;
  logic in_flush;

  assign ar_accept  = host_arvalid && host_arready;
  assign aw_accept  = host_awvalid && host_awready;
  assign w_accept   = host_wvalid && host_wready;
  assign r_beat     = host_rvalid && host_rready;
  assign b_beat     = host_bvalid && host_bready;
  assign ar_handoff = host_req_ar_valid && host_req_ar_ready;
  assign aw_handoff = host_req_aw_valid && host_req_aw_ready;
  assign w_handoff  = host_req_w_valid && host_req_w_ready;
  assign in_flush   = (ctl_state == ST_FLUSH) && !ctl_zeroize;

  // ==========================================================================
  // Host master rules
  // ==========================================================================

  a_host_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    host_arvalid && !host_arready |=> host_arvalid &&
      $stable(
      {host_arid, host_araddr, host_arlen, host_arsize, host_arburst}
  ));

  a_host_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    host_awvalid && !host_awready |=> host_awvalid &&
      $stable(
      {host_awid, host_awaddr, host_awlen, host_awsize, host_awburst}
  ));

  a_host_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    host_wvalid && !host_wready |=> host_wvalid &&
      $stable(
      {host_wdata, host_wstrb, host_wlast}
  ));

  // ==========================================================================
  // Slave outputs
  // ==========================================================================

  // The data and response of a waiting beat change only when a zeroize
  // starts, which turns them into SLVERR with zero data.
  a_host_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    host_rvalid && !host_rready |=> host_rvalid && $stable(
      {host_rid, host_rlast}
  ) && ($stable(
      {host_rdata, host_rresp}
  ) || $rose(
      ctl_zeroize
  )));

  a_host_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    host_bvalid && !host_bready |=> host_bvalid && $stable(
      host_bid
  ) && ($stable(
      host_bresp
  ) || $rose(
      ctl_zeroize
  )));

  a_host_no_exokay :
  assert property (@(posedge clk) disable iff (!rst_n)
    (host_rvalid -> host_rresp != RESP_EXOKAY) && (host_bvalid -> host_bresp != RESP_EXOKAY));

  a_host_zeroize_r :
  assert property (@(posedge clk) disable iff (!rst_n)
    host_rvalid && ctl_zeroize |-> (host_rresp == RESP_SLVERR) && (host_rdata == '0));

  // Request-unit handshakes
  a_req_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    host_req_ar_valid && !host_req_ar_ready && !$rose(
      ctl_zeroize
  ) |=> host_req_ar_valid && $stable(
      host_req_ar
  ));

  a_req_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    host_req_aw_valid && !host_req_aw_ready && !$rose(
      ctl_zeroize
  ) |=> host_req_aw_valid && $stable(
      host_req_aw
  ));

  a_req_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    host_req_w_valid && !host_req_w_ready |=> host_req_w_valid && $stable(
      host_req_w
  ));

  // ==========================================================================
  // Burst bookkeeping
  // ==========================================================================

  burst_rec_t            ar_acc_q         [$];
  burst_rec_t            aw_acc_q         [$];
  burst_rec_t            rd_resp_q        [$];
  burst_rec_t            wr_resp_q        [$];
  logic            [7:0] w_len_q          [$];
  logic            [7:0] req_w_len_q      [$];
  longint unsigned       wlast_acc_q      [$];
  longint unsigned       cycle_q;
  int                    flush_epoch_q;
  logic                  in_flush_q;
  logic                  ar_held_by_flush;
  logic                  aw_held_by_flush;
  int                    w_beat_q;
  int                    req_w_beat_q;
  int                    r_beat_q;
  int                    wlast_count_q;
  int                    b_count_q;

  logic                  ar_order_ok;
  logic                  wlast_order_ok;
  logic                  ar_flush_ok;
  logic                  aw_flush_ok;
  logic                  ar_match_ok;
  logic                  aw_match_ok;
  logic                  w_owed_ok;
  logic                  w_last_ok;
  logic                  req_w_owed_ok;
  logic                  req_w_last_ok;
  logic                  r_owed_ok;
  logic                  r_last_ok;
  logic                  b_owed_ok;
  logic                  b_after_w_ok;
  logic                  depth_ok;

  // A request accepted and handed on in one cycle is not queued yet
  burst_rec_t            ar_head;
  // Writes join at their last W beat, so the AW time is not read
  /* verilator lint_off UNUSEDSIGNAL */
  burst_rec_t            aw_head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                  ar_head_valid;
  logic                  aw_head_valid;

  always_comb begin
    ar_head_valid = (ar_acc_q.size() != 0) || ar_accept;
    ar_head = '{host_arid, host_araddr, host_arlen, in_flush, flush_epoch_q, cycle_q};
    if (ar_acc_q.size() != 0) ar_head = ar_acc_q[0];
    aw_head_valid = (aw_acc_q.size() != 0) || aw_accept;
    aw_head = '{host_awid, host_awaddr, host_awlen, in_flush, flush_epoch_q, cycle_q};
    if (aw_acc_q.size() != 0) aw_head = aw_acc_q[0];
  end

  always_comb begin
    ar_flush_ok = !ar_held_by_flush;
    ar_match_ok = ar_head_valid && (ar_head.id == host_req_ar.id) &&
        (ar_head.addr == host_req_ar.addr) && (ar_head.len == host_req_ar.len);
    // A read goes after every write whose last W beat came no later
    ar_order_ok = 1'b1;
    if (wlast_acc_q.size() != 0) ar_order_ok = wlast_acc_q[0] > ar_head.time_stamp;
  end

  always_comb begin
    aw_flush_ok = !aw_held_by_flush;
    aw_match_ok = aw_head_valid && (aw_head.id == host_req_aw.id) &&
        (aw_head.addr == host_req_aw.addr) && (aw_head.len == host_req_aw.len);
  end

  // A request accepted during FLUSH waits until that FLUSH ends
  always_comb begin
    ar_held_by_flush = ar_head_valid && ar_head.in_flush && (ar_head.epoch == flush_epoch_q) &&
        in_flush;
    aw_held_by_flush = aw_head_valid && aw_head.in_flush && (aw_head.epoch == flush_epoch_q) &&
        in_flush;
  end

  // A write's last beat goes after every read accepted before it, unless
  // that read is held by FLUSH
  always_comb begin
    wlast_order_ok = 1'b1;
    if ((wlast_acc_q.size() != 0) && (ar_acc_q.size() != 0)) begin
      wlast_order_ok = (ar_acc_q[0].time_stamp >= wlast_acc_q[0]) || ar_held_by_flush;
    end
  end

  always_comb begin
    w_owed_ok = w_len_q.size() != 0;
    w_last_ok = 1'b1;
    if (w_owed_ok) w_last_ok = host_wlast == (w_beat_q == int'(w_len_q[0]));
    req_w_owed_ok = req_w_len_q.size() != 0;
    req_w_last_ok = 1'b1;
    if (req_w_owed_ok) req_w_last_ok = host_req_w.last == (req_w_beat_q == int'(req_w_len_q[0]));
    r_owed_ok = rd_resp_q.size() != 0;
    r_last_ok = 1'b1;
    if (r_owed_ok) begin
      r_last_ok = (host_rid == rd_resp_q[0].id) &&
          (host_rlast == (r_beat_q == int'(rd_resp_q[0].len)));
    end
    b_owed_ok = wr_resp_q.size() != 0;
    if (b_owed_ok) b_owed_ok = host_bid == wr_resp_q[0].id;
    b_after_w_ok = wlast_count_q > b_count_q;
    depth_ok = (rd_resp_q.size() < OUTSTANDING_MAX) && (wr_resp_q.size() < OUTSTANDING_MAX);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_acc_q.delete();
      aw_acc_q.delete();
      rd_resp_q.delete();
      wr_resp_q.delete();
      w_len_q.delete();
      req_w_len_q.delete();
      wlast_acc_q.delete();
      cycle_q       <= 0;
      flush_epoch_q <= 0;
      in_flush_q    <= 1'b0;
      w_beat_q      <= 0;
      req_w_beat_q  <= 0;
      r_beat_q      <= 0;
      wlast_count_q <= 0;
      b_count_q     <= 0;
    end else begin
      cycle_q <= cycle_q + 1;

      if (in_flush_q && !in_flush) flush_epoch_q <= flush_epoch_q + 1;
      in_flush_q <= in_flush;

      if (ar_handoff && (ar_acc_q.size() != 0)) void'(ar_acc_q.pop_front());
      if (aw_handoff && (aw_acc_q.size() != 0)) void'(aw_acc_q.pop_front());
      if (ar_accept && !(ar_handoff && (ar_acc_q.size() == 0))) begin
        ar_acc_q.push_back('{host_arid, host_araddr, host_arlen, in_flush, flush_epoch_q, cycle_q});
      end
      if (ar_accept) begin
        rd_resp_q.push_back('{host_arid, host_araddr, host_arlen, 1'b0, 0, cycle_q});
      end
      if (aw_accept && !(aw_handoff && (aw_acc_q.size() == 0))) begin
        aw_acc_q.push_back('{host_awid, host_awaddr, host_awlen, in_flush, flush_epoch_q, cycle_q});
      end
      if (aw_accept) begin
        wr_resp_q.push_back('{host_awid, host_awaddr, host_awlen, 1'b0, 0, cycle_q});
        w_len_q.push_back(host_awlen);
      end

      // W beats at the port and towards the request unit
      if (w_accept && (w_len_q.size() != 0)) begin
        if (w_beat_q == int'(w_len_q[0])) begin
          void'(w_len_q.pop_front());
          w_beat_q <= 0;
          wlast_acc_q.push_back(cycle_q);
          wlast_count_q <= wlast_count_q + 1;
        end else begin
          w_beat_q <= w_beat_q + 1;
        end
      end
      if (w_handoff && (req_w_len_q.size() != 0)) begin
        if (host_req_w.last) begin
          void'(req_w_len_q.pop_front());
          req_w_beat_q <= 0;
          if (wlast_acc_q.size() != 0) void'(wlast_acc_q.pop_front());
        end else begin
          req_w_beat_q <= req_w_beat_q + 1;
        end
      end
      if (aw_handoff) req_w_len_q.push_back(host_req_aw.len);

      // Responses
      if (r_beat && (rd_resp_q.size() != 0)) begin
        if (host_rlast) begin
          void'(rd_resp_q.pop_front());
          r_beat_q <= 0;
        end else begin
          r_beat_q <= r_beat_q + 1;
        end
      end
      if (b_beat && (wr_resp_q.size() != 0)) begin
        void'(wr_resp_q.pop_front());
        b_count_q <= b_count_q + 1;
      end
    end
  end

  // ==========================================================================
  // Protocol
  // ==========================================================================

  // WLAST is ignored by the design, but an AXI master must place it right
  a_host_wlast :
  assert property (@(posedge clk) disable iff (!rst_n) w_accept |-> w_owed_ok && w_last_ok);

  a_req_w_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
    w_handoff |-> req_w_owed_ok && req_w_last_ok);

  a_host_r_burst :
  assert property (@(posedge clk) disable iff (!rst_n) host_rvalid |-> r_owed_ok && r_last_ok);

  a_host_b_burst :
  assert property (@(posedge clk) disable iff (!rst_n) host_bvalid |-> b_owed_ok && b_after_w_ok);

  a_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) depth_ok);

  // Handoffs in acceptance order, none of a request taken during FLUSH
  a_ar_handoff :
  assert property (@(posedge clk) disable iff (!rst_n)
    ar_handoff |-> ar_match_ok && ar_flush_ok && ar_order_ok);

  a_aw_handoff :
  assert property (@(posedge clk) disable iff (!rst_n) aw_handoff |-> aw_match_ok && aw_flush_ok);

  // Checked when first offered: a beat offered during FLUSH stays offered
  a_wlast_handoff :
  assert property (@(posedge clk) disable iff (!rst_n)
    host_req_w_valid && host_req_w.last && !$past(
      host_req_w_valid && !host_req_w_ready
  ) |-> wlast_order_ok);

  // ==========================================================================
  // Checks and events
  // ==========================================================================

  a_ar_state_check :
  assert property (@(posedge clk) disable iff (!rst_n)
    ar_accept && (ctl_zeroize || !(ctl_state inside {ST_READY, ST_FLUSH})) && host_req_ar_valid |->
      host_req_ar.check == HCHK_STATE);

  a_err_code :
  assert property (@(posedge clk) disable iff (!rst_n)
    host_ctl_err_valid |-> (host_ctl_err.code inside {ERR_BURST, ERR_STATE}) && !host_ctl_err.node);

  a_err_state_index :
  assert property (@(posedge clk) disable iff (!rst_n)
    host_ctl_err_valid && (host_ctl_err.code == ERR_STATE) |-> host_ctl_err.index == '0);

  a_event_one :
  assert property (@(posedge clk) disable iff (!rst_n) !(host_ctl_err_valid && host_ctl_decerr));

endmodule

bind ade_mec_host ade_mec_host_chk u_chk (.*);
