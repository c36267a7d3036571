// ============================================================================
// ade_dfl_ctl.sv : DEFLATE engine control unit
// ============================================================================

module ade_dfl_ctl
  import ade_dfl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // AXI4-Lite registers
    input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic                   s_axil_awvalid,
    output logic                   s_axil_awready,
    input  logic [AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic [            3:0] s_axil_wstrb,
    input  logic                   s_axil_wvalid,
    output logic                   s_axil_wready,
    output logic [            1:0] s_axil_bresp,
    output logic                   s_axil_bvalid,
    input  logic                   s_axil_bready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic                   s_axil_arvalid,
    output logic                   s_axil_arready,
    output logic [AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [            1:0] s_axil_rresp,
    output logic                   s_axil_rvalid,
    input  logic                   s_axil_rready,

    // Job port
    input  logic             job_valid,
    output logic             job_ready,
    input  logic             job_op,
    input  logic [TAG_W-1:0] job_tag,
    input  logic [LEN_W-1:0] job_in_len,
    input  logic [LEN_W-1:0] job_out_max,

    // Compress path
    output logic                    ctl_match_job_valid,
    input  logic                    ctl_match_job_ready,
    output logic    [    LEN_W-1:0] ctl_match_job_len,
    input  logic                    match_ctl_done,
    input  status_e                 match_ctl_status,
    input  logic    [    LEN_W-1:0] match_ctl_in_bytes,
    input  logic    [         31:0] match_ctl_crc,
    input  logic                    enc_ctl_done,
    input  logic    [OUT_CNT_W-1:0] enc_ctl_out_bytes,

    // Decompress path
    output logic                    ctl_dec_job_valid,
    input  logic                    ctl_dec_job_ready,
    output logic    [    LEN_W-1:0] ctl_dec_job_in_len,
    output logic    [    LEN_W-1:0] ctl_dec_job_out_max,
    input  logic                    dec_ctl_done,
    input  logic    [    LEN_W-1:0] dec_ctl_in_bytes,
    input  logic                    copy_ctl_done,
    input  status_e                 copy_ctl_status,
    input  logic    [OUT_CNT_W-1:0] copy_ctl_out_bytes,
    input  logic    [         31:0] copy_ctl_crc,

    output logic irq
);

  localparam int QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int CPL_COUNT_W = $clog2(CPL_DEPTH + 1);

  // Started jobs of one direction without a completion. The compress path
  // holds at most three by the encoder rule, and the decompress path is held
  // to the same number plus one so the pairing queues never overflow.
  localparam int FLIGHT_DEPTH = 4;
  localparam int FLIGHT_COUNT_W = $clog2(FLIGHT_DEPTH + 1);
  localparam int ENC_WAIT_MAX = 3;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [LEN_W-1:0] in_len;
  } cmp_job_t;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [LEN_W-1:0] in_len;
    logic [LEN_W-1:0] out_max;
  } dec_job_t;

  typedef struct packed {
    status_e          status;
    logic [LEN_W-1:0] in_bytes;
    logic [31:0]      crc;
  } match_result_t;

  typedef struct packed {
    status_e              status;
    logic [OUT_CNT_W-1:0] out_bytes;
    logic [31:0]          crc;
  } copy_result_t;

  // ==========================================================================
  // Reset release
  // ==========================================================================

  // Every ready stays low for a cycle after the reset ends
  logic ports_enable_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ports_enable_q <= 1'b0;
    end else begin
      ports_enable_q <= 1'b1;
    end
  end

  // ==========================================================================
  // Job intake
  // ==========================================================================

  logic                         cmp_enable;
  logic                         dec_enable;
  logic                         cpl_pop;
  logic                         job_fire;
  logic                         cmp_push;
  logic                         dec_push;
  logic                         cmp_room;
  logic                         dec_room;
  logic     [  CPL_COUNT_W-1:0] reserve_q;
  logic     [QUEUE_COUNT_W-1:0] cmp_queue_count;
  logic     [QUEUE_COUNT_W-1:0] dec_queue_count;
  cmp_job_t                     cmp_entry;
  dec_job_t                     dec_entry;

  // Ready follows the op of the offered job, so a full queue never blocks the
  // other direction
  assign job_ready = ports_enable_q && (reserve_q < CPL_COUNT_W'(CPL_DEPTH)) &&
                     ((job_op == OP_DECOMPRESS) ? dec_room : cmp_room);
  assign job_fire = job_valid && job_ready;
  assign cmp_push = job_fire && (job_op == OP_COMPRESS);
  assign dec_push = job_fire && (job_op == OP_DECOMPRESS);

  assign cmp_entry.tag = job_tag;
  assign cmp_entry.in_len = job_in_len;
  assign dec_entry.tag = job_tag;
  assign dec_entry.in_len = job_in_len;
  assign dec_entry.out_max = job_out_max;

  // Completion entries reserved from acceptance until the host pops them
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserve_q <= '0;
    end else if (job_fire != cpl_pop) begin
      reserve_q <= job_fire ? reserve_q + 1'b1 : reserve_q - 1'b1;
    end
  end

  // ==========================================================================
  // Job queues
  // ==========================================================================

  logic     cmp_head_valid;
  logic     cmp_start;
  cmp_job_t cmp_head;
  logic     dec_head_valid;
  logic     dec_start;
  dec_job_t dec_head;

  ade_fifo #(
      .WIDTH($bits(cmp_job_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_cmp_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (cmp_push),
      .in_ready (cmp_room),
      .in_data  (cmp_entry),
      .out_valid(cmp_head_valid),
      .out_ready(cmp_start),
      .out_data (cmp_head),
      .count    (cmp_queue_count)
  );

  ade_fifo #(
      .WIDTH($bits(dec_job_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_dec_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (dec_push),
      .in_ready (dec_room),
      .in_data  (dec_entry),
      .out_valid(dec_head_valid),
      .out_ready(dec_start),
      .out_data (dec_head),
      .count    (dec_queue_count)
  );

  // ==========================================================================
  // Job start
  // ==========================================================================

  logic [         TAG_W-1:0] cmp_flight_tag;
  logic                      cmp_flight_room;
  logic [FLIGHT_COUNT_W-1:0] cmp_flight_count;
  logic [         TAG_W-1:0] dec_flight_tag;
  logic                      dec_flight_room;
  logic [FLIGHT_COUNT_W-1:0] dec_flight_count;
  logic [               1:0] enc_wait_q;
  logic                      cmp_pair;
  logic                      dec_pair;

  // The enables are read from their register, so a CTRL write that clears
  // one stops starts from the next cycle on
  assign ctl_match_job_valid = cmp_head_valid && cmp_enable && cmp_flight_room &&
                               (enc_wait_q < 2'(ENC_WAIT_MAX));
  assign ctl_match_job_len = cmp_head.in_len;
  assign cmp_start = ctl_match_job_valid && ctl_match_job_ready;

  assign ctl_dec_job_valid = dec_head_valid && dec_enable && dec_flight_room;
  assign ctl_dec_job_in_len = dec_head.in_len;
  assign ctl_dec_job_out_max = dec_head.out_max;
  assign dec_start = ctl_dec_job_valid && ctl_dec_job_ready;

  // Started compress jobs whose encoder output has not ended
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enc_wait_q <= '0;
    end else if (cmp_start != enc_ctl_done) begin
      enc_wait_q <= cmp_start ? enc_wait_q + 2'd1 : enc_wait_q - 2'd1;
    end
  end

  // Tags of started jobs, in job order
  /* verilator lint_off PINCONNECTEMPTY */
  ade_fifo #(
      .WIDTH(TAG_W),
      .DEPTH(FLIGHT_DEPTH)
  ) u_cmp_flight (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (cmp_start),
      .in_ready (cmp_flight_room),
      .in_data  (cmp_head.tag),
      .out_valid(),
      .out_ready(cmp_pair),
      .out_data (cmp_flight_tag),
      .count    (cmp_flight_count)
  );

  ade_fifo #(
      .WIDTH(TAG_W),
      .DEPTH(FLIGHT_DEPTH)
  ) u_dec_flight (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (dec_start),
      .in_ready (dec_flight_room),
      .in_data  (dec_head.tag),
      .out_valid(),
      .out_ready(dec_pair),
      .out_data (dec_flight_tag),
      .count    (dec_flight_count)
  );

  // ==========================================================================
  // Result pairing
  // ==========================================================================

  // Each unit reports its jobs in order, and either unit of a pair can report
  // first, so every result waits in its own queue until its partner arrives.
  match_result_t                 match_push;
  match_result_t                 match_head;
  logic                          match_head_valid;
  logic          [    LEN_W-1:0] dec_head_in_bytes;
  logic                          dec_result_valid;
  logic          [OUT_CNT_W-1:0] enc_head_out_bytes;
  logic                          enc_result_valid;
  copy_result_t                  copy_push;
  copy_result_t                  copy_head;
  logic                          copy_head_valid;
  // Read only by the bound checker, since the start limit keeps every
  // result queue from filling
  /* verilator lint_off UNUSEDSIGNAL */
  logic                          match_room;
  logic                          enc_room;
  logic                          dec_result_room;
  logic                          copy_room;
  /* verilator lint_on UNUSEDSIGNAL */

  assign match_push.status   = match_ctl_status;
  assign match_push.in_bytes = match_ctl_in_bytes;
  assign match_push.crc      = match_ctl_crc;
  assign copy_push.status    = copy_ctl_status;
  assign copy_push.out_bytes = copy_ctl_out_bytes;
  assign copy_push.crc       = copy_ctl_crc;

  ade_fifo #(
      .WIDTH($bits(match_result_t)),
      .DEPTH(FLIGHT_DEPTH)
  ) u_match_results (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (match_ctl_done),
      .in_ready (match_room),
      .in_data  (match_push),
      .out_valid(match_head_valid),
      .out_ready(cmp_pair),
      .out_data (match_head),
      .count    ()
  );

  ade_fifo #(
      .WIDTH(OUT_CNT_W),
      .DEPTH(FLIGHT_DEPTH)
  ) u_enc_results (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (enc_ctl_done),
      .in_ready (enc_room),
      .in_data  (enc_ctl_out_bytes),
      .out_valid(enc_result_valid),
      .out_ready(cmp_pair),
      .out_data (enc_head_out_bytes),
      .count    ()
  );

  ade_fifo #(
      .WIDTH(LEN_W),
      .DEPTH(FLIGHT_DEPTH)
  ) u_dec_results (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (dec_ctl_done),
      .in_ready (dec_result_room),
      .in_data  (dec_ctl_in_bytes),
      .out_valid(dec_result_valid),
      .out_ready(dec_pair),
      .out_data (dec_head_in_bytes),
      .count    ()
  );

  ade_fifo #(
      .WIDTH($bits(copy_result_t)),
      .DEPTH(FLIGHT_DEPTH)
  ) u_copy_results (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (copy_ctl_done),
      .in_ready (copy_room),
      .in_data  (copy_push),
      .out_valid(copy_head_valid),
      .out_ready(dec_pair),
      .out_data (copy_head),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign cmp_pair = match_head_valid && enc_result_valid;
  assign dec_pair = dec_result_valid && copy_head_valid;

  // ==========================================================================
  // Completion records
  // ==========================================================================

  cpl_t cmp_cpl;
  cpl_t dec_cpl;

  always_comb begin
    cmp_cpl           = '0;
    cmp_cpl.tag       = cmp_flight_tag;
    cmp_cpl.op        = OP_COMPRESS;
    cmp_cpl.status    = match_head.status;
    cmp_cpl.in_bytes  = match_head.in_bytes;
    cmp_cpl.out_bytes = enc_head_out_bytes;
    cmp_cpl.crc       = match_head.crc;

    dec_cpl           = '0;
    dec_cpl.tag       = dec_flight_tag;
    dec_cpl.op        = OP_DECOMPRESS;
    dec_cpl.status    = copy_head.status;
    dec_cpl.in_bytes  = dec_head_in_bytes;
    dec_cpl.out_bytes = copy_head.out_bytes;
    dec_cpl.crc       = copy_head.crc;
  end

  logic                   cpl_head_valid;
  cpl_t                   cpl_head;
  logic [CPL_COUNT_W-1:0] cpl_count;

  // The compress completion takes the first free entry when both arrive
  ade_cplq #(
      .WIDTH ($bits(cpl_t)),
      .DEPTH (CPL_DEPTH),
      .PUSHES(2)
  ) u_cplq (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid({dec_pair, cmp_pair}),
      .push_data ({dec_cpl, cmp_cpl}),
      .pop       (cpl_pop),
      .head_valid(cpl_head_valid),
      .head      (cpl_head),
      .count     (cpl_count)
  );

  // ==========================================================================
  // Registers
  // ==========================================================================

  ade_dfl_ctl_regs u_regs (
      .clk            (clk),
      .rst_n          (rst_n),
      .ports_enable   (ports_enable_q),
      .s_axil_awaddr  (s_axil_awaddr),
      .s_axil_awvalid (s_axil_awvalid),
      .s_axil_awready (s_axil_awready),
      .s_axil_wdata   (s_axil_wdata),
      .s_axil_wstrb   (s_axil_wstrb),
      .s_axil_wvalid  (s_axil_wvalid),
      .s_axil_wready  (s_axil_wready),
      .s_axil_bresp   (s_axil_bresp),
      .s_axil_bvalid  (s_axil_bvalid),
      .s_axil_bready  (s_axil_bready),
      .s_axil_araddr  (s_axil_araddr),
      .s_axil_arvalid (s_axil_arvalid),
      .s_axil_arready (s_axil_arready),
      .s_axil_rdata   (s_axil_rdata),
      .s_axil_rresp   (s_axil_rresp),
      .s_axil_rvalid  (s_axil_rvalid),
      .s_axil_rready  (s_axil_rready),
      .cmp_enable     (cmp_enable),
      .dec_enable     (dec_enable),
      .irq            (irq),
      .cmp_busy       (cmp_flight_count != '0),
      .dec_busy       (dec_flight_count != '0),
      .cmp_queue_count(cmp_queue_count),
      .dec_queue_count(dec_queue_count),
      .cpl_cmp_valid  (cmp_pair),
      .cpl_cmp_status (cmp_cpl.status),
      .cpl_dec_valid  (dec_pair),
      .cpl_dec_status (dec_cpl.status),
      .cpl_head_valid (cpl_head_valid),
      .cpl_head       (cpl_head),
      .cpl_count      (cpl_count),
      .cpl_pop        (cpl_pop)
  );

endmodule
