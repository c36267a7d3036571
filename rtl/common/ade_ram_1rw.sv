// ============================================================================
// ade_ram_1rw.sv : single-port RAM, flops or macro tiles
// ============================================================================

module ade_ram_1rw #(
    parameter int WIDTH  = 32,
    parameter int DEPTH  = 64,
    parameter int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic clk,

    input  logic              en,
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wr_data,
    output logic [ WIDTH-1:0] rd_data
);

  // ==========================================================================
  // Macro shapes
  // ==========================================================================

  // Areas are the LEF outlines in units of 0.01 um2. The cheapest tiling wins,
  // and the larger tile wins a tie.
  localparam int FLOP_BITS_MAX = 4096;
  localparam int SHAPE_COUNT = 4;

  function automatic int shape_width(int shape);
    case (shape)
      0:       return 256;  // fakeram7_256x256
      1:       return 64;  // fakeram7_128x64
      2:       return 32;  // fakeram7_256x32
      default: return 39;  // fakeram7_2048x39
    endcase
  endfunction

  function automatic int shape_depth(int shape);
    case (shape)
      0:       return 256;
      1:       return 128;
      2:       return 256;
      default: return 2048;
    endcase
  endfunction

  function automatic int shape_area(int shape);
    case (shape)
      0:       return 279300;
      1:       return 36115;
      2:       return 35112;
      default: return 338698;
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
    $error("ade_ram_1rw needs DEPTH >= 2");
  end

  if (WIDTH * DEPTH <= FLOP_BITS_MAX) begin : g_flops

    logic [WIDTH-1:0] mem_q     [DEPTH];
    logic [WIDTH-1:0] rd_data_q;

    always_ff @(posedge clk) begin
      if (en && wr_en) mem_q[addr] <= wr_data;
    end

    always_ff @(posedge clk) begin
      if (en && !wr_en) rd_data_q <= mem_q[addr];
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
    logic [TILE_AW-1:0] tile_addr;
    logic [  ROW_W-1:0] row;
    logic [  ROW_W-1:0] rd_row_q;
    logic [  PAD_W-1:0] row_data    [2**ROW_W];

    assign wr_data_pad = PAD_W'(wr_data);

    // Address split
    if (ADDR_W > TILE_AW) begin : g_split
      assign tile_addr = addr[TILE_AW-1:0];
      assign row       = ROW_W'(addr[ADDR_W-1:TILE_AW]);
    end else begin : g_single
      assign tile_addr = TILE_AW'(addr);
      assign row       = '0;
    end

    // Read bank select
    always_ff @(posedge clk) begin
      if (en && !wr_en) rd_row_q <= row;
    end

    assign rd_data = WIDTH'(row_data[rd_row_q]);

    // Unused rows of the select read zero
    for (genvar spare = ROWS; spare < 2 ** ROW_W; spare++) begin : g_spare
      assign row_data[spare] = '0;
    end

    // Tile array
    for (genvar row_index = 0; row_index < ROWS; row_index++) begin : g_row

      logic tile_en;

      assign tile_en = en && (row == ROW_W'(unsigned'(row_index)));

      for (genvar col = 0; col < COLS; col++) begin : g_col

        logic [TILE_W-1:0] tile_wr_data;
        logic [TILE_W-1:0] tile_rd_data;

        assign tile_wr_data                            = wr_data_pad[col*TILE_W+:TILE_W];
        assign row_data[row_index][col*TILE_W+:TILE_W] = tile_rd_data;

        if (SHAPE == 0) begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk),
              .rd_out (tile_rd_data),
              .we_in  (wr_en),
              .ce_in  (tile_en),
              .addr_in(tile_addr),
              .wd_in  (tile_wr_data)
          );
        end else if (SHAPE == 1) begin : g_128x64
          fakeram7_128x64 u_macro (
              .clk    (clk),
              .rd_out (tile_rd_data),
              .we_in  (wr_en),
              .ce_in  (tile_en),
              .addr_in(tile_addr),
              .wd_in  (tile_wr_data)
          );
        end else if (SHAPE == 2) begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk    (clk),
              .rd_out (tile_rd_data),
              .we_in  (wr_en),
              .ce_in  (tile_en),
              .addr_in(tile_addr),
              .wd_in  (tile_wr_data)
          );
        end else begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk),
              .rd_out (tile_rd_data),
              .we_in  (wr_en),
              .ce_in  (tile_en),
              .addr_in(tile_addr),
              .wd_in  (tile_wr_data)
          );
        end

      end

    end

  end

endmodule
