// ============================================================================
// ade_gate_reset_tb.sv : netlist reset from unknown state
// ============================================================================

module ade_gate_reset_tb;
  import ade_pkg::*;

  localparam int RESET_CYCLES = 8;
  localparam int WATCH_CYCLES = 64;

  // ==========================================================================
  // Ports
  // ==========================================================================

  logic                   clk = 1'b0;
  logic                   rst_n;

  logic [AXIL_ADDR_W-1:0] s_axil_awaddr;
  logic                   s_axil_awvalid;
  logic                   s_axil_awready;
  logic [AXIL_DATA_W-1:0] s_axil_wdata;
  logic [            3:0] s_axil_wstrb;
  logic                   s_axil_wvalid;
  logic                   s_axil_wready;
  logic [            1:0] s_axil_bresp;
  logic                   s_axil_bvalid;
  logic                   s_axil_bready;
  logic [AXIL_ADDR_W-1:0] s_axil_araddr;
  logic                   s_axil_arvalid;
  logic                   s_axil_arready;
  logic [AXIL_DATA_W-1:0] s_axil_rdata;
  logic [            1:0] s_axil_rresp;
  logic                   s_axil_rvalid;
  logic                   s_axil_rready;

  logic                   job_valid;
  logic                   job_ready;
  logic                   job_op;
  logic [  JOB_CTX_W-1:0] job_ctx;
  logic [  JOB_TAG_W-1:0] job_tag;
  logic [  JOB_LEN_W-1:0] job_len;
  logic [            1:0] job_gran;

  logic                   key_valid;
  logic                   key_ready;
  logic [      CTX_W-1:0] key_ctx;
  logic                   key_size;
  logic                   key_open_only;
  logic [      KEY_W-1:0] key_data;
  logic [     SALT_W-1:0] key_salt;
  logic [      SEQ_W-1:0] key_seq;

  logic                   seal_in_tvalid;
  logic                   seal_in_tready;
  logic [           63:0] seal_in_tdata;
  logic [            7:0] seal_in_tkeep;
  logic                   seal_in_tlast;
  logic                   seal_out_tvalid;
  logic                   seal_out_tready;
  logic [           63:0] seal_out_tdata;
  logic [            7:0] seal_out_tkeep;
  logic                   seal_out_tlast;
  logic                   seal_out_tuser;

  logic                   open_in_tvalid;
  logic                   open_in_tready;
  logic [           63:0] open_in_tdata;
  logic [            7:0] open_in_tkeep;
  logic                   open_in_tlast;
  logic                   open_out_tvalid;
  logic                   open_out_tready;
  logic [           63:0] open_out_tdata;
  logic [            7:0] open_out_tkeep;
  logic                   open_out_tlast;
  logic                   open_out_tuser;

  logic                   irq;

  ade_cte_top dut (.*);

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  always #1 clk = ~clk;

  initial begin
    {s_axil_awaddr, s_axil_awvalid, s_axil_wdata, s_axil_wstrb, s_axil_wvalid} = '0;
    {s_axil_bready, s_axil_araddr, s_axil_arvalid, s_axil_rready}              = '0;
    {job_valid, job_op, job_ctx, job_tag, job_len, job_gran}                   = '0;
    {key_valid, key_ctx, key_size, key_open_only, key_data, key_salt, key_seq} = '0;
    {seal_in_tvalid, seal_in_tdata, seal_in_tkeep, seal_in_tlast}              = '0;
    {open_in_tvalid, open_in_tdata, open_in_tkeep, open_in_tlast}              = '0;
    seal_out_tready = 1'b1;
    open_out_tready = 1'b1;
    s_axil_bready   = 1'b1;
    s_axil_rready   = 1'b1;

    rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    #0.5 rst_n = 1'b1;
  end

  // ==========================================================================
  // Check
  // ==========================================================================

  logic [11:0] control_outputs;
  int          unknown_cycles = 0;

  assign control_outputs = {
    s_axil_awready, s_axil_wready, s_axil_bvalid, s_axil_arready, s_axil_rvalid,
    job_ready, key_ready, seal_in_tready, seal_out_tvalid,
    open_in_tready, open_out_tvalid, irq
  };

  initial begin
    @(posedge rst_n);
    repeat (WATCH_CYCLES) begin
      @(negedge clk);
      if ($isunknown(control_outputs)) begin
        unknown_cycles++;
        $display("reset: unknown control output %b at %0t", control_outputs, $time);
      end
    end

    if (unknown_cycles != 0) begin
      $error("reset: control outputs unknown in %0d of %0d cycles", unknown_cycles, WATCH_CYCLES);
    end else begin
      $display("reset: every control output known for %0d cycles after reset", WATCH_CYCLES);
    end
    $finish;
  end

endmodule
