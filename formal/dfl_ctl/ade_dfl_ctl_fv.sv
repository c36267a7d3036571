// ============================================================================
// ade_dfl_ctl_fv.sv : DEFLATE job conservation proof wrapper
// ============================================================================

module ade_dfl_ctl_fv
  import ade_dfl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // AXI4-Lite
    input logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input logic                   s_axil_awvalid,
    input logic [AXIL_DATA_W-1:0] s_axil_wdata,
    input logic [            3:0] s_axil_wstrb,
    input logic                   s_axil_wvalid,
    input logic                   s_axil_bready,
    input logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    input logic                   s_axil_arvalid,
    input logic                   s_axil_rready,

    // Job port
    input logic             job_valid,
    input logic             job_op,
    input logic [TAG_W-1:0] job_tag,
    input logic [LEN_W-1:0] job_in_len,
    input logic [LEN_W-1:0] job_out_max,

    // Units
    input logic                    ctl_match_job_ready,
    input logic                    match_ctl_done,
    input status_e                 match_ctl_status,
    input logic    [    LEN_W-1:0] match_ctl_in_bytes,
    input logic    [         31:0] match_ctl_crc,
    input logic                    enc_ctl_done,
    input logic    [OUT_CNT_W-1:0] enc_ctl_out_bytes,
    input logic                    ctl_dec_job_ready,
    input logic                    dec_ctl_done,
    input logic    [    LEN_W-1:0] dec_ctl_in_bytes,
    input logic                    copy_ctl_done,
    input status_e                 copy_ctl_status,
    input logic    [OUT_CNT_W-1:0] copy_ctl_out_bytes,
    input logic    [         31:0] copy_ctl_crc,

    // Free choice of the jobs to follow
    input logic watch_cmp_start,
    input logic watch_dec_start
);

  localparam int RUN_W = 6;
  localparam int FLIGHT_SIZE = 4;
  localparam int CMP_DATA_W = LEN_W;
  localparam int DEC_DATA_W = 2 * LEN_W;
  localparam int CPL_PTR_W = $clog2(CPL_DEPTH);

  // ==========================================================================
  // Design
  // ==========================================================================

  logic                   s_axil_awready;
  logic                   s_axil_wready;
  logic [            1:0] s_axil_bresp;
  logic                   s_axil_bvalid;
  logic                   s_axil_arready;
  logic [AXIL_DATA_W-1:0] s_axil_rdata;
  logic [            1:0] s_axil_rresp;
  logic                   s_axil_rvalid;
  logic                   job_ready;
  logic                   ctl_match_job_valid;
  logic [      LEN_W-1:0] ctl_match_job_len;
  logic                   ctl_dec_job_valid;
  logic [      LEN_W-1:0] ctl_dec_job_in_len;
  logic [      LEN_W-1:0] ctl_dec_job_out_max;
  logic                   irq;

  ade_dfl_ctl u_ctl (.*);

  // ==========================================================================
  // Reset
  // ==========================================================================

  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb begin
    if (!started_q)
      assume (!rst_n);
      else assume (rst_n);
  end

  // ==========================================================================
  // Transfers
  // ==========================================================================

  logic job_fire;
  logic cmp_accept;
  logic dec_accept;
  logic cmp_start;
  logic dec_start;
  logic cmp_cpl_push;
  logic dec_cpl_push;

  assign job_fire = job_valid && job_ready;
  assign cmp_accept = job_fire && (job_op == OP_COMPRESS);
  assign dec_accept = job_fire && (job_op == OP_DECOMPRESS);
  assign cmp_start = ctl_match_job_valid && ctl_match_job_ready;
  assign dec_start = ctl_dec_job_valid && ctl_dec_job_ready;
  assign cmp_cpl_push = u_ctl.u_cplq.push_valid[0];
  assign dec_cpl_push = u_ctl.u_cplq.push_valid[1];

  // ==========================================================================
  // Directions
  // ==========================================================================

  logic [QUEUE_DEPTH-1:0][TAG_W+CMP_DATA_W-1:0] cmp_queue_entries;
  logic [QUEUE_DEPTH-1:0][TAG_W+DEC_DATA_W-1:0] dec_queue_entries;
  logic [FLIGHT_SIZE-1:0][           TAG_W-1:0] cmp_flight_entries;
  logic [FLIGHT_SIZE-1:0][           TAG_W-1:0] dec_flight_entries;
  logic [      RUN_W-1:0]                       match_owed;
  logic [      RUN_W-1:0]                       enc_owed;
  logic [      RUN_W-1:0]                       dec_owed;
  logic [      RUN_W-1:0]                       copy_owed;

  for (genvar i = 0; i < QUEUE_DEPTH; i++) begin : g_queue
    assign cmp_queue_entries[i] = u_ctl.u_cmp_queue.g_flops.mem_q[i];
    assign dec_queue_entries[i] = u_ctl.u_dec_queue.g_flops.mem_q[i];
  end

  for (genvar i = 0; i < FLIGHT_SIZE; i++) begin : g_flight
    assign cmp_flight_entries[i] = u_ctl.u_cmp_flight.g_flops.mem_q[i];
    assign dec_flight_entries[i] = u_ctl.u_dec_flight.g_flops.mem_q[i];
  end

  ade_dfl_ctl_fv_dir #(
      .DATA_W     (CMP_DATA_W),
      .FLIGHT_SIZE(FLIGHT_SIZE),
      .RUN_W      (RUN_W)
  ) u_cmp (
      .clk           (clk),
      .rst_n         (rst_n),
      .accept        (cmp_accept),
      .accept_tag    (job_tag),
      .accept_data   (job_in_len),
      .start         (cmp_start),
      .start_data    (ctl_match_job_len),
      .first_done    (match_ctl_done),
      .second_done   (enc_ctl_done),
      .push          (cmp_cpl_push),
      .push_tag      (u_ctl.cmp_cpl.tag),
      .watch_start   (watch_cmp_start),
      .queue_count   (RUN_W'(u_ctl.u_cmp_queue.count_q)),
      .queue_rd_ptr  (u_ctl.u_cmp_queue.rd_ptr_q),
      .queue_wr_ptr  (u_ctl.u_cmp_queue.wr_ptr_q),
      .queue_entries (cmp_queue_entries),
      .flight_count  (RUN_W'(u_ctl.u_cmp_flight.count_q)),
      .flight_rd_ptr (u_ctl.u_cmp_flight.rd_ptr_q),
      .flight_wr_ptr (u_ctl.u_cmp_flight.wr_ptr_q),
      .flight_entries(cmp_flight_entries),
      .first_count   (RUN_W'(u_ctl.u_match_results.count_q)),
      .second_count  (RUN_W'(u_ctl.u_enc_results.count_q)),
      .first_owed    (match_owed),
      .second_owed   (enc_owed)
  );

  ade_dfl_ctl_fv_dir #(
      .DATA_W     (DEC_DATA_W),
      .FLIGHT_SIZE(FLIGHT_SIZE),
      .RUN_W      (RUN_W)
  ) u_dec (
      .clk           (clk),
      .rst_n         (rst_n),
      .accept        (dec_accept),
      .accept_tag    (job_tag),
      .accept_data   ({job_in_len, job_out_max}),
      .start         (dec_start),
      .start_data    ({ctl_dec_job_in_len, ctl_dec_job_out_max}),
      .first_done    (dec_ctl_done),
      .second_done   (copy_ctl_done),
      .push          (dec_cpl_push),
      .push_tag      (u_ctl.dec_cpl.tag),
      .watch_start   (watch_dec_start),
      .queue_count   (RUN_W'(u_ctl.u_dec_queue.count_q)),
      .queue_rd_ptr  (u_ctl.u_dec_queue.rd_ptr_q),
      .queue_wr_ptr  (u_ctl.u_dec_queue.wr_ptr_q),
      .queue_entries (dec_queue_entries),
      .flight_count  (RUN_W'(u_ctl.u_dec_flight.count_q)),
      .flight_rd_ptr (u_ctl.u_dec_flight.rd_ptr_q),
      .flight_wr_ptr (u_ctl.u_dec_flight.wr_ptr_q),
      .flight_entries(dec_flight_entries),
      .first_count   (RUN_W'(u_ctl.u_dec_results.count_q)),
      .second_count  (RUN_W'(u_ctl.u_copy_results.count_q)),
      .first_owed    (dec_owed),
      .second_owed   (copy_owed)
  );

  // ==========================================================================
  // Completions
  // ==========================================================================

  // Completions pushed and not yet read, and one reservation per accepted job
  logic [RUN_W-1:0] unread_q;
  logic [RUN_W-1:0] cpl_count;
  logic [RUN_W-1:0] reserved;
  logic [RUN_W-1:0] unfinished;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unread_q <= '0;
    end else begin
      unread_q <= unread_q + RUN_W'(cmp_cpl_push) + RUN_W'(dec_cpl_push) - RUN_W'(u_ctl.cpl_pop);
    end
  end

  assign cpl_count = RUN_W'(u_ctl.u_cplq.count_q);
  assign reserved = RUN_W'(u_ctl.reserve_q);
  assign unfinished = RUN_W'(u_ctl.u_cmp_queue.count_q) + RUN_W'(u_ctl.u_dec_queue.count_q) +
                      RUN_W'(u_ctl.u_cmp_flight.count_q) + RUN_W'(u_ctl.u_dec_flight.count_q);

  always_comb begin
    if (rst_n) begin
      // Each push of a direction is one completion in the queue
      assert (cmp_cpl_push == u_ctl.cmp_pair);
      assert (dec_cpl_push == u_ctl.dec_pair);
      if (cmp_cpl_push) assert (u_ctl.cmp_cpl.op == OP_COMPRESS);
      if (dec_cpl_push) assert (u_ctl.dec_cpl.op == OP_DECOMPRESS);
      assert (unread_q == cpl_count);
      assert (cpl_count <= RUN_W'(CPL_DEPTH));
      assert (u_ctl.u_cplq.wr_ptr_q == CPL_PTR_W'(u_ctl.u_cplq.rd_ptr_q + CPL_PTR_W'(cpl_count)));
      if (u_ctl.cpl_pop) assert (cpl_count != '0);

      // A reservation is held from acceptance until the completion is read
      assert (reserved == unfinished + cpl_count);
      assert (reserved <= RUN_W'(CPL_DEPTH));

      // The encoder rule counts the same jobs as the encoder reports owed
      assert (RUN_W'(u_ctl.enc_wait_q) == enc_owed);
    end
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================

  always_comb begin
    if (rst_n) begin
      cover (reserved == RUN_W'(CPL_DEPTH));
      cover (cmp_cpl_push && dec_cpl_push);
    end
  end

endmodule
