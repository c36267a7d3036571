// ============================================================================
// ade_mec_xts_stage_chk.sv : AES round stage clearing assertions
// ============================================================================

// The reset that disables the assertions is the design's asynchronous reset
/* verilator lint_off SYNCASYNCNET */

module ade_mec_xts_stage_chk
  import ade_mec_pkg::*;
#(
    parameter int SIDE_W = 8
) (
    input logic clk,
    input logic rst_n,

    input logic              clear,
    input logic              mid_valid_q,
    input logic [SIDE_W-1:0] mid_side_q,
    input logic [ BLK_W-1:0] mid_state_q,
    input logic              out_valid,
    input logic [SIDE_W-1:0] out_side,
    input logic [ BLK_W-1:0] out_state
);

  // A stage without a block holds zero. The inverse pipeline relies on it
  // where AES-128 blocks join the rounds.
  a_mid_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
    !mid_valid_q |-> mid_state_q == '0 && mid_side_q == '0);

  a_out_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
    !out_valid |-> out_state == '0 && out_side == '0);

  a_clear :
  assert property (@(posedge clk) disable iff (!rst_n) clear |=> !mid_valid_q && !out_valid);

endmodule

bind ade_mec_xts_fround ade_mec_xts_stage_chk #(.SIDE_W(SIDE_W)) u_stage_chk (.*);
bind ade_mec_xts_iround ade_mec_xts_stage_chk #(.SIDE_W(SIDE_W)) u_stage_chk (.*);
