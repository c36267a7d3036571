// ============================================================================
// ade_mec_req_rout.sv : R beats of a released burst
// ============================================================================

module ade_mec_req_rout
  import ade_mec_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Released burst; resp and zero are decided by the release
    input  logic                   burst_valid,
    output logic                   burst_ready,
    input  logic       [TAG_W-1:0] burst_tag,
    input  logic       [ ID_W-1:0] burst_id,
    input  logic       [      5:0] burst_offset,
    input  logic       [      7:0] burst_len,
    input  logic       [      2:0] burst_size,
    input  axi_burst_e             burst_type,
    input  axi_resp_e              burst_resp,
    input  logic                   burst_zero,

    // Last beat of the burst issued; the slot is no longer read
    output logic             burst_done,
    output logic [TAG_W-1:0] burst_done_tag,

    // Read buffer port, shared with the merge
    output logic              rbuf_req,
    input  logic              rbuf_grant,
    output logic [ TAG_W-1:0] rbuf_tag,
    output logic [BEAT_W-1:0] rbuf_beat,
    input  logic [DATA_W-1:0] rbuf_data,

    // Host R
    output logic        r_valid,
    input  logic        r_ready,
    output host_rbeat_t r_beat
);

  localparam int OUT_DEPTH = 4;
  localparam int OUT_COUNT_W = $clog2(OUT_DEPTH + 1);

  // ==========================================================================
  // Current burst
  // ==========================================================================

  logic                    active_q;
  logic       [ TAG_W-1:0] tag_q;
  logic       [  ID_W-1:0] id_q;
  logic       [       5:0] offset_q;
  logic       [       7:0] left_q;
  logic       [       3:0] len_low_q;
  logic       [       2:0] size_q;
  axi_burst_e              type_q;
  axi_resp_e               resp_q;
  logic                    zero_q;

  logic       [BEAT_W-1:0] chunk;
  logic       [STRB_W-1:0] lanes_unused;
  logic       [       5:0] next_offset;
  logic                    room;
  logic                    issue;
  logic                    issue_last;
  logic                    load;

  ade_mec_req_beat u_beat (
      .len_low    (len_low_q),
      .size       (size_q),
      .burst      (type_q),
      .offset     (offset_q),
      .chunk      (chunk),
      .lanes      (lanes_unused),
      .next_offset(next_offset)
  );

  logic [OUT_COUNT_W-1:0] out_count;
  logic                   pipe_valid_q;

  assign room        = (out_count + OUT_COUNT_W'(pipe_valid_q)) < OUT_COUNT_W'(OUT_DEPTH);
  assign rbuf_req    = active_q && room && !zero_q;
  assign rbuf_tag    = tag_q;
  assign rbuf_beat   = chunk;
  assign issue       = active_q && room && (zero_q || rbuf_grant);
  assign issue_last  = issue && (left_q == '0);

  assign burst_ready = !active_q || issue_last;
  assign load        = burst_valid && burst_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else if (load) begin
      active_q <= 1'b1;
    end else if (issue_last) begin
      active_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      tag_q     <= burst_tag;
      id_q      <= burst_id;
      offset_q  <= burst_offset;
      left_q    <= burst_len;
      len_low_q <= burst_len[3:0];
      size_q    <= burst_size;
      type_q    <= burst_type;
      resp_q    <= burst_resp;
      zero_q    <= burst_zero;
    end else if (issue) begin
      offset_q <= next_offset;
      left_q   <= left_q - 8'd1;
    end
  end

  assign burst_done     = issue_last;
  assign burst_done_tag = tag_q;

  // ==========================================================================
  // Read stage and output queue
  // ==========================================================================

  logic                   pipe_last_q;
  logic                   pipe_zero_q;
  logic        [ID_W-1:0] pipe_id_q;
  axi_resp_e              pipe_resp_q;
  host_rbeat_t            pipe_beat;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_valid_q <= 1'b0;
    end else begin
      pipe_valid_q <= issue;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      pipe_last_q <= issue_last;
      pipe_zero_q <= zero_q;
      pipe_id_q   <= id_q;
      pipe_resp_q <= resp_q;
    end
  end

  assign pipe_beat.id   = pipe_id_q;
  assign pipe_beat.data = pipe_zero_q ? '0 : rbuf_data;
  assign pipe_beat.resp = pipe_resp_q;
  assign pipe_beat.last = pipe_last_q;

  // A beat goes straight out while the queue is empty, and waits in the
  // queue otherwise. The queue never refuses a beat, because a beat is
  // issued only with room.
  logic        queue_valid;
  host_rbeat_t queue_head;
  logic        queue_push;

  assign queue_push = pipe_valid_q && (queue_valid || !r_ready);

  /* verilator lint_off PINCONNECTEMPTY */
  ade_fifo #(
      .WIDTH($bits(host_rbeat_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (queue_push),
      .in_ready (),
      .in_data  (pipe_beat),
      .out_valid(queue_valid),
      .out_ready(r_ready),
      .out_data (queue_head),
      .count    (out_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign r_valid = queue_valid || pipe_valid_q;
  assign r_beat  = queue_valid ? queue_head : pipe_beat;

endmodule
