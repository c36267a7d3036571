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
  // Byte steps
  // ==========================================================================

  function automatic logic [31:0] crc_byte(logic [31:0] state, logic [7:0] value);
    logic [31:0] next;
    next = state ^ {24'd0, value};
    for (int bit_index = 0; bit_index < 8; bit_index++) begin
      next = next[0] ? (next >> 1) ^ POLY : next >> 1;
    end
    return next;
  endfunction

  // A clear in the same cycle as data starts the new value with that data.
  logic [31:0] state_q;
  logic [31:0] step[9];

  always_comb begin
    step[0] = clear ? '1 : state_q;
    for (int byte_index = 0; byte_index < 8; byte_index++) begin
      step[byte_index+1] = crc_byte(step[byte_index], data[8*byte_index+:8]);
    end
  end

  // ==========================================================================
  // State
  // ==========================================================================

  logic [31:0] state_d;

  always_comb begin
    state_d = state_q;
    if (valid) begin
      case (count)
        4'd0:    state_d = step[0];
        4'd1:    state_d = step[1];
        4'd2:    state_d = step[2];
        4'd3:    state_d = step[3];
        4'd4:    state_d = step[4];
        4'd5:    state_d = step[5];
        4'd6:    state_d = step[6];
        4'd7:    state_d = step[7];
        default: state_d = step[8];
      endcase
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
