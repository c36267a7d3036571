// ============================================================================
// ade_mec_ctl_init_chk.sv : key setup sequence assertions
// ============================================================================

// The reset that disables the assertions is the design's asynchronous reset
/* verilator lint_off SYNCASYNCNET */

module ade_mec_ctl_init_chk
  import ade_mec_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic clear,
    input logic start,

    // Internal
    input logic             active_q,
    input logic             issued_q,
    input logic [KEY_W-1:0] km_q,
    input logic [BLK_W-1:0] h_q,
    input logic             aes_start,
    input logic             aes_busy,
    input logic             aes_done,
    input logic [BLK_W-1:0] aes_result,
    input logic             mul_start,
    input logic             mul_busy,
    input logic             mul_done,
    input logic [BLK_W-1:0] mul_product,
    input logic             mul_run_q,
    input logic             all_done
);

  // ==========================================================================
  // Sequencing
  // ==========================================================================

  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !active_q);

  a_aes_one_run :
  assert property (@(posedge clk) disable iff (!rst_n) aes_start |-> !aes_busy && !aes_done);

  a_aes_done_issued :
  assert property (@(posedge clk) disable iff (!rst_n) aes_done |-> active_q && issued_q);

  a_mul_one_job :
  assert property (@(posedge clk) disable iff (!rst_n) mul_start |-> !mul_busy);

  a_mul_done_job :
  assert property (@(posedge clk) disable iff (!rst_n) mul_done |-> mul_run_q && !mul_busy);

  a_mul_in_sequence :
  assert property (@(posedge clk) disable iff (!rst_n) mul_busy |-> mul_run_q && active_q);

  a_done_idle :
  assert property (@(posedge clk) disable iff (!rst_n) all_done |-> !aes_busy && !mul_busy);

  // ==========================================================================
  // Secrets
  // ==========================================================================

  // KM, H, the cipher state and the product are cleared by an abort and at
  // the end of the sequence.
  a_cleared :
  assert property (@(posedge clk) disable iff (!rst_n)
    clear || all_done |=> (km_q == '0) && (h_q == '0) && (aes_result == '0) &&
      (mul_product == '0) && !aes_busy && !mul_busy && !active_q);

  a_idle_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
    !active_q |-> (km_q == '0) && (h_q == '0) && !aes_busy && !mul_busy);

endmodule

bind ade_mec_ctl_init ade_mec_ctl_init_chk u_chk (.*);
