// ============================================================================
// ade_lz4c_emit.sv : sequence emitter, literal masks and LZ4 length
// ============================================================================

module ade_lz4c_emit
  import ade_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 step,
    input logic [REC_LEN_W-1:0] rec_len_q,
    input logic                 rec_slot_q,

    input logic                  ev_valid_q,
    input logic                  ev_first_q,
    input logic                  ev_last_q,
    input logic [ REC_LEN_W-1:0] ev_pos_q,
    input logic [          63:0] ev_beat_q,
    input logic                  ev_start_q,
    input logic [           2:0] ev_index_q,
    input logic [REC_ADDR_W-1:0] ev_ref_q,
    input logic [           7:0] ev_back_q,
    input logic                  ev_end_q,
    input logic [           4:0] ev_end_index_q,
    input logic                  ev_busy_q,

    // Literal bytes of one window
    output logic        lit_valid_q,
    output logic [ 7:0] lit_mask_q,
    output logic [63:0] lit_beat_q,

    // Sequences
    output logic     seq_push_q,
    output lz4_seq_t seq_push_data_q,

    // Record result
    output logic                 result_valid,
    output logic                 result_slot,
    output logic [REC_LEN_W-1:0] result_lz4_len,
    output logic                 result_compressed
);

  localparam int COST_W = REC_LEN_W + 2;

  logic        [REC_LEN_W-1:0] next_q;
  logic                        pend_q;
  logic        [REC_LEN_W-1:0] pend_start_q;
  logic        [REC_LEN_W-1:0] pend_lit_q;
  logic        [         15:0] pend_offset_q;
  logic        [          7:0] cover_here_q;

  logic                        prev_valid_q;
  logic        [REC_LEN_W-1:0] prev_pos_q;
  logic        [         63:0] prev_beat_q;
  logic        [          7:0] prev_cover_q;

  logic                        hold_valid_q;
  lz4_seq_t                    hold_seq_q;
  logic                        final_valid_q;
  lz4_seq_t                    final_seq_q;
  logic                        final_out_valid_q;
  lz4_seq_t                    final_out_seq_q;
  logic                        push_final_q;
  logic                        push_slot_q;
  logic        [REC_LEN_W-1:0] push_len_q;
  logic                        final_slot_q;
  logic        [REC_LEN_W-1:0] final_len_q;
  logic                        final_out_slot_q;
  logic        [REC_LEN_W-1:0] final_out_len_q;

  logic        [REC_LEN_W-1:0] next_in;
  logic                        pend_in;
  logic        [          7:0] cover_in;
  logic        [REC_LEN_W-1:0] start_pos;
  logic        [REC_LEN_W-1:0] gap;
  logic        [          3:0] gap_cap;
  logic        [          3:0] ref_cap;
  logic        [          3:0] back_run;
  logic        [          3:0] back;
  logic        [REC_LEN_W-1:0] match_start;
  logic        [REC_LEN_W-1:0] lit_new;
  logic        [         15:0] offset_new;
  logic        [REC_LEN_W-1:0] match_end;
  lz4_seq_t                    seq_new;
  logic        [REC_LEN_W-1:0] next_new;
  logic        [REC_LEN_W-1:0] final_lit;

  logic signed [          4:0] cover_from;
  logic        [          4:0] cover_to;
  logic        [          7:0] cover_window;
  logic        [          7:0] cover_next;
  logic        [          7:0] cover_back;
  logic        [          7:0] prev_in_range;

  logic                        cost_valid_q;
  logic                        cost_final_q;
  logic                        cost_slot_q;
  logic        [REC_LEN_W-1:0] cost_len_q;
  logic        [   COST_W-1:0] cost_q;
  logic        [   COST_W-1:0] cost;
  logic        [   COST_W-1:0] total_q;
  logic        [   COST_W-1:0] total_sum;

  // ==========================================================================
  // Match start and end
  // ==========================================================================

  // The backward extension stops at 8 bytes, at the end of the previous
  // match and at the record start on the reference side.
  always_comb begin
    next_in   = ev_first_q ? '0 : next_q;
    pend_in   = !ev_first_q && pend_q;
    cover_in  = ev_first_q ? '0 : cover_here_q;

    start_pos = ev_pos_q + REC_LEN_W'(ev_index_q);
    gap       = start_pos - next_in;
    gap_cap   = (gap >= REC_LEN_W'(8)) ? 4'd8 : gap[3:0];
    ref_cap   = (ev_ref_q >= REC_ADDR_W'(8)) ? 4'd8 : ev_ref_q[3:0];

    back_run  = 4'd8;
    for (int j = 7; j >= 0; j--) begin
      if (!ev_back_q[j]) back_run = 4'(j);
    end

    back = back_run;
    if (gap_cap < back) back = gap_cap;
    if (ref_cap < back) back = ref_cap;

    match_start       = start_pos - REC_LEN_W'(back);
    lit_new           = match_start - next_in;
    offset_new        = 16'(start_pos - REC_LEN_W'(ev_ref_q));
    match_end         = ev_pos_q + REC_LEN_W'(ev_end_index_q) - REC_LEN_W'(8);

    seq_new.lit_len   = ev_start_q ? lit_new : pend_lit_q;
    seq_new.match_len = match_end - (ev_start_q ? match_start : pend_start_q);
    seq_new.offset    = ev_start_q ? offset_new : pend_offset_q;
    seq_new.last      = 1'b0;

    next_new          = ev_end_q ? match_end : next_in;
    final_lit         = rec_len_q - next_new;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_q <= '0;
      pend_q <= 1'b0;
    end else if (step && ev_valid_q) begin
      next_q <= next_new;
      pend_q <= ev_start_q ? !ev_end_q : (pend_in && !ev_end_q);
    end
  end

  always_ff @(posedge clk) begin
    if (step && ev_start_q) begin
      pend_start_q  <= match_start;
      pend_lit_q    <= lit_new;
      pend_offset_q <= offset_new;
    end
  end

  // ==========================================================================
  // Literal masks
  // ==========================================================================

  // A match that starts in window w can reach back into window w - 1, so a
  // window's literals leave one step after the window itself.
  always_comb begin
    cover_from = signed'(5'(ev_index_q)) - signed'(5'(back));
    cover_to   = (ev_end_q && (ev_end_index_q < 5'd16)) ? ev_end_index_q - 5'd8 : 5'd8;
    for (int j = 0; j < 8; j++) begin
      cover_window[j] = cover_in[j] ||
                        (ev_start_q && (signed'(5'(j)) >= cover_from) && (5'(j) < cover_to));
      cover_next[j]   = ev_busy_q ||
                        (ev_end_q && (ev_end_index_q >= 5'd16) && (5'(j) < ev_end_index_q - 5'd16));
      cover_back[j] = ev_start_q && !ev_first_q && (signed'(5'(j)) >= cover_from + 5'sd8);
      prev_in_range[j] = (prev_pos_q + REC_LEN_W'(j)) < rec_len_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_valid_q <= 1'b0;
      lit_valid_q  <= 1'b0;
    end else begin
      lit_valid_q <= step && prev_valid_q;
      if (step) prev_valid_q <= ev_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (step) begin
      cover_here_q <= cover_next;
      prev_pos_q   <= ev_pos_q;
      prev_beat_q  <= ev_beat_q;
      prev_cover_q <= cover_window;
      lit_mask_q   <= ~(prev_cover_q | cover_back) & prev_in_range;
      lit_beat_q   <= prev_beat_q;
    end
  end

  // ==========================================================================
  // Sequence output
  // ==========================================================================

  // A sequence waits one step so that its last literals are queued first.
  // The final sequence of a record follows one cycle after the last match.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid_q      <= 1'b0;
      final_valid_q     <= 1'b0;
      final_out_valid_q <= 1'b0;
      seq_push_q        <= 1'b0;
      push_final_q      <= 1'b0;
    end else begin
      seq_push_q   <= 1'b0;
      push_final_q <= 1'b0;
      if (step) begin
        hold_valid_q      <= ev_valid_q && ev_end_q;
        final_valid_q     <= ev_valid_q && ev_last_q;
        final_out_valid_q <= final_valid_q;
        if (hold_valid_q) seq_push_q <= 1'b1;
      end else if (final_out_valid_q) begin
        final_out_valid_q <= 1'b0;
      end
      if (final_out_valid_q && !(step && hold_valid_q)) begin
        seq_push_q   <= 1'b1;
        push_final_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (step) begin
      hold_seq_q <= seq_new;
      if (ev_valid_q && ev_last_q) begin
        final_seq_q         <= '0;
        final_seq_q.lit_len <= final_lit;
        final_seq_q.last    <= 1'b1;
        final_slot_q        <= rec_slot_q;
        final_len_q         <= rec_len_q;
      end
      final_out_seq_q  <= final_seq_q;
      final_out_slot_q <= final_slot_q;
      final_out_len_q  <= final_len_q;
    end
    if (final_out_valid_q && !(step && hold_valid_q)) begin
      seq_push_data_q <= final_out_seq_q;
      push_slot_q     <= final_out_slot_q;
      push_len_q      <= final_out_len_q;
    end else if (step && hold_valid_q) begin
      seq_push_data_q <= hold_seq_q;
    end
  end

  // ==========================================================================
  // LZ4 length
  // ==========================================================================

  // n / 255 is (n + (n >> 8) + 1) >> 8 for every n below 65535.
  function automatic logic [COST_W-1:0] ext_bytes(logic [REC_LEN_W-1:0] n);
    logic [COST_W-1:0] over;
    over = COST_W'(n) - COST_W'(15);
    if (n < REC_LEN_W'(15)) return '0;
    return ((over + (over >> 8) + COST_W'(1)) >> 8) + COST_W'(1);
  endfunction

  always_comb begin
    cost = COST_W'(1) + COST_W'(seq_push_data_q.lit_len) + ext_bytes(seq_push_data_q.lit_len);
    if (seq_push_data_q.match_len != '0) begin
      cost = cost + COST_W'(2) + ext_bytes(seq_push_data_q.match_len - REC_LEN_W'(4));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cost_valid_q <= 1'b0;
      total_q      <= '0;
    end else begin
      cost_valid_q <= seq_push_q;
      if (cost_valid_q) total_q <= cost_final_q ? '0 : total_sum;
    end
  end

  always_ff @(posedge clk) begin
    if (seq_push_q) begin
      cost_q       <= cost;
      cost_final_q <= push_final_q;
      cost_slot_q  <= push_slot_q;
      cost_len_q   <= push_len_q;
    end
  end

  assign total_sum         = total_q + cost_q;
  assign result_valid      = cost_valid_q && cost_final_q;
  assign result_slot       = cost_slot_q;
  assign result_lz4_len    = (total_sum > COST_W'({REC_LEN_W{1'b1}})) ? '1 : REC_LEN_W'(total_sum);
  assign result_compressed = total_sum < COST_W'(cost_len_q);

endmodule
