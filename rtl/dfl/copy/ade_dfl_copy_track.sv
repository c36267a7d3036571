// ============================================================================
// ade_dfl_copy_track.sv : copy engine job and position bookkeeping
// ============================================================================

// The reset that clears the bookkeeping is the design's asynchronous reset
/* verilator lint_off SYNCASYNCNET */

module ade_dfl_copy_track
  import ade_dfl_pkg::*;
#(
    parameter int JOBS  = 16,
    parameter int JOB_W = $clog2(JOBS)
) (
    input logic clk,
    input logic rst_n,

    // Checks stage
    input logic              tok_pop,
    input logic              is_start,
    input logic              is_end,
    input logic [ LEN_W-1:0] tok_out_max,
    input logic              load,
    input logic [DIST_W-1:0] match_dist,
    input logic [ LEN_W-1:0] accepted_q,

    // Chunk plan and lane stages
    input logic            advance,
    input logic            plan_valid,
    input logic            plan_end,
    input logic [3:0]      plan_bytes,
    input logic            x_valid,
    input logic            x_end,
    input logic [3:0]      x_bytes,
    input logic [7:0][4:0] x_ring_index,
    input logic            b_end,
    input logic            bank_write,

    // Beats into the output queue and out of the port
    input logic       beat_push,
    input logic [7:0] beat_keep,
    input logic       beat_last,
    input logic       inflate_out_tvalid,
    input logic       inflate_out_tready,
    input logic [7:0] inflate_out_tkeep,
    input logic       inflate_out_tlast,

    // Jobs between START and their last beat sent
    output logic                 check_open,
    output logic [    LEN_W-1:0] check_out_max,
    output logic [      JOB_W:0] jobs_open,
    output logic [    JOB_W-1:0] job_head,
    output logic [    LEN_W-1:0] job_out_max  [JOBS],
    output logic [    LEN_W-1:0] job_bytes    [JOBS],
    output logic [OUT_CNT_W-1:0] packet_bytes,
    output logic [          3:0] beat_bytes,
    output logic [OUT_CNT_W-1:0] pushed_bytes,
    output logic [          3:0] push_bytes,
    output logic [      JOB_W:0] pushed_lasts,

    // Plan stage, job bytes before the chunk and its distance
    output logic [ LEN_W-1:0] plan_job_bytes,
    output logic [DIST_W-1:0] plan_dist,
    output logic [       1:0] plan_job,
    output logic [ LEN_W-1:0] plan_words_written,

    // Lane stage and recent-byte ring
    output logic [ LEN_W-1:0] x_job_bytes,
    output logic [DIST_W-1:0] x_dist,
    output logic [       1:0] x_job,
    output logic [ LEN_W-1:0] ring_bytes,

    // History banks
    output logic [LEN_W-1:0] bank_words,
    output logic [      1:0] bank_job,
    output logic [      1:0] b_job,

    // Sources the reads must use
    output logic [         LEN_W-1:0] bank_src,
    output logic [         LEN_W-1:0] bank_last,
    output logic [INF_WINDOW_LOG-5:0] bank_even_addr,
    output logic [INF_WINDOW_LOG-5:0] bank_odd_addr,
    output logic                      ring_index_ok
);

  localparam int POS_W = INF_WINDOW_LOG;
  localparam int WORD_W = POS_W - 3;

  // ==========================================================================
  // Jobs in flight
  // ==========================================================================

  // Each START leaving the token queue opens an entry with its job_out_max,
  // its END records the bytes taken, and the last beat sent retires it
  logic [    LEN_W-1:0] out_max_q  [JOBS];
  logic [    LEN_W-1:0] bytes_q    [JOBS];
  logic [    JOB_W-1:0] head_q;
  logic [    JOB_W-1:0] tail_q;
  logic [      JOB_W:0] count_q;
  logic                 open_q;
  logic [    LEN_W-1:0] open_max_q;
  logic [OUT_CNT_W-1:0] sent_q;
  logic [OUT_CNT_W-1:0] pushed_q;
  logic [      JOB_W:0] lasts_q;
  logic                 start_pop;
  logic                 end_load;
  logic                 send;
  logic                 last_send;
  logic                 last_push;

  assign start_pop = tok_pop && is_start;
  assign end_load  = load && is_end;
  assign send      = inflate_out_tvalid && inflate_out_tready;
  assign last_send = send && inflate_out_tlast;
  assign last_push = beat_push && beat_last;

  always_ff @(posedge clk) begin
    if (start_pop) out_max_q[tail_q] <= tok_out_max;
    if (end_load) bytes_q[tail_q-JOB_W'(1)] <= accepted_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q     <= '0;
      tail_q     <= '0;
      count_q    <= '0;
      open_q     <= 1'b0;
      open_max_q <= '0;
      sent_q     <= '0;
      pushed_q   <= '0;
      lasts_q    <= '0;
    end else begin
      if (start_pop) begin
        tail_q     <= tail_q + JOB_W'(1);
        open_q     <= 1'b1;
        open_max_q <= tok_out_max;
      end
      if (end_load) open_q <= 1'b0;
      if (last_send) head_q <= head_q + JOB_W'(1);
      if (start_pop != last_send) begin
        count_q <= start_pop ? count_q + (JOB_W + 1)'(1) : count_q - (JOB_W + 1)'(1);
      end
      if (last_push != last_send) begin
        lasts_q <= last_push ? lasts_q + (JOB_W + 1)'(1) : lasts_q - (JOB_W + 1)'(1);
      end
      if (send) sent_q <= inflate_out_tlast ? '0 : sent_q + OUT_CNT_W'(beat_bytes);
      if (beat_push) pushed_q <= beat_last ? '0 : pushed_q + OUT_CNT_W'(push_bytes);
    end
  end

  always_comb begin
    beat_bytes = '0;
    push_bytes = '0;
    for (int i = 0; i < 8; i++) begin
      beat_bytes = beat_bytes + 4'(inflate_out_tkeep[i]);
      push_bytes = push_bytes + 4'(beat_keep[i]);
    end
  end

  assign check_open    = open_q;
  assign check_out_max = open_max_q;
  assign jobs_open     = count_q;
  assign job_head      = head_q;
  assign job_out_max   = out_max_q;
  assign job_bytes     = bytes_q;
  assign packet_bytes  = sent_q;
  assign pushed_bytes  = pushed_q;
  assign pushed_lasts  = lasts_q;

  // ==========================================================================
  // Plan stage
  // ==========================================================================

  // Job bytes are summed from the chunks themselves. The job number moves on
  // with each end chunk, so stages of different jobs are told apart.
  logic [ LEN_W-1:0] plan_bytes_q;
  logic [DIST_W-1:0] plan_dist_q;
  logic [       1:0] plan_job_q;
  logic              plan_step;

  assign plan_step = advance && plan_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plan_bytes_q <= '0;
      plan_dist_q  <= '0;
      plan_job_q   <= '0;
    end else begin
      if (load) plan_dist_q <= match_dist;
      if (plan_step && plan_end) begin
        plan_bytes_q <= '0;
        plan_job_q   <= plan_job_q + 2'd1;
      end else if (plan_step) begin
        plan_bytes_q <= plan_bytes_q + LEN_W'(plan_bytes);
      end
    end
  end

  assign plan_job_bytes = plan_bytes_q;
  assign plan_dist      = plan_dist_q;
  assign plan_job       = plan_job_q;

  // ==========================================================================
  // Lane stage and ring
  // ==========================================================================

  logic [ LEN_W-1:0] x_start_q;
  logic [DIST_W-1:0] x_dist_q;
  logic [       1:0] x_job_q;
  logic [       1:0] b_job_q;
  logic [ LEN_W-1:0] ring_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      x_start_q <= '0;
      x_dist_q  <= '0;
      x_job_q   <= '0;
      b_job_q   <= '0;
      ring_q    <= '0;
    end else if (advance) begin
      b_job_q <= x_job_q;
      x_job_q <= plan_job_q;
      if (plan_valid) begin
        x_start_q <= plan_bytes_q;
        x_dist_q  <= plan_dist_q;
      end
      if (x_valid && x_end) ring_q <= '0;
      else if (x_valid) ring_q <= ring_q + LEN_W'(x_bytes);
    end
  end

  assign x_job_bytes = x_start_q;
  assign x_dist      = x_dist_q;
  assign x_job       = x_job_q;
  assign ring_bytes  = ring_q;
  assign b_job       = b_job_q;

  // ==========================================================================
  // History bank words
  // ==========================================================================

  // Words written to the banks by the job behind the last end that left the
  // beat stage
  logic [LEN_W-1:0] words_q;
  logic [      1:0] words_job_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      words_q     <= '0;
      words_job_q <= '0;
    end else if (advance && b_end) begin
      words_q     <= '0;
      words_job_q <= b_job_q + 2'd1;
    end else if (bank_write) begin
      words_q <= words_q + LEN_W'(1);
    end
  end

  // ==========================================================================
  // Read sources
  // ==========================================================================

  // A bank chunk reads the word under its first source byte and the next
  // one, from the even and the odd bank
  logic [WORD_W-1:0] first_word;

  assign bank_src       = plan_bytes_q - LEN_W'(plan_dist_q);
  assign bank_last      = bank_src + LEN_W'(plan_bytes) - LEN_W'(1);
  assign first_word     = bank_src[POS_W-1:3];
  assign bank_even_addr = first_word[WORD_W-1:1] + (WORD_W - 1)'(first_word[0]);
  assign bank_odd_addr  = first_word[WORD_W-1:1];

  // Lane i of a ring chunk reads source byte i, or i modulo the distance
  // below eight
  always_comb begin
    ring_index_ok = 1'b1;
    for (int i = 0; i < 8; i++) begin
      logic [2:0] offset;
      offset = ((x_dist_q < DIST_W'(8)) && (x_dist_q != '0)) ? 3'(i) % x_dist_q[2:0] : 3'(i);
      if (4'(i) < x_bytes) begin
        if (DIST_W'(offset) >= x_dist_q) ring_index_ok = 1'b0;
        if (x_ring_index[i] != 5'(x_start_q - LEN_W'(x_dist_q) + LEN_W'(offset))) begin
          ring_index_ok = 1'b0;
        end
      end
    end
  end

  assign bank_words         = words_q;
  assign bank_job           = words_job_q;
  assign plan_words_written = (words_job_q == plan_job_q) ? words_q : '0;

endmodule
