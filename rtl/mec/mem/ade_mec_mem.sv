// ============================================================================
// ade_mec_mem.sv : memory AXI4 master of the memory-encryption controller
// ============================================================================

module ade_mec_mem
  import ade_mec_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Control
    input  mec_state_e ctl_state,
    input  logic       ctl_zeroize,
    output logic       mem_ctl_idle,

    // Request unit
    input  logic       req_mem_rcmd_valid,
    output logic       req_mem_rcmd_ready,
    input  req_rcmd_t  req_mem_rcmd,
    input  logic       req_mem_wcmd_valid,
    output logic       req_mem_wcmd_ready,
    input  req_wcmd_t  req_mem_wcmd,
    output logic       mem_req_wline_sent,
    output logic       mem_req_rbeat_valid,
    output req_rbeat_t mem_req_rbeat,
    output logic       mem_req_bresp_valid,
    output req_bresp_t mem_req_bresp,

    // Tree unit
    input  logic                     tree_mem_rcmd_valid,
    output logic                     tree_mem_rcmd_ready,
    input  node_cmd_t                tree_mem_rcmd,
    input  logic                     tree_mem_wcmd_valid,
    output logic                     tree_mem_wcmd_ready,
    input  node_cmd_t                tree_mem_wcmd,
    input  logic                     tree_mem_wbeat_valid,
    output logic                     tree_mem_wbeat_ready,
    input  logic        [DATA_W-1:0] tree_mem_wbeat,
    output logic                     mem_tree_rbeat_valid,
    output node_rbeat_t              mem_tree_rbeat,
    output logic                     mem_tree_bresp_valid,
    output node_bresp_t              mem_tree_bresp,

    // XTS and MAC units
    input  logic                    xts_mem_wdata_valid,
    input  logic       [DATA_W-1:0] xts_mem_wdata,
    output logic                    mem_xts_cipher_valid,
    input  logic                    mem_xts_cipher_ready,
    output ctx_block_t              mem_xts_cipher,
    output logic                    mem_mac_rd_block_valid,
    output ctx_block_t              mem_mac_rd_block,

    // Memory AXI4 master
    output logic [   ID_W-1:0] mem_awid,
    output logic [MADDR_W-1:0] mem_awaddr,
    output logic [        7:0] mem_awlen,
    output logic [        2:0] mem_awsize,
    output logic [        1:0] mem_awburst,
    output logic               mem_awvalid,
    input  logic               mem_awready,
    output logic [ DATA_W-1:0] mem_wdata,
    output logic [ STRB_W-1:0] mem_wstrb,
    output logic               mem_wlast,
    output logic               mem_wvalid,
    input  logic               mem_wready,
    input  logic [   ID_W-1:0] mem_bid,
    input  logic [        1:0] mem_bresp,
    input  logic               mem_bvalid,
    output logic               mem_bready,
    output logic [   ID_W-1:0] mem_arid,
    output logic [MADDR_W-1:0] mem_araddr,
    output logic [        7:0] mem_arlen,
    output logic [        2:0] mem_arsize,
    output logic [        1:0] mem_arburst,
    output logic               mem_arvalid,
    input  logic               mem_arready,
    input  logic [   ID_W-1:0] mem_rid,
    input  logic [ DATA_W-1:0] mem_rdata,
    input  logic [        1:0] mem_rresp,
    input  logic               mem_rlast,
    input  logic               mem_rvalid,
    output logic               mem_rready
);

  // ==========================================================================
  // Parameters and types
  // ==========================================================================

  localparam int INDEX_W = ID_W - 2;
  localparam int SLOTS = 2 ** SLOT_W;
  localparam int WDATA_DEPTH = MEM_WQ_LINES * LINE_BEATS;
  localparam int W_ORDER_DEPTH = MEM_WQ_LINES;
  localparam int W_OWED_W = $clog2(W_ORDER_DEPTH + 1);
  localparam int COUNT_W = 8;

  localparam logic [2:0] SIZE_BEAT = 3'd4;
  localparam logic [7:0] LEN_LINE = 8'd3;
  localparam logic [7:0] LEN_BEAT = 8'd0;

  typedef struct packed {
    mem_kind_e          kind;
    logic [INDEX_W-1:0] index;
  } mem_id_t;

  // W beats owed by one AW. MAC writes carry their one beat.
  typedef struct packed {
    mem_kind_e         kind;
    logic [DATA_W-1:0] data;
    logic [STRB_W-1:0] strb;
  } w_order_t;

  typedef struct packed {
    mem_id_t           id;
    logic [DATA_W-1:0] data;
    axi_resp_e         resp;
    logic              last;
  } r_beat_t;

  localparam int W_ORDER_W = $bits(w_order_t);
  localparam int R_BEAT_W = $bits(r_beat_t);

  // ==========================================================================
  // Issue control
  // ==========================================================================

  // No port takes a transfer before the first edge after reset
  logic port_ready_q;
  logic issue_ok;
  logic abandon;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_ready_q <= 1'b0;
    end else begin
      port_ready_q <= 1'b1;
    end
  end

  // New transactions only in INIT, READY and FLUSH. Once locked, off or
  // zeroizing, W beats still owed are sent with no strobes, because their
  // data may never come.
  assign issue_ok = !ctl_zeroize &&
      ((ctl_state == ST_INIT) || (ctl_state == ST_READY) || (ctl_state == ST_FLUSH));
  assign abandon = ctl_zeroize || (ctl_state == ST_LOCKED) || (ctl_state == ST_OFF);

  // ==========================================================================
  // AR
  // ==========================================================================

  // Node reads go first: every request behind a walk waits for them, and
  // each walk has at most one read in flight.
  logic                  ar_valid_q;
  mem_id_t               ar_id_q;
  logic    [MADDR_W-1:0] ar_addr_q;
  logic    [        7:0] ar_len_q;
  logic                  ar_slot_free;
  logic                  ar_load;
  logic                  ar_pick_tree;
  logic                  ar_sent;

  assign ar_slot_free = !ar_valid_q || mem_arready;
  assign tree_mem_rcmd_ready = ar_slot_free && issue_ok;
  assign req_mem_rcmd_ready = ar_slot_free && issue_ok && !tree_mem_rcmd_valid;
  assign ar_pick_tree = tree_mem_rcmd_valid;
  assign ar_load = (tree_mem_rcmd_valid || req_mem_rcmd_valid) && ar_slot_free && issue_ok;
  assign ar_sent = mem_arvalid && mem_arready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_valid_q <= 1'b0;
    end else if (ar_slot_free) begin
      ar_valid_q <= ar_load;
    end
  end

  // MAC accesses read the 16-byte beat that holds the line's 8 bytes
  always_ff @(posedge clk) begin
    if (ar_load) begin
      if (ar_pick_tree) begin
        ar_id_q   <= '{kind: MEM_NODE, index: INDEX_W'(tree_mem_rcmd.slot)};
        ar_addr_q <= tree_mem_rcmd.addr;
        ar_len_q  <= LEN_LINE;
      end else begin
        ar_id_q <= '{kind: req_mem_rcmd.kind, index: INDEX_W'(req_mem_rcmd.tag)};
        ar_addr_q <= (req_mem_rcmd.kind == MEM_MAC) ? {req_mem_rcmd.addr[MADDR_W-1:4], 4'd0} :
            req_mem_rcmd.addr;
        ar_len_q <= (req_mem_rcmd.kind == MEM_MAC) ? LEN_BEAT : LEN_LINE;
      end
    end
  end

  assign mem_arvalid = ar_valid_q;
  assign mem_arid    = ar_id_q;
  assign mem_araddr  = ar_addr_q;
  assign mem_arlen   = ar_len_q;
  assign mem_arsize  = SIZE_BEAT;
  assign mem_arburst = BURST_INCR;

  // ==========================================================================
  // AW
  // ==========================================================================

  // Write-backs go first: a walk may wait for the entry they free. An AW is
  // loaded only with room for its W beats in the order queue.
  logic                    aw_valid_q;
  mem_id_t                 aw_id_q;
  logic     [ MADDR_W-1:0] aw_addr_q;
  logic     [         7:0] aw_len_q;
  w_order_t                aw_order_q;
  logic                    aw_new_q;
  logic     [W_OWED_W-1:0] w_owed_q;
  logic                    aw_slot_free;
  logic                    aw_room;
  logic                    aw_load;
  logic                    aw_pick_tree;
  logic                    aw_sent;
  logic                    w_last_sent;

  assign aw_slot_free = !aw_valid_q || mem_awready;
  assign aw_room = w_owed_q != W_OWED_W'(W_ORDER_DEPTH);
  assign tree_mem_wcmd_ready = aw_slot_free && aw_room && issue_ok;
  assign req_mem_wcmd_ready = aw_slot_free && aw_room && issue_ok && !tree_mem_wcmd_valid;
  assign aw_pick_tree = tree_mem_wcmd_valid;
  assign aw_load = (tree_mem_wcmd_valid || req_mem_wcmd_valid) && aw_slot_free && aw_room &&
      issue_ok;
  assign aw_sent = mem_awvalid && mem_awready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_valid_q <= 1'b0;
    end else if (aw_slot_free) begin
      aw_valid_q <= aw_load;
    end
  end

  always_ff @(posedge clk) begin
    if (aw_load) begin
      if (aw_pick_tree) begin
        aw_id_q    <= '{kind: MEM_NODE, index: INDEX_W'(tree_mem_wcmd.slot)};
        aw_addr_q  <= tree_mem_wcmd.addr;
        aw_len_q   <= LEN_LINE;
        aw_order_q <= '{kind: MEM_NODE, data: '0, strb: '0};
      end else begin
        aw_id_q <= '{kind: req_mem_wcmd.kind, index: INDEX_W'(req_mem_wcmd.tag)};
        aw_addr_q <= (req_mem_wcmd.kind == MEM_MAC) ? {req_mem_wcmd.addr[MADDR_W-1:4], 4'd0} :
            req_mem_wcmd.addr;
        aw_len_q <= (req_mem_wcmd.kind == MEM_MAC) ? LEN_BEAT : LEN_LINE;
        aw_order_q <= '{
            kind: req_mem_wcmd.kind,
            data: req_mem_wcmd.data,
            strb: req_mem_wcmd.strb
        };
      end
    end
  end

  // First cycle of each AW offer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_new_q <= 1'b0;
    end else begin
      aw_new_q <= aw_load;
    end
  end

  // AWs loaded whose last W beat has not been sent
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_owed_q <= '0;
    end else if (aw_load != w_last_sent) begin
      w_owed_q <= aw_load ? w_owed_q + W_OWED_W'(1) : w_owed_q - W_OWED_W'(1);
    end
  end

  assign mem_awvalid = aw_valid_q;
  assign mem_awid    = aw_id_q;
  assign mem_awaddr  = aw_addr_q;
  assign mem_awlen   = aw_len_q;
  assign mem_awsize  = SIZE_BEAT;
  assign mem_awburst = BURST_INCR;

  // ==========================================================================
  // W
  // ==========================================================================

  logic                   order_valid;
  w_order_t               order_head;
  logic                   order_pop;
  logic                   wdata_valid;
  logic      [DATA_W-1:0] wdata_head;
  logic                   wdata_pop;
  logic                   w_valid_q;
  logic      [DATA_W-1:0] w_data_q;
  logic      [STRB_W-1:0] w_strb_q;
  logic                   w_last_q;
  mem_kind_e              w_kind_q;
  logic      [BEAT_W-1:0] w_beat_q;
  logic                   w_slot_free;
  logic                   w_source_valid;
  logic                   w_load;
  logic                   w_load_last;
  logic      [DATA_W-1:0] w_load_data;
  logic      [STRB_W-1:0] w_load_strb;
  logic                   wline_sent_q;

  // The entry is queued in the first cycle its AW is offered, not at the AW
  // handshake, because a slave may hold AWREADY until it sees WVALID. The
  // write enable comes from a flop to keep the issue logic off the queue.
  ade_fifo #(
      .WIDTH(W_ORDER_W),
      .DEPTH(W_ORDER_DEPTH)
  ) u_w_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (aw_new_q),
      /* verilator lint_off PINCONNECTEMPTY */
      .in_ready (),
      /* verilator lint_on PINCONNECTEMPTY */
      .in_data  (aw_order_q),
      .out_valid(order_valid),
      .out_ready(order_pop),
      .out_data (order_head),
      /* verilator lint_off PINCONNECTEMPTY */
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Ciphertext of data lines in command order. The request unit reserves its
  // room, so the queue takes every block the XTS unit sends.
  ade_fifo #(
      .WIDTH(DATA_W),
      .DEPTH(WDATA_DEPTH)
  ) u_wdata (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (xts_mem_wdata_valid),
      /* verilator lint_off PINCONNECTEMPTY */
      .in_ready (),
      /* verilator lint_on PINCONNECTEMPTY */
      .in_data  (xts_mem_wdata),
      .out_valid(wdata_valid),
      .out_ready(wdata_pop),
      .out_data (wdata_head),
      /* verilator lint_off PINCONNECTEMPTY */
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign w_slot_free = !w_valid_q || mem_wready;

  always_comb begin
    w_source_valid = 1'b1;
    w_load_data    = '0;
    w_load_strb    = '0;
    if (!abandon) begin
      case (order_head.kind)
        MEM_DATA: begin
          w_source_valid = wdata_valid;
          w_load_data    = wdata_head;
          w_load_strb    = '1;
        end
        MEM_NODE: begin
          w_source_valid = tree_mem_wbeat_valid;
          w_load_data    = tree_mem_wbeat;
          w_load_strb    = '1;
        end
        default: begin
          w_load_data = order_head.data;
          w_load_strb = order_head.strb;
        end
      endcase
    end
  end

  assign w_load = order_valid && w_slot_free && w_source_valid;
  assign w_load_last = (order_head.kind == MEM_MAC) || (w_beat_q == BEAT_W'(LINE_BEATS - 1));
  assign order_pop = w_load && w_load_last;

  // Blocks left over when the port gives up on its writes are drained
  assign wdata_pop = abandon ? wdata_valid : (w_load && (order_head.kind == MEM_DATA));
  assign tree_mem_wbeat_ready = abandon ||
      (order_valid && w_slot_free && (order_head.kind == MEM_NODE));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_beat_q <= '0;
    end else if (w_load) begin
      w_beat_q <= w_load_last ? '0 : w_beat_q + BEAT_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_valid_q <= 1'b0;
    end else if (w_slot_free) begin
      w_valid_q <= w_load;
    end
  end

  always_ff @(posedge clk) begin
    if (w_load) begin
      w_data_q <= w_load_data;
      w_strb_q <= w_load_strb;
      w_last_q <= w_load_last;
      w_kind_q <= order_head.kind;
    end
  end

  assign mem_wvalid  = w_valid_q;
  assign mem_wdata   = w_data_q;
  assign mem_wstrb   = w_strb_q;
  assign mem_wlast   = w_last_q;
  assign w_last_sent = mem_wvalid && mem_wready && mem_wlast;

  // A data line's queue room returns once its last beat has left
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wline_sent_q <= 1'b0;
    end else begin
      wline_sent_q <= w_last_sent && (w_kind_q == MEM_DATA);
    end
  end

  assign mem_req_wline_sent = wline_sent_q;

  // ==========================================================================
  // R
  // ==========================================================================

  logic                 r_in_valid;
  logic                 r_in_ready;
  r_beat_t              r_in;
  logic                 r_valid;
  logic                 r_ready;
  r_beat_t              r_out;
  logic                 r_is_data;
  logic                 r_is_mac;
  logic                 r_is_node;
  logic                 r_fire;
  logic                 r_pop;
  logic    [BEAT_W-1:0] r_beat;
  logic    [BEAT_W-1:0] data_beat_q[REQ_DEPTH];
  logic    [BEAT_W-1:0] node_beat_q[    SLOTS];
  logic    [ TAG_W-1:0] r_tag;
  logic    [SLOT_W-1:0] r_slot;

  assign r_in = '{id: mem_rid, data: mem_rdata, resp: axi_resp_e'(mem_rresp), last: mem_rlast};
  assign r_in_valid = mem_rvalid && port_ready_q;
  assign mem_rready = r_in_ready && port_ready_q;

  // The skid buffer parks a data beat whose tweak is not yet in the table, so
  // rready comes from a flop.
  ade_skid #(
      .WIDTH(R_BEAT_W)
  ) u_r_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (r_in_valid),
      .in_ready (r_in_ready),
      .in_data  (r_in),
      .out_valid(r_valid),
      .out_ready(r_ready),
      .out_data (r_out)
  );

  assign r_is_data = r_out.id.kind == MEM_DATA;
  assign r_is_mac  = r_out.id.kind == MEM_MAC;
  assign r_is_node = r_out.id.kind == MEM_NODE;
  assign r_tag     = r_out.id.index[TAG_W-1:0];
  assign r_slot    = r_out.id.index[SLOT_W-1:0];

  // Beats of one ID arrive in order, so a count per ID numbers them
  always_comb begin
    if (r_is_data) begin
      r_beat = data_beat_q[r_tag];
    end else if (r_is_node) begin
      r_beat = node_beat_q[r_slot];
    end else begin
      r_beat = '0;
    end
  end

  // Beats are dropped during a zeroize
  assign r_ready = ctl_zeroize || !r_is_data || mem_xts_cipher_ready;
  assign r_pop   = r_valid && r_ready;
  assign r_fire  = r_pop && !ctl_zeroize;

  for (genvar tag = 0; tag < REQ_DEPTH; tag++) begin : g_data_beat
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        data_beat_q[tag] <= '0;
      end else if (r_pop && r_is_data && (r_tag == TAG_W'(tag))) begin
        data_beat_q[tag] <= r_out.last ? '0 : data_beat_q[tag] + BEAT_W'(1);
      end
    end
  end

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_node_beat
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        node_beat_q[slot] <= '0;
      end else if (r_pop && r_is_node && (r_slot == SLOT_W'(slot))) begin
        node_beat_q[slot] <= r_out.last ? '0 : node_beat_q[slot] + BEAT_W'(1);
      end
    end
  end

  // Routing by kind
  assign mem_xts_cipher_valid = r_valid && r_is_data && !ctl_zeroize;
  assign mem_xts_cipher = '{ctx: {1'b0, r_tag}, beat: r_beat, block: r_out.data};

  assign mem_mac_rd_block_valid = r_fire && (r_is_data || r_is_node);
  assign mem_mac_rd_block = '{
          ctx: r_is_node ? {1'b1, TAG_W'(r_slot)} : {1'b0, r_tag},
          beat: r_beat,
          block: r_out.data
      };

  assign mem_req_rbeat_valid = r_fire && (r_is_data || r_is_mac);
  assign mem_req_rbeat = '{
          tag: r_tag,
          kind: r_out.id.kind,
          beat: r_beat,
          data: r_out.data,
          error: r_out.resp != RESP_OKAY
      };

  assign mem_tree_rbeat_valid = r_fire && r_is_node;
  assign mem_tree_rbeat = '{
          slot: r_slot,
          beat: r_beat,
          data: r_out.data,
          error: r_out.resp != RESP_OKAY
      };

  // ==========================================================================
  // B
  // ==========================================================================

  logic      b_valid_q;
  mem_id_t   b_id_q;
  axi_resp_e b_resp_q;
  logic      b_take;

  assign mem_bready = port_ready_q;
  assign b_take = mem_bvalid && mem_bready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
    end else begin
      b_valid_q <= b_take;
    end
  end

  always_ff @(posedge clk) begin
    if (b_take) begin
      b_id_q   <= mem_bid;
      b_resp_q <= axi_resp_e'(mem_bresp);
    end
  end

  assign mem_req_bresp_valid = b_valid_q && !ctl_zeroize &&
      ((b_id_q.kind == MEM_DATA) || (b_id_q.kind == MEM_MAC));
  assign mem_req_bresp = '{
          tag: b_id_q.index[TAG_W-1:0],
          kind: b_id_q.kind,
          error: b_resp_q != RESP_OKAY
      };

  assign mem_tree_bresp_valid = b_valid_q && !ctl_zeroize && (b_id_q.kind == MEM_NODE);
  assign mem_tree_bresp = '{slot: b_id_q.index[SLOT_W-1:0], error: b_resp_q != RESP_OKAY};

  // ==========================================================================
  // Outstanding transactions
  // ==========================================================================

  logic [COUNT_W-1:0] reads_q;
  logic [COUNT_W-1:0] writes_q;
  logic               read_done;

  assign read_done = r_pop && r_out.last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_q <= '0;
    end else if (ar_sent != read_done) begin
      reads_q <= ar_sent ? reads_q + COUNT_W'(1) : reads_q - COUNT_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writes_q <= '0;
    end else if (aw_sent != b_take) begin
      writes_q <= aw_sent ? writes_q + COUNT_W'(1) : writes_q - COUNT_W'(1);
    end
  end

  assign mem_ctl_idle = !ar_valid_q && !aw_valid_q && (reads_q == '0) && (writes_q == '0) &&
      !b_valid_q;

endmodule
