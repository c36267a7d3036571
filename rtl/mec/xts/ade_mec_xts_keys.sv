// ============================================================================
// ade_mec_xts_keys.sv : round keys of K1, K2 and KM in flops
// ============================================================================

module ade_mec_xts_keys
  import ade_mec_pkg::*;
#(
    parameter int RK_COUNT = 15
) (
    input logic clk,
    input logic rst_n,

    input logic clear,

    input logic      rk_write_valid,
    input rk_write_t rk_write,

    output logic [RK_COUNT-1:0][BLK_W-1:0] k1_keys,
    output logic [RK_COUNT-1:0][BLK_W-1:0] k2_keys,
    output logic [RK_COUNT-1:0][BLK_W-1:0] km_keys
);

  logic take;

  // A key write during a clear is dropped
  assign take = rk_write_valid && !clear;

  for (genvar round = 0; round < RK_COUNT; round++) begin : g_round
    logic write_round;
    logic write_k1;
    logic write_k2;
    logic write_km;

    assign write_round = take && rk_write.round == 4'(round);
    assign write_k1    = write_round && rk_write.sel == RK_K1;
    assign write_k2    = write_round && rk_write.sel == RK_K2;
    assign write_km    = write_round && rk_write.sel == RK_KM;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        k1_keys[round] <= '0;
      end else if (clear || write_k1) begin
        k1_keys[round] <= clear ? '0 : rk_write.key;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        k2_keys[round] <= '0;
      end else if (clear || write_k2) begin
        k2_keys[round] <= clear ? '0 : rk_write.key;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        km_keys[round] <= '0;
      end else if (clear || write_km) begin
        km_keys[round] <= clear ? '0 : rk_write.key;
      end
    end
  end

endmodule
