// ============================================================================
// ade_latch_chk.sv : zeroize flush of RAM output latches
// ============================================================================

module ade_latch_chk
  import ade_pkg::*;
#(
    parameter int PORTS  = 1,
    parameter int DATA_W = 128
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         zeroize_valid,
    input logic [CTX_W-1:0]             zeroize_ctx,
    input logic [PORTS-1:0]             read_en,
    input logic [PORTS-1:0][ CTX_W-1:0] read_ctx,
    input logic [PORTS-1:0][DATA_W-1:0] read_data
);

  // A latch is stale while it holds a word read from an entry at or before
  // the zero write into that entry, because a read in the broadcast cycle or
  // in the cycle of the zero write still returns the old word. The zeroized
  // context is kept for ZEROIZE_CYCLES in a shift register, which simulates
  // faster than a $past of that depth.
  logic                        zap_q;
  logic [CTX_W-1:0]            zap_history_q[ZEROIZE_CYCLES];
  logic [PORTS-1:0]            stale_q;
  logic [PORTS-1:0][CTX_W-1:0] ctx_q;

  function automatic logic doomed(logic [CTX_W-1:0] ctx);
    return (zeroize_valid && zeroize_ctx == ctx) || (zap_q && zap_history_q[0] == ctx);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zap_q   <= 1'b0;
      stale_q <= '0;
      ctx_q   <= '0;
      for (int i = 0; i < ZEROIZE_CYCLES; i++) zap_history_q[i] <= '0;
    end else begin
      zap_q            <= zeroize_valid;
      zap_history_q[0] <= zeroize_ctx;
      for (int i = 1; i < ZEROIZE_CYCLES; i++) zap_history_q[i] <= zap_history_q[i-1];
      for (int port = 0; port < PORTS; port++) begin
        if (read_en[port]) begin
          ctx_q[port]   <= read_ctx[port];
          stale_q[port] <= doomed(read_ctx[port]);
        end else if (zeroize_valid && ctx_q[port] == zeroize_ctx) begin
          stale_q[port] <= 1'b1;
        end
      end
    end
  end

  // Within ZEROIZE_CYCLES of the broadcast no latch holds a word of the
  // zeroized entry that was read before its zero write
  for (genvar port = 0; port < PORTS; port++) begin : g_latch
    a_latch_flushed :
    assert property (@(posedge clk) disable iff (!rst_n)
        zeroize_valid |-> ##ZEROIZE_CYCLES
        !(stale_q[port] && ctx_q[port] == zap_history_q[ZEROIZE_CYCLES-1] &&
          read_data[port] != '0));
  end

endmodule
