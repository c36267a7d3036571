// ============================================================================
// ade_dfl_copy_out.sv : inflate output queue, CRC and completion
// ============================================================================

module ade_dfl_copy_out
  import ade_dfl_pkg::*;
#(
    parameter int DEPTH = 4
) (
    input logic clk,
    input logic rst_n,

    // Beats from the lanes
    input  logic           beat_valid,
    output logic           beat_ready,
    input  logic    [63:0] beat_data,
    input  logic    [ 7:0] beat_keep,
    input  logic           beat_last,
    input  logic           beat_user,
    input  status_e        beat_status,

    // Inflate output
    output logic        inflate_out_tvalid,
    input  logic        inflate_out_tready,
    output logic [63:0] inflate_out_tdata,
    output logic [ 7:0] inflate_out_tkeep,
    output logic        inflate_out_tlast,
    output logic        inflate_out_tuser,

    // Completion
    output logic                    copy_ctl_done,
    output status_e                 copy_ctl_status,
    output logic    [OUT_CNT_W-1:0] copy_ctl_out_bytes,
    output logic    [         31:0] copy_ctl_crc
);

  typedef struct packed {
    logic [63:0] data;
    logic [7:0]  keep;
    logic [3:0]  count;
    logic        last;
    logic        user;
    status_e     status;
  } out_beat_t;

  localparam int BEAT_W = $bits(out_beat_t);

  // ==========================================================================
  // Output queue
  // ==========================================================================

  out_beat_t push_beat;
  out_beat_t head;
  logic      head_valid;
  logic      send;

  always_comb begin
    push_beat        = '0;
    push_beat.data   = beat_data;
    push_beat.keep   = beat_keep;
    push_beat.last   = beat_last;
    push_beat.user   = beat_user;
    push_beat.status = beat_status;
    for (int i = 0; i < 8; i++) push_beat.count = push_beat.count + 4'(beat_keep[i]);
  end

  /* verilator lint_off PINCONNECTEMPTY */
  ade_fifo #(
      .WIDTH(BEAT_W),
      .DEPTH(DEPTH)
  ) u_beat_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (beat_valid),
      .in_ready (beat_ready),
      .in_data  (push_beat),
      .out_valid(head_valid),
      .out_ready(inflate_out_tready),
      .out_data (head),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign inflate_out_tvalid = head_valid;
  assign inflate_out_tdata  = head.data;
  assign inflate_out_tkeep  = head.keep;
  assign inflate_out_tlast  = head.last;
  assign inflate_out_tuser  = head.user;
  assign send               = head_valid && inflate_out_tready;

  // ==========================================================================
  // Sent beats
  // ==========================================================================

  // Sent beats are registered before the CRC, whose eight byte steps take
  // most of a cycle, so the queue's read mux stays out of that path.
  logic                    first_q;
  logic                    crc_valid_q;
  logic                    crc_clear_q;
  logic    [         63:0] crc_data_q;
  logic    [          3:0] crc_count_q;
  logic    [OUT_CNT_W-1:0] sent_q;
  logic                    last_sent_q;
  status_e                 last_status_q;
  logic    [OUT_CNT_W-1:0] last_bytes_q;
  logic                    done_q;
  status_e                 done_status_q;
  logic    [OUT_CNT_W-1:0] done_bytes_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_q     <= 1'b1;
      crc_valid_q <= 1'b0;
      crc_clear_q <= 1'b0;
      crc_data_q  <= '0;
      crc_count_q <= '0;
    end else begin
      crc_valid_q <= send;
      if (send) begin
        first_q     <= head.last;
        crc_clear_q <= first_q;
        crc_data_q  <= head.data;
        crc_count_q <= head.count;
      end
    end
  end

  ade_dfl_crc u_crc (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(crc_valid_q && crc_clear_q),
      .valid(crc_valid_q),
      .data (crc_data_q),
      .count(crc_count_q),
      .crc  (copy_ctl_crc)
  );

  // ==========================================================================
  // Byte count and completion
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_q        <= '0;
      last_sent_q   <= 1'b0;
      last_status_q <= ST_OK;
      last_bytes_q  <= '0;
      done_q        <= 1'b0;
      done_status_q <= ST_OK;
      done_bytes_q  <= '0;
    end else begin
      last_sent_q <= send && head.last;
      done_q      <= last_sent_q;
      if (send) begin
        sent_q <= head.last ? '0 : sent_q + OUT_CNT_W'(head.count);
      end
      if (send && head.last) begin
        last_status_q <= head.status;
        last_bytes_q  <= sent_q + OUT_CNT_W'(head.count);
      end
      if (last_sent_q) begin
        done_status_q <= last_status_q;
        done_bytes_q  <= last_bytes_q;
      end
    end
  end

  // The completion comes two cycles after the last beat, once the CRC has
  // taken it, and its fields move along with it
  assign copy_ctl_done      = done_q;
  assign copy_ctl_status    = done_status_q;
  assign copy_ctl_out_bytes = done_bytes_q;

endmodule
