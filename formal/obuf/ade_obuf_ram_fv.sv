// ============================================================================
// ade_obuf_ram_fv.sv : open buffer RAM clear proof wrapper
// ============================================================================

module ade_obuf_ram_fv #(
    parameter int WIDTH       = 32,
    parameter int DEPTH       = 512,
    parameter int TILE_W      = 32,
    parameter int TILE_D      = 256,
    parameter int CLEAR_WORDS = 256
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     en,
    input logic                     wr_en,
    input logic [$clog2(DEPTH)-1:0] addr,
    input logic [        WIDTH-1:0] wr_data
);

  localparam int ADDR_W = $clog2(DEPTH);
  localparam int TILE_AW = $clog2(TILE_D);
  localparam int COLS = (WIDTH + TILE_W - 1) / TILE_W;
  localparam int COUNT_W = $clog2(CLEAR_WORDS + 2);

  logic [WIDTH-1:0] rd_data;
  logic             clear_done;

  ade_obuf_ram #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk       (clk),
      .rst_n     (rst_n),
      .en        (en),
      .wr_en     (wr_en),
      .addr      (addr),
      .wr_data   (wr_data),
      .rd_data   (rd_data),
      .clear_done(clear_done)
  );

  // ==========================================================================
  // Reset and port use
  // ==========================================================================

  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_n);
    else assume (rst_n);
    if (!clear_done) assume (!en);
  end

  // ==========================================================================
  // One word
  // ==========================================================================

  // Any word, fixed for the whole trace
  logic [ADDR_W-1:0] watch_addr;

  always_ff @(posedge clk) watch_addr <= watch_addr;

  logic               written_q;
  logic               read_q;
  logic [COUNT_W-1:0] cycles_q;
  logic [TILE_AW-1:0] watch_tile_addr;
  logic [ADDR_W-1:0]  watch_row;

  assign watch_tile_addr = TILE_AW'(watch_addr);
  assign watch_row       = ADDR_W'(32'(watch_addr) >> TILE_AW);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q <= 1'b0;
      read_q    <= 1'b0;
      cycles_q  <= '0;
    end else begin
      if (en && wr_en && (addr == watch_addr)) written_q <= 1'b1;
      read_q <= en && !wr_en && (addr == watch_addr);
      if (cycles_q <= COUNT_W'(CLEAR_WORDS)) cycles_q <= cycles_q + COUNT_W'(1);
    end
  end

  // Tiles of 256x32 in two rows, or of 128x64 in one
  logic [COLS*TILE_W-1:0] watch_word;

  for (genvar col = 0; col < COLS; col++) begin : g_col
    if (TILE_D == 256) begin : g_256x32
      assign watch_word[col*TILE_W+:TILE_W] = (watch_row == '0)
          ? u_ram.g_macros.g_row[0].g_col[col].g_256x32.u_macro.mem_q[watch_tile_addr]
          : u_ram.g_macros.g_row[1].g_col[col].g_256x32.u_macro.mem_q[watch_tile_addr];
    end else begin : g_128x64
      assign watch_word[col*TILE_W+:TILE_W] =
          u_ram.g_macros.g_row[0].g_col[col].g_128x64.u_macro.mem_q[watch_tile_addr];
    end
  end

  // ==========================================================================
  // Clear
  // ==========================================================================

  logic [TILE_AW-1:0] clear_addr;
  logic               passed;

  assign clear_addr = u_ram.g_macros.clear_addr_q;
  assign passed     = !written_q && (clear_done || (watch_tile_addr < clear_addr));

  // The clear ends after CLEAR_WORDS cycles, and a word is zero from the
  // cycle the clear has passed it until it is written
  always_comb begin
    if (rst_n) begin
      assert (clear_done == (cycles_q >= COUNT_W'(CLEAR_WORDS)));
      assert (cycles_q <= COUNT_W'(CLEAR_WORDS + 1));
      assert (clear_addr == TILE_AW'((cycles_q < COUNT_W'(CLEAR_WORDS)) ? cycles_q : COUNT_W'(CLEAR_WORDS)));
      if (passed) assert (watch_word == '0);
    end
  end

  a_read_zero :
  assert property (@(posedge clk) disable iff (!rst_n) !(read_q && !written_q) || (rd_data == '0));

endmodule
