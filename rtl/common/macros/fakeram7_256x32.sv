// ============================================================================
// fakeram7_256x32.sv : simulation model of the ASAP7 single-port RAM
// ============================================================================

module fakeram7_256x32 (
    input  logic        clk,
    output logic [31:0] rd_out,
    input  logic        we_in,
    input  logic        ce_in,
    input  logic [ 7:0] addr_in,
    input  logic [31:0] wd_in
);

  logic [31:0] mem_q[256];

  always_ff @(posedge clk) begin
    if (ce_in && we_in) mem_q[addr_in] <= wd_in;
  end

  always_ff @(posedge clk) begin
    if (ce_in && !we_in) rd_out <= mem_q[addr_in];
  end

endmodule
