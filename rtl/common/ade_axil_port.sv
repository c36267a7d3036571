// ============================================================================
// ade_axil_port.sv : AXI4-Lite register port channel logic
// ============================================================================

module ade_axil_port #(
    parameter int ADDR_W = 12,
    parameter int DATA_W = 32,
    parameter int STRB_W = DATA_W / 8,
    parameter int WORD_W = ADDR_W - 2
) (
    input logic clk,
    input logic rst_n,
    input logic ports_enable,

    // AXI4-Lite
    input  logic [ADDR_W-1:0] s_axil_awaddr,
    input  logic              s_axil_awvalid,
    output logic              s_axil_awready,
    input  logic [DATA_W-1:0] s_axil_wdata,
    // Writes are full words, so the strobes are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [STRB_W-1:0] s_axil_wstrb,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic              s_axil_wvalid,
    output logic              s_axil_wready,
    output logic [       1:0] s_axil_bresp,
    output logic              s_axil_bvalid,
    input  logic              s_axil_bready,
    input  logic [ADDR_W-1:0] s_axil_araddr,
    input  logic              s_axil_arvalid,
    output logic              s_axil_arready,
    output logic [DATA_W-1:0] s_axil_rdata,
    output logic [       1:0] s_axil_rresp,
    output logic              s_axil_rvalid,
    input  logic              s_axil_rready,

    // Register access
    output logic              write_valid,
    output logic [WORD_W-1:0] write_word,
    output logic [DATA_W-1:0] write_data,
    output logic              read_valid,
    output logic [WORD_W-1:0] read_word,
    input  logic [DATA_W-1:0] read_data
);

  // The byte offset within a word is ignored
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [WORD_W-1:0] word_of(logic [ADDR_W-1:0] addr);
    return addr[ADDR_W-1:2];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Write channel
  // ==========================================================================

  // Address and data are held in registers and the write is performed in the
  // cycle after both are present, so no port input reaches the register
  // decode combinationally. Each channel stays closed until its write is
  // done, which gives at most one transfer every two cycles.
  logic              aw_valid_q;
  logic [WORD_W-1:0] aw_word_q;
  logic              w_valid_q;
  logic [DATA_W-1:0] w_data_q;
  logic              b_valid_q;
  logic              write_exec;

  assign s_axil_awready = ports_enable && !aw_valid_q;
  assign s_axil_wready  = ports_enable && !w_valid_q;
  assign write_exec     = aw_valid_q && w_valid_q && (!b_valid_q || s_axil_bready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_valid_q <= 1'b0;
      aw_word_q  <= '0;
      w_valid_q  <= 1'b0;
      w_data_q   <= '0;
      b_valid_q  <= 1'b0;
    end else begin
      if (s_axil_awvalid && s_axil_awready) begin
        aw_valid_q <= 1'b1;
        aw_word_q  <= word_of(s_axil_awaddr);
      end else if (write_exec) begin
        aw_valid_q <= 1'b0;
      end

      if (s_axil_wvalid && s_axil_wready) begin
        w_valid_q <= 1'b1;
        w_data_q  <= s_axil_wdata;
      end else if (write_exec) begin
        w_valid_q <= 1'b0;
      end

      if (write_exec) begin
        b_valid_q <= 1'b1;
      end else if (s_axil_bready) begin
        b_valid_q <= 1'b0;
      end
    end
  end

  assign s_axil_bvalid = b_valid_q;
  assign s_axil_bresp = 2'b00;

  assign write_valid = write_exec;
  assign write_word = aw_word_q;
  assign write_data = w_data_q;

  // ==========================================================================
  // Read channel
  // ==========================================================================

  logic              ar_in_ready;
  logic              ar_valid;
  logic [WORD_W-1:0] ar_word;
  logic              r_valid_q;
  logic [DATA_W-1:0] r_data_q;
  logic              r_free;
  logic              read_exec;

  // The read address passes a bypass skid buffer, so a read is served in the
  // cycle its address is taken while arready still comes from a flop.
  ade_skid #(
      .WIDTH(WORD_W)
  ) u_ar_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (s_axil_arvalid && ports_enable),
      .in_ready (ar_in_ready),
      .in_data  (word_of(s_axil_araddr)),
      .out_valid(ar_valid),
      .out_ready(r_free),
      .out_data (ar_word)
  );

  assign s_axil_arready = ports_enable && ar_in_ready;
  assign r_free         = !r_valid_q || s_axil_rready;
  assign read_exec      = ar_valid && r_free;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_valid_q <= 1'b0;
      r_data_q  <= '0;
    end else begin
      if (read_exec) begin
        r_valid_q <= 1'b1;
        r_data_q  <= read_data;
      end else if (s_axil_rready) begin
        r_valid_q <= 1'b0;
      end
    end
  end

  assign s_axil_rvalid = r_valid_q;
  assign s_axil_rdata = r_data_q;
  assign s_axil_rresp = 2'b00;

  assign read_valid = read_exec;
  assign read_word = ar_word;

endmodule
