// ============================================================================
// ade_aes_rkey.sv : round-key cache and read register
// ============================================================================

module ade_aes_rkey
  import ade_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic             zeroize_valid,
    input logic [CTX_W-1:0] zeroize_ctx,

    // Write port
    input logic             wr_en,
    input logic [CTX_W-1:0] wr_ctx,
    input logic [BLK_W-1:0] wr_key,

    // Read for the block two stages ahead of this round
    input logic             ahead_valid,
    input logic [CTX_W-1:0] ahead_ctx,

    // Read of an entry that was just cleared
    input logic             flush_valid,
    input logic [CTX_W-1:0] flush_ctx,

    output logic [BLK_W-1:0] round_key
);

  logic             rd_en;
  logic [CTX_W-1:0] rd_ctx;
  logic [BLK_W-1:0] rd_key;
  logic             ahead_take;
  logic             read_valid_q;
  logic [CTX_W-1:0] read_ctx_q;
  logic             read_take;

  // ==========================================================================
  // Cache
  // ==========================================================================

  // An idle read port re-reads an entry cleared in the cycle before, so the
  // macro's output latch never keeps a zeroized key.
  assign rd_en  = ahead_valid || flush_valid;
  assign rd_ctx = ahead_valid ? ahead_ctx : flush_ctx;

  ade_ram_1r1w #(
      .WIDTH(BLK_W),
      .DEPTH(NUM_CTX)
  ) u_ram (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_ctx),
      .wr_data(wr_key),
      .rd_en  (rd_en),
      .rd_addr(rd_ctx),
      .rd_data(rd_key)
  );

  // ==========================================================================
  // Read register
  // ==========================================================================

  assign ahead_take = ahead_valid && !(zeroize_valid && ahead_ctx == zeroize_ctx);
  assign read_take  = read_valid_q && !(zeroize_valid && read_ctx_q == zeroize_ctx);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
      read_ctx_q   <= '0;
      round_key    <= '0;
    end else begin
      read_valid_q <= ahead_take;
      read_ctx_q   <= ahead_take ? ahead_ctx : '0;
      round_key    <= read_take ? rd_key : '0;
    end
  end

endmodule
