// ============================================================================
// ade_lz4d_cover.sv : malformed block cover points in the parser
// ============================================================================

module ade_lz4d_cover
  import ade_pkg::*;
  import ade_lz4d_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 step,
    input logic [          2:0] state_q,
    input logic [          2:0] state_d,
    input logic [          3:0] token_lit,
    input logic [         15:0] offset_fast,
    input logic [         15:0] offset_here,
    input logic [REC_LEN_W-1:0] out_plus_lit,
    input logic [REC_LEN_W-1:0] out_q,
    input logic [REC_LEN_W-1:0] rem_q,
    input logic [    POS_W-1:0] lit_end_fast,
    input logic [    POS_W-1:0] stored_pos,
    input logic [          7:0] ext_byte,
    input logic [    ACC_W-1:0] lit_sum,
    input logic [    ACC_W-1:0] match_sum
);

  // Parser states, as encoded in the parser
  localparam logic [2:0] TOKEN = 3'd1;
  localparam logic [2:0] LIT_EXT = 3'd2;
  localparam logic [2:0] OFFSET = 3'd4;
  localparam logic [2:0] MATCH_EXT = 3'd5;
  localparam logic [2:0] DONE = 3'd7;

  localparam logic [ACC_W-1:0] LIMIT = ACC_W'(MAX_REC_BYTES + 1);

  logic stop;
  logic short_token;

  assign stop = step && (state_d == DONE) && (state_q != DONE);
  assign short_token = (state_q == TOKEN) && (token_lit != 4'd15) &&
                       (REC_LEN_W'(token_lit) < rem_q) && (lit_end_fast <= stored_pos);

  cc_lz4_zero_offset :
  cover property (@(posedge clk) disable iff (!rst_n)
    stop && ((short_token && (offset_fast == 16'd0)) ||
             ((state_q == OFFSET) && (offset_here == 16'd0))));

  cc_lz4_offset_before_start :
  cover property (@(posedge clk) disable iff (!rst_n)
    stop && ((short_token && (offset_fast != 16'd0) && (offset_fast > 16'(out_plus_lit))) ||
             ((state_q == OFFSET) && (offset_here != 16'd0) && (offset_here > 16'(out_q)))));

  cc_lz4_literal_past_end :
  cover property (@(posedge clk) disable iff (!rst_n)
    stop && (((state_q == TOKEN) && (token_lit != 4'd15) &&
              ((lit_end_fast > stored_pos) || (REC_LEN_W'(token_lit) > rem_q))) ||
             ((state_q == LIT_EXT) && (ext_byte != 8'hff) && (lit_sum > ACC_W'(rem_q)))));

  cc_lz4_length_chain_saturated :
  cover property (@(posedge clk) disable iff (!rst_n)
    stop && (((state_q == LIT_EXT) && (lit_sum >= LIMIT)) ||
             ((state_q == MATCH_EXT) && (match_sum >= LIMIT))));

  cc_lz4_long_length_chain :
  cover property (@(posedge clk) disable iff (!rst_n)
    (step && ((state_q == LIT_EXT) || (state_q == MATCH_EXT)) && (ext_byte == 8'hff)) [*8]);

endmodule
