// ============================================================================
// ade_dfl_match_emit.sv : sequences, literal masks and block buffer beats
// ============================================================================

module ade_dfl_match_emit
  import ade_dfl_pkg::*;
  import ade_dfl_match_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic step,

    input slot_kind_e              ev_kind_q,
    input slot_t                   ev_slot_q,
    input logic       [      63:0] ev_data_q,
    input logic                    ev_start_q,
    input logic       [       2:0] ev_index_q,
    input logic       [DIST_W-1:0] ev_dist_q,
    input logic       [       3:0] ev_ref_cap_q,
    input logic       [       7:0] ev_back_q,
    input logic                    ev_end_q,
    input logic       [       4:0] ev_end_index_q,
    input logic                    ev_busy_q,

    output logic out_free,

    output logic     match_blk_valid,
    input  logic     match_blk_ready,
    output mb_beat_t match_blk_beat
);

  logic                        ev_window;
  logic        [BLK_LEN_W-1:0] ev_pos;
  logic        [BLK_LEN_W-1:0] ev_start_pos;
  logic        [BLK_LEN_W-1:0] next_in;
  logic        [          7:0] cover_in;
  logic        [BLK_LEN_W-1:0] gap;
  logic        [BLK_LEN_W-1:0] match_end;
  logic        [BLK_LEN_W-1:0] next_new;
  logic        [          7:0] cover_next;
  logic        [          3:0] back_run;
  logic        [BLK_LEN_W-1:0] next_q;
  logic        [          7:0] cover_here_q;

  slot_kind_e                  ex_kind_q;
  // Only the block fields of the slot are used from here on.
  /* verilator lint_off UNUSEDSIGNAL */
  slot_t                       ex_slot_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [         63:0] ex_data_q;
  logic                        ex_start_q;
  logic                        ex_end_q;
  logic        [          2:0] ex_index_q;
  logic        [   DIST_W-1:0] ex_dist_q;
  logic        [          3:0] ex_ref_cap_q;
  logic        [          3:0] ex_back_run_q;
  logic        [          4:0] ex_end_index_q;
  logic        [          7:0] ex_cover_in_q;
  logic        [BLK_LEN_W-1:0] ex_gap_q;
  logic        [BLK_LEN_W-1:0] ex_start_pos_q;
  logic        [BLK_LEN_W-1:0] ex_match_end_q;
  logic        [BLK_LEN_W-1:0] ex_next_q;

  logic                        ex_window;
  logic        [          3:0] gap_cap;
  logic        [          3:0] back;
  logic        [BLK_LEN_W-1:0] match_start;
  logic        [BLK_LEN_W-1:0] lit_new;
  logic        [BLK_LEN_W-1:0] final_lit;
  logic signed [          4:0] cover_from;
  logic        [          4:0] cover_to;
  logic        [          7:0] cover_window;
  logic        [          7:0] cover_back;
  logic        [BLK_LEN_W-1:0] pend_start_q;
  logic        [BLK_LEN_W-1:0] pend_lit_q;
  logic        [   DIST_W-1:0] pend_dist_q;

  slot_kind_e                  lit_kind_q;
  logic        [   LEFT_W-1:0] lit_left_q;
  logic                        lit_blk_final_q;
  logic        [BLK_LEN_W-1:0] lit_blk_bytes_q;
  logic        [         63:0] lit_data_q;
  logic        [          7:0] lit_cover_q;
  logic                        lit_seq_q;
  logic        [BLK_LEN_W-1:0] lit_seq_start_q;
  logic        [BLK_LEN_W-1:0] lit_seq_end_q;
  logic        [BLK_LEN_W-1:0] lit_seq_lit_q;
  logic        [   DIST_W-1:0] lit_seq_dist_q;
  logic                        lit_final_q;
  logic        [BLK_LEN_W-1:0] lit_final_lit_q;

  logic        [          7:0] in_range;
  seq_t                        match_seq;
  seq_t                        final_seq;
  logic                        beat_a_valid;
  mb_beat_t                    beat_a;
  logic                        beat_b_valid;
  mb_beat_t                    beat_b;

  logic                        out_valid_q;
  mb_beat_t                    out_beat_q;
  logic                        extra_valid_q;
  mb_beat_t                    extra_beat_q;
  logic                        skid_ready;
  logic                        push;

  // ==========================================================================
  // Match end and next
  // ==========================================================================

  // The next position and the coverage of the following window are the only
  // state carried from window to window. next takes a match end or keeps its
  // value, so its loop holds a mux and no adder.
  assign ev_window    = (ev_kind_q == SLOT_WINDOW);
  assign ev_pos       = {1'b0, ev_slot_q.word, 3'b000};
  assign ev_start_pos = {1'b0, ev_slot_q.word, ev_index_q};

  always_comb begin
    next_in   = ev_slot_q.blk_first ? '0 : next_q;
    cover_in  = ev_slot_q.blk_first ? '0 : cover_here_q;
    gap       = ev_start_pos - next_in;
    match_end = ev_pos + BLK_LEN_W'(ev_end_index_q - 5'd8);
    next_new  = ev_end_q ? match_end : next_in;
    for (int j = 0; j < 8; j++) begin
      cover_next[j] = ev_busy_q ||
                      (ev_end_q && (ev_end_index_q >= 5'd16) && (5'(j) < ev_end_index_q - 5'd16));
    end
    back_run = 4'd8;
    for (int j = 7; j >= 0; j--) begin
      if (!ev_back_q[j]) back_run = 4'(j);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_q       <= '0;
      cover_here_q <= '0;
    end else if (step) begin
      if (ev_window) next_q <= next_new;
      cover_here_q <= cover_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ex_kind_q  <= SLOT_NONE;
      ex_start_q <= 1'b0;
      ex_end_q   <= 1'b0;
    end else if (step) begin
      ex_kind_q  <= ev_kind_q;
      ex_start_q <= ev_window && ev_start_q;
      ex_end_q   <= ev_window && ev_end_q;
    end
  end

  always_ff @(posedge clk) begin
    if (step) begin
      ex_slot_q      <= ev_slot_q;
      ex_data_q      <= ev_data_q;
      ex_index_q     <= ev_index_q;
      ex_dist_q      <= ev_dist_q;
      ex_ref_cap_q   <= ev_ref_cap_q;
      ex_back_run_q  <= back_run;
      ex_end_index_q <= ev_end_index_q;
      ex_cover_in_q  <= cover_in;
      ex_gap_q       <= gap;
      ex_start_pos_q <= ev_start_pos;
      ex_match_end_q <= match_end;
      ex_next_q      <= next_new;
    end
  end

  // ==========================================================================
  // Backward extension and sequence fields
  // ==========================================================================

  // The match grows back by at most 8 bytes and never past the previous match
  // end, which keeps it inside the block. On the source side it never starts
  // before the job's first byte.
  assign ex_window = (ex_kind_q == SLOT_WINDOW);

  always_comb begin
    gap_cap = (ex_gap_q >= BLK_LEN_W'(8)) ? 4'd8 : ex_gap_q[3:0];
    back    = ex_back_run_q;
    if (gap_cap < back) back = gap_cap;
    if (ex_ref_cap_q < back) back = ex_ref_cap_q;
    match_start = ex_start_pos_q - BLK_LEN_W'(back);
    lit_new     = ex_gap_q - BLK_LEN_W'(back);
    final_lit   = ex_slot_q.blk_bytes - ex_next_q;
  end

  always_ff @(posedge clk) begin
    if (step && ex_start_q) begin
      pend_start_q <= match_start;
      pend_lit_q   <= lit_new;
      pend_dist_q  <= ex_dist_q;
    end
  end

  // ==========================================================================
  // Literal masks
  // ==========================================================================

  // A match that starts in window w can reach back into window w - 1, so a
  // window's mask is finished one step after the window itself.
  always_comb begin
    cover_from = signed'(5'(ex_index_q)) - signed'(5'(back));
    cover_to   = (ex_end_q && (ex_end_index_q < 5'd16)) ? ex_end_index_q - 5'd8 : 5'd8;
    for (int j = 0; j < 8; j++) begin
      cover_window[j] = ex_cover_in_q[j] ||
                        (ex_start_q && (signed'(5'(j)) >= cover_from) && (5'(j) < cover_to));
      cover_back[j] = ex_start_q && !ex_slot_q.blk_first && (signed'(5'(j)) >= cover_from + 5'sd8);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lit_kind_q  <= SLOT_NONE;
      lit_seq_q   <= 1'b0;
      lit_final_q <= 1'b0;
    end else if (step) begin
      lit_kind_q  <= ex_kind_q;
      lit_seq_q   <= ex_end_q;
      lit_final_q <= (ex_window && ex_slot_q.blk_last) || (ex_kind_q == SLOT_EMPTY);
    end
  end

  always_ff @(posedge clk) begin
    if (step) begin
      lit_left_q      <= ex_slot_q.left;
      lit_blk_final_q <= ex_slot_q.blk_final;
      lit_blk_bytes_q <= ex_slot_q.blk_bytes;
      lit_data_q      <= ex_data_q;
      lit_cover_q     <= cover_window;
      lit_seq_start_q <= ex_start_q ? match_start : pend_start_q;
      lit_seq_end_q   <= ex_match_end_q;
      lit_seq_lit_q   <= ex_start_q ? lit_new : pend_lit_q;
      lit_seq_dist_q  <= ex_start_q ? ex_dist_q : pend_dist_q;
      lit_final_lit_q <= final_lit;
    end
  end

  // ==========================================================================
  // Beats
  // ==========================================================================

  // A block's last window may close a match and the block in the same step,
  // which takes two beats, and the second one holds the pipeline a cycle.
  always_comb begin
    for (int j = 0; j < 8; j++) in_range[j] = (LEFT_W'(j) < lit_left_q);

    match_seq.lit_len   = lit_seq_lit_q;
    match_seq.match_len = lit_seq_end_q - lit_seq_start_q;
    match_seq.distance  = lit_seq_dist_q;
    final_seq.lit_len   = lit_final_lit_q;
    final_seq.match_len = '0;
    final_seq.distance  = '0;

    beat_a_valid        = (lit_kind_q != SLOT_NONE);
    beat_a              = '0;
    beat_b_valid        = lit_seq_q && lit_final_q;
    beat_b              = '0;

    if (lit_kind_q == SLOT_ABORT) begin
      beat_a.abort = 1'b1;
    end else begin
      if (lit_kind_q == SLOT_WINDOW) begin
        beat_a.win_valid = 1'b1;
        beat_a.win_data  = lit_data_q;
        beat_a.win_lit   = ~(lit_cover_q | cover_back) & in_range;
      end
      if (lit_seq_q) begin
        beat_a.seq_valid = 1'b1;
        beat_a.seq       = match_seq;
      end else if (lit_final_q) begin
        beat_a.seq_valid = 1'b1;
        beat_a.seq       = final_seq;
        beat_a.blk_end   = 1'b1;
        beat_a.blk_final = lit_blk_final_q;
        beat_a.blk_bytes = lit_blk_bytes_q;
      end
    end

    beat_b.seq_valid = 1'b1;
    beat_b.seq       = final_seq;
    beat_b.blk_end   = 1'b1;
    beat_b.blk_final = lit_blk_final_q;
    beat_b.blk_bytes = lit_blk_bytes_q;
  end

  // ==========================================================================
  // Output
  // ==========================================================================

  assign push     = out_valid_q && skid_ready;
  assign out_free = !extra_valid_q && (!out_valid_q || skid_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q   <= 1'b0;
      extra_valid_q <= 1'b0;
    end else if (step) begin
      out_valid_q   <= beat_a_valid;
      extra_valid_q <= beat_b_valid;
    end else if (push) begin
      out_valid_q   <= extra_valid_q;
      extra_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (step) begin
      out_beat_q   <= beat_a;
      extra_beat_q <= beat_b;
    end else if (push) begin
      out_beat_q <= extra_beat_q;
    end
  end

  ade_skid #(
      .WIDTH($bits(mb_beat_t))
  ) u_out_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (out_valid_q),
      .in_ready (skid_ready),
      .in_data  (out_beat_q),
      .out_valid(match_blk_valid),
      .out_ready(match_blk_ready),
      .out_data (match_blk_beat)
  );

endmodule
