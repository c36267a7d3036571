// ============================================================================
// ade_dfl_tree_pkg.sv : tree builder states and alphabet facts
// ============================================================================

package ade_dfl_tree_pkg;

  import ade_dfl_pkg::*;

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int SYM_W = 9;
  localparam int DSYM_W = 5;
  localparam int RLE_W = $clog2(LITLEN_SYMS + DIST_SYMS + 1);
  localparam int SIZE_W = 20;
  localparam int WALK_SYMS = LITLEN_SYMS + DIST_SYMS;

  // ==========================================================================
  // Block steps
  // ==========================================================================

  typedef enum logic [3:0] {
    S_IDLE,
    S_SETTLE,
    S_SCAN,
    S_BUILD,
    S_WALK,
    S_WALK_END,
    S_RLE_FLUSH,
    S_RLE_DRAIN,
    S_CLEN,
    S_SUM,
    S_CHOOSE,
    S_FIXED,
    S_HEADER,
    S_OFFER
  } state_e;

  // ==========================================================================
  // Alphabet facts
  // ==========================================================================

  function automatic logic [3:0] lit_extra_bits(logic [SYM_W-1:0] sym);
    logic [SYM_W-1:0] offset;
    offset = sym - SYM_W'(261);
    if (sym >= SYM_W'(265) && sym <= SYM_W'(284)) return 4'(offset >> 2);
    return 4'd0;
  endfunction

  function automatic logic [3:0] dist_extra_bits(logic [DSYM_W-1:0] sym);
    if (sym < DSYM_W'(4)) return 4'd0;
    return 4'((sym >> 1) - 1'b1);
  endfunction

  function automatic logic [3:0] lit_fixed_len(logic [SYM_W-1:0] sym);
    if (sym < SYM_W'(144)) return 4'd8;
    if (sym < SYM_W'(256)) return 4'd9;
    if (sym < SYM_W'(280)) return 4'd7;
    return 4'd8;
  endfunction

  // Fixed literal/length code, bit-reversed
  function automatic logic [8:0] lit_fixed_code(logic [SYM_W-1:0] sym);
    logic [8:0] code;
    logic [8:0] reversed;
    logic [3:0] len;
    len = lit_fixed_len(sym);
    if (sym < SYM_W'(144)) code = 9'h030 + 9'(sym);
    else if (sym < SYM_W'(256)) code = 9'h190 + 9'(sym - SYM_W'(144));
    else if (sym < SYM_W'(280)) code = 9'(sym - SYM_W'(256));
    else code = 9'h0C0 + 9'(sym - SYM_W'(280));
    for (int i = 0; i < 9; i++) reversed[i] = code[8-i];
    return reversed >> (4'd9 - len);
  endfunction

  function automatic logic [2:0] run_extra_bits(logic [4:0] sym);
    case (sym)
      5'd16:   return 3'd2;
      5'd17:   return 3'd3;
      5'd18:   return 3'd7;
      default: return 3'd0;
    endcase
  endfunction

endpackage
