// ============================================================================
// ade_mec_host.sv : host AXI4 slave of the memory-encryption controller
// ============================================================================

module ade_mec_host
  import ade_mec_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Control
    input mec_state_e ctl_state,
    // Only the region size is read here
    /* verilator lint_off UNUSEDSIGNAL */
    input mec_cfg_t   ctl_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       ctl_zeroize,

    // Host AXI4 slave
    input  logic [   ID_W-1:0] host_awid,
    input  logic [HADDR_W-1:0] host_awaddr,
    input  logic [        7:0] host_awlen,
    input  logic [        2:0] host_awsize,
    input  logic [        1:0] host_awburst,
    // Lock, cache and protection are ignored, and W beats are counted by awlen
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic               host_awlock,
    input  logic [        3:0] host_awcache,
    input  logic [        2:0] host_awprot,
    input  logic               host_wlast,
    input  logic               host_arlock,
    input  logic [        3:0] host_arcache,
    input  logic [        2:0] host_arprot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic               host_awvalid,
    output logic               host_awready,
    input  logic [ DATA_W-1:0] host_wdata,
    input  logic [ STRB_W-1:0] host_wstrb,
    input  logic               host_wvalid,
    output logic               host_wready,
    output logic [   ID_W-1:0] host_bid,
    output logic [        1:0] host_bresp,
    output logic               host_bvalid,
    input  logic               host_bready,
    input  logic [   ID_W-1:0] host_arid,
    input  logic [HADDR_W-1:0] host_araddr,
    input  logic [        7:0] host_arlen,
    input  logic [        2:0] host_arsize,
    input  logic [        1:0] host_arburst,
    input  logic               host_arvalid,
    output logic               host_arready,
    output logic [   ID_W-1:0] host_rid,
    output logic [ DATA_W-1:0] host_rdata,
    output logic [        1:0] host_rresp,
    output logic               host_rlast,
    output logic               host_rvalid,
    input  logic               host_rready,

    // Request unit
    output logic        host_req_ar_valid,
    input  logic        host_req_ar_ready,
    output host_req_t   host_req_ar,
    output logic        host_req_aw_valid,
    input  logic        host_req_aw_ready,
    output host_req_t   host_req_aw,
    output logic        host_req_w_valid,
    input  logic        host_req_w_ready,
    output host_wbeat_t host_req_w,
    input  logic        req_host_r_valid,
    output logic        req_host_r_ready,
    input  host_rbeat_t req_host_r,
    input  logic        req_host_b_valid,
    output logic        req_host_b_ready,
    input  host_bresp_t req_host_b,

    // Errors and answered bursts
    output logic       host_ctl_err_valid,
    output err_event_t host_ctl_err,
    output logic       host_ctl_decerr,
    output logic       host_ctl_read_done,
    output logic       host_ctl_write_done
);

  // ==========================================================================
  // Parameters and types
  // ==========================================================================

  // Write bursts accepted whose W beats are still owed: every one holds a
  // request entry or sits in the AW skid buffer.
  localparam int OWED_DEPTH = REQ_DEPTH + 2;
  localparam int OWED_W = $clog2(OWED_DEPTH + 1);

  typedef struct packed {
    logic [ID_W-1:0]    id;
    logic [HADDR_W-1:0] addr;
    logic [7:0]         len;
    logic [2:0]         size;
    axi_burst_e         burst;
  } addr_beat_t;

  localparam int ADDR_BEAT_W = $bits(addr_beat_t);
  localparam int WBEAT_W = $bits(host_wbeat_t);
  localparam int RBEAT_W = $bits(host_rbeat_t);
  localparam int BRESP_W = $bits(host_bresp_t);

  // Burst rules of one request. Narrow INCR bursts start at their aligned
  // address for the end-of-line test.
  function automatic logic burst_bad(logic [5:0] offset, logic [7:0] len, logic [2:0] size,
                                     axi_burst_e burst);
    logic [ 5:0] lane_mask;
    logic [ 5:0] aligned;
    logic [10:0] span;
    logic        wrap_len_ok;
    lane_mask = 6'((7'd1 << size[1:0]) - 7'd1);
    if (size == 3'd4) lane_mask = 6'h0f;
    aligned = offset & ~lane_mask;
    span = {4'd0, 7'(len[5:0]) + 7'd1} << size;
    wrap_len_ok = (len == 8'd1) || (len == 8'd3) || (len == 8'd7) || (len == 8'd15);
    case (burst)
      BURST_INCR:
      burst_bad = (size > 3'd4) || (len[7:6] != 2'd0) || ((11'(aligned) + span) > 11'd64);
      BURST_WRAP:
      burst_bad = (size > 3'd4) || !wrap_len_ok || ((offset & lane_mask) != 6'd0) ||
          (span > 11'd64);
      default: burst_bad = 1'b1;
    endcase
  endfunction

  // ==========================================================================
  // Port enable
  // ==========================================================================

  // No port takes a transfer before the first edge after reset
  logic port_ready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_ready_q <= 1'b0;
    end else begin
      port_ready_q <= 1'b1;
    end
  end

  // ==========================================================================
  // Region and state
  // ==========================================================================

  // Address bits at or above LINES_LOG + 6 mark an address past the region.
  // The mask is a flop so the check is an AND-OR of the address.
  logic [HADDR_W-1:0] region_mask_q;
  logic [HADDR_W-1:0] region_mask;
  logic               state_bad;
  logic               in_flush;

  for (genvar bit_index = 0; bit_index < HADDR_W; bit_index++) begin : g_region_mask
    if (bit_index < 6) begin : g_offset
      assign region_mask[bit_index] = 1'b0;
    end else begin : g_line
      assign region_mask[bit_index] = 32'(bit_index - 6) >= 32'(ctl_cfg.lines_log);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      region_mask_q <= '1;
    end else begin
      region_mask_q <= region_mask;
    end
  end

  assign state_bad = ctl_zeroize || !((ctl_state == ST_READY) || (ctl_state == ST_FLUSH));
  assign in_flush  = (ctl_state == ST_FLUSH) && !ctl_zeroize;

  // ==========================================================================
  // AR and AW intake
  // ==========================================================================

  logic        owed_push_ready;
  logic        ar_skid_in_valid;
  logic        ar_skid_in_ready;
  logic        ar_out_valid;
  logic        ar_out_ready;
  addr_beat_t  ar_in;
  addr_beat_t  ar_out;
  logic        ar_accept;
  logic        ar_held;
  host_check_e ar_check_now;
  host_check_e ar_check_q;
  logic        ar_quiet_q;
  logic        ar_flush_q;
  host_check_e ar_check;
  logic        ar_flush_hold;
  logic        ar_event;
  logic        ar_event_room;
  logic        ar_order_block;
  logic        ar_pass;

  logic        aw_skid_in_valid;
  logic        aw_skid_in_ready;
  logic        aw_out_valid;
  logic        aw_out_ready;
  addr_beat_t  aw_in;
  addr_beat_t  aw_out;
  logic        aw_accept;
  logic        aw_held;
  host_check_e aw_check_now;
  host_check_e aw_check_q;
  logic        aw_quiet_q;
  logic        aw_flush_q;
  host_check_e aw_check;
  logic        aw_flush_hold;
  logic        aw_event;
  logic        aw_event_room;
  logic        aw_pass;

  assign ar_in = '{
          id: host_arid,
          addr: host_araddr,
          len: host_arlen,
          size: host_arsize,
          burst: axi_burst_e'(host_arburst)
      };
  assign aw_in = '{
          id: host_awid,
          addr: host_awaddr,
          len: host_awlen,
          size: host_awsize,
          burst: axi_burst_e'(host_awburst)
      };

  assign ar_skid_in_valid = host_arvalid && port_ready_q;
  assign host_arready = ar_skid_in_ready && port_ready_q;
  assign ar_accept = host_arvalid && host_arready;

  // The AW also needs a place in the queue of bursts owed W beats
  assign aw_skid_in_valid = host_awvalid && port_ready_q && owed_push_ready;
  assign host_awready = aw_skid_in_ready && port_ready_q && owed_push_ready;
  assign aw_accept = host_awvalid && host_awready;

  ade_skid #(
      .WIDTH(ADDR_BEAT_W)
  ) u_ar_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ar_skid_in_valid),
      .in_ready (ar_skid_in_ready),
      .in_data  (ar_in),
      .out_valid(ar_out_valid),
      .out_ready(ar_out_ready),
      .out_data (ar_out)
  );

  ade_skid #(
      .WIDTH(ADDR_BEAT_W)
  ) u_aw_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (aw_skid_in_valid),
      .in_ready (aw_skid_in_ready),
      .in_data  (aw_in),
      .out_valid(aw_out_valid),
      .out_ready(aw_out_ready),
      .out_data (aw_out)
  );

  // Checks in order of precedence: state, region, burst. They are taken from
  // the port, not from the skid output: a request that passes straight
  // through is the port's, and a held one uses the check saved at acceptance,
  // so the skid mux stays off the check path.
  always_comb begin
    if (state_bad) begin
      ar_check_now = HCHK_STATE;
    end else if ((ar_in.addr & region_mask_q) != '0) begin
      ar_check_now = HCHK_DECERR;
    end else if (burst_bad(ar_in.addr[5:0], ar_in.len, ar_in.size, ar_in.burst)) begin
      ar_check_now = HCHK_BURST;
    end else begin
      ar_check_now = HCHK_OK;
    end
  end

  always_comb begin
    if (state_bad) begin
      aw_check_now = HCHK_STATE;
    end else if ((aw_in.addr & region_mask_q) != '0) begin
      aw_check_now = HCHK_DECERR;
    end else if (burst_bad(aw_in.addr[5:0], aw_in.len, aw_in.size, aw_in.burst)) begin
      aw_check_now = HCHK_BURST;
    end else begin
      aw_check_now = HCHK_OK;
    end
  end

  // A held request keeps the check, the FLUSH mark and the zeroize mark of
  // its acceptance. A skid buffer holds a request only while nothing newer
  // has been accepted, so one register per channel is enough.
  assign ar_held = !ar_skid_in_ready;
  assign aw_held = !aw_skid_in_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_check_q <= HCHK_STATE;
      ar_flush_q <= 1'b0;
      ar_quiet_q <= 1'b1;
      aw_check_q <= HCHK_STATE;
      aw_flush_q <= 1'b0;
      aw_quiet_q <= 1'b1;
    end else begin
      if (ar_accept) ar_check_q <= ar_check_now;
      if (aw_accept) aw_check_q <= aw_check_now;
      if (ar_accept) ar_quiet_q <= ctl_zeroize;
      if (aw_accept) aw_quiet_q <= ctl_zeroize;
      ar_flush_q <= ar_accept ? in_flush : (ar_flush_q && in_flush);
      aw_flush_q <= aw_accept ? in_flush : (aw_flush_q && in_flush);
    end
  end

  assign ar_check = ar_held ? ar_check_q : ar_check_now;
  assign aw_check = aw_held ? aw_check_q : aw_check_now;

  // Requests accepted during FLUSH wait for READY. Those accepted before it
  // go on, because FLUSH waits for them.
  assign ar_flush_hold = ar_held ? ar_flush_q : in_flush;
  assign aw_flush_hold = aw_held ? aw_flush_q : in_flush;

  // A burst accepted during a zeroize raises no error
  assign ar_event = (ar_check != HCHK_OK) && !(ar_held ? ar_quiet_q : ctl_zeroize);
  assign aw_event = (aw_check != HCHK_OK) && !(aw_held ? aw_quiet_q : ctl_zeroize);

  // A full event queue holds back every request of its channel, refused or
  // not, so the checks stay off the valid path. It fills only with four
  // refused bursts whose responses are still owed.
  assign ar_pass = ar_out_valid && !ar_flush_hold && ar_event_room && !ar_order_block;
  assign aw_pass = aw_out_valid && !aw_flush_hold && aw_event_room;

  assign host_req_ar_valid = ar_pass;
  assign host_req_ar = '{
          id: ar_out.id,
          addr: ar_out.addr,
          len: ar_out.len,
          size: ar_out.size,
          burst: ar_out.burst,
          check: ar_check
      };
  assign ar_out_ready = ar_pass && host_req_ar_ready;

  assign host_req_aw_valid = aw_pass;
  assign host_req_aw = '{
          id: aw_out.id,
          addr: aw_out.addr,
          len: aw_out.len,
          size: aw_out.size,
          burst: aw_out.burst,
          check: aw_check
      };
  assign aw_out_ready = aw_pass && host_req_aw_ready;

  // ==========================================================================
  // W intake
  // ==========================================================================

  logic                     owed_pop;
  logic                     owed_valid;
  logic        [       7:0] owed_len;
  logic        [       7:0] w_beat_q;
  logic                     w_skid_in_valid;
  logic                     w_skid_in_ready;
  logic                     w_accept;
  logic                     w_in_last;
  host_wbeat_t              w_in;
  logic                     w_out_valid;
  logic                     w_out_ready;
  host_wbeat_t              w_out;
  logic                     w_held;
  logic                     w_pass;
  logic                     w_order_block;
  logic        [OWED_W-1:0] req_owed_q;
  logic                     aw_handoff;
  logic                     w_last_handoff;

  // Lengths of the accepted AWs whose W beats are owed. A W beat is taken
  // only when one is queued, which is never in the cycle of its AW.
  ade_fifo #(
      .WIDTH(8),
      .DEPTH(OWED_DEPTH)
  ) u_owed (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (aw_accept),
      .in_ready (owed_push_ready),
      .in_data  (host_awlen),
      .out_valid(owed_valid),
      .out_ready(owed_pop),
      .out_data (owed_len),
      /* verilator lint_off PINCONNECTEMPTY */
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign w_in_last = w_beat_q == owed_len;
  assign w_in = '{data: host_wdata, strb: host_wstrb, last: w_in_last};
  assign w_skid_in_valid = host_wvalid && port_ready_q && owed_valid;
  assign host_wready = w_skid_in_ready && port_ready_q && owed_valid;
  assign w_accept = host_wvalid && host_wready;
  assign owed_pop = w_accept && w_in_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_beat_q <= '0;
    end else if (w_accept) begin
      w_beat_q <= w_in_last ? '0 : w_beat_q + 8'd1;
    end
  end

  ade_skid #(
      .WIDTH(WBEAT_W)
  ) u_w_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (w_skid_in_valid),
      .in_ready (w_skid_in_ready),
      .in_data  (w_in),
      .out_valid(w_out_valid),
      .out_ready(w_out_ready),
      .out_data (w_out)
  );

  assign w_held = !w_skid_in_ready;

  // AWs handed to the request unit whose last W beat has not followed. A beat
  // passes only for one of them.
  assign aw_handoff = host_req_aw_valid && host_req_aw_ready;
  assign w_last_handoff = host_req_w_valid && host_req_w_ready && host_req_w.last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_owed_q <= '0;
    end else if (aw_handoff != w_last_handoff) begin
      req_owed_q <= aw_handoff ? req_owed_q + OWED_W'(1) : req_owed_q - OWED_W'(1);
    end
  end

  assign w_pass = w_out_valid && (req_owed_q != '0) && !w_order_block;
  assign host_req_w_valid = w_pass;
  assign host_req_w = w_out;
  assign w_out_ready = w_pass && host_req_w_ready;

  // ==========================================================================
  // Join order of reads and writes
  // ==========================================================================

  // A read joins at its AR and a write at its last W beat, and on a tie the
  // write goes first. Each skid buffer holds at most one of them, so one flag
  // records which of two held ones came first. A read held by FLUSH does not
  // hold back the writes that FLUSH waits for.
  logic w_first;
  logic order_q;

  always_comb begin
    if (!ar_held) begin
      w_first = 1'b1;
    end else if (!w_held) begin
      w_first = 1'b0;
    end else begin
      w_first = order_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_q <= 1'b0;
    end else begin
      order_q <= w_first;
    end
  end

  // A last beat offered during FLUSH stays offered when the FLUSH ends
  logic w_offered_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_offered_q <= 1'b0;
    end else begin
      w_offered_q <= host_req_w_valid && !host_req_w_ready;
    end
  end

  assign ar_order_block = w_out_valid && w_out.last && w_first;
  assign w_order_block  = w_out.last && ar_out_valid && !w_first && !ar_flush_hold && !w_offered_q;

  // ==========================================================================
  // R and B return
  // ==========================================================================

  logic        r_out_valid;
  host_rbeat_t r_out;
  logic        b_out_valid;
  host_bresp_t b_out;

  ade_skid #(
      .WIDTH(RBEAT_W)
  ) u_r_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (req_host_r_valid),
      .in_ready (req_host_r_ready),
      .in_data  (req_host_r),
      .out_valid(r_out_valid),
      .out_ready(host_rready),
      .out_data (r_out)
  );

  ade_skid #(
      .WIDTH(BRESP_W)
  ) u_b_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (req_host_b_valid),
      .in_ready (req_host_b_ready),
      .in_data  (req_host_b),
      .out_valid(b_out_valid),
      .out_ready(host_bready),
      .out_data (b_out)
  );

  // A response still in a skid buffer when a zeroize starts leaves as SLVERR
  // with zero data, so no plaintext and no OKAY leaves after the command. A
  // beat still waiting when the zeroize ends keeps that form until taken.
  logic r_scrub;
  logic r_scrub_q;
  logic b_scrub;
  logic b_scrub_q;

  assign r_scrub = ctl_zeroize || r_scrub_q;
  assign b_scrub = ctl_zeroize || b_scrub_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_scrub_q <= 1'b0;
      b_scrub_q <= 1'b0;
    end else begin
      r_scrub_q <= r_scrub && host_rvalid && !host_rready;
      b_scrub_q <= b_scrub && host_bvalid && !host_bready;
    end
  end

  assign host_rvalid = r_out_valid;
  assign host_rid    = r_out.id;
  assign host_rlast  = r_out.last;
  assign host_rdata  = r_scrub ? '0 : r_out.data;
  assign host_rresp  = r_scrub ? RESP_SLVERR : r_out.resp;

  assign host_bvalid = b_out_valid;
  assign host_bid    = b_out.id;
  assign host_bresp  = b_scrub ? RESP_SLVERR : b_out.resp;

  // ==========================================================================
  // Error events
  // ==========================================================================

  // Refused bursts raise their event when their response is sent: a read at
  // its last R beat, a write at its B.
  logic                     ar_handoff;
  logic                     r_response;
  logic                     b_response;
  logic                     locked;
  logic                     rd_due_valid;
  host_check_e              rd_due_check;
  logic        [LINE_W-1:0] rd_due_index;
  logic                     rd_due_keep;
  logic                     rd_due_pop;
  logic                     wr_due_valid;
  host_check_e              wr_due_check;
  logic        [LINE_W-1:0] wr_due_index;
  logic                     wr_due_keep;
  logic                     wr_due_pop;
  logic                     rd_waited_q;
  logic                     wr_waited_q;
  logic                     rd_wins;
  logic                     pick_rd;
  logic                     pick_wr;
  host_check_e              pick_check;
  logic        [LINE_W-1:0] pick_index;
  logic                     pick_keep;

  assign ar_handoff = host_req_ar_valid && host_req_ar_ready;
  assign r_response = host_rvalid && host_rready && host_rlast;
  assign b_response = host_bvalid && host_bready;
  assign locked     = ctl_state == ST_LOCKED;

  ade_mec_host_events u_rd_events (
      .clk          (clk),
      .rst_n        (rst_n),
      .handoff      (ar_handoff),
      .handoff_event(ar_event),
      .handoff_check(ar_check),
      .handoff_index(ar_out.addr[HADDR_W-1:6]),
      .room         (ar_event_room),
      .response     (r_response),
      .response_resp(axi_resp_e'(host_rresp)),
      .zeroize      (r_scrub),
      .locked       (locked),
      .due_valid    (rd_due_valid),
      .due_check    (rd_due_check),
      .due_index    (rd_due_index),
      .due_keep     (rd_due_keep),
      .due_pop      (rd_due_pop)
  );

  ade_mec_host_events u_wr_events (
      .clk          (clk),
      .rst_n        (rst_n),
      .handoff      (aw_handoff),
      .handoff_event(aw_event),
      .handoff_check(aw_check),
      .handoff_index(aw_out.addr[HADDR_W-1:6]),
      .room         (aw_event_room),
      .response     (b_response),
      .response_resp(axi_resp_e'(host_bresp)),
      .zeroize      (b_scrub),
      .locked       (locked),
      .due_valid    (wr_due_valid),
      .due_check    (wr_due_check),
      .due_index    (wr_due_index),
      .due_keep     (wr_due_keep),
      .due_pop      (wr_due_pop)
  );

  // One event a cycle. Of two due together the lower code goes first and a
  // read before a write, except that one which waited a cycle goes next.
  always_comb begin
    if (wr_waited_q) begin
      rd_wins = 1'b0;
    end else if (rd_waited_q) begin
      rd_wins = 1'b1;
    end else begin
      rd_wins = !((rd_due_check == HCHK_STATE) && (wr_due_check == HCHK_BURST));
    end
  end

  assign pick_rd = rd_due_valid && (!wr_due_valid || rd_wins);
  assign pick_wr = wr_due_valid && !pick_rd;
  assign rd_due_pop = pick_rd;
  assign wr_due_pop = pick_wr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_waited_q <= 1'b0;
      wr_waited_q <= 1'b0;
    end else begin
      rd_waited_q <= rd_due_valid && !pick_rd;
      wr_waited_q <= wr_due_valid && !pick_wr;
    end
  end

  assign pick_check = pick_rd ? rd_due_check : wr_due_check;
  assign pick_index = pick_rd ? rd_due_index : wr_due_index;
  assign pick_keep  = pick_rd ? rd_due_keep : wr_due_keep;

  // Registered event outputs
  logic       err_valid_q;
  err_event_t err_q;
  logic       decerr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_valid_q <= 1'b0;
      decerr_q    <= 1'b0;
    end else begin
      err_valid_q <= (pick_rd || pick_wr) && pick_keep && (pick_check != HCHK_DECERR);
      decerr_q    <= (pick_rd || pick_wr) && pick_keep && (pick_check == HCHK_DECERR);
    end
  end

  always_ff @(posedge clk) begin
    if (pick_rd || pick_wr) begin
      err_q.code  <= (pick_check == HCHK_STATE) ? ERR_STATE : ERR_BURST;
      err_q.node  <= 1'b0;
      err_q.level <= '0;
      err_q.index <= (pick_check == HCHK_STATE) ? '0 : pick_index;
    end
  end

  assign host_ctl_err_valid  = err_valid_q;
  assign host_ctl_err        = err_q;
  assign host_ctl_decerr     = decerr_q;

  // Traffic counts, in the cycle the last R beat or the B is taken
  assign host_ctl_read_done  = r_response;
  assign host_ctl_write_done = b_response;

endmodule
