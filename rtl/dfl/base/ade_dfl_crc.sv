// ============================================================================
// ade_dfl_crc.sv : CRC-32 of up to eight bytes per cycle
// ============================================================================

module ade_dfl_crc (
    input logic clk,
    input logic rst_n,

    input logic        clear,
    input logic        valid,
    input logic [63:0] data,
    input logic [ 3:0] count,

    output logic [31:0] crc
);

  localparam logic [31:0] POLY = 32'hEDB8_8320;

  // ==========================================================================
  // Eight-byte matrix
  // ==========================================================================

  function automatic logic [31:0] crc_byte(logic [31:0] state, logic [7:0] value);
    logic [31:0] next;
    next = state ^ {24'd0, value};
    for (int bit_index = 0; bit_index < 8; bit_index++) begin
      next = next[0] ? (next >> 1) ^ POLY : next >> 1;
    end
    return next;
  endfunction

  // Row j holds the data bits that reach bit j of the CRC of eight bytes
  // taken from a zero state.
  function automatic logic [31:0][63:0] crc_rows();
    logic [31:0][63:0] rows;
    logic [63:0]       unit;
    logic [31:0]       column;
    rows = '0;
    for (int in_bit = 0; in_bit < 64; in_bit++) begin
      unit   = 64'd1 << in_bit;
      column = '0;
      for (int byte_index = 0; byte_index < 8; byte_index++) begin
        column = crc_byte(column, unit[8*byte_index+:8]);
      end
      for (int out_bit = 0; out_bit < 32; out_bit++) rows[out_bit][in_bit] = column[out_bit];
    end
    return rows;
  endfunction

  localparam logic [31:0][63:0] ROWS = crc_rows();

  // ==========================================================================
  // Update
  // ==========================================================================

  // The state is folded into the first four data bytes, and the bytes are
  // moved to the end of an eight-byte block behind zero bytes, which leave
  // a zero state unchanged. One fixed XOR matrix then serves every count,
  // so the loop through the state is a balanced tree and not a byte chain.
  // State bits past a short count shift on unchanged.
  logic [31:0] state_q;
  logic [31:0] start;
  logic [ 3:0] bytes;
  logic [63:0] block;
  logic [31:0] product;
  logic [31:0] update;
  logic [31:0] state_d;

  // A clear in the same cycle as data starts the new value with that data.
  assign start = clear ? '1 : state_q;
  assign bytes = (count > 4'd8) ? 4'd8 : count;
  assign block = (data ^ {32'd0, start}) << (7'd64 - {bytes, 3'b000});

  always_comb begin
    for (int out_bit = 0; out_bit < 32; out_bit++) begin
      product[out_bit] = ^(block & ROWS[out_bit]);
    end
  end

  assign update = product ^ (start >> {bytes, 3'b000});

  // ==========================================================================
  // State
  // ==========================================================================

  always_comb begin
    state_d = state_q;
    if (valid) begin
      state_d = update;
    end else if (clear) begin
      state_d = '1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= '1;
    end else if (clear || valid) begin
      state_q <= state_d;
    end
  end

  assign crc = ~state_q;

endmodule
