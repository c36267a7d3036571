// ============================================================================
// ade_slot_clear.sv : post-reset sweep and zeroize clear of key slots
// ============================================================================

module ade_slot_clear
  import ade_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic             zeroize_valid,
    input logic [CTX_W-1:0] zeroize_ctx,

    // Zeroize delayed by one cycle
    output logic             zero_wr_q,
    output logic [CTX_W-1:0] zero_ctx_q,

    // Slot write of zero, by zeroize or by the sweep
    output logic             clear_wr,
    output logic [CTX_W-1:0] clear_ctx,

    // Read of the cleared slot one cycle later, to flush RAM output latches
    output logic             flush_valid_q,
    output logic [CTX_W-1:0] flush_ctx_q,

    output logic sweep_done_q
);

  logic             sweep_active_q;
  logic [CTX_W-1:0] sweep_ctx_q;
  logic             sweep_step;

  // ==========================================================================
  // Zeroize write
  // ==========================================================================

  assign clear_wr   = zero_wr_q || sweep_active_q;
  assign clear_ctx  = zero_wr_q ? zero_ctx_q : sweep_ctx_q;
  assign sweep_step = sweep_active_q && !zero_wr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zero_wr_q  <= 1'b0;
      zero_ctx_q <= '0;
    end else begin
      zero_wr_q  <= zeroize_valid;
      zero_ctx_q <= zeroize_valid ? zeroize_ctx : '0;
    end
  end

  // ==========================================================================
  // Post-reset sweep
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_active_q <= 1'b1;
      sweep_done_q   <= 1'b0;
      sweep_ctx_q    <= '0;
    end else begin
      if (sweep_step) begin
        sweep_ctx_q <= sweep_ctx_q + 1'b1;
        if (sweep_ctx_q == CTX_W'(NUM_CTX - 1)) sweep_active_q <= 1'b0;
      end
      // Done one cycle after the last write, once its flush read is issued
      if (!sweep_active_q) sweep_done_q <= 1'b1;
    end
  end

  // ==========================================================================
  // Flush read
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_valid_q <= 1'b0;
      flush_ctx_q   <= '0;
    end else begin
      flush_valid_q <= clear_wr;
      flush_ctx_q   <= clear_wr ? clear_ctx : '0;
    end
  end

endmodule
