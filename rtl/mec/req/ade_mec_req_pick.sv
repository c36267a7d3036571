// ============================================================================
// ade_mec_req_pick.sv : round-robin pick of one entry from a request mask
// ============================================================================

module ade_mec_req_pick #(
    parameter int N     = 32,
    parameter int IDX_W = $clog2(N)
) (
    input logic clk,
    input logic rst_n,

    input  logic [    N-1:0] want,
    input  logic             take,
    output logic             valid,
    output logic [IDX_W-1:0] index
);

  logic [IDX_W-1:0] start_q;
  logic [    N-1:0] upper;
  logic             upper_any;
  logic [IDX_W-1:0] upper_index;
  logic [IDX_W-1:0] lower_index;

  // Requests at or above the pointer go first
  always_comb begin
    for (int bit_index = 0; bit_index < N; bit_index++) begin
      upper[bit_index] = want[bit_index] && (IDX_W'(bit_index) >= start_q);
    end
  end

  always_comb begin
    upper_index = '0;
    lower_index = '0;
    for (int bit_index = N - 1; bit_index >= 0; bit_index--) begin
      if (upper[bit_index]) upper_index = IDX_W'(bit_index);
      if (want[bit_index]) lower_index = IDX_W'(bit_index);
    end
  end

  assign upper_any = |upper;
  assign valid     = |want;
  assign index     = upper_any ? upper_index : lower_index;

  // The pointer moves past each taken pick
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_q <= '0;
    end else if (take && valid) begin
      start_q <= (index == IDX_W'(N - 1)) ? '0 : index + IDX_W'(1);
    end
  end

endmodule
