// ============================================================================
// ade_dfl_alias_cover.sv : aliased hash entry cover points in the parser
// ============================================================================

module ade_dfl_alias_cover (
    input logic clk,
    input logic rst_n,
    input logic step,

    input logic [ 7:0] probe_q,
    input logic [31:0] probe_current,
    input logic [31:0] probe_reference
);

  logic probe_checked;

  assign probe_checked = !step && (probe_q != '0);

  df06_alias_dropped :
  cover property (@(posedge clk) disable iff (!rst_n)
    probe_checked && (probe_current != probe_reference));

  df06_alias_kept :
  cover property (@(posedge clk) disable iff (!rst_n)
    probe_checked && (probe_current == probe_reference));

endmodule
