// ============================================================================
// ade_ram_1r1w.sv : one-read one-write RAM, flops or macro tiles
// ============================================================================

module ade_ram_1r1w #(
    parameter int WIDTH  = 32,
    parameter int DEPTH  = 64,
    parameter int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic clk,

    input logic              wr_en,
    input logic [ADDR_W-1:0] wr_addr,
    input logic [ WIDTH-1:0] wr_data,

    input  logic              rd_en,
    input  logic [ADDR_W-1:0] rd_addr,
    output logic [ WIDTH-1:0] rd_data
);

  // ==========================================================================
  // Macro shapes
  // ==========================================================================

  // Areas are the LEF outlines in units of 0.01 um2. The cheapest tiling wins,
  // and the larger tile wins a tie. The 128x64 register file is not offered:
  // its signal pins sit 0.024 um from its M4 power rails, below the M4
  // end-of-line spacing, and the router can not reach them without violations.
  localparam int FLOP_BITS_MAX = 4096;
  localparam int SHAPE_COUNT = 2;

  function automatic int shape_width(int shape);
    case (shape)
      0:       return 64;  // fakeregfile_64x64
      default: return 46;  // fakeregfile_32x46
    endcase
  endfunction

  function automatic int shape_depth(int shape);
    case (shape)
      0:       return 64;
      default: return 32;
    endcase
  endfunction

  function automatic int shape_area(int shape);
    case (shape)
      0:       return 23408;
      default: return 10214;
    endcase
  endfunction

  function automatic int shape_tiles(int shape);
    return ((WIDTH + shape_width(shape) - 1) / shape_width(shape)) *
        ((DEPTH + shape_depth(shape) - 1) / shape_depth(shape));
  endfunction

  function automatic int pick_shape();
    int best;
    best = 0;
    for (int shape = 1; shape < SHAPE_COUNT; shape++) begin
      if (shape_tiles(shape) * shape_area(shape) < shape_tiles(best) * shape_area(best)) begin
        best = shape;
      end
    end
    return best;
  endfunction

  // ==========================================================================
  // Storage
  // ==========================================================================

  if (DEPTH < 2) begin : g_bad_depth
    $error("ade_ram_1r1w needs DEPTH >= 2");
  end

  if (WIDTH * DEPTH <= FLOP_BITS_MAX) begin : g_flops

    logic [WIDTH-1:0] mem_q     [DEPTH];
    logic [WIDTH-1:0] rd_data_q;

    always_ff @(posedge clk) begin
      if (wr_en) mem_q[wr_addr] <= wr_data;
    end

    always_ff @(posedge clk) begin
      if (rd_en) rd_data_q <= mem_q[rd_addr];
    end

    assign rd_data = rd_data_q;

  end else begin : g_macros

    localparam int SHAPE = pick_shape();
    localparam int TILE_W = shape_width(SHAPE);
    localparam int TILE_D = shape_depth(SHAPE);
    localparam int TILE_AW = $clog2(TILE_D);
    localparam int COLS = (WIDTH + TILE_W - 1) / TILE_W;
    localparam int ROWS = (DEPTH + TILE_D - 1) / TILE_D;
    localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int PAD_W = COLS * TILE_W;

    logic [  PAD_W-1:0] wr_data_pad;
    logic [TILE_AW-1:0] wr_tile_addr;
    logic [TILE_AW-1:0] rd_tile_addr;
    logic [  ROW_W-1:0] wr_row;
    logic [  ROW_W-1:0] rd_row;
    logic [  ROW_W-1:0] rd_row_q;
    logic [  PAD_W-1:0] row_data     [2**ROW_W];

    assign wr_data_pad = PAD_W'(wr_data);

    // Address split
    if (ADDR_W > TILE_AW) begin : g_split
      assign wr_tile_addr = wr_addr[TILE_AW-1:0];
      assign rd_tile_addr = rd_addr[TILE_AW-1:0];
      assign wr_row       = ROW_W'(wr_addr[ADDR_W-1:TILE_AW]);
      assign rd_row       = ROW_W'(rd_addr[ADDR_W-1:TILE_AW]);
    end else begin : g_single
      assign wr_tile_addr = TILE_AW'(wr_addr);
      assign rd_tile_addr = TILE_AW'(rd_addr);
      assign wr_row       = '0;
      assign rd_row       = '0;
    end

    // Read bank select
    always_ff @(posedge clk) begin
      if (rd_en) rd_row_q <= rd_row;
    end

    assign rd_data = WIDTH'(row_data[rd_row_q]);

    // Unused rows of the select read zero
    for (genvar spare = ROWS; spare < 2 ** ROW_W; spare++) begin : g_spare
      assign row_data[spare] = '0;
    end

    // Tile array
    for (genvar row = 0; row < ROWS; row++) begin : g_row

      logic tile_wr_en;
      logic tile_rd_en;

      assign tile_wr_en = wr_en && (wr_row == ROW_W'(unsigned'(row)));
      assign tile_rd_en = rd_en && (rd_row == ROW_W'(unsigned'(row)));

      for (genvar col = 0; col < COLS; col++) begin : g_col

        logic [TILE_W-1:0] tile_wr_data;
        logic [TILE_W-1:0] tile_rd_data;

        assign tile_wr_data                      = wr_data_pad[col*TILE_W+:TILE_W];
        assign row_data[row][col*TILE_W+:TILE_W] = tile_rd_data;

        if (SHAPE == 0) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .rdata_out(tile_rd_data),
              .wen_in   (tile_wr_en),
              .ren_in   (tile_rd_en),
              .raddr_in (rd_tile_addr),
              .waddr_in (wr_tile_addr),
              .wdata_in (tile_wr_data),
              .wmask_in ({TILE_W{1'b1}})
          );
        end else begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .rdata_out(tile_rd_data),
              .wen_in   (tile_wr_en),
              .ren_in   (tile_rd_en),
              .raddr_in (rd_tile_addr),
              .waddr_in (wr_tile_addr),
              .wdata_in (tile_wr_data),
              .wmask_in ({TILE_W{1'b1}})
          );
        end

      end

    end

  end

endmodule
