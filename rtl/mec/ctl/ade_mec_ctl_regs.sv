// ============================================================================
// ade_mec_ctl_regs.sv : AXI4-Lite register file and interrupt
// ============================================================================

module ade_mec_ctl_regs
  import ade_mec_pkg::*;
(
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

    // Configuration and commands
    input  logic     cfg_open,
    output mec_cfg_t cfg,
    output logic     cmd_init,
    output logic     cmd_flush,
    output logic     cmd_zeroize,

    // Status
    input mec_state_e       state,
    input logic             zeroize_active,
    input logic       [3:0] loaded,
    input logic             keys_256,

    // Interrupt sources
    input logic init_done,
    input logic flush_done,
    input logic zeroize_done,
    input logic locked,

    // Errors
    input logic             host_err_valid,
    input err_event_t       host_err,
    input logic             host_decerr,
    input logic             req_err_valid,
    input err_event_t       req_err,
    input logic             tree_err_valid,
    input err_event_t       tree_err,
    input logic       [1:0] key_errors,

    // Traffic
    input logic traffic_clear,
    input logic read_done,
    input logic write_done,
    input logic walk,
    input logic writeback,
    input logic hit,

    output logic irq
);

  localparam int WORD_W = AXIL_ADDR_W - 2;
  localparam int BASE_LO_W = AXIL_DATA_W - 12;
  localparam int BASE_HI_W = BASE_W - BASE_LO_W;
  localparam int TRAFFIC = 5;

  localparam logic [31:0] BuildValue = {
    8'(WALKS), 8'(META_ENTRIES), 8'(REQ_DEPTH), 8'(MAX_LINES_LOG)
  };
  localparam logic [31:0] ZeroizeBound = 32'(ZEROIZE_CYCLES);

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
  // Reads have no side effects here
  /* verilator lint_off UNUSEDSIGNAL */
  logic                   read_exec;
  /* verilator lint_on UNUSEDSIGNAL */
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

  logic write_cfg;
  logic write_cmd;
  logic cmd_err_clear;
  logic write_irq_enable;
  logic write_irq_status;

  assign write_cfg        = write_exec && cfg_open;
  assign write_cmd        = write_exec && (write_word == word_of(REG_CMD));
  assign write_irq_enable = write_exec && (write_word == word_of(REG_IRQ_ENABLE));
  assign write_irq_status = write_exec && (write_word == word_of(REG_IRQ_STATUS));

  assign cmd_init         = write_cmd && write_data[CMD_INIT];
  assign cmd_flush        = write_cmd && write_data[CMD_FLUSH];
  assign cmd_zeroize      = write_cmd && write_data[CMD_ZEROIZE];
  assign cmd_err_clear    = write_cmd && write_data[CMD_ERR_CLEAR];

  // ==========================================================================
  // Configuration
  // ==========================================================================

  // Written only while the block is OFF with no zeroize in progress
  mec_cfg_t cfg_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_q              <= '0;
      cfg_q.lines_log    <= LINES_LOG_W'(MIN_LINES_LOG);
      cfg_q.lock_on_fail <= 1'b0;
    end else if (write_cfg) begin
      case (write_word)
        word_of(REG_DATA_BASE_LO): cfg_q.data_base[BASE_LO_W-1:0] <= write_data[31:12];
        word_of(REG_DATA_BASE_HI): cfg_q.data_base[BASE_W-1:BASE_LO_W] <= write_data[BASE_HI_W-1:0];
        word_of(REG_META_BASE_LO): cfg_q.meta_base[BASE_LO_W-1:0] <= write_data[31:12];
        word_of(REG_META_BASE_HI): cfg_q.meta_base[BASE_W-1:BASE_LO_W] <= write_data[BASE_HI_W-1:0];
        word_of(REG_LINES_LOG): cfg_q.lines_log <= write_data[LINES_LOG_W-1:0];
        word_of(REG_LOCK_ON_FAIL): cfg_q.lock_on_fail <= write_data[0];
        default: ;
      endcase
    end
  end

  assign cfg = cfg_q;

  // ==========================================================================
  // Interrupt
  // ==========================================================================

  logic [IRQ_BITS-1:0] irq_enable_q;
  logic [IRQ_BITS-1:0] irq_status_q;
  logic [IRQ_BITS-1:0] irq_set;
  logic [IRQ_BITS-1:0] irq_clear;
  logic                error_raised;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_enable_q <= '0;
    end else if (write_irq_enable) begin
      irq_enable_q <= write_data[IRQ_BITS-1:0];
    end
  end

  always_comb begin
    irq_set                   = '0;
    irq_set[IRQ_ERROR]        = error_raised;
    irq_set[IRQ_INIT_DONE]    = init_done;
    irq_set[IRQ_FLUSH_DONE]   = flush_done;
    irq_set[IRQ_ZEROIZE_DONE] = zeroize_done;
    irq_set[IRQ_LOCKED]       = locked;
  end

  assign irq_clear = write_irq_status ? write_data[IRQ_BITS-1:0] : '0;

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
  // Errors
  // ==========================================================================

  err_event_t                     err_log;
  logic       [ERR_CODES:1][31:0] err_counts;
  logic       [       31:0]       decerr_count;

  ade_mec_ctl_errs u_errs (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (cmd_err_clear),
      .host_err_valid(host_err_valid),
      .host_err      (host_err),
      .host_decerr   (host_decerr),
      .req_err_valid (req_err_valid),
      .req_err       (req_err),
      .tree_err_valid(tree_err_valid),
      .tree_err      (tree_err),
      .key_errors    (key_errors),
      .raised        (error_raised),
      .err_log       (err_log),
      .counts        (err_counts),
      .decerr_count  (decerr_count)
  );

  // ==========================================================================
  // Traffic counters
  // ==========================================================================

  // An INIT clears them before the events of its cycle, which then count
  logic [TRAFFIC-1:0]       traffic_event;
  logic [TRAFFIC-1:0][31:0] traffic_count;

  assign traffic_event = {hit, writeback, walk, write_done, read_done};

  for (genvar counter = 0; counter < TRAFFIC; counter++) begin : g_traffic
    logic [31:0] count_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q <= '0;
      end else if (traffic_clear) begin
        count_q <= 32'(traffic_event[counter]);
      end else if (traffic_event[counter]) begin
        count_q <= count_q + 32'd1;
      end
    end

    assign traffic_count[counter] = count_q;
  end

  // ==========================================================================
  // Read mux
  // ==========================================================================

  logic [31:0] state_value;
  logic [31:0] base_lo[2];
  logic [31:0] base_hi[2];

  always_comb begin
    state_value      = '0;
    state_value[2:0] = state;
    state_value[3]   = zeroize_active;
    state_value[7:4] = loaded;
    state_value[8]   = keys_256;

    base_lo[0]       = {cfg_q.data_base[19:0], 12'd0};
    base_hi[0]       = {24'd0, cfg_q.data_base[27:20]};
    base_lo[1]       = {cfg_q.meta_base[19:0], 12'd0};
    base_hi[1]       = {24'd0, cfg_q.meta_base[27:20]};
  end

  always_comb begin
    read_data = '0;
    case (read_word)
      word_of(REG_ID):             read_data = MEC_ID_VALUE;
      word_of(REG_BUILD):          read_data = BuildValue;
      word_of(REG_ZEROIZE_BOUND):  read_data = ZeroizeBound;
      word_of(REG_DATA_BASE_LO):   read_data = base_lo[0];
      word_of(REG_DATA_BASE_HI):   read_data = base_hi[0];
      word_of(REG_META_BASE_LO):   read_data = base_lo[1];
      word_of(REG_META_BASE_HI):   read_data = base_hi[1];
      word_of(REG_LINES_LOG):      read_data = 32'(cfg_q.lines_log);
      word_of(REG_LOCK_ON_FAIL):   read_data = 32'(cfg_q.lock_on_fail);
      word_of(REG_STATE):          read_data = state_value;
      word_of(REG_ERR_CODE):       read_data = 32'(err_log.code);
      word_of(REG_ERR_INDEX):      read_data = 32'(err_log.index);
      word_of(REG_ERR_LEVEL):      read_data = {27'd0, err_log.node, err_log.level};
      word_of(REG_DECERR_COUNT):   read_data = decerr_count;
      word_of(REG_CNT_READS):      read_data = traffic_count[0];
      word_of(REG_CNT_WRITES):     read_data = traffic_count[1];
      word_of(REG_CNT_WALKS):      read_data = traffic_count[2];
      word_of(REG_CNT_WRITEBACKS): read_data = traffic_count[3];
      word_of(REG_CNT_HITS):       read_data = traffic_count[4];
      word_of(REG_IRQ_ENABLE):     read_data = 32'(irq_enable_q);
      word_of(REG_IRQ_STATUS):     read_data = 32'(irq_status_q);
      default: begin
        for (int code = 1; code <= ERR_CODES; code++) begin
          if (read_word == word_of(REG_ERR_COUNT) + WORD_W'(code - 1)) begin
            read_data = err_counts[code];
          end
        end
      end
    endcase
  end

endmodule
