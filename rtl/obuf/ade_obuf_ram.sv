// ============================================================================
// ade_obuf_ram.sv : open buffer RAM with post-reset clear
// ============================================================================

module ade_obuf_ram #(
    parameter int WIDTH  = 128,
    parameter int DEPTH  = 1024,
    parameter int ADDR_W = $clog2(DEPTH)
) (
    input logic clk,
    input logic rst_n,

    input  logic              en,
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wr_data,
    output logic [ WIDTH-1:0] rd_data,

    output logic clear_done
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

  if (WIDTH * DEPTH <= FLOP_BITS_MAX) begin : g_bad_size

    $error("ade_obuf_ram needs more than %0d bits", FLOP_BITS_MAX);

  end else begin : g_macros

    localparam int SHAPE = pick_shape();
    localparam int TILE_W = shape_width(SHAPE);
    localparam int TILE_D = shape_depth(SHAPE);
    localparam int TILE_AW = $clog2(TILE_D);
    localparam int COLS = (WIDTH + TILE_W - 1) / TILE_W;
    localparam int ROWS = (DEPTH + TILE_D - 1) / TILE_D;
    localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int PAD_W = COLS * TILE_W;
    localparam int CLEAR_WORDS = (DEPTH < TILE_D) ? DEPTH : TILE_D;

    logic [  PAD_W-1:0] wr_data_pad;
    logic [TILE_AW-1:0] tile_addr;
    logic [  ROW_W-1:0] row;
    logic [  ROW_W-1:0] rd_row_q;
    logic [  PAD_W-1:0] row_data     [2**ROW_W];

    // Clear sequencer
    logic               clear_q;
    logic [TILE_AW-1:0] clear_addr_q;

    // Every row is written at once, so the clear takes one tile depth
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        clear_q      <= 1'b1;
        clear_addr_q <= '0;
      end else if (clear_q) begin
        if (clear_addr_q == TILE_AW'(CLEAR_WORDS - 1)) clear_q <= 1'b0;
        clear_addr_q <= clear_addr_q + TILE_AW'(1);
      end
    end

    assign clear_done  = !clear_q;
    assign wr_data_pad = PAD_W'(wr_data);

    // Address split
    if (ADDR_W > TILE_AW) begin : g_split
      assign tile_addr = clear_q ? clear_addr_q : addr[TILE_AW-1:0];
      assign row       = ROW_W'(addr[ADDR_W-1:TILE_AW]);
    end else begin : g_single
      assign tile_addr = clear_q ? clear_addr_q : TILE_AW'(addr);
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
      logic tile_wr_en;

      assign tile_en    = clear_q || (en && (row == ROW_W'(unsigned'(row_index))));
      assign tile_wr_en = clear_q || wr_en;

      for (genvar col = 0; col < COLS; col++) begin : g_col

        logic [TILE_W-1:0] tile_wr_data;
        logic [TILE_W-1:0] tile_rd_data;

        assign tile_wr_data = clear_q ? '0 : wr_data_pad[col*TILE_W+:TILE_W];
        assign row_data[row_index][col*TILE_W+:TILE_W] = tile_rd_data;

        if (SHAPE == 0) begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk),
              .rd_out (tile_rd_data),
              .we_in  (tile_wr_en),
              .ce_in  (tile_en),
              .addr_in(tile_addr),
              .wd_in  (tile_wr_data)
          );
        end else if (SHAPE == 1) begin : g_128x64
          fakeram7_128x64 u_macro (
              .clk    (clk),
              .rd_out (tile_rd_data),
              .we_in  (tile_wr_en),
              .ce_in  (tile_en),
              .addr_in(tile_addr),
              .wd_in  (tile_wr_data)
          );
        end else if (SHAPE == 2) begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk    (clk),
              .rd_out (tile_rd_data),
              .we_in  (tile_wr_en),
              .ce_in  (tile_en),
              .addr_in(tile_addr),
              .wd_in  (tile_wr_data)
          );
        end else begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk),
              .rd_out (tile_rd_data),
              .we_in  (tile_wr_en),
              .ce_in  (tile_en),
              .addr_in(tile_addr),
              .wd_in  (tile_wr_data)
          );
        end

      end

    end

  end

endmodule
