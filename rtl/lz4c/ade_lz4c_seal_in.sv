// ============================================================================
// ade_lz4c_seal_in.sv : seal input, record table and end timing
// ============================================================================

module ade_lz4c_seal_in
  import ade_pkg::*;
#(
    parameter int DRAIN_STEPS = 10,
    parameter int WORD_W      = REC_ADDR_W - 3
) (
    input logic clk,
    input logic rst_n,

    input logic             ctl_all_seal_slot,
    input logic             ctl_all_zeroize_valid,
    input logic [CTX_W-1:0] ctl_all_zeroize_ctx,

    input  logic        seal_in_tvalid,
    output logic        seal_in_tready,
    input  logic [63:0] seal_in_tdata,
    input  logic [ 7:0] seal_in_tkeep,
    input  logic        seal_in_tlast,

    input  logic      ctl_lz4c_job_valid,
    output logic      lz4c_ctl_job_ready,
    input  seal_job_t ctl_lz4c_job,

    output logic                  lz4c_pack_cand_valid,
    output logic  [REC_LEN_W-1:0] lz4c_pack_cand_len,
    output gran_e                 lz4c_pack_cand_gran,
    input  logic                  pack_lz4c_admit,

    output logic      lz4c_pack_start_valid,
    output seal_job_t lz4c_pack_start_job,
    output logic      lz4c_pack_start_buf,
    output logic      lz4c_pack_end_valid,
    output seal_rec_t lz4c_pack_end_rec,

    input logic pack_lz4c_hist_free,
    input logic pack_lz4c_hist_free_buf,

    // Beats of the record in compression
    output logic                 beat_valid_q,
    output logic [         63:0] beat_data_q,
    output logic [   WORD_W-1:0] beat_index_q,
    output logic                 beat_last_q,
    output logic                 step,
    output logic                 rec_busy_q,
    output logic [REC_LEN_W-1:0] rec_len_q,
    output logic                 rec_buf_q,
    output logic                 rec_slot_q,

    // Compression result of a record
    input logic                 result_valid,
    input logic                 result_slot,
    input logic [REC_LEN_W-1:0] result_lz4_len,
    input logic                 result_compressed,

    output logic [1:0] hist_owned_q,
    output logic       end_result_ready
);

  typedef enum logic [1:0] {
    IN_IDLE,
    IN_RECV,
    IN_VIRT,
    IN_SKIP
  } in_state_e;

  localparam int DRAIN_W = $clog2(DRAIN_STEPS + 1);

  in_state_e                  state_q;
  logic                       held_valid_q;
  logic                       job_ready_q;
  seal_job_t                  held_job_q;
  logic                       held_zeroize;
  logic                       take_job;
  logic                       zeroize_job_in;

  logic                       first_ok;
  logic                       first_take;
  logic                       beat_take;
  logic                       virt_beat;
  logic                       rec_beat;
  err_e                       start_err;
  logic                       start_good;
  logic                       hist_sel;
  logic                       hist_ptr_q;

  logic      [    WORD_W-1:0] beat_count_q;
  logic      [    WORD_W-1:0] beat_index;
  logic      [    WORD_W-1:0] beats_last_q;
  logic      [    WORD_W-1:0] beats_last;
  logic                       beat_is_last;
  logic      [           7:0] keep_last_q;
  logic      [           7:0] keep_last;
  logic      [           7:0] keep_expect;
  logic                       frame_bad;
  logic                       early_last;
  logic                       late_last;
  logic                       skip_error_q;

  logic      [   DRAIN_W-1:0] drain_count_q;

  logic                       slot_wr_q;
  logic      [           1:0] slot_busy_q;
  seal_job_t                  slot_job_q      [2];
  logic      [           1:0] slot_framing_q;
  logic      [           1:0] slot_buf_q;
  logic      [           1:0] slot_seqs_q;
  logic      [           1:0] slot_done_q;
  logic      [ REC_LEN_W-1:0] slot_len_q      [2];
  logic      [           1:0] slot_comp_q;

  logic                       end_mark;
  logic                       end_mark_slot;
  logic      [LZ4C_DRAIN-1:0] end_line_q;
  logic      [LZ4C_DRAIN-1:0] end_slot_line_q;
  logic                       end_slot;
  seal_job_t                  end_job;

  // ==========================================================================
  // Held job
  // ==========================================================================

  assign lz4c_ctl_job_ready   = job_ready_q;
  assign take_job             = ctl_lz4c_job_valid && job_ready_q;
  assign zeroize_job_in       = ctl_all_zeroize_valid && (ctl_lz4c_job.ctx == ctl_all_zeroize_ctx);
  assign held_zeroize         = ctl_all_zeroize_valid && (held_job_q.ctx == ctl_all_zeroize_ctx);

  assign lz4c_pack_cand_valid = held_valid_q;
  assign lz4c_pack_cand_len   = held_job_q.len;
  assign lz4c_pack_cand_gran  = held_job_q.gran;

  // The ready is a flop so that it stays low during reset.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_valid_q <= 1'b0;
      job_ready_q  <= 1'b0;
    end else begin
      if (take_job || first_take) held_valid_q <= take_job;
      job_ready_q <= !take_job && (first_take || !held_valid_q);
    end
  end

  // A zeroize of the job's context turns a clean job into a ZEROIZED one. It
  // also clears the IV of a job that has already started, because the IV
  // carries the context's salt.
  always_ff @(posedge clk) begin
    if (take_job) begin
      held_job_q <= ctl_lz4c_job;
      if (zeroize_job_in && (ctl_lz4c_job.err == ERR_OK)) held_job_q.err <= ERR_ZEROIZED;
      if (zeroize_job_in) held_job_q.iv <= '0;
    end else if (held_zeroize) begin
      if (held_valid_q && (held_job_q.err == ERR_OK)) held_job_q.err <= ERR_ZEROIZED;
      held_job_q.iv <= '0;
    end
  end

  // ==========================================================================
  // Admission and handshake
  // ==========================================================================

  assign first_ok = held_valid_q && (state_q == IN_IDLE) && !rec_busy_q && !beat_valid_q &&
                    pack_lz4c_admit && ctl_all_seal_slot && !slot_busy_q[slot_wr_q] &&
                    ((held_job_q.err != ERR_OK) || !(&hist_owned_q));

  always_comb begin
    case (state_q)
      IN_IDLE: seal_in_tready = first_ok;
      IN_RECV: seal_in_tready = 1'b1;
      IN_SKIP: seal_in_tready = 1'b1;
      default: seal_in_tready = 1'b0;
    endcase
  end

  assign beat_take  = seal_in_tvalid && seal_in_tready;
  assign first_take = beat_take && (state_q == IN_IDLE);
  assign start_err  = (held_zeroize && (held_job_q.err == ERR_OK)) ? ERR_ZEROIZED : held_job_q.err;
  assign start_good = first_take && (start_err == ERR_OK);
  assign hist_sel   = hist_owned_q[hist_ptr_q] ? !hist_ptr_q : hist_ptr_q;

  always_comb begin
    lz4c_pack_start_valid   = first_take;
    lz4c_pack_start_job     = held_job_q;
    lz4c_pack_start_job.err = start_err;
    lz4c_pack_start_buf     = hist_sel;
  end

  // ==========================================================================
  // Record beats
  // ==========================================================================

  // Beat count and the tkeep of the last beat, from L alone
  always_comb begin
    beats_last = (held_job_q.len == '0) ? '0 : WORD_W'((held_job_q.len - 1'b1) >> 3);
    if (held_job_q.len == '0) begin
      keep_last = 8'h00;
    end else begin
      keep_last = 8'hFF >> (3'd0 - 3'(held_job_q.len));
    end
  end

  assign virt_beat    = (state_q == IN_VIRT);
  assign rec_beat     = start_good || ((state_q == IN_RECV) && beat_take) || virt_beat;
  assign beat_index   = first_take ? '0 : beat_count_q;
  assign beat_is_last = first_take ? (beats_last == '0) : (beat_count_q == beats_last_q);
  assign keep_expect  = beat_is_last ? (first_take ? keep_last : keep_last_q) : 8'hFF;
  assign frame_bad    = !virt_beat && (seal_in_tkeep != keep_expect);
  assign early_last   = !virt_beat && seal_in_tlast && !beat_is_last;
  assign late_last    = !virt_beat && !seal_in_tlast && beat_is_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= IN_IDLE;
      skip_error_q <= 1'b0;
    end else begin
      if (first_take && !start_good) begin
        state_q      <= seal_in_tlast ? IN_IDLE : IN_SKIP;
        skip_error_q <= 1'b1;
      end else if (rec_beat) begin
        skip_error_q <= 1'b0;
        if (beat_is_last) begin
          state_q <= late_last ? IN_SKIP : IN_IDLE;
        end else if (early_last) begin
          state_q <= IN_VIRT;
        end else if (!virt_beat) begin
          state_q <= IN_RECV;
        end
      end else if ((state_q == IN_SKIP) && beat_take && seal_in_tlast) begin
        state_q <= IN_IDLE;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rec_beat) beat_count_q <= beat_index + 1'b1;
    if (first_take) begin
      beats_last_q <= beats_last;
      keep_last_q  <= keep_last;
    end
  end

  // Beats for the window pipeline and the history write
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_q <= 1'b0;
    end else begin
      beat_valid_q <= rec_beat;
    end
  end

  always_ff @(posedge clk) begin
    if (rec_beat) begin
      beat_data_q  <= virt_beat ? '0 : seal_in_tdata;
      beat_index_q <= beat_index;
      beat_last_q  <= beat_is_last;
    end
  end

  // ==========================================================================
  // Steps and drain
  // ==========================================================================

  // The window pipeline moves one stage per beat, then DRAIN_STEPS more times
  // after the last beat so the last window leaves the parser.
  assign step = beat_valid_q || (drain_count_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_count_q <= '0;
      rec_busy_q    <= 1'b0;
    end else begin
      if (beat_valid_q && beat_last_q) begin
        drain_count_q <= DRAIN_W'(DRAIN_STEPS);
      end else if (drain_count_q != '0) begin
        drain_count_q <= drain_count_q - 1'b1;
      end
      if (start_good) begin
        rec_busy_q <= 1'b1;
      end else if (drain_count_q == DRAIN_W'(1)) begin
        rec_busy_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start_good) begin
      rec_len_q  <= held_job_q.len;
      rec_buf_q  <= hist_sel;
      rec_slot_q <= slot_wr_q;
    end
  end

  // ==========================================================================
  // History buffer ownership
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_owned_q <= '0;
      hist_ptr_q   <= 1'b0;
    end else begin
      for (int buffer = 0; buffer < 2; buffer++) begin
        if (start_good && (hist_sel == buffer[0])) begin
          hist_owned_q[buffer] <= 1'b1;
        end else if (pack_lz4c_hist_free && (pack_lz4c_hist_free_buf == buffer[0])) begin
          hist_owned_q[buffer] <= 1'b0;
        end
      end
      if (start_good) hist_ptr_q <= !hist_sel;
    end
  end

  // ==========================================================================
  // Record table
  // ==========================================================================

  // Two records can be in flight: one in compression, one waiting for its
  // end pulse. A third waits before its first beat.
  assign end_mark      = (rec_beat && beat_is_last) ||
                         ((state_q == IN_SKIP) && skip_error_q && beat_take && seal_in_tlast) ||
                         (first_take && !start_good && seal_in_tlast);
  // A draining error job took the slot before the last toggle.
  assign end_mark_slot = first_take ? slot_wr_q : (skip_error_q ? !slot_wr_q : rec_slot_q);

  assign end_slot = end_slot_line_q[LZ4C_DRAIN-1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_wr_q      <= 1'b0;
      slot_busy_q    <= '0;
      slot_framing_q <= '0;
      slot_done_q    <= '0;
      end_line_q     <= '0;
    end else begin
      end_line_q <= {end_line_q[LZ4C_DRAIN-2:0], end_mark};
      if (first_take) slot_wr_q <= !slot_wr_q;
      for (int slot = 0; slot < 2; slot++) begin
        if (first_take && (slot_wr_q == slot[0])) begin
          slot_busy_q[slot]    <= 1'b1;
          slot_framing_q[slot] <= 1'b0;
          slot_done_q[slot]    <= 1'b0;
        end else begin
          if (lz4c_pack_end_valid && (end_slot == slot[0])) slot_busy_q[slot] <= 1'b0;
          if (result_valid && (result_slot == slot[0])) slot_done_q[slot] <= 1'b1;
        end
        if (rec_beat && (first_take ? (slot_wr_q == slot[0]) : (rec_slot_q == slot[0])) &&
            (frame_bad || early_last || late_last)) begin
          slot_framing_q[slot] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    end_slot_line_q <= {end_slot_line_q[LZ4C_DRAIN-2:0], end_mark_slot};
    for (int slot = 0; slot < 2; slot++) begin
      if (first_take && (slot_wr_q == slot[0])) begin
        slot_job_q[slot]  <= lz4c_pack_start_job;
        slot_buf_q[slot]  <= hist_sel;
        slot_seqs_q[slot] <= start_good;
        slot_len_q[slot]  <= '0;
        slot_comp_q[slot] <= 1'b0;
      end else if (result_valid && (result_slot == slot[0])) begin
        slot_len_q[slot]  <= result_lz4_len;
        slot_comp_q[slot] <= result_compressed;
      end
    end
  end

  // ==========================================================================
  // End pulse
  // ==========================================================================

  always_comb begin
    end_job = slot_job_q[end_slot];
    if ((end_job.err == ERR_OK) && slot_framing_q[end_slot]) end_job.err = ERR_FRAMING;
  end

  assign lz4c_pack_end_valid = end_line_q[LZ4C_DRAIN-1];
  assign end_result_ready    = !slot_seqs_q[end_slot] || slot_done_q[end_slot];

  always_comb begin
    lz4c_pack_end_rec            = '0;
    lz4c_pack_end_rec.job        = end_job;
    lz4c_pack_end_rec.hist_buf   = slot_buf_q[end_slot];
    lz4c_pack_end_rec.has_seqs   = slot_seqs_q[end_slot];
    lz4c_pack_end_rec.lz4_len    = slot_len_q[end_slot];
    lz4c_pack_end_rec.compressed = slot_comp_q[end_slot] && (end_job.err == ERR_OK);
  end

endmodule
