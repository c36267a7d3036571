// ============================================================================
// ade_ghash_lanes.sv : lane sets, tag masks and tags of one stream
// ============================================================================

module ade_ghash_lanes
  import ade_pkg::*;
#(
    parameter int LANES  = GHASH_LANES,
    parameter int LANE_W = (LANES > 1) ? $clog2(LANES) : 1
) (
    input logic clk,
    input logic rst_n,

    input logic             zeroize_valid,
    input logic [CTX_W-1:0] zeroize_ctx,

    // Block leaving the AES core
    input  logic              arr_valid,
    input  logic              arr_mask,
    input  logic              arr_hashed,
    input  logic              arr_kill,
    input  logic [ CTX_W-1:0] arr_ctx,
    input  logic [ BLK_W-1:0] arr_mask_value,
    output logic              arr_set,
    output logic [LANE_W-1:0] arr_lane,

    // Accumulator read for the input XOR
    input  logic              rd_set,
    input  logic [LANE_W-1:0] rd_lane,
    output logic [ BLK_W-1:0] rd_acc,

    // Product write
    input logic              wr_valid,
    input logic              wr_kill,
    input logic              wr_set,
    input logic [LANE_W-1:0] wr_lane,
    input logic [ BLK_W-1:0] wr_product,

    // Tag of a finished record
    input  logic             fin_valid,
    input  logic             fin_set,
    output logic             tag_valid,
    output logic             tag_kill,
    output logic [BLK_W-1:0] tag_value
);

  localparam int SETS = 2;

  logic              cur_set_q;
  logic [LANE_W-1:0] lane_q;
  logic              set_busy_q   [SETS];
  logic              set_kill_q   [SETS];
  logic [ CTX_W-1:0] set_ctx_q    [SETS];
  logic [ BLK_W-1:0] set_mask_q   [SETS];
  logic [ BLK_W-1:0] acc_q        [SETS] [LANES];

  // ==========================================================================
  // Lane choice
  // ==========================================================================

  // A mask block opens the other lane set. Hashed blocks then take the lanes
  // of their set in turn, the first one lane 0.
  logic              arr_kill_now;
  logic [LANE_W-1:0] lane_next;

  assign arr_kill_now = arr_kill || (zeroize_valid && arr_ctx == zeroize_ctx);
  assign arr_set = arr_mask ? !cur_set_q : cur_set_q;
  assign arr_lane = arr_mask ? '0 : lane_q;
  assign lane_next = (32'(arr_lane) == LANES - 1) ? '0 : arr_lane + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_set_q <= 1'b0;
      lane_q    <= '0;
    end else if (arr_valid) begin
      cur_set_q <= arr_set;
      if (arr_mask) lane_q <= arr_hashed ? lane_next : '0;
      else if (arr_hashed) lane_q <= lane_next;
    end
  end

  // ==========================================================================
  // Lane sets
  // ==========================================================================

  for (genvar set = 0; set < SETS; set++) begin : g_set
    logic open_set;
    logic kill_set;
    logic finish_set;

    // Priority: a new record, the finish of the old one, then a kill
    assign open_set = arr_valid && arr_mask && arr_set == 1'(set);
    assign kill_set = set_busy_q[set] && (
        (zeroize_valid && set_ctx_q[set] == zeroize_ctx) ||
        (arr_valid && !arr_mask && arr_set == 1'(set) && arr_kill_now));
    assign finish_set = fin_valid && fin_set == 1'(set);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        set_busy_q[set] <= 1'b0;
        set_kill_q[set] <= 1'b0;
        set_ctx_q[set]  <= '0;
        set_mask_q[set] <= '0;
      end else if (open_set) begin
        set_busy_q[set] <= 1'b1;
        set_kill_q[set] <= arr_kill_now;
        set_ctx_q[set]  <= arr_ctx;
        set_mask_q[set] <= arr_kill_now ? '0 : arr_mask_value;
      end else if (finish_set) begin
        set_busy_q[set] <= 1'b0;
        set_kill_q[set] <= 1'b0;
        set_ctx_q[set]  <= '0;
        set_mask_q[set] <= '0;
      end else if (kill_set) begin
        set_kill_q[set] <= 1'b1;
        set_mask_q[set] <= '0;
      end
    end

    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      logic write_lane;

      assign write_lane = wr_valid && wr_set == 1'(set) && wr_lane == LANE_W'(lane);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          acc_q[set][lane] <= '0;
        end else if (open_set || kill_set || finish_set) begin
          acc_q[set][lane] <= '0;
        end else if (write_lane) begin
          acc_q[set][lane] <= (wr_kill || set_kill_q[set]) ? '0 : wr_product;
        end
      end
    end
  end

  // ==========================================================================
  // Accumulator read
  // ==========================================================================

  assign rd_acc = acc_q[rd_set][rd_lane];

  // ==========================================================================
  // Tag
  // ==========================================================================

  logic             fin_kill;
  logic [BLK_W-1:0] fin_sum;

  assign fin_kill = set_kill_q[fin_set] || (zeroize_valid && set_ctx_q[fin_set] == zeroize_ctx);

  always_comb begin
    fin_sum = set_mask_q[fin_set];
    for (int lane = 0; lane < LANES; lane++) fin_sum ^= acc_q[fin_set][lane];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_valid <= 1'b0;
      tag_kill  <= 1'b0;
      tag_value <= '0;
    end else begin
      tag_valid <= fin_valid;
      tag_kill  <= fin_valid && fin_kill;
      tag_value <= (fin_valid && !fin_kill) ? fin_sum : '0;
    end
  end

endmodule
