// ============================================================================
// ade_dfl_ctl_regs.sv : AXI4-Lite register file and interrupt
// ============================================================================

module ade_dfl_ctl_regs
  import ade_dfl_pkg::*;
#(
    parameter int QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1),
    parameter int CPL_COUNT_W   = $clog2(CPL_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic ports_enable,

    // AXI4-Lite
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

    // Control and status
    output logic                     cmp_enable,
    output logic                     dec_enable,
    output logic                     irq,
    input  logic                     cmp_busy,
    input  logic                     dec_busy,
    input  logic [QUEUE_COUNT_W-1:0] cmp_queue_count,
    input  logic [QUEUE_COUNT_W-1:0] dec_queue_count,

    // Completions
    input  logic                      cpl_cmp_valid,
    input  status_e                   cpl_cmp_status,
    input  logic                      cpl_dec_valid,
    input  status_e                   cpl_dec_status,
    input  logic                      cpl_head_valid,
    input  cpl_t                      cpl_head,
    input  logic    [CPL_COUNT_W-1:0] cpl_count,
    output logic                      cpl_pop
);

  // ==========================================================================
  // Register map
  // ==========================================================================

  localparam int WORD_W = AXIL_ADDR_W - 2;
  localparam int ERR_CODES = STATUS_CODES - 1;

  localparam logic [31:0] PARAM_VALUE = {
    8'(INF_WINDOW_LOG), 8'(DEF_WINDOW_LOG), 8'(BLOCK_LOG), 8'(HASH_LOG)
  };

  localparam int IRQ_CPL = 0;
  localparam int IRQ_ERR = 1;

  // The byte offset within a word is ignored
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [WORD_W-1:0] word_of(logic [AXIL_ADDR_W-1:0] addr);
    return addr[AXIL_ADDR_W-1:2];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Port
  // ==========================================================================

  logic                   write_exec;
  logic [     WORD_W-1:0] write_word;
  // Bits outside the defined fields are dropped by the decode
  /* verilator lint_off UNUSEDSIGNAL */
  logic [AXIL_DATA_W-1:0] write_data;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                   read_exec;
  logic [     WORD_W-1:0] read_word;
  logic [AXIL_DATA_W-1:0] read_data;

  ade_axil_port #(
      .ADDR_W(AXIL_ADDR_W),
      .DATA_W(AXIL_DATA_W)
  ) u_port (
      .clk           (clk),
      .rst_n         (rst_n),
      .ports_enable  (ports_enable),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .write_valid   (write_exec),
      .write_word    (write_word),
      .write_data    (write_data),
      .read_valid    (read_exec),
      .read_word     (read_word),
      .read_data     (read_data)
  );

  // ==========================================================================
  // Write decode
  // ==========================================================================

  logic write_ctrl;
  logic write_irq_status;

  assign write_ctrl       = write_exec && (write_word == word_of(REG_CTRL));
  assign write_irq_status = write_exec && (write_word == word_of(REG_IRQ_STATUS));

  // ==========================================================================
  // Control register
  // ==========================================================================

  logic       cmp_enable_q;
  logic       dec_enable_q;
  logic [1:0] irq_enable_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmp_enable_q <= 1'b1;
      dec_enable_q <= 1'b1;
      irq_enable_q <= '0;
    end else if (write_ctrl) begin
      cmp_enable_q <= write_data[0];
      dec_enable_q <= write_data[1];
      irq_enable_q <= write_data[9:8];
    end
  end

  assign cmp_enable = cmp_enable_q;
  assign dec_enable = dec_enable_q;

  // ==========================================================================
  // Interrupt status
  // ==========================================================================

  logic [1:0] irq_status_q;
  logic [1:0] irq_set;
  logic [1:0] irq_clear;

  assign irq_set[IRQ_CPL] = cpl_cmp_valid || cpl_dec_valid;
  assign irq_set[IRQ_ERR] = (cpl_cmp_valid && (cpl_cmp_status != ST_OK)) ||
                            (cpl_dec_valid && (cpl_dec_status != ST_OK));
  assign irq_clear = write_irq_status ? write_data[1:0] : 2'd0;

  // An event wins over a clear of its bit in the same cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
    end else if ((irq_set != '0) || (irq_clear != '0)) begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
    end
  end

  assign irq = |(irq_status_q & irq_enable_q);

  // ==========================================================================
  // Job counters
  // ==========================================================================

  logic [31:0] jobs_cmp_q;
  logic [31:0] jobs_dec_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      jobs_cmp_q <= '0;
      jobs_dec_q <= '0;
    end else begin
      if (cpl_cmp_valid) jobs_cmp_q <= jobs_cmp_q + 32'd1;
      if (cpl_dec_valid) jobs_dec_q <= jobs_dec_q + 32'd1;
    end
  end

  // ==========================================================================
  // Error counters
  // ==========================================================================

  logic [31:0] err_count[1:ERR_CODES];

  for (genvar code = 1; code <= ERR_CODES; code++) begin : g_err
    logic [31:0] count_q;
    logic [ 1:0] add;
    logic [32:0] sum;

    assign add = {1'b0, cpl_cmp_valid && (cpl_cmp_status == status_e'(code))} +
                 {1'b0, cpl_dec_valid && (cpl_dec_status == status_e'(code))};
    assign sum = {1'b0, count_q} + 33'(add);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q <= '0;
      end else if (add != 2'd0) begin
        count_q <= sum[32] ? '1 : sum[31:0];
      end
    end

    assign err_count[code] = count_q;
  end

  // Reading CPL3 pops the head entry
  assign cpl_pop = read_exec && (read_word == word_of(REG_CPL3)) && cpl_head_valid;

  // ==========================================================================
  // Read mux
  // ==========================================================================

  logic [31:0] status_value;
  logic [31:0] cpl_value[4];

  always_comb begin
    status_value        = '0;
    status_value[0]     = ports_enable;
    status_value[1]     = cmp_busy;
    status_value[2]     = dec_busy;
    status_value[12:8]  = 5'(cpl_count);
    status_value[19:16] = 4'(cmp_queue_count);
    status_value[27:24] = 4'(dec_queue_count);
  end

  always_comb begin
    for (int word = 0; word < 4; word++) cpl_value[word] = '0;
    if (cpl_head_valid) begin
      cpl_value[0][0]     = 1'b1;
      cpl_value[0][1]     = cpl_head.op;
      cpl_value[0][7:4]   = cpl_head.status;
      cpl_value[0][31:16] = cpl_head.tag;
      cpl_value[1][23:0]  = cpl_head.in_bytes;
      cpl_value[2][24:0]  = cpl_head.out_bytes;
      cpl_value[3]        = cpl_head.crc;
    end
  end

  always_comb begin
    read_data = '0;
    case (read_word)
      word_of(REG_ID):         read_data = DFL_ID;
      word_of(REG_VERSION):    read_data = DFL_VERSION;
      word_of(REG_PARAM):      read_data = PARAM_VALUE;
      word_of(REG_CTRL):       read_data = {22'd0, irq_enable_q, 6'd0, dec_enable_q, cmp_enable_q};
      word_of(REG_STATUS):     read_data = status_value;
      word_of(REG_IRQ_STATUS): read_data = {30'd0, irq_status_q};
      word_of(REG_CPL0):       read_data = cpl_value[0];
      word_of(REG_CPL1):       read_data = cpl_value[1];
      word_of(REG_CPL2):       read_data = cpl_value[2];
      word_of(REG_CPL3):       read_data = cpl_value[3];
      word_of(REG_JOBS_CMP):   read_data = jobs_cmp_q;
      word_of(REG_JOBS_DEC):   read_data = jobs_dec_q;
      default: begin
        for (int code = 1; code <= ERR_CODES; code++) begin
          if (read_word == word_of(REG_ERR_BASE) + WORD_W'(code)) read_data = err_count[code];
        end
      end
    endcase
  end

endmodule
