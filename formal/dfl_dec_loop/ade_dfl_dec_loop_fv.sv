// ============================================================================
// ade_dfl_dec_loop_fv.sv : decoder symbol loop cycle bound wrapper
// ============================================================================

module ade_dfl_dec_loop_fv
  import ade_dfl_dec_pkg::*;
#(
    parameter bit REACH = 0
) (
    input logic clk,
    input logic rst_n,

    // Input bytes
    input logic        in_valid,
    input logic [63:0] in_data,
    input logic [ 3:0] in_bytes,
    input logic        in_end,
    input logic        in_bypass,
    input logic        win_clear,

    // Decode control
    input logic       ext_hold,
    input logic [6:0] ext_bits,
    input logic       loop_start,
    input logic       loop_start_clen,
    input logic [8:0] clen_left,
    input logic       loop_halt,
    input logic       loop_credit,

    // Builders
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
    input logic                                 d_clear,
    input logic   [      1:0]                   d_prim_wr_en,
    input logic   [      1:0][ D_PRIM_BITS-1:0] d_prim_wr_pat,
    input logic   [      1:0][ D_PRIM_BITS-1:0] d_prim_wr_mask,
    input entry_t [      1:0]                   d_prim_wr_entry,
    input logic   [      1:0]                   d_sec_wr_en,
    input logic   [      1:0][     D_SEC_W-1:0] d_sec_wr_idx,
    input entry_t [      1:0]                   d_sec_wr_entry,
    input logic   [MAX_LEN:0][            15:0] d_limit,
    input logic   [MAX_LEN:0][            15:0] d_delta
);

  // ==========================================================================
  // Design
  // ==========================================================================

  logic                     in_absorb;
  logic  [            63:0] win_low;
  logic  [      CNT_W8-1:0] win_count;
  logic                     loop_busy;
  logic                     res_valid;
  kind_e                    res_kind;
  logic                     res_dist;
  logic                     res_trunc;
  logic  [             8:0] res_sym;
  logic  [             3:0] res_clen;
  logic  [SYM_BITS_MAX-1:0] res_raw;
  logic  [             6:0] in_bits;

  assign in_bits = {in_bytes, 3'b000};

  ade_dfl_dec_loop u_loop (.*);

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
  // Neighbours
  // ==========================================================================

  // The decode control consumes held bits only, and only while the loop is
  // idle. A beat holds 1 to 8 bytes, and none follows the end of the usable
  // input. The builders write a secondary entry only with a symbol and its
  // bits, and a primary entry that is not SUB consumes at least one bit.
  // The tables are not reset, so the last rule is placed on the entry of a
  // step.
  logic sec_state;

  assign sec_state = (u_loop.state_q == S_LL_SEC) || (u_loop.state_q == S_DIST_SEC);

  always_comb begin
    if (rst_n) begin
      assume ((in_bytes >= 4'd1) && (in_bytes <= 4'd8));
      if (in_end) assume (!in_valid);
      if (ext_bits != '0) assume (ext_hold && (CNT_W8'(ext_bits) <= win_count));
      if (loop_busy) assume (!ext_hold && !in_bypass && !win_clear);
      if (loop_start) assume (!loop_busy);
      if (u_loop.go && sec_state) assume (u_loop.entry.kind != K_SUB);
      if (u_loop.go && (u_loop.entry.kind != K_SUB)) assume (u_loop.entry.total != '0);
    end
  end

  // ==========================================================================
  // Loop steps
  // ==========================================================================

  // Steps without a consumed bit in a row, while the loop runs
  logic [1:0] still_q;
  logic       step;
  logic       step_still;

  assign step       = u_loop.go;
  assign step_still = step && (u_loop.loop_bits == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) still_q <= '0;
    else if (!loop_busy) still_q <= '0;
    else if (step) still_q <= step_still ? still_q + 2'd1 : 2'd0;
  end

  logic wait_bits;

  assign wait_bits = loop_busy && !loop_halt && loop_credit &&
                     (win_count < CNT_W8'(LOOP_BITS_MIN)) && !in_end;

  always_comb begin
    if (rst_n) begin
      // A step consumes bits, or reads the secondary table and consumes in
      // the next step
      assert (still_q <= 2'd1);

      // A running loop with credit steps once the window holds a symbol
      if (loop_busy && !loop_halt && loop_credit &&
          ((win_count >= CNT_W8'(LOOP_BITS_MIN)) || in_end)) begin
        assert (step);
      end

      // A loop that waits for bits takes every beat offered
      if (wait_bits && in_valid) assert (in_absorb);

      // A consumed symbol leaves the window by its bits, or empties it
      if (step && !u_loop.trunc) assert (win_count >= CNT_W8'(u_loop.loop_bits));
    end
  end

  // Induction helper
  always_comb begin
    if (rst_n && (still_q != '0)) assert (sec_state || !loop_busy);
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================

  always_comb begin
    if (rst_n && REACH) begin
      cover (step && sec_state && (still_q == 2'd1) && !u_loop.trunc);
      cover (wait_bits && in_valid && (in_bytes == 4'd8));
    end
  end

endmodule
