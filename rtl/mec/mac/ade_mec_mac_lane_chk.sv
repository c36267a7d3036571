// ============================================================================
// ade_mec_mac_lane_chk.sv : GHASH lane context assertions
// ============================================================================

// The reset that disables the assertions is the design's asynchronous reset
/* verilator lint_off SYNCASYNCNET */

module ade_mec_mac_lane_chk
  import ade_mec_pkg::*;
#(
    parameter int NODE_CTXS = WALKS,
    parameter int CTXS      = REQ_DEPTH + NODE_CTXS
) (
    input logic clk,
    input logic rst_n,

    input logic                   clear,
    input logic                   block_valid,
    // Only the context and beat of a block are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input ctx_block_t             block,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                   pad_valid,
    input logic       [CTX_W-1:0] pad_ctx,
    input logic                   data_tag_valid,
    input logic                   node_tag_valid,

    // Internal
    input logic                              op_valid_q,
    input logic                              part_valid_q,
    input logic                              prod_valid_q,
    input logic [ CTX_W-1:0]                 prod_ctx_q,
    input logic [BEAT_W-1:0]                 prod_beat_q,
    input logic [  CTXS-1:0][     BLK_W-1:0] acc_q,
    input logic [  CTXS-1:0][LINE_BEATS-1:0] beats_q,
    input logic [  CTXS-1:0]                 pad_q,
    input logic [  CTXS-1:0]                 done,
    input logic [  CTXS-1:0]                 pick
);

  // A finished context leaves within this many cycles, since at most one
  // context finishes per four blocks.
  localparam int DONE_WAIT_MAX = 2 * CTXS;

  function automatic int unsigned ctx_index(logic [CTX_W-1:0] ctx);
    if (ctx[TAG_W]) return REQ_DEPTH + 32'(ctx[TAG_W-1:0]);
    return 32'(ctx[TAG_W-1:0]);
  endfunction

  // ==========================================================================
  // Inputs
  // ==========================================================================

  a_block_ctx :
  assert property (@(posedge clk) disable iff (!rst_n)
    block_valid && block.ctx[TAG_W] |-> 32'(block.ctx[TAG_W-1:0]) < NODE_CTXS);

  a_pad_ctx :
  assert property (@(posedge clk) disable iff (!rst_n)
    pad_valid && pad_ctx[TAG_W] |-> 32'(pad_ctx[TAG_W-1:0]) < NODE_CTXS);

  // ==========================================================================
  // Contexts
  // ==========================================================================

  // Every beat and the pad arrive once per use of a context, and never into
  // a finished context that has not left.
  a_one_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
    prod_valid_q && !clear |-> !beats_q[ctx_index(
      prod_ctx_q
  )][prod_beat_q] && !done[ctx_index(
      prod_ctx_q
  )]);

  a_one_pad :
  assert property (@(posedge clk) disable iff (!rst_n) pad_valid && !clear |-> !pad_q[ctx_index(
      pad_ctx
  )]);

  a_pick_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(pick) && (pick & ~done) == '0);

  a_one_tag :
  assert property (@(posedge clk) disable iff (!rst_n) !(data_tag_valid && node_tag_valid));

  for (genvar index = 0; index < CTXS; index++) begin : g_ctx
    logic [7:0] wait_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wait_q <= '0;
      end else if (!done[index] || pick[index]) begin
        wait_q <= '0;
      end else if (wait_q != '1) begin
        wait_q <= wait_q + 8'd1;
      end
    end

    a_done_leaves :
    assert property (@(posedge clk) disable iff (!rst_n) wait_q < 8'(DONE_WAIT_MAX));

    a_empty_acc :
    assert property (@(posedge clk) disable iff (!rst_n)
      beats_q[index] == '0 && !pad_q[index] |-> acc_q[index] == '0);
  end

  // ==========================================================================
  // Clear
  // ==========================================================================

  a_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
    clear ##1 clear |-> acc_q == '0 && beats_q == '0 && pad_q == '0 && !op_valid_q &&
      !part_valid_q && !prod_valid_q && !data_tag_valid && !node_tag_valid);

endmodule

bind ade_mec_mac_lane ade_mec_mac_lane_chk #(.NODE_CTXS(NODE_CTXS)) u_chk (.*);
