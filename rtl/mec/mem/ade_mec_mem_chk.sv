// ============================================================================
// ade_mec_mem_chk.sv : memory port assertions
// ============================================================================

// The reset that disables the assertions is the design's asynchronous reset
/* verilator lint_off SYNCASYNCNET */

module ade_mec_mem_chk
  import ade_mec_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic ctl_zeroize,

    // Commands
    input logic      req_mem_rcmd_valid,
    input logic      req_mem_rcmd_ready,
    input req_rcmd_t req_mem_rcmd,
    input logic      req_mem_wcmd_valid,
    input logic      req_mem_wcmd_ready,
    // The MAC beat's data is checked by the testbench
    /* verilator lint_off UNUSEDSIGNAL */
    input req_wcmd_t req_mem_wcmd,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      tree_mem_wbeat_valid,
    input logic      tree_mem_wbeat_ready,
    input logic      xts_mem_wdata_valid,
    input logic      mem_xts_cipher_valid,
    input logic      mem_xts_cipher_ready,
    input logic      mem_ctl_idle,

    // Memory port
    input logic [   ID_W-1:0] mem_awid,
    input logic [MADDR_W-1:0] mem_awaddr,
    input logic [        7:0] mem_awlen,
    input logic [        2:0] mem_awsize,
    input logic [        1:0] mem_awburst,
    input logic               mem_awvalid,
    input logic               mem_awready,
    input logic [ DATA_W-1:0] mem_wdata,
    input logic [ STRB_W-1:0] mem_wstrb,
    input logic               mem_wlast,
    input logic               mem_wvalid,
    input logic               mem_wready,
    input logic [   ID_W-1:0] mem_bid,
    input logic               mem_bvalid,
    input logic               mem_bready,
    input logic [   ID_W-1:0] mem_arid,
    input logic [MADDR_W-1:0] mem_araddr,
    input logic [        7:0] mem_arlen,
    input logic [        2:0] mem_arsize,
    input logic [        1:0] mem_arburst,
    input logic               mem_arvalid,
    input logic               mem_arready,
    input logic [   ID_W-1:0] mem_rid,
    input logic               mem_rlast,
    input logic               mem_rvalid,
    input logic               mem_rready,

    // Internal
    input logic port_ready_q,
    input logic issue_ok,
    input logic ar_load,
    input logic aw_load,
    input logic abandon,
    input logic w_load,
    input logic order_valid,
    input logic w_source_valid,
    input logic r_valid,
    input logic r_is_data,
    input logic r_in_ready
);

  localparam int IDS = 2 ** ID_W;
  localparam int GRAN_W = MADDR_W - 3;
  localparam int RREADY_LOW_MAX = 64;
  localparam int W_ORDER_CYCLES = 1;

  // A transaction covers 8-byte granules first to last
  typedef struct packed {
    logic              valid;
    logic [GRAN_W-1:0] first;
    logic [GRAN_W-1:0] last;
  } range_t;

  // An offered AW that still owes W beats
  typedef struct packed {
    logic [ID_W-1:0] id;
    logic [7:0]      len;
  } w_owner_t;

  logic ar_sent;
  logic aw_sent;
  logic w_sent;
  logic r_taken;
  logic b_taken;

  assign ar_sent = mem_arvalid && mem_arready;
  assign aw_sent = mem_awvalid && mem_awready;
  assign w_sent  = mem_wvalid && mem_wready;
  assign r_taken = mem_rvalid && mem_rready;
  assign b_taken = mem_bvalid && mem_bready;

  // ==========================================================================
  // Master rules
  // ==========================================================================

  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    mem_arvalid && !mem_arready |=> mem_arvalid &&
      $stable(
      {mem_arid, mem_araddr, mem_arlen, mem_arsize, mem_arburst}
  ));

  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    mem_awvalid && !mem_awready |=> mem_awvalid &&
      $stable(
      {mem_awid, mem_awaddr, mem_awlen, mem_awsize, mem_awburst}
  ));

  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    mem_wvalid && !mem_wready |=> mem_wvalid && $stable(
      {mem_wdata, mem_wstrb, mem_wlast}
  ));

  // Beats owed after a lock or a zeroize carry no strobes
  a_w_abandon :
  assert property (@(posedge clk) disable iff (!rst_n) w_load && abandon |=> mem_wstrb == '0);

  a_ar_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
    mem_arvalid |-> (mem_arsize == 3'd4) && (mem_arburst == BURST_INCR) &&
      (mem_arlen == ((mem_arid[ID_W-1-:2] == MEM_MAC) ? 8'd0 : 8'd3)) &&
      (mem_arid[ID_W-1-:2] != MEM_RSVD));

  a_aw_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
    mem_awvalid |-> (mem_awsize == 3'd4) && (mem_awburst == BURST_INCR) &&
      (mem_awlen == ((mem_awid[ID_W-1-:2] == MEM_MAC) ? 8'd0 : 8'd3)) &&
      (mem_awid[ID_W-1-:2] != MEM_RSVD));

  // ==========================================================================
  // Responses always taken
  // ==========================================================================

  // Only a data beat waiting for its tweak holds rready low, and never long
  a_bready :
  assert property (@(posedge clk) disable iff (!rst_n) port_ready_q |-> mem_bready);

  a_rready_data :
  assert property (@(posedge clk) disable iff (!rst_n)
    port_ready_q && !r_in_ready |-> r_valid && r_is_data);

  // A zeroize drops beats, so rready stays high after its first cycle
  a_rready_zeroize :
  assert property (@(posedge clk) disable iff (!rst_n) port_ready_q && ctl_zeroize && $past(
      ctl_zeroize
  ) |-> mem_rready);

  logic [6:0] rready_low_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rready_low_q <= '0;
    end else if (mem_rready || !port_ready_q) begin
      rready_low_q <= '0;
    end else if (rready_low_q != '1) begin
      rready_low_q <= rready_low_q + 7'd1;
    end
  end

  a_rready_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(rready_low_q) < RREADY_LOW_MAX);

  // Only a zeroize withdraws a data beat offered to the XTS unit
  a_cipher_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    mem_xts_cipher_valid && !mem_xts_cipher_ready |=> mem_xts_cipher_valid || ctl_zeroize);

  // The request unit reserves the room of every block it has encrypted
  a_wdata_room :
  assert property (@(posedge clk) disable iff (!rst_n) xts_mem_wdata_valid |-> u_wdata.in_ready);

  // Nothing new during zeroize, lock or OFF
  a_issue :
  assert property (@(posedge clk) disable iff (!rst_n) (ar_load || aw_load) |-> issue_ok);

  a_wbeat_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    tree_mem_wbeat_valid && !tree_mem_wbeat_ready |=> tree_mem_wbeat_valid);

  // ==========================================================================
  // Outstanding transactions
  // ==========================================================================

  range_t          rd_q       [IDS];
  range_t          wr_q       [IDS];
  logic            half_q     [IDS];
  logic     [15:0] strb_q     [IDS];
  int              r_beat_q   [IDS];
  logic     [ 7:0] rd_len_q   [IDS];
  int              w_beat_q;
  w_owner_t        w_owners_q [  $];
  logic            aw_held_q;
  logic            aw_offered;
  range_t          ar_range;
  range_t          aw_range;
  logic            ar_clash;
  logic            aw_clash;
  logic            r_known;
  logic            r_last_ok;
  logic            b_known;
  logic            w_owed;
  logic            w_last_ok;
  logic            b_after_w;
  logic            idle_ok;
  int              w_done_q   [IDS];

  // Bytes a transaction uses: a whole line or node, or the 8 bytes of one
  // line's MAC, which the strobes or the command's address bit 3 pick.
  function automatic range_t span_of(logic [MADDR_W-1:4] addr, logic mac, logic upper);
    range_t span;
    span.valid = 1'b1;
    if (mac) begin
      span.first = {addr, upper};
      span.last  = span.first;
    end else begin
      span.first = {addr[MADDR_W-1:6], 3'd0};
      span.last  = {addr[MADDR_W-1:6], 3'd7};
    end
    return span;
  endfunction

  function automatic logic overlap(range_t a, range_t b);
    return a.valid && b.valid && (a.first <= b.last) && (b.first <= a.last);
  endfunction

  always_comb begin
    ar_range = span_of(mem_araddr[MADDR_W-1:4], mem_arid[ID_W-1-:2] == MEM_MAC, half_q[mem_arid]);
    aw_range =
        span_of(mem_awaddr[MADDR_W-1:4], mem_awid[ID_W-1-:2] == MEM_MAC, strb_q[mem_awid][8]);
    ar_clash = 1'b0;
    aw_clash = 1'b0;
    for (int id = 0; id < IDS; id++) begin
      if (overlap(ar_range, wr_q[id])) ar_clash = 1'b1;
      if (overlap(aw_range, wr_q[id]) || overlap(aw_range, rd_q[id])) aw_clash = 1'b1;
    end
    r_known   = rd_q[mem_rid].valid;
    r_last_ok = mem_rlast == (r_beat_q[mem_rid] == int'(rd_len_q[mem_rid]));
    b_known   = wr_q[mem_bid].valid;
    b_after_w = w_done_q[mem_bid] > 0;
    w_owed    = w_owners_q.size() != 0;
    w_last_ok = 1'b1;
    if (w_owed) w_last_ok = mem_wlast == (w_beat_q == int'(w_owners_q[0].len));
    idle_ok = 1'b1;
    for (int id = 0; id < IDS; id++) begin
      if (rd_q[id].valid || wr_q[id].valid) idle_ok = 1'b0;
    end
  end

  // An AW is owed its W beats from the first cycle it is offered
  assign aw_offered = mem_awvalid && !aw_held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_held_q <= 1'b0;
    end else begin
      aw_held_q <= mem_awvalid && !mem_awready;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int id = 0; id < IDS; id++) begin
        rd_q[id]     <= '0;
        wr_q[id]     <= '0;
        r_beat_q[id] <= 0;
        w_done_q[id] <= 0;
      end
      w_owners_q.delete();
      w_beat_q <= 0;
    end else begin
      if (ar_sent) begin
        rd_q[mem_arid]     <= ar_range;
        rd_len_q[mem_arid] <= mem_arlen;
      end
      if (r_taken) begin
        if (mem_rlast) begin
          rd_q[mem_rid]     <= '0;
          r_beat_q[mem_rid] <= 0;
        end else begin
          r_beat_q[mem_rid] <= r_beat_q[mem_rid] + 1;
        end
      end
      if (aw_sent) begin
        wr_q[mem_awid] <= aw_range;
      end
      if (aw_offered) begin
        w_owners_q.push_back('{id: mem_awid, len: mem_awlen});
      end
      if (w_sent && w_owed) begin
        if (mem_wlast) begin
          w_done_q[w_owners_q[0].id] <= w_done_q[w_owners_q[0].id] + 1;
          void'(w_owners_q.pop_front());
          w_beat_q <= 0;
        end else begin
          w_beat_q <= w_beat_q + 1;
        end
      end
      if (b_taken) begin
        wr_q[mem_bid] <= '0;
        w_done_q[mem_bid] <= w_done_q[mem_bid] - 1;
      end
    end
  end

  // Address bit 3 of a MAC read and the strobes of a MAC write, by ID
  always_ff @(posedge clk) begin
    if (req_mem_rcmd_valid && req_mem_rcmd_ready) begin
      half_q[{req_mem_rcmd.kind, (ID_W-2)'(req_mem_rcmd.tag)}] <= req_mem_rcmd.addr[3];
    end
    if (req_mem_wcmd_valid && req_mem_wcmd_ready) begin
      strb_q[{req_mem_wcmd.kind, (ID_W-2)'(req_mem_wcmd.tag)}] <= req_mem_wcmd.strb;
    end
  end

  // ==========================================================================
  // Ordering and IDs
  // ==========================================================================

  // No transaction touches bytes that an outstanding write covers, and no
  // write touches bytes an outstanding read uses
  a_order_read :
  assert property (@(posedge clk) disable iff (!rst_n) ar_sent |-> !ar_clash);

  a_order_write :
  assert property (@(posedge clk) disable iff (!rst_n) aw_sent |-> !aw_clash);

  a_mac_strobes :
  assert property (@(posedge clk) disable iff (!rst_n)
    aw_sent && (mem_awid[ID_W-1-:2] == MEM_MAC) |->
      (strb_q[mem_awid] == 16'h00ff) || (strb_q[mem_awid] == 16'hff00));

  // Every outstanding transaction has its own ID
  a_ar_id_free :
  assert property (@(posedge clk) disable iff (!rst_n) ar_sent |-> !rd_q[mem_arid].valid);

  a_aw_id_free :
  assert property (@(posedge clk) disable iff (!rst_n) aw_sent |-> !wr_q[mem_awid].valid);

  // W beats follow their AWs in offer order, with WLAST on the burst's last
  // beat
  a_w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n) mem_wvalid |-> w_owed && w_last_ok);

  // An offered AW owes W beats whether or not AWREADY has been seen. Its
  // entry is in the W order W_ORDER_CYCLES after the first offer, and a beat
  // whose data is there is valid in the next cycle.
  a_w_no_aw_wait :
  assert property (@(posedge clk) disable iff (!rst_n) aw_offered |-> ##W_ORDER_CYCLES order_valid);

  a_w_offer :
  assert property (@(posedge clk) disable iff (!rst_n)
    order_valid && w_source_valid && !mem_wvalid |=> mem_wvalid);

  c_w_before_awready :
  cover property (@(posedge clk) disable iff (!rst_n) mem_awvalid && !mem_awready && mem_wvalid);

  // The memory answers only what was asked, B after the last W beat
  a_r_known :
  assert property (@(posedge clk) disable iff (!rst_n) mem_rvalid |-> r_known && r_last_ok);

  a_b_known :
  assert property (@(posedge clk) disable iff (!rst_n) mem_bvalid |-> b_known && b_after_w);

  a_idle :
  assert property (@(posedge clk) disable iff (!rst_n) mem_ctl_idle |-> idle_ok);

endmodule

bind ade_mec_mem ade_mec_mem_chk u_chk (.*);
