// ============================================================================
// ade_skid.sv : bypass skid buffer with registered ready
// ============================================================================

// Follows the valid/ready discipline of the bypass FIFO described in the e203
// core's documentation, section on the bypass buffer. A beat passes straight
// through while the holding register is empty, and is parked there when the
// output stalls. in_ready comes from a flop, so no ready path crosses the buffer.

module ade_skid #(
    parameter int WIDTH = 8
) (
    input logic clk,
    input logic rst_n,

    input  logic             in_valid,
    output logic             in_ready,
    input  logic [WIDTH-1:0] in_data,

    output logic             out_valid,
    input  logic             out_ready,
    output logic [WIDTH-1:0] out_data
);

  logic             hold_valid_q;
  logic [WIDTH-1:0] hold_data_q;
  logic             hold_load;

  // Output mux
  assign in_ready  = !hold_valid_q;
  assign out_valid = hold_valid_q || in_valid;
  assign out_data  = hold_valid_q ? hold_data_q : in_data;

  // Holding register
  assign hold_load = in_valid && !hold_valid_q && !out_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid_q <= 1'b0;
    end else if (hold_load) begin
      hold_valid_q <= 1'b1;
    end else if (out_ready) begin
      hold_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (hold_load) hold_data_q <= in_data;
  end

endmodule
