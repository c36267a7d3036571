// ============================================================================
// ade_dfl_ctl_fv_dir.sv : job conservation of one direction
// ============================================================================

module ade_dfl_ctl_fv_dir
  import ade_dfl_pkg::*;
#(
    parameter int DATA_W       = LEN_W,
    parameter int QUEUE_SIZE   = QUEUE_DEPTH,
    parameter int FLIGHT_SIZE  = 4,
    parameter int QUEUE_PTR_W  = $clog2(QUEUE_SIZE),
    parameter int FLIGHT_PTR_W = $clog2(FLIGHT_SIZE),
    parameter int RUN_W        = 6
) (
    input logic clk,
    input logic rst_n,

    // Transfers at the ports
    input logic              accept,
    input logic [ TAG_W-1:0] accept_tag,
    input logic [DATA_W-1:0] accept_data,
    input logic              start,
    input logic [DATA_W-1:0] start_data,
    input logic              first_done,
    input logic              second_done,
    input logic              push,
    input logic [ TAG_W-1:0] push_tag,
    input logic              watch_start,

    // Queue and in-flight tags of the design
    input logic [       RUN_W-1:0]                   queue_count,
    input logic [ QUEUE_PTR_W-1:0]                   queue_rd_ptr,
    input logic [ QUEUE_PTR_W-1:0]                   queue_wr_ptr,
    input logic [  QUEUE_SIZE-1:0][TAG_W+DATA_W-1:0] queue_entries,
    input logic [       RUN_W-1:0]                   flight_count,
    input logic [FLIGHT_PTR_W-1:0]                   flight_rd_ptr,
    input logic [FLIGHT_PTR_W-1:0]                   flight_wr_ptr,
    input logic [ FLIGHT_SIZE-1:0][       TAG_W-1:0] flight_entries,
    input logic [       RUN_W-1:0]                   first_count,
    input logic [       RUN_W-1:0]                   second_count,

    output logic [RUN_W-1:0] first_owed,
    output logic [RUN_W-1:0] second_owed
);

  // ==========================================================================
  // Counts
  // ==========================================================================

  // Jobs accepted and not started, started and without a completion, and
  // started without the report of each unit of the direction
  logic [RUN_W-1:0] waiting_q;
  logic [RUN_W-1:0] running_q;
  logic [RUN_W-1:0] first_owed_q;
  logic [RUN_W-1:0] second_owed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_q     <= '0;
      running_q     <= '0;
      first_owed_q  <= '0;
      second_owed_q <= '0;
    end else begin
      waiting_q     <= waiting_q + RUN_W'(accept) - RUN_W'(start);
      running_q     <= running_q + RUN_W'(start) - RUN_W'(push);
      first_owed_q  <= first_owed_q + RUN_W'(start) - RUN_W'(first_done);
      second_owed_q <= second_owed_q + RUN_W'(start) - RUN_W'(second_done);
    end
  end

  assign first_owed  = first_owed_q;
  assign second_owed = second_owed_q;

  // A unit reports only a job that it was given and has not reported yet
  always_comb begin
    if (rst_n) begin
      if (first_done) assume (first_owed_q != '0);
      if (second_done) assume (second_owed_q != '0);
    end
  end

  // ==========================================================================
  // Watched job
  // ==========================================================================

  // The solver picks any accepted job to follow. Jobs ahead of it are counted
  // down at each start while it waits, then at each completion while it runs.
  localparam logic [1:0] IDLE = 2'd0;
  localparam logic [1:0] QUEUED = 2'd1;
  localparam logic [1:0] RUNNING = 2'd2;

  logic [       1:0] phase_q;
  logic [ RUN_W-1:0] ahead_q;
  logic [ TAG_W-1:0] watched_tag_q;
  logic [DATA_W-1:0] watched_data_q;
  logic              watched_start;
  logic              watched_push;

  assign watched_start = (phase_q == QUEUED) && start && (ahead_q == '0);
  assign watched_push  = (phase_q == RUNNING) && push && (ahead_q == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q        <= IDLE;
      ahead_q        <= '0;
      watched_tag_q  <= '0;
      watched_data_q <= '0;
    end else begin
      case (phase_q)
        IDLE: begin
          if (accept && watch_start) begin
            phase_q        <= QUEUED;
            ahead_q        <= queue_count - RUN_W'(start);
            watched_tag_q  <= accept_tag;
            watched_data_q <= accept_data;
          end
        end
        QUEUED: begin
          if (watched_start) begin
            phase_q <= RUNNING;
            ahead_q <= flight_count - RUN_W'(push);
          end else if (start) begin
            ahead_q <= ahead_q - 1'b1;
          end
        end
        default: begin
          if (watched_push) begin
            phase_q <= IDLE;
          end else if (push) begin
            ahead_q <= ahead_q - 1'b1;
          end
        end
      endcase
    end
  end

  // ==========================================================================
  // Where the watched job sits
  // ==========================================================================

  logic [ QUEUE_PTR_W-1:0] queue_index;
  logic [FLIGHT_PTR_W-1:0] flight_index;

  assign queue_index  = queue_rd_ptr + QUEUE_PTR_W'(ahead_q);
  assign flight_index = flight_rd_ptr + FLIGHT_PTR_W'(ahead_q);

  // ==========================================================================
  // Properties
  // ==========================================================================

  always_comb begin
    if (rst_n) begin
      // Nothing lost or added between the ports
      assert (waiting_q == queue_count);
      assert (running_q == flight_count);
      assert (queue_count <= RUN_W'(QUEUE_SIZE));
      assert (flight_count <= RUN_W'(FLIGHT_SIZE));
      assert (queue_wr_ptr == QUEUE_PTR_W'(queue_rd_ptr + QUEUE_PTR_W'(queue_count)));
      assert (flight_wr_ptr == FLIGHT_PTR_W'(flight_rd_ptr + FLIGHT_PTR_W'(flight_count)));

      // Reports wait for their partner, and a job with both is completed
      assert (first_owed_q <= running_q);
      assert (second_owed_q <= running_q);
      assert (first_count == running_q - first_owed_q);
      assert (second_count == running_q - second_owed_q);
      assert (push == ((first_count != '0) && (second_count != '0)));

      // The watched job starts once, in order, with its own job fields
      if (phase_q == QUEUED) begin
        assert (ahead_q < queue_count);
        assert (queue_entries[queue_index] == {watched_tag_q, watched_data_q});
      end
      if (watched_start) assert (start_data == watched_data_q);

      // Its completion is the next one pushed after those ahead of it
      if (phase_q == RUNNING) begin
        assert (ahead_q < flight_count);
        assert (flight_entries[flight_index] == watched_tag_q);
      end
      if (watched_push) assert (push_tag == watched_tag_q);
    end
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================

  always_comb begin
    if (rst_n) begin
      cover (watched_push && (flight_count == RUN_W'(FLIGHT_SIZE)));
      cover (watched_start && (queue_count == RUN_W'(QUEUE_SIZE)));
    end
  end

endmodule
