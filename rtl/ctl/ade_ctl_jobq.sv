// ============================================================================
// ade_ctl_jobq.sv : job queue with kill and load marks
// ============================================================================

module ade_ctl_jobq
  import ade_pkg::*;
#(
    parameter int DEPTH = QUEUE_DEPTH
) (
    input logic clk,
    input logic rst_n,

    input logic     push_valid,
    input job_req_t push_job,
    input logic     push_mark,

    input  logic     pop,
    output logic     head_valid,
    output job_req_t head_job,
    output logic     head_mark,
    output logic     head_kill,

    input logic                 kill_valid,
    input logic [JOB_CTX_W-1:0] kill_ctx,
    input logic                 mark_clear,

    output logic [$clog2(DEPTH+1)-1:0] count
);

  localparam int PTR_W = $clog2(DEPTH);
  localparam int CNT_W = $clog2(DEPTH + 1);

  // ==========================================================================
  // Pointers
  // ==========================================================================

  logic [PTR_W-1:0] rd_ptr_q;
  logic [PTR_W-1:0] wr_ptr_q;
  logic [CNT_W-1:0] count_q;

  function automatic logic [PTR_W-1:0] ptr_next(logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_ptr_q <= '0;
      wr_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (pop) rd_ptr_q <= ptr_next(rd_ptr_q);
      if (push_valid) wr_ptr_q <= ptr_next(wr_ptr_q);
      if (push_valid != pop) count_q <= push_valid ? count_q + 1'b1 : count_q - 1'b1;
    end
  end

  assign count = count_q;

  // ==========================================================================
  // Entries
  // ==========================================================================

  job_req_t             jobs  [DEPTH];
  logic     [DEPTH-1:0] marks;
  logic     [DEPTH-1:0] kills;

  for (genvar i = 0; i < DEPTH; i++) begin : g_entry
    job_req_t job_q;
    logic     mark_q;
    logic     kill_q;
    logic     write_en;
    logic     kill_hit;

    assign write_en = push_valid && (wr_ptr_q == PTR_W'(i));
    assign kill_hit = kill_valid && (job_q.ctx == kill_ctx);

    // Job fields are data and are only read while the entry is valid
    always_ff @(posedge clk) begin
      if (write_en) job_q <= push_job;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        mark_q <= 1'b0;
        kill_q <= 1'b0;
      end else if (write_en) begin
        mark_q <= push_mark;
        kill_q <= 1'b0;
      end else begin
        if (mark_clear) mark_q <= 1'b0;
        if (kill_hit) kill_q <= 1'b1;
      end
    end

    assign jobs[i]  = job_q;
    assign marks[i] = mark_q;
    assign kills[i] = kill_q;
  end

  // ==========================================================================
  // Head
  // ==========================================================================

  assign head_valid = (count_q != '0);
  assign head_job   = jobs[rd_ptr_q];
  assign head_mark  = marks[rd_ptr_q];

  // A zeroize in this very cycle already counts for the head
  assign head_kill  = kills[rd_ptr_q] || (kill_valid && (head_job.ctx == kill_ctx));

endmodule
