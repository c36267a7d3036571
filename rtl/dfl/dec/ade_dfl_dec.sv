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

  // ==========================================================================
  // Connections
  // ==========================================================================

  logic                                        job_take;
  logic                                        pkt_done;
  logic                                        fault;
  logic   [       LEN_W-1:0]                   in_bytes;
  logic                                        job_drop;
  logic                                        beat_valid;
  logic   [            63:0]                   beat_data;
  logic   [             6:0]                   beat_bits;
  logic                                        beat_absorb;
  logic                                        in_bypass;
  logic                                        usable_end;
  logic                                        win_clear;

  logic   [             6:0]                   ext_bits;
  logic                                        ext_hold;
  logic   [            63:0]                   win_low;
  logic   [      CNT_W8-1:0]                   win_count;

  logic                                        loop_start;
  logic                                        loop_start_clen;
  logic   [             8:0]                   clen_left;
  logic                                        loop_halt;
  logic                                        loop_credit;
  logic                                        loop_busy;
  logic                                        res_valid;
  kind_e                                       res_kind;
  logic                                        res_dist;
  logic                                        res_trunc;
  logic   [             8:0]                   res_sym;
  logic   [             3:0]                   res_clen;
  logic   [SYM_BITS_MAX-1:0]                   res_raw;

  logic                                        symbol_phase;
  logic                                        lens_phase;
  logic                                        lens_restart;
  logic                                        fixed;
  logic   [             8:0]                   hlit;
  logic   [             8:0]                   total;
  logic   [             5:0]                   hclen_bits;
  logic                                        rep_pending;
  logic                                        rep_bad;
  logic   [             9:0]                   rep_end;
  logic                                        lens_step;
  logic                                        lens_last;

  logic                                        ll_clear;
  logic   [             1:0]                   ll_prim_wr_en;
  logic   [             1:0][LL_PRIM_BITS-1:0] ll_prim_wr_pat;
  logic   [             1:0][LL_PRIM_BITS-1:0] ll_prim_wr_mask;
  entry_t [             1:0]                   ll_prim_wr_entry;
  logic   [             1:0]                   ll_sec_wr_en;
  logic   [             1:0][    LL_SEC_W-1:0] ll_sec_wr_idx;
  entry_t [             1:0]                   ll_sec_wr_entry;
  logic   [       MAX_LEN:0][            15:0] ll_limit;
  logic   [       MAX_LEN:0][            15:0] ll_delta;
  logic                                        d_clear;
  logic   [             1:0]                   d_prim_wr_en;
  logic   [             1:0][ D_PRIM_BITS-1:0] d_prim_wr_pat;
  logic   [             1:0][ D_PRIM_BITS-1:0] d_prim_wr_mask;
  entry_t [             1:0]                   d_prim_wr_entry;
  logic   [             1:0]                   d_sec_wr_en;
  logic   [             1:0][     D_SEC_W-1:0] d_sec_wr_idx;
  entry_t [             1:0]                   d_sec_wr_entry;
  logic   [       MAX_LEN:0][            15:0] d_limit;
  logic   [       MAX_LEN:0][            15:0] d_delta;

  // ==========================================================================
  // Input framing
  // ==========================================================================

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
  logic                           lens_wr_valid;
  logic        [        9:0]      ll_wr_lo;
  logic        [        9:0]      ll_wr_hi;
  logic        [        9:0]      d_wr_lo;
  logic        [        9:0]      d_wr_hi;
  logic        [        3:0]      lens_wr_value;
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
      .lens_wr_valid  (lens_wr_valid),
      .lens_wr_lo     (ll_wr_lo),
      .lens_wr_hi     (ll_wr_hi),
      .lens_wr_value  (lens_wr_value),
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
      .lens_wr_valid  (lens_wr_valid),
      .lens_wr_lo     (d_wr_lo),
      .lens_wr_hi     (d_wr_hi),
      .lens_wr_value  (lens_wr_value),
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
      .res_symbols     (symbol_phase),
      .res_lengths     (lens_phase),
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
  // Code lengths
  // ==========================================================================

  ade_dfl_dec_lens u_lens (
      .clk             (clk),
      .rst_n           (rst_n),
      .fixed           (fixed),
      .hlit            (hlit),
      .total           (total),
      .hclen_bits      (hclen_bits),
      .win_low         (win_low),
      .lens_phase      (lens_phase),
      .lens_restart    (lens_restart),
      .res_valid       (res_valid),
      .res_kind        (res_kind),
      .res_trunc       (res_trunc),
      .res_sym         (res_sym[3:0]),
      .res_repeat_extra(res_repeat_extra),
      .rep_pending     (rep_pending),
      .rep_bad         (rep_bad),
      .rep_end         (rep_end),
      .lens_step       (lens_step),
      .lens_last       (lens_last),
      .lens_wr_valid   (lens_wr_valid),
      .ll_wr_lo        (ll_wr_lo),
      .ll_wr_hi        (ll_wr_hi),
      .d_wr_lo         (d_wr_lo),
      .d_wr_hi         (d_wr_hi),
      .lens_wr_value   (lens_wr_value),
      .ll_load_value   (ll_load_value),
      .ll_load_count   (ll_load_count),
      .d_load_value    (d_load_value),
      .d_load_count    (d_load_count)
  );

  // ==========================================================================
  // Header and stored-block sequencer
  // ==========================================================================

  ade_dfl_dec_seq u_seq (
      .clk                (clk),
      .rst_n              (rst_n),
      .ctl_dec_job_valid  (ctl_dec_job_valid),
      .ctl_dec_job_ready  (ctl_dec_job_ready),
      .ctl_dec_job_in_len (ctl_dec_job_in_len),
      .ctl_dec_job_out_max(ctl_dec_job_out_max),
      .job_take           (job_take),
      .pkt_done           (pkt_done),
      .fault              (fault),
      .usable_end         (usable_end),
      .beat_valid         (beat_valid),
      .beat_data          (beat_data),
      .beat_bytes         (beat_bits[6:3]),
      .job_drop           (job_drop),
      .in_bypass          (in_bypass),
      .win_clear          (win_clear),
      .win_low            (win_low),
      .win_count          (win_count),
      .loop_credit        (loop_credit),
      .res_valid          (res_valid),
      .res_kind           (res_kind),
      .res_trunc          (res_trunc),
      .ext_hold           (ext_hold),
      .ext_bits           (ext_bits),
      .loop_start         (loop_start),
      .loop_start_clen    (loop_start_clen),
      .clen_left          (clen_left),
      .loop_halt          (loop_halt),
      .symbol_phase       (symbol_phase),
      .rep_pending        (rep_pending),
      .rep_bad            (rep_bad),
      .rep_end            (rep_end),
      .lens_step          (lens_step),
      .lens_last          (lens_last),
      .lens_phase         (lens_phase),
      .lens_restart       (lens_restart),
      .fixed              (fixed),
      .hlit               (hlit),
      .total              (total),
      .hclen_bits         (hclen_bits),
      .ll_codes_done      (ll_codes_done),
      .ll_over            (ll_over),
      .ll_incomplete      (ll_incomplete),
      .ll_single_one      (ll_single_one),
      .ll_lens_eob        (ll_lens_eob),
      .ll_fill_busy       (ll_fill_busy),
      .d_codes_done       (d_codes_done),
      .d_over             (d_over),
      .d_incomplete       (d_incomplete),
      .d_single_one       (d_single_one),
      .d_empty            (d_empty),
      .d_fill_busy        (d_fill_busy),
      .ll_load            (ll_load),
      .d_load             (d_load),
      .ll_lens_clear      (ll_lens_clear),
      .d_lens_clear       (d_lens_clear),
      .ll_codes_start     (ll_codes_start),
      .codes_start        (codes_start),
      .ll_mode            (ll_mode),
      .ll_fill_start      (ll_fill_start),
      .d_fill_start       (d_fill_start),
      .ll_fill_syms       (ll_fill_syms),
      .d_fill_syms        (d_fill_syms),
      .stop               (stop),
      .ctl_tok_valid      (ctl_tok_valid),
      .ctl_tok            (ctl_tok),
      .dec_ctl_done       (dec_ctl_done)
  );

  assign dec_ctl_in_bytes = in_bytes;

endmodule
