// ============================================================================
// ade_dfl_dec.sv : DEFLATE decoder and token source
// ============================================================================

module ade_dfl_dec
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

    // Inflate input
    input  logic        inflate_in_tvalid,
    output logic        inflate_in_tready,
    input  logic [63:0] inflate_in_tdata,
    input  logic [ 7:0] inflate_in_tkeep,
    input  logic        inflate_in_tlast,

    // Tokens to the copy engine
    output logic   dec_copy_valid,
    input  logic   dec_copy_ready,
    output token_t dec_copy_token,
    input  logic   copy_dec_stop,

    // Done
    output logic             dec_ctl_done,
    output logic [LEN_W-1:0] dec_ctl_in_bytes
);

  // Code-length code order of RFC 1951
  localparam logic [18:0][4:0] CLEN_ORDER = {
    5'd15,
    5'd1,
    5'd14,
    5'd2,
    5'd13,
    5'd3,
    5'd12,
    5'd4,
    5'd11,
    5'd5,
    5'd10,
    5'd6,
    5'd9,
    5'd7,
    5'd8,
    5'd0,
    5'd18,
    5'd17,
    5'd16
  };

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

  // ==========================================================================
  // Connections
  // ==========================================================================

  ctl_state_e                                      state_q;
  ctl_state_e                                      state_d;

  logic                                            job_take;
  logic       [       LEN_W-1:0]                   out_max_q;
  logic                                            empty_job_q;
  logic                                            pkt_done;
  logic                                            fault;
  logic       [       LEN_W-1:0]                   in_bytes;
  logic                                            job_drop;
  logic                                            beat_valid;
  logic       [            63:0]                   beat_data;
  logic       [             6:0]                   beat_bits;
  logic                                            beat_absorb;
  logic                                            in_bypass;
  logic                                            usable_end;
  logic                                            win_clear;

  logic       [             6:0]                   ext_bits;
  logic                                            ext_hold;
  logic       [            63:0]                   win_low;
  logic       [      CNT_W8-1:0]                   win_count;

  logic                                            loop_start;
  logic                                            loop_start_clen;
  logic       [             8:0]                   clen_left;
  logic                                            loop_halt;
  logic                                            loop_credit;
  logic                                            loop_busy;
  logic                                            res_valid;
  kind_e                                           res_kind;
  logic                                            res_dist;
  logic                                            res_trunc;
  logic       [             8:0]                   res_sym;
  logic       [             3:0]                   res_clen;
  logic       [SYM_BITS_MAX-1:0]                   res_raw;

  logic                                            ll_clear;
  logic       [             1:0]                   ll_prim_wr_en;
  logic       [             1:0][LL_PRIM_BITS-1:0] ll_prim_wr_pat;
  logic       [             1:0][LL_PRIM_BITS-1:0] ll_prim_wr_mask;
  entry_t     [             1:0]                   ll_prim_wr_entry;
  logic       [             1:0]                   ll_sec_wr_en;
  logic       [             1:0][    LL_SEC_W-1:0] ll_sec_wr_idx;
  entry_t     [             1:0]                   ll_sec_wr_entry;
  logic       [       MAX_LEN:0][            15:0] ll_limit;
  logic       [       MAX_LEN:0][            15:0] ll_delta;
  logic                                            d_clear;
  logic       [             1:0]                   d_prim_wr_en;
  logic       [             1:0][ D_PRIM_BITS-1:0] d_prim_wr_pat;
  logic       [             1:0][ D_PRIM_BITS-1:0] d_prim_wr_mask;
  entry_t     [             1:0]                   d_prim_wr_entry;
  logic       [             1:0]                   d_sec_wr_en;
  logic       [             1:0][     D_SEC_W-1:0] d_sec_wr_idx;
  entry_t     [             1:0]                   d_sec_wr_entry;
  logic       [       MAX_LEN:0][            15:0] d_limit;
  logic       [       MAX_LEN:0][            15:0] d_delta;

  // ==========================================================================
  // Input framing
  // ==========================================================================

  assign ctl_dec_job_ready = (state_q == C_IDLE);
  assign job_take = ctl_dec_job_valid && ctl_dec_job_ready;

  ade_dfl_dec_in u_in (
      .clk              (clk),
      .rst_n            (rst_n),
      .job_start        (job_take),
      .job_in_len       (ctl_dec_job_in_len),
      .job_drop         (job_drop),
      .pkt_done         (pkt_done),
      .fault            (fault),
      .in_bytes         (in_bytes),
      .inflate_in_tvalid(inflate_in_tvalid),
      .inflate_in_tready(inflate_in_tready),
      .inflate_in_tdata (inflate_in_tdata),
      .inflate_in_tkeep (inflate_in_tkeep),
      .inflate_in_tlast (inflate_in_tlast),
      .beat_valid       (beat_valid),
      .beat_data        (beat_data),
      .beat_bits        (beat_bits),
      .beat_absorb      (beat_absorb),
      .usable_end       (usable_end)
  );

  // ==========================================================================
  // Window and symbol loop
  // ==========================================================================

  ade_dfl_dec_loop u_loop (
      .clk             (clk),
      .rst_n           (rst_n),
      .in_valid        (beat_valid),
      .in_data         (beat_data),
      .in_bits         (beat_bits),
      .in_absorb       (beat_absorb),
      .in_bypass       (in_bypass),
      .in_end          (usable_end),
      .win_clear       (win_clear),
      .ext_hold        (ext_hold),
      .ext_bits        (ext_bits),
      .win_low         (win_low),
      .win_count       (win_count),
      .loop_start      (loop_start),
      .loop_start_clen (loop_start_clen),
      .clen_left       (clen_left),
      .loop_halt       (loop_halt),
      .loop_credit     (loop_credit),
      .loop_busy       (loop_busy),
      .res_valid       (res_valid),
      .res_kind        (res_kind),
      .res_dist        (res_dist),
      .res_trunc       (res_trunc),
      .res_sym         (res_sym),
      .res_clen        (res_clen),
      .res_raw         (res_raw),
      .ll_clear        (ll_clear),
      .ll_prim_wr_en   (ll_prim_wr_en),
      .ll_prim_wr_pat  (ll_prim_wr_pat),
      .ll_prim_wr_mask (ll_prim_wr_mask),
      .ll_prim_wr_entry(ll_prim_wr_entry),
      .ll_sec_wr_en    (ll_sec_wr_en),
      .ll_sec_wr_idx   (ll_sec_wr_idx),
      .ll_sec_wr_entry (ll_sec_wr_entry),
      .ll_limit        (ll_limit),
      .ll_delta        (ll_delta),
      .d_clear         (d_clear),
      .d_prim_wr_en    (d_prim_wr_en),
      .d_prim_wr_pat   (d_prim_wr_pat),
      .d_prim_wr_mask  (d_prim_wr_mask),
      .d_prim_wr_entry (d_prim_wr_entry),
      .d_sec_wr_en     (d_sec_wr_en),
      .d_sec_wr_idx    (d_sec_wr_idx),
      .d_sec_wr_entry  (d_sec_wr_entry),
      .d_limit         (d_limit),
      .d_delta         (d_delta)
  );

  // ==========================================================================
  // Table builders
  // ==========================================================================

  logic                           ll_lens_clear;
  logic                           d_lens_clear;
  logic                           lens_wr_valid_q;
  logic        [        9:0]      ll_wr_lo_q;
  logic        [        9:0]      ll_wr_hi_q;
  logic        [        9:0]      d_wr_lo_q;
  logic        [        9:0]      d_wr_hi_q;
  logic        [        3:0]      lens_wr_value_q;
  logic                           ll_load;
  logic                           d_load;
  logic        [LL_SYMS-1:0][3:0] ll_load_value;
  logic        [  MAX_LEN:0][8:0] ll_load_count;
  logic        [ D_SYMS-1:0][3:0] d_load_value;
  logic        [  MAX_LEN:0][8:0] d_load_count;
  logic        [        3:0]      ll_lens_eob;
  logic        [        3:0]      d_lens_eob;
  logic                           codes_start;
  logic                           ll_codes_start;
  build_mode_e                    ll_mode;
  logic                           ll_codes_done;
  logic                           ll_over;
  logic                           ll_incomplete;
  logic                           ll_single_one;
  logic                           ll_empty;
  logic                           d_codes_done;
  logic                           d_over;
  logic                           d_incomplete;
  logic                           d_single_one;
  logic                           d_empty;
  logic                           ll_fill_start;
  logic                           d_fill_start;
  logic        [        8:0]      ll_fill_syms;
  logic        [        8:0]      d_fill_syms;
  logic                           ll_fill_busy;
  logic                           d_fill_busy;

  ade_dfl_dec_build #(
      .SYMS     (LL_SYMS),
      .PRIM_BITS(LL_PRIM_BITS),
      .SEC_W    (LL_SEC_W)
  ) u_ll_build (
      .clk            (clk),
      .rst_n          (rst_n),
      .lens_clear     (ll_lens_clear),
      .lens_wr_valid  (lens_wr_valid_q),
      .lens_wr_lo     (ll_wr_lo_q),
      .lens_wr_hi     (ll_wr_hi_q),
      .lens_wr_value  (lens_wr_value_q),
      .lens_load      (ll_load),
      .lens_load_value(ll_load_value),
      .lens_load_count(ll_load_count),
      .lens_eob       (ll_lens_eob),
      .codes_start    (ll_codes_start),
      .codes_mode     (ll_mode),
      .codes_done     (ll_codes_done),
      .over           (ll_over),
      .incomplete     (ll_incomplete),
      .single_one     (ll_single_one),
      .empty          (ll_empty),
      .fill_start     (ll_fill_start),
      .fill_syms      (ll_fill_syms),
      .fill_busy      (ll_fill_busy),
      .tbl_clear      (ll_clear),
      .prim_wr_en     (ll_prim_wr_en),
      .prim_wr_pat    (ll_prim_wr_pat),
      .prim_wr_mask   (ll_prim_wr_mask),
      .prim_wr_entry  (ll_prim_wr_entry),
      .sec_wr_en      (ll_sec_wr_en),
      .sec_wr_idx     (ll_sec_wr_idx),
      .sec_wr_entry   (ll_sec_wr_entry),
      .limit          (ll_limit),
      .delta          (ll_delta)
  );

  ade_dfl_dec_build #(
      .SYMS     (D_SYMS),
      .PRIM_BITS(D_PRIM_BITS),
      .SEC_W    (D_SEC_W)
  ) u_d_build (
      .clk            (clk),
      .rst_n          (rst_n),
      .lens_clear     (d_lens_clear),
      .lens_wr_valid  (lens_wr_valid_q),
      .lens_wr_lo     (d_wr_lo_q),
      .lens_wr_hi     (d_wr_hi_q),
      .lens_wr_value  (lens_wr_value_q),
      .lens_load      (d_load),
      .lens_load_value(d_load_value),
      .lens_load_count(d_load_count),
      .lens_eob       (d_lens_eob),
      .codes_start    (codes_start),
      .codes_mode     (MODE_DIST),
      .codes_done     (d_codes_done),
      .over           (d_over),
      .incomplete     (d_incomplete),
      .single_one     (d_single_one),
      .empty          (d_empty),
      .fill_start     (d_fill_start),
      .fill_syms      (d_fill_syms),
      .fill_busy      (d_fill_busy),
      .tbl_clear      (d_clear),
      .prim_wr_en     (d_prim_wr_en),
      .prim_wr_pat    (d_prim_wr_pat),
      .prim_wr_mask   (d_prim_wr_mask),
      .prim_wr_entry  (d_prim_wr_entry),
      .sec_wr_en      (d_sec_wr_en),
      .sec_wr_idx     (d_sec_wr_idx),
      .sec_wr_entry   (d_sec_wr_entry),
      .limit          (d_limit),
      .delta          (d_delta)
  );

  // ==========================================================================
  // Header fields
  // ==========================================================================

  logic                  bfinal_q;
  logic                  fixed_q;
  logic                  fixed_cached_q;
  logic [      8:0]      hlit_q;
  logic [      5:0]      hdist_q;
  logic [      5:0]      hclen_bits_q;
  logic [      8:0]      total_q;
  logic [     15:0]      stored_left_q;

  logic [      2:0]      stored_pad;
  logic [     31:0]      stored_word;
  logic [      5:0]      stored_need;
  logic [      3:0]      copy_bytes;
  logic [      3:0]      copy_want;
  logic [      3:0]      copy_held;
  logic [      3:0]      copy_beat;
  logic                  copy_direct;
  logic [     18:0][3:0] clen_value;
  logic [MAX_LEN:0][8:0] clen_count;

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
  assign copy_beat = beat_bits[6:3];
  assign copy_direct = loop_credit && (win_count < CNT_W8'(8)) && beat_valid &&
                       (copy_beat <= copy_want);

  // Code-length code lengths in symbol order, and their counts
  always_comb begin
    clen_value = '0;
    for (int i = 0; i < 19; i++) begin
      if (6'(3 * i) < hclen_bits_q) clen_value[CLEN_ORDER[i]] = {1'b0, win_low[3*i+:3]};
    end
    clen_count = '0;
    for (int len = 1; len <= 7; len++) begin
      for (int sym = 0; sym < 19; sym++) begin
        clen_count[len] = clen_count[len] + 9'(clen_value[sym] == 4'(len));
      end
    end
  end

  // Builder loads: the fixed code lengths, or the code-length code
  always_comb begin
    for (int sym = 0; sym < LL_SYMS; sym++) begin
      if (fixed_q) begin
        if (sym < 144) ll_load_value[sym] = 4'd8;
        else if (sym < 256) ll_load_value[sym] = 4'd9;
        else if (sym < 280) ll_load_value[sym] = 4'd7;
        else ll_load_value[sym] = 4'd8;
      end else begin
        ll_load_value[sym] = (sym < 19) ? clen_value[sym%19] : 4'd0;
      end
    end
    ll_load_count = '0;
    if (fixed_q) begin
      ll_load_count[7] = 9'd24;
      ll_load_count[8] = 9'd152;
      ll_load_count[9] = 9'd112;
    end else begin
      ll_load_count = clen_count;
    end
    for (int sym = 0; sym < D_SYMS; sym++) d_load_value[sym] = 4'd5;
    d_load_count    = '0;
    d_load_count[5] = 9'd32;
  end

  // ==========================================================================
  // Token stage
  // ==========================================================================

  logic   [6:0] res_repeat_extra;
  logic         ctl_tok_valid;
  token_t       ctl_tok;
  logic         tok_push;
  logic         tok_room;
  logic         stop;

  ade_dfl_dec_tok u_tok (
      .clk             (clk),
      .rst_n           (rst_n),
      .res_valid       (res_valid),
      .res_kind        (res_kind),
      .res_dist        (res_dist),
      .res_trunc       (res_trunc),
      .res_sym         (res_sym),
      .res_clen        (res_clen),
      .res_raw         (res_raw),
      .res_symbols     (state_q == C_LOOP),
      .res_lengths     (state_q == C_LENS),
      .res_repeat_extra(res_repeat_extra),
      .ctl_tok_valid   (ctl_tok_valid),
      .ctl_tok         (ctl_tok),
      .tok_credit      (loop_credit),
      .tok_push        (tok_push),
      .tok_room        (tok_room),
      .dec_copy_valid  (dec_copy_valid),
      .dec_copy_ready  (dec_copy_ready),
      .dec_copy_token  (dec_copy_token),
      .copy_dec_stop   (copy_dec_stop),
      .stop            (stop)
  );

  // ==========================================================================
  // Run-length coded lengths
  // ==========================================================================

  // A repeat symbol is finished over two cycles after its result, first its
  // run and then its end, check and write, so the loop stays idle for two.
  logic [8:0] pos_q;
  logic [3:0] prev_q;
  logic       lens_single;
  logic       lens_repeat;
  logic       rep_pending_q;
  logic       rep_copy_q;
  logic [7:0] rep_run_q;
  logic [7:0] rep_run;
  logic [9:0] rep_end;
  logic       rep_bad;
  logic       lens_step;
  logic [9:0] step_end;
  logic [3:0] step_value;
  logic       lens_last;

  assign lens_single = (state_q == C_LENS) && res_valid && !res_trunc && (res_kind == K_LIT);
  assign lens_repeat = (state_q == C_LENS) && res_valid && !res_trunc && (res_kind == K_LEN);
  assign rep_run     = ((res_sym[1:0] == 2'd2) ? 8'd11 : 8'd3) + 8'(res_repeat_extra);

  assign rep_end     = 10'(pos_q) + 10'(rep_run_q);
  assign rep_bad     = (rep_copy_q && (pos_q == '0)) || (rep_end > 10'(total_q));
  assign lens_step   = lens_single || (rep_pending_q && !rep_bad);
  assign step_end    = lens_single ? 10'(pos_q) + 10'd1 : rep_end;
  assign step_value  = lens_single ? res_sym[3:0] : (rep_copy_q ? prev_q : 4'd0);
  assign lens_last   = (step_end == 10'(total_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pos_q           <= '0;
      prev_q          <= '0;
      rep_pending_q   <= 1'b0;
      rep_copy_q      <= 1'b0;
      rep_run_q       <= '0;
      lens_wr_valid_q <= 1'b0;
      ll_wr_lo_q      <= '0;
      ll_wr_hi_q      <= '0;
      d_wr_lo_q       <= '0;
      d_wr_hi_q       <= '0;
      lens_wr_value_q <= '0;
    end else begin
      rep_pending_q <= lens_repeat;
      if (lens_repeat) begin
        rep_copy_q <= (res_sym[1:0] == 2'd0);
        rep_run_q  <= rep_run;
      end
      lens_wr_valid_q <= lens_step;
      if (state_q == C_CLEN_FILL) begin
        pos_q <= '0;
      end else if (lens_step) begin
        pos_q  <= 9'(step_end);
        prev_q <= step_value;
      end
      ll_wr_lo_q      <= 10'(pos_q);
      ll_wr_hi_q      <= (step_end < 10'(hlit_q)) ? step_end : 10'(hlit_q);
      d_wr_lo_q       <= (pos_q < hlit_q) ? 10'd0 : 10'(pos_q - hlit_q);
      d_wr_hi_q       <= step_end - 10'(hlit_q);
      lens_wr_value_q <= step_value;
    end
  end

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
        end else if (rep_pending_q && rep_bad) begin
          status_d = ST_HEADER;
          state_d  = C_END;
        end else if (lens_step && lens_last) begin
          state_d = C_CODES_GO;
        end else if (rep_pending_q) begin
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

  // ==========================================================================
  // Done
  // ==========================================================================

  assign dec_ctl_done     = (state_q == C_DRAIN) && drain_done;
  assign dec_ctl_in_bytes = in_bytes;

endmodule
