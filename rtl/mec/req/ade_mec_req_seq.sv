// ============================================================================
// ade_mec_req_seq.sv : tweak, pad and data jobs, memory commands
// ============================================================================

module ade_mec_req_seq
  import ade_mec_pkg::*;
  import ade_mec_req_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic zeroize,

    input logic [BASE_W-1:0] data_base,
    input logic [BASE_W-1:0] meta_base,

    // Tweaks asked at AR and AW
    input  logic             rd_tweak_push,
    input  logic [TAG_W-1:0] rd_tweak_push_tag,
    input  logic             wr_tweak_push,
    input  logic [TAG_W-1:0] wr_tweak_push_tag,
    output logic             rd_tweak_take,
    output logic [TAG_W-1:0] rd_tweak_tag,
    output logic             wr_tweak_take,
    output logic [TAG_W-1:0] wr_tweak_tag,

    // Table view
    input logic [   LINE_W-1:0] ent_line [REQ_DEPTH],
    input logic [    CTR_W-1:0] ent_ctr  [REQ_DEPTH],
    input logic [    TAG_W-1:0] ent_rec  [REQ_DEPTH],
    input logic [REQ_DEPTH-1:0] ent_full,
    input logic [REQ_DEPTH-1:0] ent_zero,
    input logic [REQ_DEPTH-1:0] rcmd_want,
    input logic [REQ_DEPTH-1:0] rpad_want,
    input logic [REQ_DEPTH-1:0] data_want,
    input logic [REQ_DEPTH-1:0] wpad_want,
    input logic [REQ_DEPTH-1:0] mwr_want,

    // Progress events
    output logic             rcmd_pick,
    output logic [TAG_W-1:0] rcmd_pick_tag,
    output logic             rcmd_data_take,
    output logic             rcmd_mac_take,
    output logic [TAG_W-1:0] rcmd_take_tag,
    output logic             rpad_take,
    output logic [TAG_W-1:0] rpad_tag,
    output logic             data_start,
    output logic [TAG_W-1:0] data_tag,
    output logic             wpad_take,
    output logic [TAG_W-1:0] wpad_tag,
    output logic             mwr_pick,
    output logic [TAG_W-1:0] mwr_pick_tag,
    output logic             mwr_take,
    output logic [TAG_W-1:0] mwr_take_tag,
    output logic             wcmd_take,
    output logic [TAG_W-1:0] wcmd_take_rec,

    // Write tag of an entry
    output logic [     TAG_W-1:0] cell_tag,
    input  logic [DATA_MAC_W-1:0] cell_mac,

    // Line buffers
    output logic              wbuf_rd,
    output logic [ TAG_W-1:0] wbuf_rd_tag,
    output logic [BEAT_W-1:0] wbuf_rd_beat,
    input  logic [DATA_W-1:0] wbuf_rd_data,
    input  logic [STRB_W-1:0] wbuf_rd_strb,
    output logic              rbuf_req,
    input  logic              rbuf_grant,
    output logic [ TAG_W-1:0] rbuf_tag,
    output logic [BEAT_W-1:0] rbuf_beat,
    input  logic [DATA_W-1:0] rbuf_data,

    // XTS jobs
    output logic     rd_job_valid,
    input  logic     rd_job_ready,
    output xts_job_t rd_job,
    output logic     wr_job_valid,
    input  logic     wr_job_ready,
    output xts_job_t wr_job,

    // Memory commands
    output logic      rcmd_valid,
    input  logic      rcmd_ready,
    output req_rcmd_t rcmd,
    output logic      wcmd_valid,
    input  logic      wcmd_ready,
    output req_wcmd_t wcmd,
    input  logic      wline_sent
);

  localparam int DATA_DEPTH = 4;
  localparam int DATA_COUNT_W = $clog2(DATA_DEPTH + 1);
  localparam int CREDIT_W = $clog2(MEM_WQ_LINES + 1);

  function automatic logic [REQ_DEPTH-1:0] one_hot(logic valid, logic [TAG_W-1:0] tag);
    logic [REQ_DEPTH-1:0] mask;
    mask = '0;
    if (valid) mask[tag] = 1'b1;
    return mask;
  endfunction

  // ==========================================================================
  // Tweak requests
  // ==========================================================================

  // The queues are emptied one tag per cycle during a zeroize
  logic             rd_tweak_valid;
  logic [TAG_W-1:0] rd_tweak_head;
  logic             rd_tweak_pop;
  logic             wr_tweak_valid;
  logic [TAG_W-1:0] wr_tweak_head;
  logic             wr_tweak_pop;

  /* verilator lint_off PINCONNECTEMPTY */
  ade_fifo #(
      .WIDTH(TAG_W),
      .DEPTH(REQ_DEPTH)
  ) u_rd_tweaks (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rd_tweak_push),
      .in_ready (),
      .in_data  (rd_tweak_push_tag),
      .out_valid(rd_tweak_valid),
      .out_ready(rd_tweak_pop),
      .out_data (rd_tweak_head),
      .count    ()
  );

  ade_fifo #(
      .WIDTH(TAG_W),
      .DEPTH(REQ_DEPTH / 2)
  ) u_wr_tweaks (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (wr_tweak_push),
      .in_ready (),
      .in_data  (wr_tweak_push_tag),
      .out_valid(wr_tweak_valid),
      .out_ready(wr_tweak_pop),
      .out_data (wr_tweak_head),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ==========================================================================
  // Read-class jobs
  // ==========================================================================

  logic             rd_free;
  logic             rd_pad_any;
  logic [TAG_W-1:0] rd_pad_pick;
  logic             rd_load_pad;
  logic             rd_load_tweak;
  logic             rd_turn_q;

  // A pad on offer is not picked again
  ade_mec_req_pick #(
      .N(REQ_DEPTH)
  ) u_rpad_pick (
      .clk(clk),
      .rst_n(rst_n),
      .want(rpad_want & ~one_hot(rd_job_valid && (rd_job.kind == XJOB_PAD), rd_job.ctx[TAG_W-1:0])),
      .take(rd_load_pad),
      .valid(rd_pad_any),
      .index(rd_pad_pick)
  );

  // Tweaks and pads take turns
  assign rd_free       = !rd_job_valid || rd_job_ready;
  assign rd_load_tweak = rd_free && rd_tweak_valid && !zeroize && (!rd_pad_any || !rd_turn_q);
  assign rd_load_pad   = rd_free && rd_pad_any && !zeroize && !rd_load_tweak;
  assign rd_tweak_pop  = rd_load_tweak || (zeroize && rd_tweak_valid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_job_valid <= 1'b0;
      rd_turn_q    <= 1'b0;
    end else if (zeroize) begin
      rd_job_valid <= 1'b0;
    end else if (rd_free) begin
      rd_job_valid <= rd_load_tweak || rd_load_pad;
      if (rd_load_tweak || rd_load_pad) rd_turn_q <= rd_load_tweak;
    end
  end

  // The job register takes its choice without the zeroize term, whose valid
  // is dropped anyway, to keep the zeroize input off this path
  logic rd_pick_tweak;

  assign rd_pick_tweak = rd_tweak_valid && (!rd_pad_any || !rd_turn_q);

  always_ff @(posedge clk) begin
    if (rd_free && rd_pick_tweak) begin
      rd_job <= '{
          kind: XJOB_TWEAK,
          lane: LANE_READ,
          ctx: {1'b0, rd_tweak_head},
          beat: '0,
          block: tweak_block(ent_line[rd_tweak_head])
      };
    end else if (rd_free && rd_pad_any) begin
      rd_job <= '{
          kind: XJOB_PAD,
          lane: LANE_READ,
          ctx: {1'b0, rd_pad_pick},
          beat: '0,
          block: j0_block(ent_line[rd_pad_pick], ent_ctr[rd_pad_pick])
      };
    end
  end

  assign rd_tweak_take = rd_job_valid && rd_job_ready && (rd_job.kind == XJOB_TWEAK);
  assign rd_tweak_tag  = rd_job.ctx[TAG_W-1:0];
  assign rpad_take     = rd_job_valid && rd_job_ready && (rd_job.kind == XJOB_PAD);
  assign rpad_tag      = rd_job.ctx[TAG_W-1:0];

  // ==========================================================================
  // Data sequence
  // ==========================================================================

  // One line at a time: a line of the memory write data queue is taken, the
  // data command is queued and the four data jobs follow in beat order, so
  // data commands and data jobs keep one order.
  logic [    CREDIT_W-1:0] credit_q;
  logic                    dse_busy_q;
  logic [       TAG_W-1:0] dse_tag_q;
  logic [       TAG_W-1:0] dse_rec_q;
  logic [      LINE_W-1:0] dse_line_q;
  logic                    dse_merge_q;
  logic                    dse_zero_q;
  logic [        BEAT_W:0] dse_beats_q;
  logic                    dse_cmd_q;
  logic                    dse_any;
  logic [       TAG_W-1:0] dse_pick;
  logic                    dse_load;
  logic                    dse_issue;
  logic                    dse_cmd_load;
  logic                    dse_end;
  logic [DATA_COUNT_W-1:0] data_count;
  logic                    data_pipe_q;
  logic                    data_room;

  ade_mec_req_pick #(
      .N(REQ_DEPTH)
  ) u_data_pick (
      .clk  (clk),
      .rst_n(rst_n),
      .want (data_want),
      .take (dse_load),
      .valid(dse_any),
      .index(dse_pick)
  );

  assign dse_load = !dse_busy_q && dse_any && (credit_q != '0) && !zeroize;
  assign data_room = (data_count + DATA_COUNT_W'(data_pipe_q)) < DATA_COUNT_W'(DATA_DEPTH);
  assign rbuf_req = dse_busy_q && dse_merge_q && !dse_beats_q[BEAT_W] && data_room && !zeroize;
  assign dse_issue = dse_busy_q && !dse_beats_q[BEAT_W] && data_room && !zeroize &&
      (!dse_merge_q || rbuf_grant);
  assign dse_end = dse_busy_q && !(dse_cmd_q && !dse_cmd_load) &&
      (dse_beats_q[BEAT_W] || (dse_issue && (dse_beats_q[BEAT_W-1:0] == '1)));

  assign data_start = dse_load;
  assign data_tag = dse_pick;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q    <= CREDIT_W'(MEM_WQ_LINES);
      dse_busy_q  <= 1'b0;
      dse_beats_q <= '0;
      dse_cmd_q   <= 1'b0;
    end else if (zeroize) begin
      credit_q    <= CREDIT_W'(MEM_WQ_LINES);
      dse_busy_q  <= 1'b0;
      dse_beats_q <= '0;
      dse_cmd_q   <= 1'b0;
    end else begin
      if (dse_load && !wline_sent) begin
        credit_q <= credit_q - CREDIT_W'(1);
      end else if (!dse_load && wline_sent && (credit_q != CREDIT_W'(MEM_WQ_LINES))) begin
        credit_q <= credit_q + CREDIT_W'(1);
      end
      if (dse_load) begin
        dse_busy_q  <= 1'b1;
        dse_beats_q <= '0;
        dse_cmd_q   <= 1'b1;
      end else begin
        if (dse_end) dse_busy_q <= 1'b0;
        if (dse_issue) dse_beats_q <= dse_beats_q + (BEAT_W + 1)'(1);
        if (dse_cmd_load) dse_cmd_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (dse_load) begin
      dse_tag_q   <= dse_pick;
      dse_rec_q   <= ent_rec[dse_pick];
      dse_line_q  <= ent_line[dse_pick];
      dse_merge_q <= !ent_full[dse_pick] && !ent_zero[dse_pick];
      dse_zero_q  <= !ent_full[dse_pick] && ent_zero[dse_pick];
    end
  end

  assign wbuf_rd      = dse_issue;
  assign wbuf_rd_tag  = dse_tag_q;
  assign wbuf_rd_beat = dse_beats_q[BEAT_W-1:0];
  assign rbuf_tag     = dse_tag_q;
  assign rbuf_beat    = dse_beats_q[BEAT_W-1:0];

  // Merge: written bytes from the write slot, the rest from the plaintext of
  // the verify read, or zero for a line never written
  logic                  pipe_merge_q;
  logic                  pipe_zero_q;
  logic     [ TAG_W-1:0] pipe_tag_q;
  logic     [BEAT_W-1:0] pipe_beat_q;
  logic     [DATA_W-1:0] merged;
  xts_job_t              data_in;
  logic                  data_head_valid;
  xts_job_t              data_head;
  logic                  data_pop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_pipe_q <= 1'b0;
    end else begin
      data_pipe_q <= dse_issue;
    end
  end

  always_ff @(posedge clk) begin
    if (dse_issue) begin
      pipe_merge_q <= dse_merge_q;
      pipe_zero_q  <= dse_zero_q;
      pipe_tag_q   <= dse_tag_q;
      pipe_beat_q  <= dse_beats_q[BEAT_W-1:0];
    end
  end

  always_comb begin
    for (int lane = 0; lane < STRB_W; lane++) begin
      if (wbuf_rd_strb[lane] || pipe_zero_q) begin
        merged[8*lane+:8] = wbuf_rd_strb[lane] ? wbuf_rd_data[8*lane+:8] : 8'd0;
      end else begin
        merged[8*lane+:8] = pipe_merge_q ? rbuf_data[8*lane+:8] : wbuf_rd_data[8*lane+:8];
      end
    end
  end

  assign data_in = '{
          kind: XJOB_DATA,
          lane: LANE_WRITE,
          ctx: {1'b0, pipe_tag_q},
          beat: pipe_beat_q,
          block: merged
      };

  // Room is kept for every beat read, so the queue never refuses one
  /* verilator lint_off PINCONNECTEMPTY */
  ade_fifo #(
      .WIDTH($bits(xts_job_t)),
      .DEPTH(DATA_DEPTH)
  ) u_data_jobs (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (data_pipe_q && !zeroize),
      .in_ready (),
      .in_data  (data_in),
      .out_valid(data_head_valid),
      .out_ready(data_pop),
      .out_data (data_head),
      .count    (data_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ==========================================================================
  // Write-class jobs
  // ==========================================================================

  logic             wr_free;
  logic             wr_pad_any;
  logic [TAG_W-1:0] wr_pad_pick;
  logic             wr_load_pad;
  logic             wr_load_tweak;
  logic             wr_load_data;

  ade_mec_req_pick #(
      .N(REQ_DEPTH)
  ) u_wpad_pick (
      .clk(clk),
      .rst_n(rst_n),
      .want(wpad_want & ~one_hot(wr_job_valid && (wr_job.kind == XJOB_PAD), wr_job.ctx[TAG_W-1:0])),
      .take(wr_load_pad),
      .valid(wr_pad_any),
      .index(wr_pad_pick)
  );

  // Pads first, then tweaks, then data blocks
  assign wr_free       = !wr_job_valid || wr_job_ready;
  assign wr_load_pad   = wr_free && wr_pad_any && !zeroize;
  assign wr_load_tweak = wr_free && wr_tweak_valid && !wr_pad_any && !zeroize;
  assign wr_load_data  = wr_free && data_head_valid && !wr_pad_any && !wr_tweak_valid && !zeroize;
  assign wr_tweak_pop  = wr_load_tweak || (zeroize && wr_tweak_valid);
  assign data_pop      = wr_load_data || (zeroize && data_head_valid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_job_valid <= 1'b0;
    end else if (zeroize) begin
      wr_job_valid <= 1'b0;
    end else if (wr_free) begin
      wr_job_valid <= wr_load_pad || wr_load_tweak || wr_load_data;
    end
  end

  always_ff @(posedge clk) begin
    if (wr_load_pad) begin
      wr_job <= '{
          kind: XJOB_PAD,
          lane: LANE_WRITE,
          ctx: {1'b0, wr_pad_pick},
          beat: '0,
          block: j0_block(ent_line[wr_pad_pick], ent_ctr[wr_pad_pick])
      };
    end else if (wr_load_tweak) begin
      wr_job <= '{
          kind: XJOB_TWEAK,
          lane: LANE_WRITE,
          ctx: {1'b0, wr_tweak_head},
          beat: '0,
          block: tweak_block(ent_line[wr_tweak_head])
      };
    end else if (wr_load_data) begin
      wr_job <= data_head;
    end
  end

  assign wr_tweak_take = wr_job_valid && wr_job_ready && (wr_job.kind == XJOB_TWEAK);
  assign wr_tweak_tag  = wr_job.ctx[TAG_W-1:0];
  assign wpad_take     = wr_job_valid && wr_job_ready && (wr_job.kind == XJOB_PAD);
  assign wpad_tag      = wr_job.ctx[TAG_W-1:0];

  // ==========================================================================
  // Read commands
  // ==========================================================================

  // The data line read, then the MAC beat read, of one entry at a time. The
  // stage holds the line, and the address is added at its output, where
  // the memory port registers it.
  logic                   rcmd_any;
  logic      [ TAG_W-1:0] rcmd_idx;
  logic      [ TAG_W-1:0] rcmd_tag_q;
  mem_kind_e              rcmd_kind_q;
  logic      [LINE_W-1:0] rcmd_line_q;
  logic                   rcmd_free;

  ade_mec_req_pick #(
      .N(REQ_DEPTH)
  ) u_rcmd_pick (
      .clk  (clk),
      .rst_n(rst_n),
      .want (rcmd_want),
      .take (rcmd_pick),
      .valid(rcmd_any),
      .index(rcmd_idx)
  );

  assign rcmd_free     = !rcmd_valid || (rcmd_ready && (rcmd_kind_q == MEM_MAC));
  assign rcmd_pick     = rcmd_free && rcmd_any && !zeroize;
  assign rcmd_pick_tag = rcmd_idx;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rcmd_valid <= 1'b0;
    end else if (zeroize) begin
      rcmd_valid <= 1'b0;
    end else if (rcmd_free) begin
      rcmd_valid <= rcmd_pick;
    end
  end

  always_ff @(posedge clk) begin
    if (rcmd_pick) begin
      rcmd_tag_q  <= rcmd_idx;
      rcmd_kind_q <= MEM_DATA;
      rcmd_line_q <= ent_line[rcmd_idx];
    end else if (rcmd_valid && rcmd_ready && (rcmd_kind_q == MEM_DATA)) begin
      rcmd_kind_q <= MEM_MAC;
    end
  end

  assign rcmd = '{
          tag: rcmd_tag_q,
          kind: rcmd_kind_q,
          addr:
          (
          rcmd_kind_q == MEM_DATA
          ) ?
          data_addr(data_base, rcmd_line_q)
          :
          mac_addr
          (
              meta_base, rcmd_line_q
          )
      };

  assign rcmd_data_take = rcmd_valid && rcmd_ready && (rcmd_kind_q == MEM_DATA);
  assign rcmd_mac_take = rcmd_valid && rcmd_ready && (rcmd_kind_q == MEM_MAC);
  assign rcmd_take_tag = rcmd_tag_q;

  // ==========================================================================
  // Write commands
  // ==========================================================================

  logic              mwr_any;
  logic [ TAG_W-1:0] mwr_idx;
  logic              mpick_valid_q;
  logic [ TAG_W-1:0] mpick_tag_q;
  logic [ TAG_W-1:0] mpick_rec_q;
  logic [LINE_W-1:0] mpick_line_q;
  logic              wcmd_free;
  logic              mwr_load;
  logic [ TAG_W-1:0] wcmd_entry_q;

  ade_mec_req_pick #(
      .N(REQ_DEPTH)
  ) u_mwr_pick (
      .clk  (clk),
      .rst_n(rst_n),
      .want (mwr_want),
      .take (mwr_pick),
      .valid(mwr_any),
      .index(mwr_idx)
  );

  // A MAC command goes ahead of the data command of the running sequence.
  // It lets its write leave the table, and the data command would only wait
  // in the memory port for beats the XTS unit has not produced yet.
  assign wcmd_free    = !wcmd_valid || wcmd_ready;
  assign mwr_load     = wcmd_free && mpick_valid_q && !zeroize;
  assign dse_cmd_load = wcmd_free && dse_busy_q && dse_cmd_q && !mpick_valid_q && !zeroize;
  assign mwr_pick     = !mpick_valid_q && mwr_any && !zeroize;
  assign mwr_pick_tag = mwr_idx;
  assign cell_tag     = mpick_tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mpick_valid_q <= 1'b0;
      wcmd_valid    <= 1'b0;
    end else if (zeroize) begin
      mpick_valid_q <= 1'b0;
      wcmd_valid    <= 1'b0;
    end else begin
      if (mwr_pick) mpick_valid_q <= 1'b1;
      else if (mwr_load) mpick_valid_q <= 1'b0;
      if (wcmd_free) wcmd_valid <= dse_cmd_load || mwr_load;
    end
  end

  always_ff @(posedge clk) begin
    if (mwr_pick) begin
      mpick_tag_q  <= mwr_idx;
      mpick_rec_q  <= ent_rec[mwr_idx];
      mpick_line_q <= ent_line[mwr_idx];
    end
    if (dse_cmd_load) begin
      wcmd <= '{
          tag: dse_rec_q,
          kind: MEM_DATA,
          addr: data_addr(data_base, dse_line_q),
          data: '0,
          strb: '1
      };
      wcmd_entry_q <= dse_tag_q;
    end else if (mwr_load) begin
      wcmd <= '{
          tag: mpick_rec_q,
          kind: MEM_MAC,
          addr: mac_addr(meta_base, mpick_line_q),
          data: mac_data(mpick_line_q[0], cell_mac),
          strb: mac_strb(mpick_line_q[0])
      };
      wcmd_entry_q <= mpick_tag_q;
    end
  end

  assign wcmd_take     = wcmd_valid && wcmd_ready;
  assign wcmd_take_rec = wcmd.tag;
  assign mwr_take      = wcmd_valid && wcmd_ready && (wcmd.kind == MEM_MAC);
  assign mwr_take_tag  = wcmd_entry_q;

endmodule
