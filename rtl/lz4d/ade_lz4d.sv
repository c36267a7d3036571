// ============================================================================
// ade_lz4d.sv : LZ4 decompressor and open output
// ============================================================================

module ade_lz4d
  import ade_pkg::*;
  import ade_lz4d_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Zeroize broadcast
    input logic             ctl_all_zeroize_valid,
    input logic [CTX_W-1:0] ctl_all_zeroize_ctx,

    // Release from the open buffer
    input  logic      obuf_lz4d_rel_valid,
    output logic      lz4d_obuf_rel_ready,
    input  open_rel_t obuf_lz4d_rel,

    // Open buffer read port
    output logic                  lz4d_obuf_rd_valid,
    output logic                  lz4d_obuf_rd_buf,
    output logic [REC_ADDR_W-5:0] lz4d_obuf_rd_addr,
    input  logic [     BLK_W-1:0] obuf_lz4d_rd_data,
    output logic                  lz4d_obuf_free_valid,
    output logic                  lz4d_obuf_free_buf,

    // Completion
    output logic lz4d_ctl_cpl_valid,
    output cpl_t lz4d_ctl_cpl,

    // Open output stream
    output logic        open_out_tvalid,
    input  logic        open_out_tready,
    output logic [63:0] open_out_tdata,
    output logic [ 7:0] open_out_tkeep,
    output logic        open_out_tlast,
    output logic        open_out_tuser
);

  // ==========================================================================
  // Release intake
  // ==========================================================================

  localparam logic [BKT_LEN_W-1:0] STORED_MAX = BKT_LEN_W'(MAX_REC_BYTES);

  logic                 busy_q;
  logic                 rel_take;
  logic                 rel_format_bad;
  logic                 rel_killed;
  err_e                 rel_err;
  logic [REC_LEN_W-1:0] rel_stored;

  logic [    CTX_W-1:0] rec_ctx_q;
  logic [JOB_TAG_W-1:0] rec_tag_q;
  logic [REC_LEN_W-1:0] rec_len_q;
  logic                 rec_buf_q;
  logic                 stop_q;
  err_e                 stop_err_q;
  logic                 freed_q;
  logic                 cpl_seen_q;

  assign lz4d_obuf_rel_ready = !busy_q;
  assign rel_take = obuf_lz4d_rel_valid && !busy_q;

  // Inner header checks
  assign rel_format_bad = (obuf_lz4d_rel.flag > FLAG_LZ4) ||
                          (obuf_lz4d_rel.inner_len > 16'(MAX_REC_BYTES)) ||
                          ((obuf_lz4d_rel.flag == FLAG_RAW) &&
                           (BKT_LEN_W'(obuf_lz4d_rel.inner_len) > obuf_lz4d_rel.payload_len));
  assign rel_stored     = (obuf_lz4d_rel.payload_len > STORED_MAX) ?
                          REC_LEN_W'(MAX_REC_BYTES) : REC_LEN_W'(obuf_lz4d_rel.payload_len);

  // A zeroize seen while the release waits on a busy decompressor is kept,
  // because the offered fields must stay stable until they are taken.
  logic offer_killed_q;

  assign rel_killed = offer_killed_q ||
                      (ctl_all_zeroize_valid && (ctl_all_zeroize_ctx == obuf_lz4d_rel.ctx));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_killed_q <= 1'b0;
    end else if (rel_take) begin
      offer_killed_q <= 1'b0;
    end else if (obuf_lz4d_rel_valid && rel_killed) begin
      offer_killed_q <= 1'b1;
    end
  end

  always_comb begin
    if (obuf_lz4d_rel.err != ERR_OK) begin
      rel_err = obuf_lz4d_rel.err;
    end else if (rel_killed) begin
      rel_err = ERR_ZEROIZED;
    end else if (rel_format_bad) begin
      rel_err = ERR_FORMAT;
    end else begin
      rel_err = ERR_OK;
    end
  end

  // ==========================================================================
  // Record control
  // ==========================================================================

  logic parse_ctl_idle;
  logic copy_ctl_done;
  logic rec_kill;
  logic free_now;
  logic rec_end;

  // A released error stops the copy engine ERR_HOLD cycles after it is taken,
  // so that its error beat leaves STATUS_LAT cycles after the release, as the
  // first beat of a passing raw record does.
  localparam int ERR_HOLD = STATUS_LAT - 3;
  localparam int HOLD_W = $clog2(ERR_HOLD + 1);

  logic [HOLD_W-1:0] hold_q;

  assign rec_kill = busy_q && ctl_all_zeroize_valid && (ctl_all_zeroize_ctx == rec_ctx_q) &&
                    !stop_q && (hold_q == '0) && !copy_ctl_done;
  assign free_now = busy_q && !freed_q && parse_ctl_idle;
  assign rec_end = busy_q && (cpl_seen_q || lz4d_ctl_cpl_valid) && (freed_q || free_now);

  assign lz4d_obuf_free_valid = free_now;
  assign lz4d_obuf_free_buf = rec_buf_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q     <= 1'b0;
      rec_ctx_q  <= '0;
      rec_tag_q  <= '0;
      rec_len_q  <= '0;
      rec_buf_q  <= 1'b0;
      stop_q     <= 1'b0;
      stop_err_q <= ERR_OK;
      freed_q    <= 1'b0;
      cpl_seen_q <= 1'b0;
      hold_q     <= '0;
    end else if (rel_take) begin
      busy_q     <= 1'b1;
      rec_ctx_q  <= obuf_lz4d_rel.ctx;
      rec_tag_q  <= obuf_lz4d_rel.tag;
      rec_len_q  <= (rel_err == ERR_OK) ? REC_LEN_W'(obuf_lz4d_rel.inner_len) : '0;
      rec_buf_q  <= obuf_lz4d_rel.buf_sel;
      stop_q     <= 1'b0;
      stop_err_q <= rel_err;
      freed_q    <= 1'b0;
      cpl_seen_q <= 1'b0;
      hold_q     <= (rel_err != ERR_OK) ? HOLD_W'(ERR_HOLD) : '0;
    end else if (busy_q) begin
      if (hold_q != '0) begin
        hold_q <= hold_q - 1'b1;
        if (hold_q == HOLD_W'(1)) stop_q <= 1'b1;
      end
      if (rec_kill) begin
        stop_q     <= 1'b1;
        stop_err_q <= ERR_ZEROIZED;
      end
      if (free_now) freed_q <= 1'b1;
      if (lz4d_ctl_cpl_valid) cpl_seen_q <= 1'b1;
      if (rec_end) busy_q <= 1'b0;
    end
  end

  // ==========================================================================
  // Parser
  // ==========================================================================

  logic                    parse_segq_push0_valid;
  seg_t                    parse_segq_push0;
  logic                    parse_segq_push1_valid;
  seg_t                    parse_segq_push1;
  logic                    segq_parse_room;
  // Observed by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic   [REC_ADDR_W-4:0] parse_words_stored;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                    fetch_parse_room;
  logic                    parse_fetch_push_valid;
  fetch_t                  parse_fetch_push;

  ade_lz4d_parse u_parse (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ctl_parse_start       (rel_take && (rel_err == ERR_OK)),
      .ctl_parse_raw         (obuf_lz4d_rel.flag == FLAG_RAW),
      .ctl_parse_len         (REC_LEN_W'(obuf_lz4d_rel.inner_len)),
      .ctl_parse_stored      (rel_stored),
      .ctl_parse_buf         (obuf_lz4d_rel.buf_sel),
      .ctl_parse_abort       (stop_q),
      .parse_ctl_idle        (parse_ctl_idle),
      .lz4d_obuf_rd_valid    (lz4d_obuf_rd_valid),
      .lz4d_obuf_rd_buf      (lz4d_obuf_rd_buf),
      .lz4d_obuf_rd_addr     (lz4d_obuf_rd_addr),
      .obuf_lz4d_rd_data     (obuf_lz4d_rd_data),
      .segq_parse_room       (segq_parse_room),
      .parse_segq_push0_valid(parse_segq_push0_valid),
      .parse_segq_push0      (parse_segq_push0),
      .parse_segq_push1_valid(parse_segq_push1_valid),
      .parse_segq_push1      (parse_segq_push1),
      .fetch_parse_room      (fetch_parse_room),
      .parse_fetch_push_valid(parse_fetch_push_valid),
      .parse_fetch_push      (parse_fetch_push),
      .parse_words_stored    (parse_words_stored)
  );

  // ==========================================================================
  // Segment queue
  // ==========================================================================

  localparam int SEGQ_DEPTH = 8;

  logic                            segq_copy_head0_valid;
  seg_t                            segq_copy_head0;
  logic                            segq_copy_head1_valid;
  seg_t                            segq_copy_head1;
  logic                            segq_copy_head2_valid;
  seg_t                            segq_copy_head2;
  logic [                     1:0] copy_segq_pop;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(SEGQ_DEPTH+1)-1:0] segq_count;
  /* verilator lint_on UNUSEDSIGNAL */

  ade_lz4d_segq #(
      .DEPTH(SEGQ_DEPTH)
  ) u_segq (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ctl_segq_clear        (rel_take),
      .parse_segq_push0_valid(parse_segq_push0_valid),
      .parse_segq_push0      (parse_segq_push0),
      .parse_segq_push1_valid(parse_segq_push1_valid),
      .parse_segq_push1      (parse_segq_push1),
      .segq_parse_room       (segq_parse_room),
      .segq_copy_head0_valid (segq_copy_head0_valid),
      .segq_copy_head0       (segq_copy_head0),
      .segq_copy_head1_valid (segq_copy_head1_valid),
      .segq_copy_head1       (segq_copy_head1),
      .segq_copy_head2_valid (segq_copy_head2_valid),
      .segq_copy_head2       (segq_copy_head2),
      .copy_segq_pop         (copy_segq_pop),
      .segq_count            (segq_count)
  );

  // ==========================================================================
  // Output history and far-match read-ahead
  // ==========================================================================

  localparam int FETCH_DEPTH = 8;

  logic [                     63:0] fetch_copy_bytes;
  logic [                      3:0] fetch_copy_count;
  logic [                      3:0] copy_fetch_pop;
  logic                             copy_fetch_write_valid;
  logic [           REC_ADDR_W-4:0] copy_fetch_write_word;
  logic [                     63:0] copy_fetch_write_data;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(FETCH_DEPTH+1)-1:0] fetch_queue_count;
  /* verilator lint_on UNUSEDSIGNAL */

  ade_lz4d_fetch #(
      .DEPTH(FETCH_DEPTH)
  ) u_fetch (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ctl_fetch_clear       (rel_take),
      .parse_fetch_push_valid(parse_fetch_push_valid),
      .parse_fetch_push      (parse_fetch_push),
      .fetch_parse_room      (fetch_parse_room),
      .copy_fetch_write_valid(copy_fetch_write_valid),
      .copy_fetch_write_word (copy_fetch_write_word),
      .copy_fetch_write_data (copy_fetch_write_data),
      .fetch_copy_bytes      (fetch_copy_bytes),
      .fetch_copy_count      (fetch_copy_count),
      .copy_fetch_pop        (copy_fetch_pop),
      .fetch_queue_count     (fetch_queue_count)
  );

  // ==========================================================================
  // Copy engine
  // ==========================================================================

  logic  out_copy_room;
  logic  copy_out_push_valid;
  beat_t copy_out_push;
  err_e  copy_out_push_err;

  ade_lz4d_copy u_copy (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ctl_copy_clear        (rel_take),
      .ctl_copy_len          (rec_len_q),
      .ctl_copy_stop         (stop_q),
      .ctl_copy_stop_err     (stop_err_q),
      .copy_ctl_done         (copy_ctl_done),
      .segq_copy_head0_valid (segq_copy_head0_valid),
      .segq_copy_head0       (segq_copy_head0),
      .segq_copy_head1_valid (segq_copy_head1_valid),
      .segq_copy_head1       (segq_copy_head1),
      .segq_copy_head2_valid (segq_copy_head2_valid),
      .segq_copy_head2       (segq_copy_head2),
      .copy_segq_pop         (copy_segq_pop),
      .fetch_copy_bytes      (fetch_copy_bytes),
      .fetch_copy_count      (fetch_copy_count),
      .copy_fetch_pop        (copy_fetch_pop),
      .copy_fetch_write_valid(copy_fetch_write_valid),
      .copy_fetch_write_word (copy_fetch_write_word),
      .copy_fetch_write_data (copy_fetch_write_data),
      .out_copy_room         (out_copy_room),
      .copy_out_push_valid   (copy_out_push_valid),
      .copy_out_push         (copy_out_push),
      .copy_out_push_err     (copy_out_push_err)
  );

  // ==========================================================================
  // Output and completion
  // ==========================================================================

  ade_lz4d_out u_out (
      .clk                (clk),
      .rst_n              (rst_n),
      .copy_out_push_valid(copy_out_push_valid),
      .copy_out_push      (copy_out_push),
      .copy_out_push_err  (copy_out_push_err),
      .out_copy_room      (out_copy_room),
      .ctl_out_ctx        (rec_ctx_q),
      .ctl_out_tag        (rec_tag_q),
      .ctl_out_len        (rec_len_q),
      .open_out_tvalid    (open_out_tvalid),
      .open_out_tready    (open_out_tready),
      .open_out_tdata     (open_out_tdata),
      .open_out_tkeep     (open_out_tkeep),
      .open_out_tlast     (open_out_tlast),
      .open_out_tuser     (open_out_tuser),
      .lz4d_ctl_cpl_valid (lz4d_ctl_cpl_valid),
      .lz4d_ctl_cpl       (lz4d_ctl_cpl)
  );

endmodule
