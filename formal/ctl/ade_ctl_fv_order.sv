// ============================================================================
// ade_ctl_fv_order.sv : watched-job order check for one direction
// ============================================================================

module ade_ctl_fv_order
  import ade_pkg::*;
#(
    parameter int DEPTH = QUEUE_DEPTH
) (
    input logic clk,
    input logic rst_n,

    // Transfers
    input logic                 accept,
    input logic [JOB_CTX_W-1:0] accept_ctx,
    input logic [JOB_TAG_W-1:0] accept_tag,
    input logic                 dispatch,
    input logic [    CTX_W-1:0] dispatch_ctx,
    input logic [JOB_TAG_W-1:0] dispatch_tag,
    input logic                 watch_start,
    input err_e                 dispatch_err,
    input logic                 zeroize_valid,
    input logic [JOB_CTX_W-1:0] zeroize_ctx,

    // Held jobs of the design
    input logic                                      waiting_valid,
    input logic [          CTX_W-1:0]                waiting_ctx,
    input logic [      JOB_TAG_W-1:0]                waiting_tag,
    input err_e                                      waiting_err,
    input logic [  $clog2(DEPTH)-1:0]                queue_rd_ptr,
    input logic [  $clog2(DEPTH)-1:0]                queue_wr_ptr,
    input logic [$clog2(DEPTH+1)-1:0]                queue_count,
    input logic [          DEPTH-1:0][JOB_CTX_W-1:0] queue_ctx,
    input logic [          DEPTH-1:0][JOB_TAG_W-1:0] queue_tag,
    input logic [          DEPTH-1:0]                queue_kill
);

  localparam int PTR_W = $clog2(DEPTH);
  localparam int HELD_W = $clog2(DEPTH + 2);

  // ==========================================================================
  // Outstanding count
  // ==========================================================================

  logic [HELD_W-1:0] held;
  logic [HELD_W-1:0] outstanding_q;

  assign held = HELD_W'(queue_count) + HELD_W'(waiting_valid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else if (accept != dispatch) begin
      outstanding_q <= accept ? outstanding_q + 1'b1 : outstanding_q - 1'b1;
    end
  end

  // ==========================================================================
  // Watched job
  // ==========================================================================

  // The solver picks any accepted job to follow. Jobs ahead of it are counted
  // down at each dispatch, and the dispatch that finds none ahead must carry it.
  logic                 watching_q;
  logic [   HELD_W-1:0] ahead_q;
  logic [JOB_CTX_W-1:0] watched_ctx_q;
  logic [JOB_TAG_W-1:0] watched_tag_q;
  logic                 watched_killed_q;
  logic                 watched_out;
  logic                 zeroize_hit;

  assign zeroize_hit = zeroize_valid && (zeroize_ctx == watched_ctx_q);
  assign watched_out = watching_q && dispatch && (ahead_q == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watching_q       <= 1'b0;
      ahead_q          <= '0;
      watched_ctx_q    <= '0;
      watched_tag_q    <= '0;
      watched_killed_q <= 1'b0;
    end else if (!watching_q) begin
      if (accept && watch_start) begin
        watching_q       <= 1'b1;
        ahead_q          <= held - HELD_W'(dispatch);
        watched_ctx_q    <= accept_ctx;
        watched_tag_q    <= accept_tag;
        watched_killed_q <= 1'b0;
      end
    end else if (watched_out) begin
      watching_q <= 1'b0;
    end else begin
      if (dispatch) ahead_q <= ahead_q - 1'b1;
      if (zeroize_hit) watched_killed_q <= 1'b1;
    end
  end

  // ==========================================================================
  // Where the watched job sits
  // ==========================================================================

  logic                 in_waiting;
  logic [    PTR_W-1:0] queue_index;
  logic [JOB_CTX_W-1:0] queue_index_ctx;
  logic [JOB_TAG_W-1:0] queue_index_tag;
  logic                 queue_index_kill;

  assign in_waiting       = waiting_valid && (ahead_q == '0);
  assign queue_index      = queue_rd_ptr + PTR_W'(ahead_q - HELD_W'(waiting_valid));
  assign queue_index_ctx  = queue_ctx[queue_index];
  assign queue_index_tag  = queue_tag[queue_index];
  assign queue_index_kill = queue_kill[queue_index];

  // ==========================================================================
  // Properties
  // ==========================================================================

  always_comb begin
    if (rst_n) begin
      // Nothing lost or added
      assert (outstanding_q == held);
      assert (queue_count <= ($clog2(DEPTH + 1))'(DEPTH));
      assert (queue_wr_ptr == PTR_W'(queue_rd_ptr + PTR_W'(queue_count)));

      // The watched job is held until its own dispatch
      if (watching_q) assert (ahead_q < held);

      // Dispatched once and in order
      if (watched_out) begin
        assert (dispatch_tag == watched_tag_q);
        assert (dispatch_ctx == watched_ctx_q[CTX_W-1:0]);
      end

      // A job zeroized after its acceptance never leaves with OK
      if (watched_out && (watched_killed_q || zeroize_hit)) assert (dispatch_err != ERR_OK);

      // Position of the watched job
      if (watching_q && in_waiting) begin
        assert (waiting_tag == watched_tag_q);
        assert (waiting_ctx == watched_ctx_q[CTX_W-1:0]);
        if (watched_killed_q) assert (waiting_err != ERR_OK);
      end
      if (watching_q && !in_waiting) begin
        assert (queue_index_tag == watched_tag_q);
        assert (queue_index_ctx == watched_ctx_q);
        assert (queue_index_kill == watched_killed_q);
      end
    end
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================

  always_comb begin
    if (rst_n) begin
      cover (held == HELD_W'(DEPTH + 1));
      cover (watched_out && (held == HELD_W'(DEPTH)));
      cover (watched_out && watched_killed_q);
    end
  end

endmodule
