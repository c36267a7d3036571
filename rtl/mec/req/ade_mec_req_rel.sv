// ============================================================================
// ade_mec_req_rel.sv : read response order and release decision
// ============================================================================

module ade_mec_req_rel
  import ade_mec_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic failmode,
    input logic zeroize,

    // Accepted AR
    input logic                  ar_take,
    input logic      [TAG_W-1:0] ar_tag,
    input host_req_t             ar,

    // Table view
    input logic      [REQ_DEPTH-1:0] rel_ready,
    input logic      [REQ_DEPTH-1:0] rel_fail,
    input logic      [REQ_DEPTH-1:0] rel_zero,
    input err_code_e                 ent_code [REQ_DEPTH],
    input logic      [REQ_DEPTH-1:0] ent_node,
    input logic      [  LEVEL_W-1:0] ent_level[REQ_DEPTH],
    input logic      [   LINE_W-1:0] ent_line [REQ_DEPTH],

    // Released burst
    output logic                   burst_valid,
    input  logic                   burst_ready,
    output logic       [TAG_W-1:0] burst_tag,
    output logic       [ ID_W-1:0] burst_id,
    output logic       [      5:0] burst_offset,
    output logic       [      7:0] burst_len,
    output logic       [      2:0] burst_size,
    output axi_burst_e             burst_type,
    output axi_resp_e              burst_resp,
    output logic                   burst_zero,

    // Error raised with the response
    output logic                    err_valid,
    output err_code_e               err_code,
    output logic                    err_node,
    output logic      [LEVEL_W-1:0] err_level,
    output logic      [ LINE_W-1:0] err_line,
    input  logic                    err_busy
);

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [ID_W-1:0]  id;
    logic [5:0]       offset;
    logic [7:0]       len;
    logic [2:0]       size;
    axi_burst_e       burst;
    host_check_e      check;
  } rorder_t;

  // ==========================================================================
  // Response order
  // ==========================================================================

  rorder_t order_in;
  rorder_t head;
  logic    head_valid;
  logic    release_burst;

  assign order_in = '{
          tag: ar_tag,
          id: ar.id,
          offset: ar.addr[5:0],
          len: ar.len,
          size: ar.size,
          burst: ar.burst,
          check: ar.check
      };

  // One place per entry, so the queue never refuses an AR
  /* verilator lint_off PINCONNECTEMPTY */
  ade_fifo #(
      .WIDTH($bits(rorder_t)),
      .DEPTH(REQ_DEPTH)
  ) u_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ar_take),
      .in_ready (),
      .in_data  (order_in),
      .out_valid(head_valid),
      .out_ready(release_burst),
      .out_data (head),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ==========================================================================
  // Decision
  // ==========================================================================

  // The response of a burst is decided once, at its release. OKAY with data
  // needs the passed compare and the four plaintext beats (rel_ready of an
  // entry that neither failed nor read zero).
  logic      ready;
  logic      raise;
  axi_resp_e resp;
  logic      zero;
  err_code_e code;
  logic      node;

  assign ready = head_valid && rel_ready[head.tag];

  always_comb begin
    resp = RESP_OKAY;
    zero = 1'b1;
    code = ERR_NONE;
    node = 1'b0;
    if (zeroize) begin
      resp = RESP_SLVERR;
    end else if (head.check == HCHK_STATE) begin
      resp = RESP_SLVERR;
    end else if (failmode) begin
      resp = RESP_SLVERR;
    end else if (head.check == HCHK_DECERR) begin
      resp = RESP_DECERR;
    end else if (head.check == HCHK_BURST) begin
      resp = RESP_SLVERR;
    end else if (rel_fail[head.tag]) begin
      resp = RESP_SLVERR;
      code = ent_code[head.tag];
      node = ent_node[head.tag];
    end else begin
      zero = rel_zero[head.tag];
    end
  end

  assign raise         = code != ERR_NONE;
  assign release_burst = ready && burst_ready && !(raise && err_busy);

  assign burst_valid   = ready && !(raise && err_busy);
  assign burst_tag     = head.tag;
  assign burst_id      = head.id;
  assign burst_offset  = head.offset;
  assign burst_len     = head.len;
  assign burst_size    = head.size;
  assign burst_type    = head.burst;
  assign burst_resp    = resp;
  assign burst_zero    = zero;

  assign err_valid     = release_burst && raise;
  assign err_code      = code;
  assign err_node      = node;
  assign err_level     = ent_level[head.tag];
  assign err_line      = ent_line[head.tag];

endmodule
