// ============================================================================
// ade_dfl_dec_seq.sv : decoder header and stored-block sequencer
// ============================================================================

module ade_dfl_dec_seq
  import ade_dfl_pkg::*;
  import ade_dfl_dec_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Job from the control unit
    input  logic             ctl_dec_job_valid,
    output logic             ctl_dec_job_ready,
    input  logic [LEN_W-1:0] ctl_dec_job_in_len,
    input  logic [LEN_W-1:0] ctl_dec_job_out_max,
    output logic             job_take,

    // Input framing
    input  logic        pkt_done,
    input  logic        fault,
    input  logic        usable_end,
    input  logic        beat_valid,
    input  logic [63:0] beat_data,
    input  logic [ 3:0] beat_bytes,
    output logic        job_drop,
    output logic        in_bypass,
    output logic        win_clear,

    // Window and symbol loop
    input  logic  [      63:0] win_low,
    input  logic  [CNT_W8-1:0] win_count,
    input  logic               loop_credit,
    input  logic               res_valid,
    input  kind_e              res_kind,
    input  logic               res_trunc,
    output logic               ext_hold,
    output logic  [       6:0] ext_bits,
    output logic               loop_start,
    output logic               loop_start_clen,
    output logic  [       8:0] clen_left,
    output logic               loop_halt,
    output logic               symbol_phase,

    // Code lengths
    input  logic       rep_pending,
    input  logic       rep_bad,
    input  logic [9:0] rep_end,
    input  logic       lens_step,
    input  logic       lens_last,
    output logic       lens_phase,
    output logic       lens_restart,
    output logic       fixed,
    output logic [8:0] hlit,
    output logic [8:0] total,
    output logic [5:0] hclen_bits,

    // Table builders
    input  logic              ll_codes_done,
    input  logic              ll_over,
    input  logic              ll_incomplete,
    input  logic              ll_single_one,
    input  logic        [3:0] ll_lens_eob,
    input  logic              ll_fill_busy,
    input  logic              d_codes_done,
    input  logic              d_over,
    input  logic              d_incomplete,
    input  logic              d_single_one,
    input  logic              d_empty,
    input  logic              d_fill_busy,
    output logic              ll_load,
    output logic              d_load,
    output logic              ll_lens_clear,
    output logic              d_lens_clear,
    output logic              ll_codes_start,
    output logic              codes_start,
    output build_mode_e       ll_mode,
    output logic              ll_fill_start,
    output logic              d_fill_start,
    output logic        [8:0] ll_fill_syms,
    output logic        [8:0] d_fill_syms,

    // Token stage
    input  logic   stop,
    output logic   ctl_tok_valid,
    output token_t ctl_tok,

    // Done
    output logic dec_ctl_done
);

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

  ctl_state_e             state_q;
  ctl_state_e             state_d;

  logic       [LEN_W-1:0] out_max_q;
  logic                   empty_job_q;

  assign ctl_dec_job_ready = (state_q == C_IDLE);
  assign job_take = ctl_dec_job_valid && ctl_dec_job_ready;

  // ==========================================================================
  // Header fields
  // ==========================================================================

  logic        bfinal_q;
  logic        fixed_q;
  logic        fixed_cached_q;
  logic [ 8:0] hlit_q;
  logic [ 5:0] hdist_q;
  logic [ 5:0] hclen_bits_q;
  logic [ 8:0] total_q;
  logic [15:0] stored_left_q;

  logic [ 2:0] stored_pad;
  logic [31:0] stored_word;
  logic [ 5:0] stored_need;
  logic [ 3:0] copy_bytes;
  logic [ 3:0] copy_want;
  logic [ 3:0] copy_held;
  logic [ 3:0] copy_beat;
  logic        copy_direct;

  assign stored_pad = win_count[2:0];
  assign stored_word = 32'(win_low >> stored_pad);
  assign stored_need = 6'd32 + 6'(stored_pad);

  // Stored bytes held in the window leave it first, at most a word and at
  // most the rest of the block per cycle. The count comes from registers
  // only, because it steers the full window shift. Once the window is empty,
  // whole beats pass it by, so a stored block runs at a beat per cycle. A
  // beat that holds more than the block's rest joins the window instead.
  assign copy_want = (stored_left_q < 16'd8) ? 4'(stored_left_q) : 4'd8;
  assign copy_held = (win_count[7:3] < 5'(copy_want)) ? 4'(win_count[6:3]) : copy_want;
  assign copy_bytes = loop_credit ? copy_held : 4'd0;
  assign copy_beat = beat_bytes;
  assign copy_direct = loop_credit && (win_count < CNT_W8'(8)) && beat_valid &&
                       (copy_beat <= copy_want);

  // ==========================================================================
  // Decode control
  // ==========================================================================

  status_e status_q;
  status_e status_d;
  status_e short_status;
  logic    stopping;

  assign short_status = fault ? ST_FRAMING : ST_TRUNCATED;

  // A stop can cut a table fill short, and the fill must end before the next
  // job loads the builders.
  logic drain_done;
  assign drain_done = pkt_done && !ll_fill_busy && !d_fill_busy;

  assign stopping   = stop && (state_q >= C_HDR) && (state_q <= C_TAIL);

  // Every cycle that may consume outside the loop, from registers only
  always_comb begin
    case (state_q)
      C_HDR:    ext_hold = (win_count >= CNT_W8'(3));
      C_STORED: ext_hold = (win_count[7:3] >= 5'd4);
      C_COPY:   ext_hold = (win_count >= CNT_W8'(8));
      C_DYN:    ext_hold = (win_count >= CNT_W8'(14));
      C_CLEN:   ext_hold = (win_count >= CNT_W8'(hclen_bits_q));
      default:  ext_hold = 1'b0;
    endcase
  end

  always_comb begin
    state_d         = state_q;
    status_d        = status_q;
    ext_bits        = '0;
    loop_start      = 1'b0;
    loop_start_clen = 1'b0;
    clen_left       = '0;
    ctl_tok_valid   = 1'b0;
    ctl_tok         = '{kind: TOK_END, count: 4'd0, data: 64'd0};
    ll_load         = 1'b0;
    d_load          = 1'b0;
    ll_lens_clear   = 1'b0;
    d_lens_clear    = 1'b0;
    codes_start     = 1'b0;
    ll_codes_start  = 1'b0;
    ll_mode         = MODE_LITLEN;
    ll_fill_start   = 1'b0;
    d_fill_start    = 1'b0;
    ll_fill_syms    = fixed_q ? 9'(LL_SYMS) : hlit_q;
    d_fill_syms     = fixed_q ? 9'(D_SYMS) : 9'(hdist_q);
    job_drop        = 1'b0;
    in_bypass       = 1'b0;
    win_clear       = 1'b0;

    case (state_q)
      C_IDLE: begin
        if (job_take) state_d = C_START;
      end

      C_START: begin
        if (loop_credit) begin
          ctl_tok_valid = 1'b1;
          ctl_tok = '{kind: TOK_START, count: 4'd0, data: 64'(out_max_q)};
          if (empty_job_q) begin
            status_d = ST_LENGTH;
            state_d  = C_END;
          end else begin
            state_d = C_HDR;
          end
        end
      end

      C_HDR: begin
        if (win_count >= CNT_W8'(3)) begin
          ext_bits = 7'd3;
          case (win_low[2:1])
            2'd0: state_d = C_STORED;
            2'd1: state_d = C_FIXED;
            2'd2: state_d = C_DYN;
            default: begin
              status_d = ST_BLOCK_TYPE;
              state_d  = C_END;
            end
          endcase
        end else if (usable_end) begin
          status_d = short_status;
          state_d  = C_END;
        end
      end

      C_STORED: begin
        if (win_count >= CNT_W8'(stored_need)) begin
          ext_bits = 7'(stored_need);
          if (stored_word[15:0] != ~stored_word[31:16]) begin
            status_d = ST_STORED;
            state_d  = C_END;
          end else if (stored_word[15:0] == 16'd0) begin
            state_d = bfinal_q ? C_TAIL : C_HDR;
          end else begin
            state_d = C_COPY;
          end
        end else if (usable_end) begin
          status_d = short_status;
          state_d  = C_END;
        end
      end

      C_COPY: begin
        if (copy_bytes != 4'd0) begin
          ext_bits = {copy_bytes, 3'b000};
          ctl_tok_valid = 1'b1;
          ctl_tok = '{kind: TOK_LIT, count: copy_bytes, data: win_low};
          if (stored_left_q == 16'(copy_bytes)) state_d = bfinal_q ? C_TAIL : C_HDR;
        end else if (copy_direct) begin
          in_bypass = 1'b1;
          ctl_tok_valid = 1'b1;
          ctl_tok = '{kind: TOK_LIT, count: copy_beat, data: beat_data};
          if (stored_left_q == 16'(copy_beat)) state_d = bfinal_q ? C_TAIL : C_HDR;
        end else if (usable_end && (win_count < CNT_W8'(8))) begin
          status_d = short_status;
          state_d  = C_END;
        end
      end

      C_FIXED: begin
        if (fixed_cached_q) begin
          loop_start = 1'b1;
          state_d = C_LOOP;
        end else begin
          ll_load = 1'b1;
          d_load = 1'b1;
          ll_codes_start = 1'b1;
          codes_start = 1'b1;
          state_d = C_CODES;
        end
      end

      C_DYN: begin
        if (win_count >= CNT_W8'(14)) begin
          ext_bits = 7'd14;
          if ((win_low[4:0] > 5'd29) || (win_low[9:5] > 5'd29)) begin
            status_d = ST_HEADER;
            state_d  = C_END;
          end else begin
            state_d = C_CLEN;
          end
        end else if (usable_end) begin
          status_d = short_status;
          state_d  = C_END;
        end
      end

      C_CLEN: begin
        if (win_count >= CNT_W8'(hclen_bits_q)) begin
          ext_bits = 7'(hclen_bits_q);
          ll_load = 1'b1;
          ll_codes_start = 1'b1;
          ll_mode = MODE_CLEN;
          state_d = C_CLEN_CODES;
        end else if (usable_end) begin
          status_d = short_status;
          state_d  = C_END;
        end
      end

      C_CLEN_CODES: begin
        ll_mode = MODE_CLEN;
        if (ll_codes_done) begin
          if (ll_over || ll_incomplete) begin
            status_d = ST_HEADER;
            state_d  = C_END;
          end else begin
            ll_fill_start = 1'b1;
            ll_fill_syms  = 9'd19;
            state_d       = C_CLEN_FILL;
          end
        end
      end

      C_CLEN_FILL: begin
        if (!ll_fill_busy) begin
          ll_lens_clear   = 1'b1;
          d_lens_clear    = 1'b1;
          loop_start      = 1'b1;
          loop_start_clen = 1'b1;
          clen_left       = total_q;
          state_d         = C_LENS;
        end
      end

      C_LENS: begin
        if (res_valid && res_trunc) begin
          status_d = short_status;
          state_d  = C_END;
        end else if (res_valid && (res_kind == K_ERR)) begin
          status_d = ST_SYMBOL;
          state_d  = C_END;
        end else if (rep_pending && rep_bad) begin
          status_d = ST_HEADER;
          state_d  = C_END;
        end else if (lens_step && lens_last) begin
          state_d = C_CODES_GO;
        end else if (rep_pending) begin
          loop_start      = 1'b1;
          loop_start_clen = 1'b1;
          clen_left       = 9'(10'(total_q) - rep_end);
        end
      end

      C_CODES_GO: begin
        ll_codes_start = 1'b1;
        codes_start    = 1'b1;
        state_d        = C_CODES;
      end

      C_CODES: begin
        if (ll_codes_done && d_codes_done) begin
          if (!fixed_q && ((ll_lens_eob == 4'd0) || ll_over ||
                           (ll_incomplete && !ll_single_one) || d_over ||
                           (d_incomplete && !d_empty && !d_single_one))) begin
            status_d = ST_HEADER;
            state_d  = C_END;
          end else begin
            ll_fill_start = 1'b1;
            d_fill_start  = 1'b1;
            state_d       = C_FILL;
          end
        end
      end

      C_FILL: begin
        if (!ll_fill_busy && !d_fill_busy) begin
          loop_start = 1'b1;
          state_d    = C_LOOP;
        end
      end

      C_LOOP: begin
        if (res_valid && res_trunc) begin
          status_d = short_status;
          state_d  = C_END;
        end else if (res_valid && (res_kind == K_ERR)) begin
          status_d = ST_SYMBOL;
          state_d  = C_END;
        end else if (res_valid && (res_kind == K_EOB)) begin
          state_d = bfinal_q ? C_TAIL : C_HDR;
        end
      end

      C_TAIL: begin
        if ((win_count >= CNT_W8'(8)) || beat_valid) begin
          status_d = ST_TRAILING;
          state_d  = C_END;
        end else if (usable_end) begin
          status_d = fault ? ST_FRAMING : ST_OK;
          state_d  = C_END;
        end
      end

      C_END: begin
        if (loop_credit) begin
          ctl_tok_valid = 1'b1;
          ctl_tok = '{kind: TOK_END, count: 4'd0, data: 64'(status_q)};
          job_drop = 1'b1;
          state_d = C_DRAIN;
        end
      end

      C_DRAIN: begin
        if (drain_done) begin
          win_clear = 1'b1;
          state_d   = C_IDLE;
        end
      end

      default: state_d = C_IDLE;
    endcase

    // A stop from the copy engine ends decoding wherever it stands
    if (stopping) begin
      ext_bits      = '0;
      in_bypass     = 1'b0;
      loop_start    = 1'b0;
      ctl_tok_valid = 1'b0;
      state_d       = C_END;
    end
  end

  assign loop_halt = (state_q == C_END) || stopping;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q        <= C_IDLE;
      status_q       <= ST_OK;
      out_max_q      <= '0;
      empty_job_q    <= 1'b0;
      bfinal_q       <= 1'b0;
      fixed_q        <= 1'b0;
      fixed_cached_q <= 1'b0;
      hlit_q         <= '0;
      hdist_q        <= '0;
      hclen_bits_q   <= '0;
      total_q        <= '0;
      stored_left_q  <= '0;
    end else begin
      state_q  <= state_d;
      status_q <= status_d;
      if (job_take) begin
        out_max_q   <= ctl_dec_job_out_max;
        empty_job_q <= (ctl_dec_job_in_len == '0);
        status_q    <= ST_OK;
      end
      if ((state_q == C_HDR) && (ext_bits != '0)) begin
        bfinal_q <= win_low[0];
        fixed_q  <= (win_low[2:1] == 2'd1);
      end
      if ((state_q == C_DYN) && (ext_bits != '0)) begin
        hlit_q       <= 9'd257 + 9'(win_low[4:0]);
        hdist_q      <= 6'd1 + 6'(win_low[9:5]);
        hclen_bits_q <= 6'(3 * (32'(win_low[13:10]) + 4));
        total_q      <= 9'd258 + 9'(win_low[4:0]) + 9'(win_low[9:5]);
      end
      if ((state_q == C_STORED) && (ext_bits != '0)) stored_left_q <= stored_word[15:0];
      if ((state_q == C_COPY) && (ext_bits != '0)) stored_left_q <= stored_left_q - 16'(copy_bytes);
      if ((state_q == C_COPY) && in_bypass) stored_left_q <= stored_left_q - 16'(copy_beat);
      if (ll_load && !fixed_q) fixed_cached_q <= 1'b0;
      if ((state_q == C_FILL) && (state_d == C_LOOP) && fixed_q) fixed_cached_q <= 1'b1;
    end
  end

  assign dec_ctl_done = (state_q == C_DRAIN) && drain_done;

  // ==========================================================================
  // Phases and header fields to the other stages
  // ==========================================================================

  assign symbol_phase = (state_q == C_LOOP);
  assign lens_phase   = (state_q == C_LENS);
  assign lens_restart = (state_q == C_CLEN_FILL);
  assign fixed        = fixed_q;
  assign hlit         = hlit_q;
  assign total        = total_q;
  assign hclen_bits   = hclen_bits_q;

endmodule
