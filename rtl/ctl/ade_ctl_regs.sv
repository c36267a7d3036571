// ============================================================================
// ade_ctl_regs.sv : AXI4-Lite register file and interrupt
// ============================================================================

module ade_ctl_regs
  import ade_pkg::*;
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
    output logic                     seal_enable,
    output logic                     open_enable,
    output logic                     irq,
    input  logic                     key_busy,
    input  logic [QUEUE_COUNT_W-1:0] seal_queue_count,
    input  logic [QUEUE_COUNT_W-1:0] open_queue_count,
    input  logic                     setup_done,

    // Completions
    input  logic                   cpl_seal_valid,
    input  err_e                   cpl_seal_err,
    input  logic                   cpl_open_valid,
    input  err_e                   cpl_open_err,
    input  logic                   cpl_head_valid,
    // The head's short context is replaced by the full job context below
    /* verilator lint_off UNUSEDSIGNAL */
    input  cpl_t                   cpl_head,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [  JOB_CTX_W-1:0] cpl_head_ctx,
    input  logic [CPL_COUNT_W-1:0] cpl_count,
    output logic                   cpl_pop,

    // Context window
    output logic       [CTX_W-1:0] window_ctx,
    input  ctx_state_e             window_state,
    input  key_size_e              window_size,
    input  logic       [SEQ_W-1:0] window_seq,
    input  gran_e                  window_gran,
    input  logic                   window_load_pending,
    output logic                   gran_write_valid,
    output gran_e                  gran_write_value,

    // Zeroize
    output logic             zeroize_valid,
    output logic [CTX_W-1:0] zeroize_ctx,
    output logic             zeroize_busy
);

  // ==========================================================================
  // Register map
  // ==========================================================================

  localparam logic [AXIL_ADDR_W-1:0] ADDR_ID = 12'h000;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_VERSION = 12'h004;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_PARAM0 = 12'h008;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_PARAM1 = 12'h00C;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_CTRL = 12'h010;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_STATUS = 12'h014;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_IRQ_STATUS = 12'h018;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_CPL0 = 12'h020;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_CPL1 = 12'h024;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_CTX_SEL = 12'h030;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_CTX_GRAN = 12'h034;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_CTX_STATE = 12'h038;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_CTX_SEQ_LO = 12'h03C;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_CTX_SEQ_HI = 12'h040;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_ZEROIZE = 12'h050;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_ERR_COUNT = 12'h060;

  localparam logic [31:0] ID_VALUE = 32'h4144_4531;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;
  localparam logic [31:0] PARAM0_VALUE = {
    8'(ZEROIZE_CYCLES), 8'(GHASH_LANES), 8'(HASH_LOG), 8'(NUM_CTX)
  };
  localparam logic [31:0] PARAM1_VALUE = 32'(MAX_REC_BYTES);

  localparam int ERR_CODES = 9;
  localparam int WORD_W = AXIL_ADDR_W - 2;

  localparam logic [8:0] CTX_LIMIT = 9'(NUM_CTX);

  localparam int IRQ_CPL = 0;
  localparam int IRQ_ERR = 1;
  localparam int IRQ_ZEROIZE_DONE = 2;
  localparam int IRQ_SETUP_DONE = 3;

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
  logic write_ctx_sel;
  logic write_ctx_gran;
  logic write_zeroize;

  assign write_ctrl       = write_exec && (write_word == word_of(ADDR_CTRL));
  assign write_irq_status = write_exec && (write_word == word_of(ADDR_IRQ_STATUS));
  assign write_ctx_sel    = write_exec && (write_word == word_of(ADDR_CTX_SEL));
  assign write_ctx_gran   = write_exec && (write_word == word_of(ADDR_CTX_GRAN));
  assign write_zeroize    = write_exec && (write_word == word_of(ADDR_ZEROIZE));

  // ==========================================================================
  // Control registers
  // ==========================================================================

  logic       seal_enable_q;
  logic       open_enable_q;
  logic [3:0] irq_enable_q;
  logic [7:0] ctx_sel_q;
  logic       ctx_sel_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seal_enable_q <= 1'b1;
      open_enable_q <= 1'b1;
      irq_enable_q  <= '0;
      ctx_sel_q     <= '0;
    end else begin
      if (write_ctrl) begin
        seal_enable_q <= write_data[0];
        open_enable_q <= write_data[1];
        irq_enable_q  <= write_data[11:8];
      end
      if (write_ctx_sel) ctx_sel_q <= write_data[7:0];
    end
  end

  assign seal_enable   = seal_enable_q;
  assign open_enable   = open_enable_q;
  assign ctx_sel_valid = {1'b0, ctx_sel_q} < CTX_LIMIT;
  assign window_ctx    = ctx_sel_q[CTX_W-1:0];

  assign gran_write_valid = write_ctx_gran && ctx_sel_valid;
  assign gran_write_value = gran_e'(write_data[1:0]);

  // ==========================================================================
  // Zeroize
  // ==========================================================================

  // One flop per cycle of the bound, so several zeroizes can be in progress
  localparam int ZEROIZE_STAGES = ZEROIZE_CYCLES - 1;

  logic [ZEROIZE_STAGES-1:0] zeroize_stage_q;
  logic                      zeroize_done;

  assign zeroize_valid = write_zeroize && write_data[31] && ({1'b0, write_data[7:0]} < CTX_LIMIT);
  assign zeroize_ctx   = write_data[CTX_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zeroize_stage_q <= '0;
    end else begin
      zeroize_stage_q <= {zeroize_stage_q[ZEROIZE_STAGES-2:0], zeroize_valid};
    end
  end

  assign zeroize_done = zeroize_stage_q[ZEROIZE_STAGES-1];
  assign zeroize_busy = zeroize_valid || (zeroize_stage_q != '0);

  // ==========================================================================
  // Interrupt status
  // ==========================================================================

  logic [3:0] irq_status_q;
  logic [3:0] irq_set;
  logic [3:0] irq_clear;
  logic       cpl_error;

  assign cpl_error = (cpl_seal_valid && (cpl_seal_err != ERR_OK)) ||
                     (cpl_open_valid && (cpl_open_err != ERR_OK));

  assign irq_set[IRQ_CPL] = cpl_seal_valid || cpl_open_valid;
  assign irq_set[IRQ_ERR] = cpl_error;
  assign irq_set[IRQ_ZEROIZE_DONE] = zeroize_done;
  assign irq_set[IRQ_SETUP_DONE] = setup_done;

  assign irq_clear = write_irq_status ? write_data[3:0] : 4'd0;

  // A new event wins over a clear in the same cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
    end else if ((irq_set != '0) || (irq_clear != '0)) begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
    end
  end

  assign irq = |(irq_status_q & irq_enable_q);

  // ==========================================================================
  // Error counters
  // ==========================================================================

  logic [31:0] err_count[1:ERR_CODES];

  for (genvar code = 1; code <= ERR_CODES; code++) begin : g_err
    logic [31:0] count_q;
    logic [ 1:0] add;
    logic [32:0] sum;

    assign add = {1'b0, cpl_seal_valid && (cpl_seal_err == err_e'(code))} +
                 {1'b0, cpl_open_valid && (cpl_open_err == err_e'(code))};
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

  // Reading CPL1 pops the head entry
  assign cpl_pop = read_exec && (read_word == word_of(ADDR_CPL1)) && cpl_head_valid;

  // ==========================================================================
  // Read mux
  // ==========================================================================

  logic [31:0] status_value;
  logic [31:0] cpl0_value;
  logic [31:0] cpl1_value;
  logic [31:0] ctx_state_value;

  always_comb begin
    status_value        = '0;
    status_value[0]     = ports_enable;
    status_value[1]     = key_busy;
    status_value[2]     = (zeroize_stage_q != '0);
    status_value[12:8]  = 5'(cpl_count);
    status_value[19:16] = 4'(seal_queue_count);
    status_value[27:24] = 4'(open_queue_count);
  end

  always_comb begin
    cpl0_value = '0;
    cpl1_value = '0;
    if (cpl_head_valid) begin
      cpl0_value[0]     = 1'b1;
      cpl0_value[1]     = cpl_head.op;
      cpl0_value[7:4]   = cpl_head.err;
      cpl0_value[15:8]  = cpl_head.tag;
      cpl0_value[23:16] = cpl_head_ctx;
      cpl1_value[15:0]  = cpl_head.len;
    end
  end

  always_comb begin
    ctx_state_value = '0;
    if (ctx_sel_valid) begin
      ctx_state_value[1:0] = window_state;
      ctx_state_value[4]   = window_size;
      ctx_state_value[5]   = window_load_pending;
    end
  end

  always_comb begin
    read_data = '0;
    case (read_word)
      word_of(ADDR_ID): read_data = ID_VALUE;
      word_of(ADDR_VERSION): read_data = VERSION_VALUE;
      word_of(ADDR_PARAM0): read_data = PARAM0_VALUE;
      word_of(ADDR_PARAM1): read_data = PARAM1_VALUE;
      word_of(ADDR_CTRL): read_data = {20'd0, irq_enable_q, 6'd0, open_enable_q, seal_enable_q};
      word_of(ADDR_STATUS): read_data = status_value;
      word_of(ADDR_IRQ_STATUS): read_data = {28'd0, irq_status_q};
      word_of(ADDR_CPL0): read_data = cpl0_value;
      word_of(ADDR_CPL1): read_data = cpl1_value;
      word_of(ADDR_CTX_SEL): read_data = {24'd0, ctx_sel_q};
      word_of(ADDR_CTX_GRAN): read_data = ctx_sel_valid ? {30'd0, window_gran} : '0;
      word_of(ADDR_CTX_STATE): read_data = ctx_state_value;
      word_of(ADDR_CTX_SEQ_LO): read_data = ctx_sel_valid ? window_seq[31:0] : '0;
      word_of(ADDR_CTX_SEQ_HI): read_data = ctx_sel_valid ? window_seq[63:32] : '0;
      default: begin
        for (int code = 1; code <= ERR_CODES; code++) begin
          if (read_word == word_of(ADDR_ERR_COUNT) + WORD_W'(code)) read_data = err_count[code];
        end
      end
    endcase
  end

endmodule
