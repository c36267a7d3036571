// ============================================================================
// ade_dfl_match_hist.sv : history ring of four word banks
// ============================================================================

module ade_dfl_match_hist
  import ade_dfl_pkg::*;
  import ade_dfl_match_pkg::*;
(
    input logic clk,

    input logic                   ring_wr_en,
    input logic [RING_WORD_W-1:0] ring_wr_word,
    input logic [           63:0] ring_wr_data,

    // Parser read, 32 bytes as a ring of the four banks
    input  logic                          parse_rd_en,
    input  logic [  3:0][RING_BANK_W-1:0] parse_rd_bank_addr,
    output logic [255:0]                  parse_rd_data
);

  localparam int BANK_DEPTH = DEF_WINDOW / 32;

  for (genvar bank = 0; bank < 4; bank++) begin : g_bank

    logic bank_wr_en;

    assign bank_wr_en = ring_wr_en && (ring_wr_word[1:0] == 2'(bank));

    ade_ram_1r1w #(
        .WIDTH(64),
        .DEPTH(BANK_DEPTH)
    ) u_bank_ram (
        .clk    (clk),
        .wr_en  (bank_wr_en),
        .wr_addr(ring_wr_word[RING_WORD_W-1:2]),
        .wr_data(ring_wr_data),
        .rd_en  (parse_rd_en),
        .rd_addr(parse_rd_bank_addr[bank]),
        .rd_data(parse_rd_data[64*bank+:64])
    );

  end

endmodule
