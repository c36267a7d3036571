// ============================================================================
// ade_dfl_dec_seq_fv.sv : decoder sequencer cycle bound wrapper
// ============================================================================

module ade_dfl_dec_seq_fv
  import ade_dfl_pkg::*;
  import ade_dfl_dec_pkg::*;
#(
    parameter bit HEADER = 0,
    parameter bit BUILD  = 0,
    parameter bit STORED = 0,
    parameter bit REACH  = 0
) (
    input logic clk,
    input logic rst_n,

    // Control unit
    input logic             ctl_dec_job_valid,
    input logic [LEN_W-1:0] ctl_dec_job_in_len,
    input logic [LEN_W-1:0] ctl_dec_job_out_max,

    // Input framing
    input logic        pkt_done,
    input logic        fault,
    input logic        usable_end,
    input logic        beat_valid,
    input logic [63:0] beat_data,
    input logic [ 3:0] beat_bytes,

    // Window and symbol loop
    input logic  [      63:0] win_low,
    input logic  [CNT_W8-1:0] win_count,
    input logic               loop_credit,
    input logic               res_valid,
    input kind_e              res_kind,
    input logic               res_trunc,
    input logic  [       3:0] res_sym,
    input logic  [       6:0] res_repeat_extra,

    // Table builders
    input logic       ll_over,
    input logic       ll_incomplete,
    input logic       ll_single_one,
    input logic [3:0] ll_lens_eob,
    input logic       d_over,
    input logic       d_incomplete,
    input logic       d_single_one,
    input logic       d_empty,
    input logic       ll_codes_done,
    input logic       d_codes_done,
    input logic       ll_fill_busy,
    input logic       d_fill_busy,

    // Token stage
    input logic stop
);

  // ==========================================================================
  // Design
  // ==========================================================================

  logic                           ctl_dec_job_ready;
  logic                           job_take;
  logic                           job_drop;
  logic                           in_bypass;
  logic                           win_clear;
  logic                           ext_hold;
  logic        [        6:0]      ext_bits;
  logic                           loop_start;
  logic                           loop_start_clen;
  logic        [        8:0]      clen_left;
  logic                           loop_halt;
  logic                           symbol_phase;
  logic                           rep_pending;
  logic                           rep_bad;
  logic        [        9:0]      rep_end;
  logic                           lens_step;
  logic                           lens_last;
  logic                           lens_phase;
  logic                           lens_restart;
  logic                           fixed;
  logic        [        8:0]      hlit;
  logic        [        8:0]      total;
  logic        [        5:0]      hclen_bits;
  logic                           ll_load;
  logic                           d_load;
  logic                           ll_lens_clear;
  logic                           d_lens_clear;
  logic                           ll_codes_start;
  logic                           codes_start;
  build_mode_e                    ll_mode;
  logic                           ll_fill_start;
  logic                           d_fill_start;
  logic        [        8:0]      ll_fill_syms;
  logic        [        8:0]      d_fill_syms;
  logic                           ctl_tok_valid;
  token_t                         ctl_tok;
  logic                           dec_ctl_done;
  logic                           lens_wr_valid;
  logic        [        9:0]      ll_wr_lo;
  logic        [        9:0]      ll_wr_hi;
  logic        [        9:0]      d_wr_lo;
  logic        [        9:0]      d_wr_hi;
  logic        [        3:0]      lens_wr_value;
  logic        [LL_SYMS-1:0][3:0] ll_load_value;
  logic        [  MAX_LEN:0][8:0] ll_load_count;
  logic        [ D_SYMS-1:0][3:0] d_load_value;
  logic        [  MAX_LEN:0][8:0] d_load_count;

  ade_dfl_dec_seq u_seq (.*);

  ade_dfl_dec_lens u_lens (.*);

  // ==========================================================================
  // Reset
  // ==========================================================================

  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb begin
    if (!started_q)
      assume (!rst_n);
      else assume (rst_n);
  end

  // ==========================================================================
  // Table builders as their own proof bounds them
  // ==========================================================================

  // The codes are done exactly 16 cycles after their start, and a fill of n
  // symbols is busy for at most ceil(n/2) + 2 cycles (formal/dfl_dec_build)
  localparam int CODES_CYCLES = MAX_LEN + 1;

  logic [4:0] ll_codes_age_q;
  logic [4:0] d_codes_age_q;
  logic       ll_codes_seen;
  logic       d_codes_seen;
  logic [8:0] ll_fill_age_q;
  logic [8:0] ll_fill_need_q;
  logic [8:0] d_fill_age_q;
  logic [8:0] d_fill_need_q;

  function automatic logic [8:0] fill_need(logic [8:0] syms);
    fill_need = ((syms == '0) ? 9'd1 : (syms + 9'd1) >> 1) + 9'd3;
  endfunction

  ade_dfl_dec_build_track u_ll_track (
      .clk        (clk),
      .rst_n      (rst_n),
      .codes_start(ll_codes_start),
      .fill_start (ll_fill_start),
      .fill_syms  (ll_fill_syms),
      .codes_age  (ll_codes_age_q),
      .codes_seen (ll_codes_seen),
      .fill_age   (ll_fill_age_q),
      .fill_need  (ll_fill_need_q)
  );

  ade_dfl_dec_build_track u_d_track (
      .clk        (clk),
      .rst_n      (rst_n),
      .codes_start(codes_start),
      .fill_start (d_fill_start),
      .fill_syms  (d_fill_syms),
      .codes_age  (d_codes_age_q),
      .codes_seen (d_codes_seen),
      .fill_age   (d_fill_age_q),
      .fill_need  (d_fill_need_q)
  );

  always_comb begin
    if (rst_n) begin
      assume (ll_codes_done == (ll_codes_age_q == 5'(CODES_CYCLES)));
      assume (d_codes_done == (d_codes_age_q == 5'(CODES_CYCLES)));
      if (ll_fill_age_q >= ll_fill_need_q) assume (!ll_fill_busy);
      if (d_fill_age_q >= d_fill_need_q) assume (!d_fill_busy);
    end
  end

  // ==========================================================================
  // Other neighbours
  // ==========================================================================

  // A beat holds 1 to 8 bytes, the window at most 128 bits, and the packet
  // stays taken until the next job
  logic pkt_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) pkt_done_q <= 1'b0;
    else pkt_done_q <= pkt_done && !job_take;
  end

  always_comb begin
    if (rst_n) begin
      assume ((beat_bytes >= 4'd1) && (beat_bytes <= 4'd8));
      assume (win_count <= CNT_W8'(WIN_W));
      if (pkt_done_q) assume (pkt_done);
    end
  end

  // ==========================================================================
  // States
  // ==========================================================================

  typedef enum logic [4:0] {
    C_IDLE       = 5'd0,
    C_START      = 5'd1,
    C_HDR        = 5'd2,
    C_STORED     = 5'd3,
    C_COPY       = 5'd4,
    C_FIXED      = 5'd5,
    C_DYN        = 5'd6,
    C_CLEN       = 5'd7,
    C_CLEN_CODES = 5'd8,
    C_CLEN_FILL  = 5'd9,
    C_LENS       = 5'd10,
    C_CODES_GO   = 5'd11,
    C_CODES      = 5'd12,
    C_FILL       = 5'd13,
    C_LOOP       = 5'd14,
    C_TAIL       = 5'd15,
    C_END        = 5'd16,
    C_DRAIN      = 5'd17
  } ctl_state_e;

  ctl_state_e state;
  ctl_state_e state_next;
  logic       stopping;

  assign state      = ctl_state_e'(u_seq.state_q);
  assign state_next = ctl_state_e'(u_seq.state_d);
  assign stopping   = u_seq.stopping;

  // ==========================================================================
  // Header fields and code lengths
  // ==========================================================================

  logic       field_state;
  logic [6:0] field_need;
  logic [7:0] clen_wait;
  logic [7:0] table_wait;
  logic [7:0] drain_wait;

  ade_dfl_dec_seq_track u_seq_track (
      .clk         (clk),
      .rst_n       (rst_n),
      .state_q     (5'(u_seq.state_q)),
      .win_pad     (win_count[2:0]),
      .hclen_bits_q(u_seq.hclen_bits_q),
      .pkt_done    (pkt_done),
      .field_state (field_state),
      .field_need  (field_need),
      .clen_wait   (clen_wait),
      .table_wait  (table_wait),
      .drain_wait  (drain_wait)
  );

  always_comb begin
    if (rst_n && HEADER) begin
      // A field is taken in the first cycle in which the window holds it.
      // Until then the window stays open to a beat, and an ended input
      // ends the job.
      if (field_state && !stopping) begin
        assert (field_need >= 7'd3);
        if (CNT_W8'(field_need) <= win_count)
          assert (ext_hold && (ext_bits == field_need));
          else assert (!ext_hold && (ext_bits == '0));
        if ((CNT_W8'(field_need) > win_count) && usable_end) assert (state_next == C_END);
      end

      // Every other state outside the loop, the stored copy and the table
      // build passes in one cycle, or waits for token credit or the input
      if (!stopping) begin
        if ((state == C_START) || (state == C_END)) assert ((state_next != state) == loop_credit);
        if ((state == C_FIXED) || (state == C_CODES_GO)) assert (state_next != state);
        if ((state == C_TAIL) && ((win_count >= CNT_W8'(8)) || beat_valid || usable_end)) begin
          assert (state_next == C_END);
        end
        if (state == C_IDLE) assert (ctl_dec_job_ready);
      end

      // A repeat symbol holds the loop for its two cycles, and then the
      // loop restarts or the header ends
      if ((state == C_LENS) && !stopping) begin
        if (rep_pending) assert (loop_start || (state_next == C_END) || (state_next == C_CODES_GO));
      end

      // Induction helpers
      if ((state == C_LENS) && !stopping) begin
        if (lens_step) assert (32'(u_lens.step_end) > 32'(u_lens.pos_q));
        assert (u_lens.pos_q < total);
      end
      assert (u_seq.hlit_q <= 9'd288);
      assert (u_seq.total_q <= 9'd320);
      if ((state >= C_CLEN) && (state <= C_LENS)) begin
        assert (u_seq.total_q >= 9'd258);
        assert (u_seq.total_q == u_seq.hlit_q + 9'(u_seq.hdist_q));
        assert (u_seq.hdist_q >= 6'd1);
      end
    end
  end

  // ==========================================================================
  // Table build
  // ==========================================================================

  // Cycles of the code-length build, from its 3 x HCLEN bits to the first
  // run-length symbol, and of the table build, from the last length or the
  // fixed block header to the first symbol
  localparam int CLEN_BUILD_MAX = 29;
  localparam int TABLE_BUILD_MAX = 164;
  localparam int DRAIN_FILL_MAX = 147;

  logic clen_build;
  logic table_build;

  assign clen_build = (state == C_CLEN_CODES) || (state == C_CLEN_FILL);
  assign table_build = (state == C_FIXED) || (state == C_CODES_GO) || (state == C_CODES) ||
                       (state == C_FILL);

  always_comb begin
    if (rst_n && BUILD) begin
      assert (clen_wait <= 8'(CLEN_BUILD_MAX));
      assert (table_wait <= 8'(TABLE_BUILD_MAX));
      assert (drain_wait <= 8'(DRAIN_FILL_MAX));

      // Induction helpers
      assert (ll_fill_need_q <= fill_need(9'(LL_SYMS)));
      assert (d_fill_need_q <= fill_need(9'(D_SYMS)));
      assert (u_seq.hlit_q <= 9'd288);
      assert (u_seq.hdist_q <= 6'd32);
      if (state == C_CLEN_CODES) assert (clen_wait == 8'(ll_codes_age_q));
      if (state == C_CLEN_FILL) begin
        assert (clen_wait == 8'd16 + 8'(ll_fill_age_q));
        assert (ll_fill_need_q == fill_need(9'd19));
      end
      if ((state >= C_CLEN) && (state <= C_FILL) && !u_seq.fixed_q) begin
        assert (u_seq.hlit_q >= 9'd257);
      end
      if (state == C_CODES_GO) assert (table_wait == 8'd1);
      if (state == C_FIXED) assert (table_wait == 8'd1);
      if (state == C_CODES) begin
        assert (table_wait == 8'(ll_codes_age_q) + 8'd1);
        assert (ll_codes_age_q == d_codes_age_q);
      end
      if (state == C_FILL) begin
        assert (table_wait == 8'd17 + 8'(ll_fill_age_q));
        assert (d_fill_need_q <= ll_fill_need_q);
        assert (d_fill_age_q == ((ll_fill_age_q < d_fill_need_q) ? ll_fill_age_q : d_fill_need_q));
      end
      if (drain_wait != '0) begin
        assert ((ll_fill_age_q >= ll_fill_need_q) ||
                (32'(drain_wait) + 32'(ll_fill_need_q) <= 32'(ll_fill_age_q) + DRAIN_FILL_MAX));
        assert ((d_fill_age_q >= d_fill_need_q) ||
                (32'(drain_wait) + 32'(d_fill_need_q) <= 32'(d_fill_age_q) + DRAIN_FILL_MAX));
      end
    end
  end

  // ==========================================================================
  // Stored block
  // ==========================================================================

  logic [3:0] copy_want;

  assign copy_want = u_seq.copy_want;

  always_comb begin
    if (rst_n && STORED) begin
      if (state == C_COPY) begin
        assert (u_seq.stored_left_q != '0);
        if (!stopping) begin
          // Every cycle sends stored bytes, waits for credit, lets a beat
          // join a window that holds less than a byte, or ends the job
          assert (ctl_tok_valid || !loop_credit ||
                  ((win_count < CNT_W8'(8)) && !ext_hold &&
                   (!beat_valid || (beat_bytes > copy_want))) ||
                  (state_next == C_END));
          if (ctl_tok_valid) begin
            assert (ctl_tok.kind == TOK_LIT);
            assert ((ctl_tok.count >= 4'd1) && (ctl_tok.count <= copy_want));
            assert (in_bypass || (ext_bits == {ctl_tok.count, 3'b000}));
            assert ((state_next == C_COPY) == (u_seq.stored_left_q != 16'(ctl_tok.count)));
          end else begin
            assert (ext_bits == '0);
            assert ((state_next == C_COPY) || (state_next == C_END));
          end
        end
      end
      if ((state == C_STORED) && !stopping && (state_next == C_COPY)) begin
        assert (u_seq.stored_word[15:0] != '0);
      end
    end
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================

  always_comb begin
    if (rst_n && REACH) begin
      cover (clen_wait == 8'(CLEN_BUILD_MAX));
      cover ((state == C_FILL) && (table_wait == 8'd18) && (ll_fill_need_q == fill_need(
          9'(LL_SYMS)
      )));
      cover ((state == C_LENS) && rep_pending && loop_start);
      cover ((state == C_COPY) && ctl_tok_valid && in_bypass && (ctl_tok.count == 4'd8));
      cover ((state == C_STORED) && (ext_bits == 7'd39));
    end
  end

endmodule
