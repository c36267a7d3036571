// ============================================================================
// ade_dfl_gate_reset_tb.sv : DEFLATE netlist reset from unknown state
// ============================================================================

module ade_dfl_gate_reset_tb;
  import ade_dfl_pkg::*;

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
  logic [      TAG_W-1:0] job_tag;
  logic [      LEN_W-1:0] job_in_len;
  logic [      LEN_W-1:0] job_out_max;

  logic                   deflate_in_tvalid;
  logic                   deflate_in_tready;
  logic [           63:0] deflate_in_tdata;
  logic [            7:0] deflate_in_tkeep;
  logic                   deflate_in_tlast;
  logic                   deflate_out_tvalid;
  logic                   deflate_out_tready;
  logic [           63:0] deflate_out_tdata;
  logic [            7:0] deflate_out_tkeep;
  logic                   deflate_out_tlast;
  logic                   deflate_out_tuser;

  logic                   inflate_in_tvalid;
  logic                   inflate_in_tready;
  logic [           63:0] inflate_in_tdata;
  logic [            7:0] inflate_in_tkeep;
  logic                   inflate_in_tlast;
  logic                   inflate_out_tvalid;
  logic                   inflate_out_tready;
  logic [           63:0] inflate_out_tdata;
  logic [            7:0] inflate_out_tkeep;
  logic                   inflate_out_tlast;
  logic                   inflate_out_tuser;

  logic                   irq;

  ade_dfl_top dut (.*);

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  always #1 clk = ~clk;

  initial begin
    {s_axil_awaddr, s_axil_awvalid, s_axil_wdata, s_axil_wstrb, s_axil_wvalid} = '0;
    {s_axil_bready, s_axil_araddr, s_axil_arvalid, s_axil_rready}              = '0;
    {job_valid, job_op, job_tag, job_in_len, job_out_max}                      = '0;
    {deflate_in_tvalid, deflate_in_tdata, deflate_in_tkeep, deflate_in_tlast}  = '0;
    {inflate_in_tvalid, inflate_in_tdata, inflate_in_tkeep, inflate_in_tlast}  = '0;
    deflate_out_tready = 1'b1;
    inflate_out_tready = 1'b1;
    s_axil_bready      = 1'b1;
    s_axil_rready      = 1'b1;

    rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    #0.5 rst_n = 1'b1;
  end

  // ==========================================================================
  // Check
  // ==========================================================================

  logic [10:0] control_outputs;
  int          unknown_cycles = 0;

  assign control_outputs = {
    s_axil_awready, s_axil_wready, s_axil_bvalid, s_axil_arready, s_axil_rvalid,
    job_ready, deflate_in_tready, deflate_out_tvalid,
    inflate_in_tready, inflate_out_tvalid, irq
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
