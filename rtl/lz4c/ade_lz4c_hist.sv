// ============================================================================
// ade_lz4c_hist.sv : two history buffers of four word banks
// ============================================================================

module ade_lz4c_hist
  import ade_pkg::*;
#(
    parameter int WORD_W = REC_ADDR_W - 3,
    parameter int BANK_W = REC_ADDR_W - 5
) (
    input logic clk,
    input logic rst_n,

    // Record beats
    input logic              hist_wr_en,
    input logic              hist_wr_buf,
    input logic [WORD_W-1:0] hist_wr_word,
    input logic [      63:0] hist_wr_data,

    // Parser read, 32 bytes as a ring of the four banks
    input  logic                     parse_rd_en,
    input  logic                     parse_rd_buf,
    input  logic [  3:0][BANK_W-1:0] parse_rd_bank_addr,
    output logic [255:0]             parse_rd_data,

    // Raw read for the packer
    input  logic                  pack_lz4c_raw_valid,
    input  logic                  pack_lz4c_raw_buf,
    // Word 2j wraps the buffer, so the top bit of j never reaches an address.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [REC_ADDR_W-4:0] pack_lz4c_raw_word,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [     BLK_W-1:0] lz4c_pack_raw_data
);

  localparam int BANK_DEPTH = MAX_REC_BYTES / 32;

  logic [WORD_W-1:0]             raw_low_word;
  logic [       3:0][BANK_W-1:0] raw_bank_addr;
  logic                          parse_buf_q;
  logic                          raw_buf_q;
  logic                          raw_odd_q;
  logic [       1:0][     255:0] buffer_rd_data;
  logic [     255:0]             raw_ring;
  logic [ BLK_W-1:0]             raw_data_q;

  // ==========================================================================
  // Raw read address
  // ==========================================================================

  // Body block j starts at byte 16j - 3, inside words 2j - 1 to 2j + 1.
  assign raw_low_word = {pack_lz4c_raw_word[WORD_W-2:0], 1'b0} - WORD_W'(1);

  always_comb begin
    for (int bank = 0; bank < 4; bank++) begin
      raw_bank_addr[bank] = raw_low_word[WORD_W-1:2] + BANK_W'(raw_low_word[1:0] > 2'(bank));
    end
  end

  // ==========================================================================
  // Banks
  // ==========================================================================

  for (genvar buffer = 0; buffer < 2; buffer++) begin : g_buffer

    logic parse_here;
    logic raw_here;

    assign parse_here = parse_rd_en && (parse_rd_buf == buffer[0]);
    assign raw_here   = pack_lz4c_raw_valid && (pack_lz4c_raw_buf == buffer[0]);

    for (genvar bank = 0; bank < 4; bank++) begin : g_bank

      logic              bank_wr_en;
      logic              bank_rd_en;
      logic [BANK_W-1:0] bank_rd_addr;

      assign bank_wr_en   = hist_wr_en && (hist_wr_buf == buffer[0]) &&
                            (hist_wr_word[1:0] == 2'(bank));
      assign bank_rd_en = parse_here || raw_here;
      assign bank_rd_addr = parse_here ? parse_rd_bank_addr[bank] : raw_bank_addr[bank];

      ade_ram_1r1w #(
          .WIDTH(64),
          .DEPTH(BANK_DEPTH)
      ) u_bank_ram (
          .clk    (clk),
          .wr_en  (bank_wr_en),
          .wr_addr(hist_wr_word[WORD_W-1:2]),
          .wr_data(hist_wr_data),
          .rd_en  (bank_rd_en),
          .rd_addr(bank_rd_addr),
          .rd_data(buffer_rd_data[buffer][64*bank+:64])
      );

    end

  end

  // ==========================================================================
  // Read data
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parse_buf_q <= 1'b0;
      raw_buf_q   <= 1'b0;
      raw_odd_q   <= 1'b0;
    end else begin
      if (parse_rd_en) parse_buf_q <= parse_rd_buf;
      if (pack_lz4c_raw_valid) begin
        raw_buf_q <= pack_lz4c_raw_buf;
        raw_odd_q <= pack_lz4c_raw_word[0];
      end
    end
  end

  assign parse_rd_data = buffer_rd_data[parse_buf_q];

  // Byte 16j - 3 sits at ring byte 29 for even j and 13 for odd j.
  always_comb begin
    raw_ring = buffer_rd_data[raw_buf_q];
    raw_ring = raw_odd_q ? {raw_ring[103:0], raw_ring[255:104]} :
                           {raw_ring[231:0], raw_ring[255:232]};
  end

  always_ff @(posedge clk) begin
    raw_data_q <= raw_ring[BLK_W-1:0];
  end

  assign lz4c_pack_raw_data = raw_data_q;

endmodule
