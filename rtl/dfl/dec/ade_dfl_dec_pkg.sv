// ============================================================================
// ade_dfl_dec_pkg.sv : decoder table entries and loop states
// ============================================================================

package ade_dfl_dec_pkg;

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int WIN_W = 128;
  localparam int CNT_W8 = 8;

  localparam int LL_PRIM_BITS = 9;
  localparam int D_PRIM_BITS = 8;
  localparam int LL_SYMS = 288;
  localparam int D_SYMS = 32;
  localparam int LL_SEC_DEPTH = 286;
  localparam int D_SEC_DEPTH = 30;
  localparam int LL_SEC_W = 9;
  localparam int D_SEC_W = 5;
  localparam int MAX_LEN = 15;

  // The longest symbol is a 15-bit distance code with 13 extra bits
  localparam int SYM_BITS_MAX = 28;
  localparam int LOOP_BITS_MIN = 32;

  // ==========================================================================
  // Table entries
  // ==========================================================================

  // A literal/length table serves the code-length code too, with LIT for
  // lengths 0 to 15 and LEN for the repeat symbols. A distance table uses LIT
  // for every valid distance symbol.
  typedef enum logic [2:0] {
    K_ERR = 3'd0,
    K_SUB = 3'd1,
    K_LIT = 3'd2,
    K_LEN = 3'd3,
    K_EOB = 3'd4
  } kind_e;

  // total counts the code and its extra bits. A SUB entry has total zero, so
  // the window holds still while the secondary table is read, and an error
  // entry holds the bits that must be present before the error stands.
  typedef struct packed {
    kind_e      kind;
    logic [8:0] sym;
    logic [3:0] clen;
    logic [4:0] total;
  } entry_t;

  localparam entry_t ENTRY_ERR = '{kind: K_ERR, sym: 9'd0, clen: 4'd1, total: 5'd1};

  // ==========================================================================
  // Build modes
  // ==========================================================================

  typedef enum logic [1:0] {
    MODE_LITLEN = 2'd0,
    MODE_DIST   = 2'd1,
    MODE_CLEN   = 2'd2
  } build_mode_e;

  // ==========================================================================
  // Symbol loop states
  // ==========================================================================

  typedef enum logic [2:0] {
    S_IDLE     = 3'd0,
    S_LL       = 3'd1,
    S_DIST     = 3'd2,
    S_LL_SEC   = 3'd3,
    S_DIST_SEC = 3'd4,
    S_CL       = 3'd5
  } loop_state_e;

  // ==========================================================================
  // Symbol values
  // ==========================================================================

  function automatic logic [3:0] extra_bits(build_mode_e mode, logic [8:0] sym);
    logic [3:0] bits;
    bits = 4'd0;
    case (mode)
      MODE_CLEN: begin
        if (sym == 9'd16) bits = 4'd2;
        else if (sym == 9'd17) bits = 4'd3;
        else if (sym == 9'd18) bits = 4'd7;
      end
      MODE_DIST: begin
        if ((sym >= 9'd4) && (sym < 9'd30)) bits = 4'(sym[4:1] - 4'd1);
      end
      default: begin
        if ((sym >= 9'd265) && (sym < 9'd285)) bits = 4'(((sym - 9'd261) >> 2));
      end
    endcase
    return bits;
  endfunction

  function automatic kind_e sym_kind(build_mode_e mode, logic [8:0] sym);
    kind_e kind;
    case (mode)
      MODE_CLEN: kind = (sym < 9'd16) ? K_LIT : K_LEN;
      MODE_DIST: kind = (sym < 9'd30) ? K_LIT : K_ERR;
      default: begin
        if (sym < 9'd256) kind = K_LIT;
        else if (sym == 9'd256) kind = K_EOB;
        else if (sym < 9'd286) kind = K_LEN;
        else kind = K_ERR;
      end
    endcase
    return kind;
  endfunction

  function automatic logic [8:0] length_base(logic [4:0] code);
    logic [8:0] base;
    case (code)
      5'd1: base = 9'd3;
      5'd2: base = 9'd4;
      5'd3: base = 9'd5;
      5'd4: base = 9'd6;
      5'd5: base = 9'd7;
      5'd6: base = 9'd8;
      5'd7: base = 9'd9;
      5'd8: base = 9'd10;
      5'd9: base = 9'd11;
      5'd10: base = 9'd13;
      5'd11: base = 9'd15;
      5'd12: base = 9'd17;
      5'd13: base = 9'd19;
      5'd14: base = 9'd23;
      5'd15: base = 9'd27;
      5'd16: base = 9'd31;
      5'd17: base = 9'd35;
      5'd18: base = 9'd43;
      5'd19: base = 9'd51;
      5'd20: base = 9'd59;
      5'd21: base = 9'd67;
      5'd22: base = 9'd83;
      5'd23: base = 9'd99;
      5'd24: base = 9'd115;
      5'd25: base = 9'd131;
      5'd26: base = 9'd163;
      5'd27: base = 9'd195;
      5'd28: base = 9'd227;
      5'd29: base = 9'd258;
      default: base = 9'd0;
    endcase
    return base;
  endfunction

  function automatic logic [14:0] dist_base(logic [4:0] sym);
    logic [14:0] base;
    case (sym)
      5'd0: base = 15'd1;
      5'd1: base = 15'd2;
      5'd2: base = 15'd3;
      5'd3: base = 15'd4;
      5'd4: base = 15'd5;
      5'd5: base = 15'd7;
      5'd6: base = 15'd9;
      5'd7: base = 15'd13;
      5'd8: base = 15'd17;
      5'd9: base = 15'd25;
      5'd10: base = 15'd33;
      5'd11: base = 15'd49;
      5'd12: base = 15'd65;
      5'd13: base = 15'd97;
      5'd14: base = 15'd129;
      5'd15: base = 15'd193;
      5'd16: base = 15'd257;
      5'd17: base = 15'd385;
      5'd18: base = 15'd513;
      5'd19: base = 15'd769;
      5'd20: base = 15'd1025;
      5'd21: base = 15'd1537;
      5'd22: base = 15'd2049;
      5'd23: base = 15'd3073;
      5'd24: base = 15'd4097;
      5'd25: base = 15'd6145;
      5'd26: base = 15'd8193;
      5'd27: base = 15'd12289;
      5'd28: base = 15'd16385;
      5'd29: base = 15'd24577;
      default: base = 15'd0;
    endcase
    return base;
  endfunction

endpackage
