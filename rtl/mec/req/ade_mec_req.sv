// ============================================================================
// ade_mec_req.sv : request unit
// ============================================================================

module ade_mec_req
  import ade_mec_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Control
    input  mec_state_e ctl_state,
    // LINES_LOG and LOCK_ON_FAIL act in the other units
    /* verilator lint_off UNUSEDSIGNAL */
    input  mec_cfg_t   ctl_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       ctl_zeroize,
    output logic       req_ctl_zeroized,
    output logic       req_ctl_err_valid,
    output err_event_t req_ctl_err,

    // Host port
    input  logic        host_req_ar_valid,
    output logic        host_req_ar_ready,
    input  host_req_t   host_req_ar,
    input  logic        host_req_aw_valid,
    output logic        host_req_aw_ready,
    input  host_req_t   host_req_aw,
    input  logic        host_req_w_valid,
    output logic        host_req_w_ready,
    // The beats are counted by awlen, so wlast is not used
    /* verilator lint_off UNUSEDSIGNAL */
    input  host_wbeat_t host_req_w,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic        req_host_r_valid,
    input  logic        req_host_r_ready,
    output host_rbeat_t req_host_r,
    output logic        req_host_b_valid,
    input  logic        req_host_b_ready,
    output host_bresp_t req_host_b,

    // Tree unit
    output logic         req_tree_lookup_valid,
    input  logic         req_tree_lookup_ready,
    output tree_lookup_t req_tree_lookup,
    input  logic         tree_req_result_valid,
    input  tree_result_t tree_req_result,
    output logic         req_tree_idle,

    // XTS unit
    output logic                   req_xts_rd_job_valid,
    input  logic                   req_xts_rd_job_ready,
    output xts_job_t               req_xts_rd_job,
    output logic                   req_xts_wr_job_valid,
    input  logic                   req_xts_wr_job_ready,
    output xts_job_t               req_xts_wr_job,
    input  logic                   xts_req_tweak_done_valid,
    input  logic       [TAG_W-1:0] xts_req_tweak_done,
    input  logic                   xts_req_plain_valid,
    input  ctx_block_t             xts_req_plain,

    // MAC unit; only the first 8 tag bytes are used
    input logic     mac_req_rd_tag_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input mac_tag_t mac_req_rd_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic     mac_req_wr_tag_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input mac_tag_t mac_req_wr_tag,
    /* verilator lint_on UNUSEDSIGNAL */

    // Memory port
    output logic       req_mem_rcmd_valid,
    input  logic       req_mem_rcmd_ready,
    output req_rcmd_t  req_mem_rcmd,
    output logic       req_mem_wcmd_valid,
    input  logic       req_mem_wcmd_ready,
    output req_wcmd_t  req_mem_wcmd,
    input  logic       mem_req_wline_sent,
    input  logic       mem_req_rbeat_valid,
    // The beat number of a read beat is not needed
    /* verilator lint_off UNUSEDSIGNAL */
    input  req_rbeat_t mem_req_rbeat,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       mem_req_bresp_valid,
    // Data and MAC write responses count alike
    /* verilator lint_off UNUSEDSIGNAL */
    input  req_bresp_t mem_req_bresp
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int WCOUNT_W = $clog2(REQ_DEPTH / 2 + 1);

  // ==========================================================================
  // Mode
  // ==========================================================================

  // Outside READY and FLUSH, and during a zeroize, nothing new is issued and
  // every request not yet answered is answered with SLVERR
  logic failmode;
  logic zeroize;

  assign zeroize  = ctl_zeroize;
  assign failmode = zeroize || !((ctl_state == ST_READY) || (ctl_state == ST_FLUSH));

  // ==========================================================================
  // Nets between the submodules
  // ==========================================================================

  // Allocation
  logic                                     ar_room;
  logic                                     aw_room;
  logic                                     rec_room;
  logic        [     TAG_W-1:0]             ar_tag;
  logic        [     TAG_W-1:0]             aw_tag;
  logic        [     TAG_W-1:0]             aw_rec;
  logic                                     ar_take;
  logic                                     aw_take;
  logic                                     ar_refused;
  logic                                     aw_refused;
  logic        [    LINE_W-1:0]             ar_line;
  logic        [    LINE_W-1:0]             aw_line;

  // W intake
  logic                                     line_wr;
  logic        [     TAG_W-1:0]             line_tag;
  logic        [LINE_BEATS-1:0][DATA_W-1:0] line_data;
  logic        [LINE_BEATS-1:0][STRB_W-1:0] line_strb;
  logic                                     wlast_valid;
  logic        [     TAG_W-1:0]             wlast_tag;
  logic                                     wlast_full;
  logic                                     wlast_refused;

  // Table view
  logic        [ REQ_DEPTH-1:0]             busy;
  logic        [ REQ_DEPTH-1:0]             hz_active;
  logic        [ REQ_DEPTH-1:0]             ent_issued;
  logic        [ REQ_DEPTH-1:0]             ent_write;
  logic        [ REQ_DEPTH-1:0]             ent_full;
  logic        [ REQ_DEPTH-1:0]             ent_zero;
  logic        [    LINE_W-1:0]             ent_line        [REQ_DEPTH];
  logic        [     CTR_W-1:0]             ent_ctr         [REQ_DEPTH];
  logic        [     TAG_W-1:0]             ent_rec         [REQ_DEPTH];
  // Read by the checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [ REQ_DEPTH-1:0]             ent_verified;
  logic        [ REQ_DEPTH-1:0]             ent_plain_done;
  logic        [  WCOUNT_W-1:0]             write_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [ REQ_DEPTH-1:0]             rel_ready;
  logic        [ REQ_DEPTH-1:0]             rel_fail;
  logic        [ REQ_DEPTH-1:0]             rel_zero;
  err_code_e                                ent_code        [REQ_DEPTH];
  logic        [ REQ_DEPTH-1:0]             ent_node;
  logic        [   LEVEL_W-1:0]             ent_level       [REQ_DEPTH];

  // Wants and progress
  logic        [ REQ_DEPTH-1:0]             look2_want;
  logic        [ REQ_DEPTH-1:0]             rcmd_want;
  logic        [ REQ_DEPTH-1:0]             rpad_want;
  logic        [ REQ_DEPTH-1:0]             data_want;
  logic        [ REQ_DEPTH-1:0]             wpad_want;
  logic        [ REQ_DEPTH-1:0]             mwr_want;
  logic                                     issue_valid;
  logic        [     TAG_W-1:0]             issue_tag;
  logic                                     look2_valid;
  logic        [     TAG_W-1:0]             look2_tag;
  logic                                     rd_tweak_take;
  logic        [     TAG_W-1:0]             rd_tweak_tag;
  logic                                     wr_tweak_take;
  logic        [     TAG_W-1:0]             wr_tweak_tag;
  logic                                     rcmd_pick;
  logic        [     TAG_W-1:0]             rcmd_pick_tag;
  logic                                     rcmd_data_take;
  logic                                     rcmd_mac_take;
  logic        [     TAG_W-1:0]             rcmd_take_tag;
  logic                                     rpad_take;
  logic        [     TAG_W-1:0]             rpad_tag;
  logic                                     data_start;
  logic        [     TAG_W-1:0]             data_tag;
  logic                                     wpad_take;
  logic        [     TAG_W-1:0]             wpad_tag;
  logic                                     mwr_pick;
  logic        [     TAG_W-1:0]             mwr_pick_tag;
  logic                                     mwr_take;
  logic        [     TAG_W-1:0]             mwr_take_tag;
  logic                                     wcmd_take;
  logic        [     TAG_W-1:0]             wcmd_take_rec;

  // MAC compare
  logic        [           1:0]             cmp_valid;
  logic        [           1:0][ TAG_W-1:0] cmp_tag;
  logic        [           1:0]             cmp_equal;
  logic        [     TAG_W-1:0]             cell_tag;
  logic        [DATA_MAC_W-1:0]             cell_mac;
  logic                                     stored_valid;
  logic        [DATA_MAC_W-1:0]             stored_mac;

  // Line buffers
  logic                                     wbuf_rd;
  logic        [     TAG_W-1:0]             wbuf_rd_tag;
  logic        [    BEAT_W-1:0]             wbuf_rd_beat;
  logic        [    DATA_W-1:0]             wbuf_rd_data;
  logic        [    STRB_W-1:0]             wbuf_rd_strb;
  logic                                     seq_rbuf_req;
  logic                                     seq_rbuf_grant;
  logic        [     TAG_W-1:0]             seq_rbuf_tag;
  logic        [    BEAT_W-1:0]             seq_rbuf_beat;
  logic                                     rout_rbuf_req;
  logic                                     rout_rbuf_grant;
  logic        [     TAG_W-1:0]             rout_rbuf_tag;
  logic        [    BEAT_W-1:0]             rout_rbuf_beat;
  logic        [    DATA_W-1:0]             rbuf_rd_data;
  logic                                     rbuf_cleared;

  // Release
  logic                                     burst_valid;
  logic                                     burst_ready;
  logic        [     TAG_W-1:0]             burst_tag;
  logic        [      ID_W-1:0]             burst_id;
  logic        [           5:0]             burst_offset;
  logic        [           7:0]             burst_len;
  logic        [           2:0]             burst_size;
  axi_burst_e                               burst_type;
  axi_resp_e                                burst_resp;
  logic                                     burst_zero;
  logic                                     rel_done;
  logic        [     TAG_W-1:0]             rel_done_tag;
  logic                                     r_valid;
  host_rbeat_t                              r_beat;

  // Completion queue
  logic                                     leave_valid;
  logic        [     TAG_W-1:0]             leave_tag;
  logic        [ REQ_DEPTH-1:0]             wcq_hz;
  logic        [    LINE_W-1:0]             wcq_line        [REQ_DEPTH];
  logic                                     wcq_empty;
  host_bresp_t                              b_beat;

  // Errors
  logic                                     rel_err_valid;
  err_code_e                                rel_err_code;
  logic                                     rel_err_node;
  logic        [   LEVEL_W-1:0]             rel_err_level;
  logic        [    LINE_W-1:0]             rel_err_line;
  logic                                     rel_err_busy;
  logic                                     wcq_err_valid;
  err_code_e                                wcq_err_code;
  logic                                     wcq_err_node;
  logic        [   LEVEL_W-1:0]             wcq_err_level;
  logic        [    LINE_W-1:0]             wcq_err_line;
  logic                                     wcq_err_busy;
  logic                                     mw_valid;
  logic        [    LINE_W-1:0]             mw_line;
  logic                                     mw_take;

  // ==========================================================================
  // Host requests
  // ==========================================================================

  // No request is taken before the first edge after reset
  logic                                     ports_ready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ports_ready_q <= 1'b0;
    end else begin
      ports_ready_q <= 1'b1;
    end
  end

  // A read's entry is free once its beats are in the R queue, and a write
  // record once its B is loaded, so the bursts answered but not yet taken by
  // the host are counted to keep each direction within REQ_DEPTH
  localparam int FLIGHT_W = $clog2(REQ_DEPTH + 1);

  logic [FLIGHT_W-1:0] reads_q;
  logic [FLIGHT_W-1:0] writes_q;
  logic                read_end;
  logic                write_end;

  assign read_end  = req_host_r_valid && req_host_r_ready && req_host_r.last;
  assign write_end = req_host_b_valid && req_host_b_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_q  <= '0;
      writes_q <= '0;
    end else begin
      reads_q  <= reads_q + FLIGHT_W'(ar_take) - FLIGHT_W'(read_end);
      writes_q <= writes_q + FLIGHT_W'(aw_take) - FLIGHT_W'(write_end);
    end
  end

  assign host_req_ar_ready = ar_room && ports_ready_q && (reads_q != FLIGHT_W'(REQ_DEPTH));
  assign host_req_aw_ready = aw_room && ports_ready_q && (writes_q != FLIGHT_W'(REQ_DEPTH));
  assign ar_take           = host_req_ar_valid && host_req_ar_ready;
  assign aw_take           = host_req_aw_valid && host_req_aw_ready;
  assign ar_refused        = (host_req_ar.check != HCHK_OK);
  assign aw_refused        = (host_req_aw.check != HCHK_OK);
  assign ar_line           = host_req_ar.addr[HADDR_W-1:6];
  assign aw_line           = host_req_aw.addr[HADDR_W-1:6];

  ade_mec_req_win u_win (
      .clk          (clk),
      .rst_n        (rst_n),
      .zeroize      (zeroize),
      .aw_push      (aw_take),
      .aw_tag       (aw_tag),
      .aw_offset    (host_req_aw.addr[5:0]),
      .aw_len       (host_req_aw.len),
      .aw_size      (host_req_aw.size),
      .aw_burst     (host_req_aw.burst),
      .aw_refused   (aw_refused),
      .w_valid      (host_req_w_valid),
      .w_ready      (host_req_w_ready),
      .w_data       (host_req_w.data),
      .w_strb       (host_req_w.strb),
      .line_wr      (line_wr),
      .line_tag     (line_tag),
      .line_data    (line_data),
      .line_strb    (line_strb),
      .wlast_valid  (wlast_valid),
      .wlast_tag    (wlast_tag),
      .wlast_full   (wlast_full),
      .wlast_refused(wlast_refused)
  );

  // ==========================================================================
  // Table, issue and sequencing
  // ==========================================================================

  ade_mec_req_table u_table (
      .clk             (clk),
      .rst_n           (rst_n),
      .failmode        (failmode),
      .zeroize         (zeroize),
      .ar_valid        (host_req_ar_valid),
      .aw_valid        (host_req_aw_valid),
      .rec_room        (rec_room),
      .ar_room         (ar_room),
      .aw_room         (aw_room),
      .ar_tag          (ar_tag),
      .aw_tag          (aw_tag),
      .ar_take         (ar_take),
      .ar_line         (ar_line),
      .ar_refused      (ar_refused),
      .aw_take         (aw_take),
      .aw_line         (aw_line),
      .aw_refused      (aw_refused),
      .aw_rec          (aw_rec),
      .wlast_valid     (wlast_valid),
      .wlast_tag       (wlast_tag),
      .wlast_full      (wlast_full),
      .issue_valid     (issue_valid),
      .issue_tag       (issue_tag),
      .look2_want      (look2_want),
      .look2_valid     (look2_valid),
      .look2_tag       (look2_tag),
      .result_valid    (tree_req_result_valid),
      .result          (tree_req_result),
      .rd_tweak_take   (rd_tweak_take),
      .rd_tweak_tag    (rd_tweak_tag),
      .wr_tweak_take   (wr_tweak_take),
      .wr_tweak_tag    (wr_tweak_tag),
      .tweak_done_valid(xts_req_tweak_done_valid),
      .tweak_done_tag  (xts_req_tweak_done),
      .rcmd_want       (rcmd_want),
      .rcmd_pick       (rcmd_pick),
      .rcmd_pick_tag   (rcmd_pick_tag),
      .rcmd_data_take  (rcmd_data_take),
      .rcmd_mac_take   (rcmd_mac_take),
      .rcmd_take_tag   (rcmd_take_tag),
      .rpad_want       (rpad_want),
      .rpad_take       (rpad_take),
      .rpad_tag        (rpad_tag),
      .rbeat_valid     (mem_req_rbeat_valid),
      .rbeat_tag       (mem_req_rbeat.tag),
      .rbeat_kind      (mem_req_rbeat.kind),
      .rbeat_error     (mem_req_rbeat.error),
      .plain_valid     (xts_req_plain_valid),
      .plain_tag       (xts_req_plain.ctx[TAG_W-1:0]),
      .rtag_valid      (mac_req_rd_tag_valid),
      .rtag_tag        (mac_req_rd_tag.ctx[TAG_W-1:0]),
      .cmp_valid       (cmp_valid),
      .cmp_tag         (cmp_tag),
      .cmp_equal       (cmp_equal),
      .data_want       (data_want),
      .data_start      (data_start),
      .data_tag        (data_tag),
      .wpad_want       (wpad_want),
      .wpad_take       (wpad_take),
      .wpad_tag        (wpad_tag),
      .wtag_valid      (mac_req_wr_tag_valid),
      .wtag_tag        (mac_req_wr_tag.ctx[TAG_W-1:0]),
      .mwr_want        (mwr_want),
      .mwr_pick        (mwr_pick),
      .mwr_pick_tag    (mwr_pick_tag),
      .mwr_take        (mwr_take),
      .mwr_take_tag    (mwr_take_tag),
      .rel_ready       (rel_ready),
      .rel_fail        (rel_fail),
      .rel_zero        (rel_zero),
      .ent_code        (ent_code),
      .ent_node        (ent_node),
      .ent_level       (ent_level),
      .rel_done        (rel_done),
      .rel_done_tag    (rel_done_tag),
      .leave_valid     (leave_valid),
      .leave_tag       (leave_tag),
      .busy            (busy),
      .hz_active       (hz_active),
      .ent_issued      (ent_issued),
      .ent_write       (ent_write),
      .ent_full        (ent_full),
      .ent_zero        (ent_zero),
      .ent_line        (ent_line),
      .ent_ctr         (ent_ctr),
      .ent_rec         (ent_rec),
      .ent_verified    (ent_verified),
      .ent_plain_done  (ent_plain_done),
      .write_count     (write_count)
  );

  ade_mec_req_issue u_issue (
      .clk         (clk),
      .rst_n       (rst_n),
      .failmode    (failmode),
      .zeroize     (zeroize),
      .wjoin_valid (wlast_valid && !wlast_refused && !failmode),
      .wjoin_tag   (wlast_tag),
      .wjoin_full  (wlast_full),
      .rjoin_valid (ar_take && !ar_refused && !failmode),
      .rjoin_tag   (ar_tag),
      .rjoin_offer (host_req_ar_valid && !ar_refused && !failmode),
      .rjoin_line  (ar_line),
      .hz_active   (hz_active),
      .ent_write   (ent_write),
      .ent_line    (ent_line),
      .wcq_hz      (wcq_hz),
      .wcq_line    (wcq_line),
      .look2_want  (look2_want),
      .issue_valid (issue_valid),
      .issue_tag   (issue_tag),
      .look2_valid (look2_valid),
      .look2_tag   (look2_tag),
      .lookup_valid(req_tree_lookup_valid),
      .lookup_ready(req_tree_lookup_ready),
      .lookup      (req_tree_lookup)
  );

  ade_mec_req_seq u_seq (
      .clk              (clk),
      .rst_n            (rst_n),
      .zeroize          (zeroize),
      .data_base        (ctl_cfg.data_base),
      .meta_base        (ctl_cfg.meta_base),
      .rd_tweak_push    (ar_take && !ar_refused && !failmode),
      .rd_tweak_push_tag(ar_tag),
      .wr_tweak_push    (aw_take && !aw_refused && !failmode),
      .wr_tweak_push_tag(aw_tag),
      .rd_tweak_take    (rd_tweak_take),
      .rd_tweak_tag     (rd_tweak_tag),
      .wr_tweak_take    (wr_tweak_take),
      .wr_tweak_tag     (wr_tweak_tag),
      .ent_line         (ent_line),
      .ent_ctr          (ent_ctr),
      .ent_rec          (ent_rec),
      .ent_full         (ent_full),
      .ent_zero         (ent_zero),
      .rcmd_want        (rcmd_want),
      .rpad_want        (rpad_want),
      .data_want        (data_want),
      .wpad_want        (wpad_want),
      .mwr_want         (mwr_want),
      .rcmd_pick        (rcmd_pick),
      .rcmd_pick_tag    (rcmd_pick_tag),
      .rcmd_data_take   (rcmd_data_take),
      .rcmd_mac_take    (rcmd_mac_take),
      .rcmd_take_tag    (rcmd_take_tag),
      .rpad_take        (rpad_take),
      .rpad_tag         (rpad_tag),
      .data_start       (data_start),
      .data_tag         (data_tag),
      .wpad_take        (wpad_take),
      .wpad_tag         (wpad_tag),
      .mwr_pick         (mwr_pick),
      .mwr_pick_tag     (mwr_pick_tag),
      .mwr_take         (mwr_take),
      .mwr_take_tag     (mwr_take_tag),
      .wcmd_take        (wcmd_take),
      .wcmd_take_rec    (wcmd_take_rec),
      .cell_tag         (cell_tag),
      .cell_mac         (cell_mac),
      .wbuf_rd          (wbuf_rd),
      .wbuf_rd_tag      (wbuf_rd_tag),
      .wbuf_rd_beat     (wbuf_rd_beat),
      .wbuf_rd_data     (wbuf_rd_data),
      .wbuf_rd_strb     (wbuf_rd_strb),
      .rbuf_req         (seq_rbuf_req),
      .rbuf_grant       (seq_rbuf_grant),
      .rbuf_tag         (seq_rbuf_tag),
      .rbuf_beat        (seq_rbuf_beat),
      .rbuf_data        (rbuf_rd_data),
      .rd_job_valid     (req_xts_rd_job_valid),
      .rd_job_ready     (req_xts_rd_job_ready),
      .rd_job           (req_xts_rd_job),
      .wr_job_valid     (req_xts_wr_job_valid),
      .wr_job_ready     (req_xts_wr_job_ready),
      .wr_job           (req_xts_wr_job),
      .rcmd_valid       (req_mem_rcmd_valid),
      .rcmd_ready       (req_mem_rcmd_ready),
      .rcmd             (req_mem_rcmd),
      .wcmd_valid       (req_mem_wcmd_valid),
      .wcmd_ready       (req_mem_wcmd_ready),
      .wcmd             (req_mem_wcmd),
      .wline_sent       (mem_req_wline_sent)
  );

  // ==========================================================================
  // MAC compare
  // ==========================================================================

  logic [REQ_DEPTH-1:0] entry_alloc;

  always_comb begin
    entry_alloc = '0;
    if (ar_take) entry_alloc[ar_tag] = 1'b1;
    if (aw_take) entry_alloc[aw_tag] = 1'b1;
  end

  // The stored MAC is the half of the beat that belongs to the line
  assign stored_valid = mem_req_rbeat_valid && !zeroize && (mem_req_rbeat.kind == MEM_MAC);
  assign stored_mac = ent_line[mem_req_rbeat.tag][0] ?
      mem_req_rbeat.data[DATA_W-1:DATA_MAC_W] : mem_req_rbeat.data[DATA_MAC_W-1:0];

  ade_mec_req_mac u_mac (
      .clk         (clk),
      .rst_n       (rst_n),
      .entry_alloc (entry_alloc),
      .stored_valid(stored_valid),
      .stored_tag  (mem_req_rbeat.tag),
      .stored_mac  (stored_mac),
      .rd_tag_valid(mac_req_rd_tag_valid && !zeroize),
      .rd_tag_entry(mac_req_rd_tag.ctx[TAG_W-1:0]),
      .rd_tag_mac  (mac_req_rd_tag.tag[DATA_MAC_W-1:0]),
      .wr_tag_valid(mac_req_wr_tag_valid && !zeroize),
      .wr_tag_entry(mac_req_wr_tag.ctx[TAG_W-1:0]),
      .wr_tag_mac  (mac_req_wr_tag.tag[DATA_MAC_W-1:0]),
      .cell_tag    (cell_tag),
      .cell_mac    (cell_mac),
      .cmp_valid   (cmp_valid),
      .cmp_tag     (cmp_tag),
      .cmp_equal   (cmp_equal)
  );

  // ==========================================================================
  // Line buffers
  // ==========================================================================

  logic rbuf_turn_q;

  // The release and the merge take turns on the read buffer port
  assign seq_rbuf_grant  = seq_rbuf_req && (!rout_rbuf_req || rbuf_turn_q);
  assign rout_rbuf_grant = rout_rbuf_req && !seq_rbuf_grant;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rbuf_turn_q <= 1'b0;
    end else if (seq_rbuf_req && rout_rbuf_req) begin
      rbuf_turn_q <= !seq_rbuf_grant;
    end
  end

  ade_mec_req_lbuf u_lbuf (
      .clk         (clk),
      .rst_n       (rst_n),
      .zeroize     (zeroize),
      .cleared     (rbuf_cleared),
      .plain_wr    (xts_req_plain_valid),
      .plain_tag   (xts_req_plain.ctx[TAG_W-1:0]),
      .plain_beat  (xts_req_plain.beat),
      .plain_data  (xts_req_plain.block),
      .rbuf_rd     (seq_rbuf_grant || rout_rbuf_grant),
      .rbuf_rd_tag (seq_rbuf_grant ? seq_rbuf_tag : rout_rbuf_tag),
      .rbuf_rd_beat(seq_rbuf_grant ? seq_rbuf_beat : rout_rbuf_beat),
      .rbuf_rd_data(rbuf_rd_data),
      .line_wr     (line_wr),
      .line_tag    (line_tag),
      .line_data   (line_data),
      .line_strb   (line_strb),
      .wbuf_rd     (wbuf_rd),
      .wbuf_rd_tag (wbuf_rd_tag),
      .wbuf_rd_beat(wbuf_rd_beat),
      .wbuf_rd_data(wbuf_rd_data),
      .wbuf_rd_strb(wbuf_rd_strb)
  );

  assign req_ctl_zeroized = zeroize && rbuf_cleared;

  // ==========================================================================
  // Read release
  // ==========================================================================

  ade_mec_req_rel u_rel (
      .clk         (clk),
      .rst_n       (rst_n),
      .failmode    (failmode),
      .zeroize     (zeroize),
      .ar_take     (ar_take),
      .ar_tag      (ar_tag),
      .ar          (host_req_ar),
      .rel_ready   (rel_ready),
      .rel_fail    (rel_fail),
      .rel_zero    (rel_zero),
      .ent_code    (ent_code),
      .ent_node    (ent_node),
      .ent_level   (ent_level),
      .ent_line    (ent_line),
      .burst_valid (burst_valid),
      .burst_ready (burst_ready),
      .burst_tag   (burst_tag),
      .burst_id    (burst_id),
      .burst_offset(burst_offset),
      .burst_len   (burst_len),
      .burst_size  (burst_size),
      .burst_type  (burst_type),
      .burst_resp  (burst_resp),
      .burst_zero  (burst_zero),
      .err_valid   (rel_err_valid),
      .err_code    (rel_err_code),
      .err_node    (rel_err_node),
      .err_level   (rel_err_level),
      .err_line    (rel_err_line),
      .err_busy    (rel_err_busy)
  );

  ade_mec_req_rout u_rout (
      .clk           (clk),
      .rst_n         (rst_n),
      .burst_valid   (burst_valid),
      .burst_ready   (burst_ready),
      .burst_tag     (burst_tag),
      .burst_id      (burst_id),
      .burst_offset  (burst_offset),
      .burst_len     (burst_len),
      .burst_size    (burst_size),
      .burst_type    (burst_type),
      .burst_resp    (burst_resp),
      .burst_zero    (burst_zero),
      .burst_done    (rel_done),
      .burst_done_tag(rel_done_tag),
      .rbuf_req      (rout_rbuf_req),
      .rbuf_grant    (rout_rbuf_grant),
      .rbuf_tag      (rout_rbuf_tag),
      .rbuf_beat     (rout_rbuf_beat),
      .rbuf_data     (rbuf_rd_data),
      .r_valid       (r_valid),
      .r_ready       (req_host_r_ready),
      .r_beat        (r_beat)
  );

  // Beats on offer turn to SLVERR with zero data from the first cycle of a
  // zeroize, also within a burst
  assign req_host_r_valid = r_valid;
  assign req_host_r = zeroize ?
      '{id: r_beat.id, data: '0, resp: RESP_SLVERR, last: r_beat.last}
      : r_beat;

  // ==========================================================================
  // Write completion
  // ==========================================================================

  ade_mec_req_wcq u_wcq (
      .clk          (clk),
      .rst_n        (rst_n),
      .failmode     (failmode),
      .zeroize      (zeroize),
      .aw_room      (rec_room),
      .aw_rec       (aw_rec),
      .aw_take      (aw_take),
      .aw_id        (host_req_aw.id),
      .aw_line      (aw_line),
      .aw_check     (host_req_aw.check),
      .leave_valid  (leave_valid),
      .leave_rec    (ent_rec[leave_tag]),
      .leave_issued (ent_issued[leave_tag]),
      .leave_fail   (rel_fail[leave_tag]),
      .leave_code   (ent_code[leave_tag]),
      .leave_node   (ent_node[leave_tag]),
      .leave_level  (ent_level[leave_tag]),
      .wcmd_take    (wcmd_take),
      .wcmd_take_rec(wcmd_take_rec),
      .bresp_valid  (mem_req_bresp_valid),
      .bresp_rec    (mem_req_bresp.tag),
      .bresp_error  (mem_req_bresp.error),
      .b_valid      (req_host_b_valid),
      .b_ready      (req_host_b_ready),
      .b            (b_beat),
      .err_valid    (wcq_err_valid),
      .err_code     (wcq_err_code),
      .err_node     (wcq_err_node),
      .err_level    (wcq_err_level),
      .err_line     (wcq_err_line),
      .err_busy     (wcq_err_busy),
      .mw_valid     (mw_valid),
      .mw_line      (mw_line),
      .mw_take      (mw_take),
      .hz           (wcq_hz),
      .rec_line     (wcq_line),
      .empty        (wcq_empty)
  );

  assign req_host_b = zeroize ? '{id: b_beat.id, resp: RESP_SLVERR} : b_beat;

  // ==========================================================================
  // Errors and status
  // ==========================================================================

  ade_mec_req_err u_err (
      .clk      (clk),
      .rst_n    (rst_n),
      .quiet    (zeroize),
      .failmode (failmode),
      .rd_valid (rel_err_valid),
      .rd_code  (rel_err_code),
      .rd_node  (rel_err_node),
      .rd_level (rel_err_level),
      .rd_line  (rel_err_line),
      .rd_busy  (rel_err_busy),
      .wr_valid (wcq_err_valid),
      .wr_code  (wcq_err_code),
      .wr_node  (wcq_err_node),
      .wr_level (wcq_err_level),
      .wr_line  (wcq_err_line),
      .wr_busy  (wcq_err_busy),
      .mw_valid (mw_valid),
      .mw_line  (mw_line),
      .mw_take  (mw_take),
      .err_valid(req_ctl_err_valid),
      .err      (req_ctl_err)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_tree_idle <= 1'b0;
    end else begin
      req_tree_idle <= (busy == '0) && wcq_empty;
    end
  end

endmodule
