// ============================================================================
// ade_mec_top_chk.sv : reset behaviour of the controller ports
// ============================================================================

module ade_mec_top_chk (
    input logic clk,
    input logic rst_n,

    input logic s_axil_awready,
    input logic s_axil_wready,
    input logic s_axil_bvalid,
    input logic s_axil_arready,
    input logic s_axil_rvalid,
    input logic key_ready,
    input logic host_awready,
    input logic host_wready,
    input logic host_bvalid,
    input logic host_arready,
    input logic host_rvalid,
    input logic mem_awvalid,
    input logic mem_wvalid,
    input logic mem_bready,
    input logic mem_arvalid,
    input logic mem_rready,
    input logic irq
);

  // ==========================================================================
  // Reset
  // ==========================================================================

  logic any_port_active;

  assign any_port_active = s_axil_awready || s_axil_wready || s_axil_bvalid || s_axil_arready ||
      s_axil_rvalid || key_ready || host_awready || host_wready || host_bvalid || host_arready ||
      host_rvalid || mem_awvalid || mem_wvalid || mem_bready || mem_arvalid || mem_rready;

  // Every valid and ready output is low while the reset is asserted
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !any_port_active && !irq);

  // The host and key ports take transfers within two cycles of the release
  a_reset_ready :
  assert property (@(posedge clk) $rose(
      rst_n
  ) |-> ##[0:2] host_arready && host_awready && key_ready);

endmodule

bind ade_mec_top ade_mec_top_chk u_chk (.*);
