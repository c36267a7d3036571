// ============================================================================
// ade_dfl_match_cover.sv : match edge cover points in the sequence stage
// ============================================================================

module ade_dfl_match_cover
  import ade_dfl_pkg::*;
  import ade_dfl_match_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic step,

    input logic                 ex_window,
    input slot_t                ex_slot_q,
    input logic                 ex_start_q,
    input logic                 ex_end_q,
    input logic [          3:0] ex_ref_cap_q,
    input logic [          3:0] ex_back_run_q,
    input logic [          3:0] gap_cap,
    input logic [BLK_LEN_W-1:0] ex_match_end_q
);

  logic match_start;
  logic match_end;

  assign match_start = step && ex_window && ex_start_q;
  assign match_end   = step && ex_window && ex_end_q;

  // Equal bytes reach back past the job's first byte on the source side
  df01_back_cut_at_job_start :
  cover property (@(posedge clk) disable iff (!rst_n)
    match_start && (ex_ref_cap_q < ex_back_run_q) && (ex_ref_cap_q < gap_cap));

  // Equal bytes reach back into the previous block of the same job
  df02_back_cut_at_block_start :
  cover property (@(posedge clk) disable iff (!rst_n)
    match_start && ex_slot_q.blk_first && !ex_slot_q.job_first && (gap_cap < ex_back_run_q));

  df02_match_to_block_end :
  cover property (@(posedge clk) disable iff (!rst_n)
    match_end && ex_slot_q.blk_last && !ex_slot_q.blk_final &&
    (ex_match_end_q == ex_slot_q.blk_bytes));

endmodule
