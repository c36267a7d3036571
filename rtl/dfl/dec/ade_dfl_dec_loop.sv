// ============================================================================
// ade_dfl_dec_loop.sv : bit window, decode tables and symbol loop
// ============================================================================

module ade_dfl_dec_loop
  import ade_dfl_dec_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Input bytes
    input  logic        in_valid,
    input  logic [63:0] in_data,
    input  logic [ 6:0] in_bits,
    output logic        in_absorb,
    input  logic        in_end,
    input  logic        in_bypass,
    input  logic        win_clear,

    // Window view and consumption outside the loop
    input  logic              ext_hold,
    input  logic [       6:0] ext_bits,
    output logic [      63:0] win_low,
    output logic [CNT_W8-1:0] win_count,

    // Loop control
    input  logic       loop_start,
    input  logic       loop_start_clen,
    input  logic [8:0] clen_left,
    input  logic       loop_halt,
    input  logic       loop_credit,
    output logic       loop_busy,

    // Results, one cycle after the decode
    output logic                     res_valid,
    output kind_e                    res_kind,
    output logic                     res_dist,
    output logic                     res_trunc,
    output logic  [             8:0] res_sym,
    output logic  [             3:0] res_clen,
    output logic  [SYM_BITS_MAX-1:0] res_raw,

    // Literal/length table writes
    input logic                                 ll_clear,
    input logic   [      1:0]                   ll_prim_wr_en,
    input logic   [      1:0][LL_PRIM_BITS-1:0] ll_prim_wr_pat,
    input logic   [      1:0][LL_PRIM_BITS-1:0] ll_prim_wr_mask,
    input entry_t [      1:0]                   ll_prim_wr_entry,
    input logic   [      1:0]                   ll_sec_wr_en,
    input logic   [      1:0][    LL_SEC_W-1:0] ll_sec_wr_idx,
    input entry_t [      1:0]                   ll_sec_wr_entry,
    input logic   [MAX_LEN:0][            15:0] ll_limit,
    input logic   [MAX_LEN:0][            15:0] ll_delta,

    // Distance table writes
    input logic                                d_clear,
    input logic   [      1:0]                  d_prim_wr_en,
    input logic   [      1:0][D_PRIM_BITS-1:0] d_prim_wr_pat,
    input logic   [      1:0][D_PRIM_BITS-1:0] d_prim_wr_mask,
    input entry_t [      1:0]                  d_prim_wr_entry,
    input logic   [      1:0]                  d_sec_wr_en,
    input logic   [      1:0][    D_SEC_W-1:0] d_sec_wr_idx,
    input entry_t [      1:0]                  d_sec_wr_entry,
    input logic   [MAX_LEN:0][           15:0] d_limit,
    input logic   [MAX_LEN:0][           15:0] d_delta
);

  // ==========================================================================
  // Bit window
  // ==========================================================================

  logic [ WIN_W-1:0] win_q;
  logic [CNT_W8-1:0] cnt_q;
  logic [ WIN_W-1:0] merged;
  logic              merge;
  logic [ WIN_W-1:0] win_d;
  logic [CNT_W8-1:0] cnt_d;
  logic [CNT_W8-1:0] cnt_base;
  logic [  CNT_W8:0] cnt_sub;
  logic [       4:0] loop_bits;
  logic              go;
  logic              trunc;

  // A beat joins the window only while it fits whole above the held bits, and
  // never in a cycle that may consume outside the loop, so the join and the
  // outside shift are never in series. The hold comes from registers only.
  // A stored block may take a beat's bytes past the window instead.
  assign merge     = in_valid && (cnt_q <= CNT_W8'(64)) && !ext_hold && !in_bypass;
  assign in_absorb = merge || (in_valid && in_bypass);

  assign merged    = win_q | (merge ? (WIN_W'(in_data) << cnt_q) : '0);
  assign win_low   = win_q[63:0];
  assign win_count = cnt_q;

  // The loop and the outside consumption never run in the same cycle, and
  // the late table total steers only the last five shift stages.
  always_comb begin
    if (go) win_d = merged >> loop_bits;
    else if (ext_hold) win_d = win_q >> ext_bits;
    else win_d = merged;
  end

  // A short symbol takes more bits than are held, and only there can the
  // count go below zero. It is clamped at zero by the borrow, which keeps the
  // short-symbol compare off the count path.
  assign cnt_base = cnt_q + (merge ? CNT_W8'(in_bits) : '0) - CNT_W8'(ext_bits);
  assign cnt_sub  = {1'b0, cnt_base} - (go ? (CNT_W8 + 1)'(loop_bits) : '0);
  assign cnt_d    = cnt_sub[CNT_W8] ? '0 : cnt_sub[CNT_W8-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_q <= '0;
      cnt_q <= '0;
    end else if (win_clear) begin
      win_q <= '0;
      cnt_q <= '0;
    end else begin
      win_q <= win_d;
      cnt_q <= cnt_d;
    end
  end

  // ==========================================================================
  // Decode tables
  // ==========================================================================

  entry_t ll_prim_q[2**LL_PRIM_BITS];
  entry_t ll_sec_q[LL_SEC_DEPTH];
  entry_t d_prim_q[2**D_PRIM_BITS];
  entry_t d_sec_q[D_SEC_DEPTH];

  // Primary writes cover every index whose low bits equal the reversed code
  for (genvar e = 0; e < 2 ** LL_PRIM_BITS; e++) begin : g_ll_prim
    logic hit0;
    logic hit1;
    assign hit0 = ll_prim_wr_en[0] &&
                  (((LL_PRIM_BITS'(e) ^ ll_prim_wr_pat[0]) & ll_prim_wr_mask[0]) == '0);
    assign hit1 = ll_prim_wr_en[1] &&
                  (((LL_PRIM_BITS'(e) ^ ll_prim_wr_pat[1]) & ll_prim_wr_mask[1]) == '0);
    always_ff @(posedge clk) begin
      if (hit0) ll_prim_q[e] <= ll_prim_wr_entry[0];
      else if (hit1) ll_prim_q[e] <= ll_prim_wr_entry[1];
      else if (ll_clear) ll_prim_q[e] <= ENTRY_ERR;
    end
  end

  for (genvar e = 0; e < LL_SEC_DEPTH; e++) begin : g_ll_sec
    always_ff @(posedge clk) begin
      if (ll_sec_wr_en[0] && (ll_sec_wr_idx[0] == LL_SEC_W'(e))) begin
        ll_sec_q[e] <= ll_sec_wr_entry[0];
      end else if (ll_sec_wr_en[1] && (ll_sec_wr_idx[1] == LL_SEC_W'(e))) begin
        ll_sec_q[e] <= ll_sec_wr_entry[1];
      end
    end
  end

  for (genvar e = 0; e < 2 ** D_PRIM_BITS; e++) begin : g_d_prim
    logic hit0;
    logic hit1;
    assign hit0 = d_prim_wr_en[0] &&
                  (((D_PRIM_BITS'(e) ^ d_prim_wr_pat[0]) & d_prim_wr_mask[0]) == '0);
    assign hit1 = d_prim_wr_en[1] &&
                  (((D_PRIM_BITS'(e) ^ d_prim_wr_pat[1]) & d_prim_wr_mask[1]) == '0);
    always_ff @(posedge clk) begin
      if (hit0) d_prim_q[e] <= d_prim_wr_entry[0];
      else if (hit1) d_prim_q[e] <= d_prim_wr_entry[1];
      else if (d_clear) d_prim_q[e] <= ENTRY_ERR;
    end
  end

  for (genvar e = 0; e < D_SEC_DEPTH; e++) begin : g_d_sec
    always_ff @(posedge clk) begin
      if (d_sec_wr_en[0] && (d_sec_wr_idx[0] == D_SEC_W'(e))) begin
        d_sec_q[e] <= d_sec_wr_entry[0];
      end else if (d_sec_wr_en[1] && (d_sec_wr_idx[1] == D_SEC_W'(e))) begin
        d_sec_q[e] <= d_sec_wr_entry[1];
      end
    end
  end

  // ==========================================================================
  // Secondary index
  // ==========================================================================

  // A code longer than the primary index is found by its canonical rank: the
  // first length whose code value lies below that length's limit, plus the
  // length's offset. The index is formed every cycle from the window and
  // taken when the primary entry says SUB.
  logic [LL_SEC_W-1:0] ll_sec_idx;
  logic [ D_SEC_W-1:0] d_sec_idx;
  logic [LL_SEC_W-1:0] sec_idx_q;

  function automatic logic [15:0] sec_rank(logic [MAX_LEN-1:0] window, int prim_bits,
                                           logic [MAX_LEN:0][15:0] limit,
                                           logic [MAX_LEN:0][15:0] delta);
    logic [15:0] value;
    logic        found;
    sec_rank = '0;
    found = 1'b0;
    for (int len = prim_bits + 1; len <= MAX_LEN; len++) begin
      value = '0;
      for (int b = 0; b < len; b++) value[len-1-b] = window[b];
      if (!found && (value < limit[len])) begin
        found = 1'b1;
        sec_rank = value + delta[len];
      end
    end
  endfunction

  assign ll_sec_idx = LL_SEC_W'(sec_rank(win_q[MAX_LEN-1:0], LL_PRIM_BITS, ll_limit, ll_delta));
  assign d_sec_idx  = D_SEC_W'(sec_rank(win_q[MAX_LEN-1:0], D_PRIM_BITS, d_limit, d_delta));

  // ==========================================================================
  // Symbol loop
  // ==========================================================================

  loop_state_e       state_q;
  loop_state_e       state_d;
  logic        [8:0] clen_left_q;
  entry_t            entry;

  always_comb begin
    case (state_q)
      S_DIST: entry = d_prim_q[win_q[D_PRIM_BITS-1:0]];
      S_LL_SEC: entry = (sec_idx_q < LL_SEC_W'(LL_SEC_DEPTH)) ? ll_sec_q[sec_idx_q] : ENTRY_ERR;
      S_DIST_SEC:
      entry = (sec_idx_q < LL_SEC_W'(D_SEC_DEPTH)) ? d_sec_q[sec_idx_q[D_SEC_W-1:0]] : ENTRY_ERR;
      default: entry = ll_prim_q[win_q[LL_PRIM_BITS-1:0]];
    endcase
  end

  // Every symbol fits in the window once it holds 32 bits, so the loop waits
  // for that much unless the usable input has ended.
  assign go = (state_q != S_IDLE) && !loop_halt && loop_credit &&
              ((cnt_q >= CNT_W8'(LOOP_BITS_MIN)) || in_end);
  assign trunc = in_end && (cnt_q < CNT_W8'(entry.total));
  assign loop_bits = entry.total;
  assign loop_busy = (state_q != S_IDLE);

  always_comb begin
    state_d = state_q;
    // A short symbol does not stop the loop here, because the decode control
    // ends the job on its result and halts the loop in the next cycle.
    if (go) begin
      if (entry.kind == K_ERR) begin
        state_d = S_IDLE;
      end else begin
        case (state_q)
          S_CL: begin
            if ((entry.kind != K_LIT) || (clen_left_q == 9'd1)) state_d = S_IDLE;
          end
          S_LL, S_LL_SEC: begin
            if (entry.kind == K_SUB) state_d = S_LL_SEC;
            else if (entry.kind == K_LEN) state_d = S_DIST;
            else if (entry.kind == K_LIT) state_d = S_LL;
            else state_d = S_IDLE;
          end
          S_DIST, S_DIST_SEC: begin
            if (entry.kind == K_SUB) state_d = S_DIST_SEC;
            else if (entry.kind == K_LIT) state_d = S_LL;
            else state_d = S_IDLE;
          end
          default: state_d = S_IDLE;
        endcase
      end
    end
    if (loop_halt) state_d = S_IDLE;
    else if (loop_start) state_d = loop_start_clen ? S_CL : S_LL;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q     <= S_IDLE;
      clen_left_q <= '0;
      sec_idx_q   <= '0;
    end else begin
      state_q <= state_d;
      if (loop_start) begin
        clen_left_q <= clen_left;
      end else if (go && (state_q == S_CL)) begin
        clen_left_q <= clen_left_q - 9'd1;
      end
      if (go && (entry.kind == K_SUB)) begin
        sec_idx_q <= (state_q == S_DIST) ? LL_SEC_W'(d_sec_idx) : ll_sec_idx;
      end
    end
  end

  // ==========================================================================
  // Results
  // ==========================================================================

  logic                     res_valid_q;
  kind_e                    res_kind_q;
  logic                     res_dist_q;
  logic                     res_trunc_q;
  logic  [             8:0] res_sym_q;
  logic  [             3:0] res_clen_q;
  logic  [SYM_BITS_MAX-1:0] res_raw_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_valid_q <= 1'b0;
      res_kind_q  <= K_ERR;
      res_dist_q  <= 1'b0;
      res_trunc_q <= 1'b0;
      res_sym_q   <= '0;
      res_clen_q  <= '0;
      res_raw_q   <= '0;
    end else begin
      res_valid_q <= go && (trunc || (entry.kind != K_SUB));
      if (go) begin
        res_kind_q  <= entry.kind;
        res_dist_q  <= (state_q == S_DIST) || (state_q == S_DIST_SEC);
        res_trunc_q <= trunc;
        res_sym_q   <= entry.sym;
        res_clen_q  <= entry.clen;
        res_raw_q   <= win_q[SYM_BITS_MAX-1:0];
      end
    end
  end

  assign res_valid = res_valid_q;
  assign res_kind  = res_kind_q;
  assign res_dist  = res_dist_q;
  assign res_trunc = res_trunc_q;
  assign res_sym   = res_sym_q;
  assign res_clen  = res_clen_q;
  assign res_raw   = res_raw_q;

endmodule
