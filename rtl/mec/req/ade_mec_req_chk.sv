// ============================================================================
// ade_mec_req_chk.sv : request unit assertions
// ============================================================================

// The reset that disables the assertions is the design's asynchronous reset
/* verilator lint_off SYNCASYNCNET */

module ade_mec_req_chk
  import ade_mec_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Ports
    input logic         ctl_zeroize,
    input logic         req_ctl_zeroized,
    input logic         host_req_ar_valid,
    input logic         host_req_ar_ready,
    // Only the ID and length of a request are checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input host_req_t    host_req_ar,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic         host_req_aw_valid,
    input logic         host_req_aw_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input host_req_t    host_req_aw,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic         req_host_r_valid,
    input logic         req_host_r_ready,
    input host_rbeat_t  req_host_r,
    input logic         req_host_b_valid,
    input logic         req_host_b_ready,
    input host_bresp_t  req_host_b,
    input logic         req_tree_lookup_valid,
    input logic         req_tree_lookup_ready,
    input tree_lookup_t req_tree_lookup,
    input logic         req_xts_rd_job_valid,
    input logic         req_xts_rd_job_ready,
    input xts_job_t     req_xts_rd_job,
    input logic         req_xts_wr_job_valid,
    input logic         req_xts_wr_job_ready,
    input xts_job_t     req_xts_wr_job,
    input logic         req_mem_rcmd_valid,
    input logic         req_mem_rcmd_ready,
    input req_rcmd_t    req_mem_rcmd,
    input logic         req_mem_wcmd_valid,
    input logic         req_mem_wcmd_ready,
    input req_wcmd_t    req_mem_wcmd,
    input logic         mem_req_wline_sent,

    // Internal
    input logic                                  failmode,
    input logic      [            REQ_DEPTH-1:0] busy,
    input logic      [            REQ_DEPTH-1:0] hz_active,
    input logic      [            REQ_DEPTH-1:0] ent_write,
    input logic      [               LINE_W-1:0] ent_line      [REQ_DEPTH],
    input logic      [            REQ_DEPTH-1:0] ent_verified,
    input logic      [            REQ_DEPTH-1:0] ent_plain_done,
    input logic      [$clog2(REQ_DEPTH/2+1)-1:0] write_count,
    input logic      [            REQ_DEPTH-1:0] wcq_hz,
    input logic      [               LINE_W-1:0] wcq_line      [REQ_DEPTH],
    input logic                                  issue_valid,
    input logic      [                TAG_W-1:0] issue_tag,
    input logic                                  burst_valid,
    input logic                                  burst_ready,
    input logic      [                TAG_W-1:0] burst_tag,
    input axi_resp_e                             burst_resp,
    input logic                                  burst_zero
);

  // ==========================================================================
  // Handshakes
  // ==========================================================================

  // A zeroize drops the stages toward the other units, and turns the host
  // responses on offer into SLVERR with zero data.
  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_host_r_valid && !req_host_r_ready |=> req_host_r_valid);

  a_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_host_r_valid && !req_host_r_ready |=> ctl_zeroize || $stable(
      req_host_r
  ));

  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_host_b_valid && !req_host_b_ready |=> req_host_b_valid);

  a_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_host_b_valid && !req_host_b_ready |=> ctl_zeroize || $stable(
      req_host_b
  ));

  a_lookup_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_tree_lookup_valid && !req_tree_lookup_ready && !ctl_zeroize |=>
      ctl_zeroize || (req_tree_lookup_valid && $stable(
      req_tree_lookup
  )));

  a_rd_job_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_xts_rd_job_valid && !req_xts_rd_job_ready && !ctl_zeroize |=>
      ctl_zeroize || (req_xts_rd_job_valid && $stable(
      req_xts_rd_job
  )));

  a_wr_job_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_xts_wr_job_valid && !req_xts_wr_job_ready && !ctl_zeroize |=>
      ctl_zeroize || (req_xts_wr_job_valid && $stable(
      req_xts_wr_job
  )));

  a_rcmd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_mem_rcmd_valid && !req_mem_rcmd_ready && !ctl_zeroize |=>
      ctl_zeroize || (req_mem_rcmd_valid && $stable(
      req_mem_rcmd
  )));

  a_wcmd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_mem_wcmd_valid && !req_mem_wcmd_ready && !ctl_zeroize |=>
      ctl_zeroize || (req_mem_wcmd_valid && $stable(
      req_mem_wcmd
  )));

  // No new work toward the memory or the cipher units during a zeroize
  a_zeroize_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      ctl_zeroize
  ) && ctl_zeroize |-> !req_mem_rcmd_valid && !req_mem_wcmd_valid && !req_tree_lookup_valid &&
      !req_xts_rd_job_valid && !req_xts_wr_job_valid);

  a_zeroized_only_in_zeroize :
  assert property (@(posedge clk) disable iff (!rst_n) req_ctl_zeroized |-> ctl_zeroize);

  // ==========================================================================
  // Answers in order, exactly once
  // ==========================================================================

  // Shadow queues of the accepted bursts. A read is answered by len + 1 beats
  // with its ID and rlast on the last, a write by one B with its ID.
  localparam int SHADOW = 2 * REQ_DEPTH;
  localparam int SHADOW_W = $clog2(SHADOW);

  logic [    ID_W-1:0] ar_id_q    [SHADOW];
  logic [         7:0] ar_len_q   [SHADOW];
  logic [SHADOW_W-1:0] ar_wr_q;
  logic [SHADOW_W-1:0] ar_rd_q;
  logic [  SHADOW_W:0] ar_count_q;
  logic [         7:0] r_beat_q;
  logic [    ID_W-1:0] aw_id_q    [SHADOW];
  logic [SHADOW_W-1:0] aw_wr_q;
  logic [SHADOW_W-1:0] aw_rd_q;
  logic [  SHADOW_W:0] aw_count_q;

  logic                ar_take;
  logic                aw_take;
  logic                r_take;
  logic                r_end;
  logic                b_take;

  assign ar_take = host_req_ar_valid && host_req_ar_ready;
  assign aw_take = host_req_aw_valid && host_req_aw_ready;
  assign r_take  = req_host_r_valid && req_host_r_ready;
  assign r_end   = r_take && req_host_r.last;
  assign b_take  = req_host_b_valid && req_host_b_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_wr_q    <= '0;
      ar_rd_q    <= '0;
      ar_count_q <= '0;
      r_beat_q   <= '0;
      aw_wr_q    <= '0;
      aw_rd_q    <= '0;
      aw_count_q <= '0;
    end else begin
      if (ar_take) ar_wr_q <= ar_wr_q + SHADOW_W'(1);
      if (r_end) ar_rd_q <= ar_rd_q + SHADOW_W'(1);
      ar_count_q <= ar_count_q + (SHADOW_W + 1)'(ar_take) - (SHADOW_W + 1)'(r_end);
      if (r_take) r_beat_q <= r_end ? '0 : r_beat_q + 8'd1;
      if (aw_take) aw_wr_q <= aw_wr_q + SHADOW_W'(1);
      if (b_take) aw_rd_q <= aw_rd_q + SHADOW_W'(1);
      aw_count_q <= aw_count_q + (SHADOW_W + 1)'(aw_take) - (SHADOW_W + 1)'(b_take);
    end
  end

  always_ff @(posedge clk) begin
    if (ar_take) begin
      ar_id_q[ar_wr_q]  <= host_req_ar.id;
      ar_len_q[ar_wr_q] <= host_req_ar.len;
    end
    if (aw_take) aw_id_q[aw_wr_q] <= host_req_aw.id;
  end

  a_r_expected :
  assert property (@(posedge clk) disable iff (!rst_n) req_host_r_valid |-> ar_count_q != '0);

  a_r_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_host_r_valid |-> req_host_r.id == ar_id_q[ar_rd_q] &&
      req_host_r.last == (r_beat_q == ar_len_q[ar_rd_q]));

  a_b_expected :
  assert property (@(posedge clk) disable iff (!rst_n) req_host_b_valid |-> aw_count_q != '0);

  a_b_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_host_b_valid |-> req_host_b.id == aw_id_q[aw_rd_q]);

  a_in_flight_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    (ar_count_q + aw_count_q) <= (SHADOW_W + 1)'(SHADOW));

  // ==========================================================================
  // Release gate
  // ==========================================================================

  // No burst is released OKAY with data before its MAC compare has passed
  // and its four plaintext beats have landed
  a_release_gate :
  assert property (@(posedge clk) disable iff (!rst_n)
    burst_valid && burst_ready && (burst_resp == RESP_OKAY) && !burst_zero |->
      ent_verified[burst_tag] && ent_plain_done[burst_tag]);

  a_release_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
    burst_valid |-> busy[burst_tag] && !ent_write[burst_tag]);

  // ==========================================================================
  // Write share and hazards
  // ==========================================================================

  a_write_share :
  assert property (@(posedge clk) disable iff (!rst_n)
    int'(write_count) <= REQ_DEPTH / 2 && int'(write_count) == $countones(
      busy & ent_write
  ));

  // An issue meets no earlier request of its line in flight, of which
  // either one writes. The issue uses a compare registered a cycle before,
  // so this compare of the issue cycle checks it.
  logic issue_conflict;

  always_comb begin
    issue_conflict = 1'b0;
    for (int entry = 0; entry < REQ_DEPTH; entry++) begin
      if (hz_active[entry] && (ent_line[entry] == ent_line[issue_tag]) &&
          (ent_write[entry] || ent_write[issue_tag])) begin
        issue_conflict = 1'b1;
      end
      if (wcq_hz[entry] && (wcq_line[entry] == ent_line[issue_tag])) issue_conflict = 1'b1;
    end
  end

  a_issue_hazard :
  assert property (@(posedge clk) disable iff (!rst_n) issue_valid |-> !issue_conflict);

  a_issue_fresh :
  assert property (@(posedge clk) disable iff (!rst_n)
    issue_valid |-> busy[issue_tag] && !hz_active[issue_tag] && !failmode);

  // Of the requests in flight on one line, either all read or exactly one
  // writes, counting the writes in the completion queue
  logic line_clash;

  always_comb begin
    line_clash = 1'b0;
    for (int first = 0; first < REQ_DEPTH; first++) begin
      for (int second = first + 1; second < REQ_DEPTH; second++) begin
        if (hz_active[first] && hz_active[second] && (ent_line[first] == ent_line[second]) &&
            (ent_write[first] || ent_write[second])) begin
          line_clash = 1'b1;
        end
        if (wcq_hz[first] && wcq_hz[second] && (wcq_line[first] == wcq_line[second])) begin
          line_clash = 1'b1;
        end
      end
      for (int rec = 0; rec < REQ_DEPTH; rec++) begin
        if (hz_active[first] && wcq_hz[rec] && (ent_line[first] == wcq_line[rec])) begin
          line_clash = 1'b1;
        end
      end
    end
  end

  a_line_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !line_clash);

  // ==========================================================================
  // Zeroize
  // ==========================================================================

  // Both line buffers are swept within 2 x REQ_DEPTH cycles and a few more
  localparam int ZEROIZE_BOUND = 2 * REQ_DEPTH + 4;

  logic [7:0] zeroize_age_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zeroize_age_q <= '0;
    end else if (!ctl_zeroize) begin
      zeroize_age_q <= '0;
    end else if (zeroize_age_q != 8'hff) begin
      zeroize_age_q <= zeroize_age_q + 8'd1;
    end
  end

  a_zeroize_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctl_zeroize && (int'(zeroize_age_q) >= ZEROIZE_BOUND) |-> req_ctl_zeroized);

  // ==========================================================================
  // Jobs and memory commands
  // ==========================================================================

  logic [REQ_DEPTH-1:0] tweak_taken_q;
  logic                 rd_tweak_take;
  logic                 wr_tweak_take;

  assign rd_tweak_take = req_xts_rd_job_valid && req_xts_rd_job_ready &&
      (req_xts_rd_job.kind == XJOB_TWEAK);
  assign wr_tweak_take = req_xts_wr_job_valid && req_xts_wr_job_ready &&
      (req_xts_wr_job.kind == XJOB_TWEAK);

  // A data read is sent only after the entry's tweak job was taken, because
  // the inverse pipeline holds the read beats until the tweak is in place
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tweak_taken_q <= '0;
    end else begin
      for (int entry = 0; entry < REQ_DEPTH; entry++) begin
        if ((rd_tweak_take && (req_xts_rd_job.ctx[TAG_W-1:0] == TAG_W'(entry))) ||
            (wr_tweak_take && (req_xts_wr_job.ctx[TAG_W-1:0] == TAG_W'(entry)))) begin
          tweak_taken_q[entry] <= 1'b1;
        end
      end
    end
  end

  a_tweak_before_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_mem_rcmd_valid && (req_mem_rcmd.kind == MEM_DATA) |-> tweak_taken_q[req_mem_rcmd.tag]);

  a_rd_job_lane :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_xts_rd_job_valid |-> (req_xts_rd_job.kind != XJOB_DATA) &&
      (req_xts_rd_job.ctx[TAG_W] == 1'b0) &&
      ((req_xts_rd_job.kind != XJOB_PAD) || (req_xts_rd_job.lane == LANE_READ)));

  a_wr_job_lane :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_xts_wr_job_valid |-> (req_xts_wr_job.ctx[TAG_W] == 1'b0) &&
      ((req_xts_wr_job.kind != XJOB_PAD) || (req_xts_wr_job.lane == LANE_WRITE)));

  a_rcmd_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_mem_rcmd_valid |-> (req_mem_rcmd.kind == MEM_DATA) || (req_mem_rcmd.kind == MEM_MAC));

  a_wcmd_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_mem_wcmd_valid |-> (req_mem_wcmd.kind == MEM_DATA) ||
      ((req_mem_wcmd.kind == MEM_MAC) &&
       ((req_mem_wcmd.strb == 16'h00FF) || (req_mem_wcmd.strb == 16'hFF00))));

  // Data lines in the memory write data queue: taken by a data job
  // sequence, returned when the line has left
  localparam int WQ_W = $clog2(MEM_WQ_LINES + 1);

  logic [WQ_W-1:0] wq_lines_q;
  logic [     2:0] wr_data_jobs_q;
  logic            data_job_take;

  assign data_job_take = req_xts_wr_job_valid && req_xts_wr_job_ready &&
      (req_xts_wr_job.kind == XJOB_DATA);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wq_lines_q     <= '0;
      wr_data_jobs_q <= '0;
    end else if (ctl_zeroize) begin
      wq_lines_q     <= '0;
      wr_data_jobs_q <= '0;
    end else begin
      if (data_job_take) wr_data_jobs_q <= wr_data_jobs_q + 3'd1;
      wq_lines_q <= wq_lines_q + WQ_W'(data_job_take && (wr_data_jobs_q[1:0] == 2'd0)) -
          WQ_W'(mem_req_wline_sent);
    end
  end

  a_wq_room :
  assert property (@(posedge clk) disable iff (!rst_n || ctl_zeroize)
    wq_lines_q <= WQ_W'(MEM_WQ_LINES));

  a_data_job_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    data_job_take |-> req_xts_wr_job.beat == wr_data_jobs_q[1:0]);

endmodule

bind ade_mec_req ade_mec_req_chk u_chk (.*);
