// ============================================================================
// ade_axil_port_chk.sv : AXI4-Lite register port assertions
// ============================================================================

// The reset that disables the assertions is the design's asynchronous reset
/* verilator lint_off SYNCASYNCNET */

module ade_axil_port_chk #(
    parameter int DATA_W = 32,
    parameter int WORD_W = 10
) (
    input logic clk,
    input logic rst_n,
    input logic ports_enable,

    input logic              s_axil_awvalid,
    input logic              s_axil_awready,
    input logic              s_axil_wvalid,
    input logic              s_axil_wready,
    input logic [       1:0] s_axil_bresp,
    input logic              s_axil_bvalid,
    input logic              s_axil_bready,
    input logic              s_axil_arready,
    input logic [DATA_W-1:0] s_axil_rdata,
    input logic [       1:0] s_axil_rresp,
    input logic              s_axil_rvalid,
    input logic              s_axil_rready,

    input logic              write_valid,
    input logic [WORD_W-1:0] write_word,
    input logic [DATA_W-1:0] write_data,
    input logic              read_valid,
    input logic [DATA_W-1:0] read_data,
    input logic              aw_valid_q,
    input logic              w_valid_q
);

  // ==========================================================================
  // Channel handshakes
  // ==========================================================================

  a_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
    !ports_enable |-> !s_axil_awready && !s_axil_wready && !s_axil_arready);

  a_aw_every_other :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_awvalid && s_axil_awready |=> !s_axil_awready);

  a_w_every_other :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_wvalid && s_axil_wready |=> !s_axil_wready);

  a_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ));

  a_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ));

  a_resp_okay :
  assert property (@(posedge clk) disable iff (!rst_n)
    (s_axil_bresp == 2'b00) && (s_axil_rresp == 2'b00));

  // ==========================================================================
  // Register access
  // ==========================================================================

  a_write_held :
  assert property (@(posedge clk) disable iff (!rst_n) write_valid |-> aw_valid_q && w_valid_q);

  a_write_response :
  assert property (@(posedge clk) disable iff (!rst_n) write_valid |=> s_axil_bvalid);

  a_write_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    aw_valid_q && w_valid_q && !write_valid |=> $stable(
      write_word
  ) && $stable(
      write_data
  ));

  a_read_next :
  assert property (@(posedge clk) disable iff (!rst_n)
    read_valid |=> s_axil_rvalid && (s_axil_rdata == $past(
      read_data
  )));

endmodule

bind ade_axil_port ade_axil_port_chk #(
    .DATA_W(DATA_W),
    .WORD_W(WORD_W)
) u_chk (.*);
