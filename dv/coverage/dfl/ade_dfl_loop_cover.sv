// ============================================================================
// ade_dfl_loop_cover.sv : decoder symbol loop cover points
// ============================================================================

// The loop's types come from its package, which the decoder bench reads after
// this file, so states and kinds are passed as bits.
module ade_dfl_loop_cover #(
    parameter int RAW_W = 28
) (
    input logic clk,
    input logic rst_n,

    input logic       go,
    input logic       trunc,
    input logic [2:0] state_q,
    input logic [2:0] entry_kind,

    input logic             res_valid,
    input logic [      2:0] res_kind,
    input logic             res_dist,
    input logic             res_trunc,
    input logic [      8:0] res_sym,
    input logic [      3:0] res_clen,
    input logic [RAW_W-1:0] res_raw
);

  // Loop states and entry kinds, as encoded in the decoder package
  localparam logic [2:0] S_LL = 3'd1;
  localparam logic [2:0] S_DIST = 3'd2;
  localparam logic [2:0] S_LL_SEC = 3'd3;
  localparam logic [2:0] S_DIST_SEC = 3'd4;
  localparam logic [2:0] K_ERR = 3'd0;
  localparam logic [2:0] K_SUB = 3'd1;
  localparam logic [2:0] K_LIT = 3'd2;
  localparam logic [2:0] K_LEN = 3'd3;

  logic       decoded;
  logic       literal;
  logic       length;
  logic [4:0] length_extra;

  assign decoded      = go && !trunc && (entry_kind != K_ERR) && (entry_kind != K_SUB);
  assign literal      = decoded && (state_q == S_LL) && (entry_kind == K_LIT);
  assign length       = res_valid && !res_trunc && !res_dist && (res_kind == K_LEN);
  assign length_extra = 5'(res_raw >> res_clen);

  // ==========================================================================
  // Secondary tables
  // ==========================================================================

  cc_secondary_litlen :
  cover property (@(posedge clk) disable iff (!rst_n) decoded && (state_q == S_LL_SEC));

  cc_secondary_dist :
  cover property (@(posedge clk) disable iff (!rst_n) decoded && (state_q == S_DIST_SEC));

  // ==========================================================================
  // Length 258
  // ==========================================================================

  // The low five bits of a length symbol are those of its code number
  cc_len258_code285 :
  cover property (@(posedge clk) disable iff (!rst_n) length && (res_sym[4:0] == 5'd29));

  cc_len258_code284 :
  cover property (@(posedge clk) disable iff (!rst_n)
    length && (res_sym[4:0] == 5'd28) && (length_extra == 5'd31));

  // ==========================================================================
  // Design review cases
  // ==========================================================================

  df04_literal_each_cycle :
  cover property (@(posedge clk) disable iff (!rst_n) literal ##1 literal);

  df04_match_in_two_cycles :
  cover property (@(posedge clk) disable iff (!rst_n)
    (decoded && (state_q == S_LL) && (entry_kind == K_LEN)) ##1
    (decoded && (state_q == S_DIST)));

endmodule
