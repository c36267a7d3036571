// ============================================================================
// ade_dfl_dec_build_chk.sv : decode table builder assertions
// ============================================================================

// The reset that disables the assertions is the design's asynchronous reset
/* verilator lint_off SYNCASYNCNET */

module ade_dfl_dec_build_chk
  import ade_dfl_dec_pkg::*;
#(
    parameter int SYMS = LL_SYMS
) (
    input logic clk,
    input logic rst_n,

    input logic         lens_clear,
    input logic         lens_wr_valid,
    input logic         lens_load,
    input logic         codes_start,
    input logic         codes_busy_q,
    input logic         codes_done,
    input logic         fill_start,
    input logic   [8:0] fill_syms,
    input logic         fill_busy,
    input logic   [1:0] prim_wr_en,
    input entry_t [1:0] prim_wr_entry,
    input logic   [1:0] sec_wr_en,
    input entry_t [1:0] sec_wr_entry
);

  // ==========================================================================
  // Decode control
  // ==========================================================================

  a_fill_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    fill_start |-> !fill_busy && !codes_busy_q && !codes_start && (fill_syms <= 9'(SYMS)));

  a_fill_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
    fill_busy |-> !lens_load && !lens_clear && !lens_wr_valid && !codes_start);

  // ==========================================================================
  // Cycle bounds
  // ==========================================================================

  localparam int CODES_CYCLES = MAX_LEN + 1;

  logic [4:0] codes_age;
  logic       codes_seen;
  logic [8:0] fill_age;
  logic [8:0] fill_need;

  ade_dfl_dec_build_track u_track (
      .clk        (clk),
      .rst_n      (rst_n),
      .codes_start(codes_start),
      .fill_start (fill_start),
      .fill_syms  (fill_syms),
      .codes_age  (codes_age),
      .codes_seen (codes_seen),
      .fill_age   (fill_age),
      .fill_need  (fill_need)
  );

  // The codes are done exactly 16 cycles after their start
  a_codes_cycles :
  assert property (@(posedge clk) disable iff (!rst_n)
    codes_done == (codes_seen && (codes_age == 5'(CODES_CYCLES))));

  // A fill of n symbols is busy for at most ceil(n/2) + 2 cycles
  a_fill_cycles :
  assert property (@(posedge clk) disable iff (!rst_n) (fill_age >= fill_need) |-> !fill_busy);

  // ==========================================================================
  // Written entries
  // ==========================================================================

  // A secondary entry holds a symbol and its bits, and a primary entry that
  // is not SUB consumes at least one bit
  for (genvar port = 0; port < 2; port++) begin : g_port
    a_sec_entry :
    assert property (@(posedge clk) disable iff (!rst_n)
      sec_wr_en[port] |-> (sec_wr_entry[port].kind != K_SUB) && (sec_wr_entry[port].total != '0));

    a_prim_entry :
    assert property (@(posedge clk) disable iff (!rst_n)
      prim_wr_en[port] && (prim_wr_entry[port].kind != K_SUB) |-> prim_wr_entry[port].total != '0);
  end

endmodule

bind ade_dfl_dec_build ade_dfl_dec_build_chk #(.SYMS(SYMS)) u_chk (.*);
