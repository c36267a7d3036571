// ============================================================================
// ade_mec_req_beat.sv : beat address step of a burst within one line
// ============================================================================

module ade_mec_req_beat
  import ade_mec_pkg::*;
(
    // Burst, with the length bits a WRAP burst can use
    input logic       [3:0] len_low,
    input logic       [2:0] size,
    input axi_burst_e       burst,

    // Byte offset of this beat in its line
    input logic [5:0] offset,

    output logic [BEAT_W-1:0] chunk,
    output logic [STRB_W-1:0] lanes,
    output logic [       5:0] next_offset
);

  localparam int LANE_W = $clog2(STRB_W);

  logic [       2:0] size_used;
  logic [       5:0] size_bytes;
  logic [       5:0] size_mask;
  logic [       5:0] wrap_mask;
  logic [       5:0] aligned;
  logic [       5:0] step_sum;
  logic [LANE_W-1:0] lane_low;
  logic [  LANE_W:0] lane_end;

  // Sizes above the bus width never pass the host check
  assign size_used  = (size > 3'd4) ? 3'd4 : size;
  assign size_bytes = 6'd1 << size_used;
  assign size_mask  = size_bytes - 6'd1;

  // A legal WRAP length is one less than a power of two, so the span mask is
  // the length shifted up with the size bits filled in.
  always_comb begin
    if (burst == BURST_WRAP) begin
      wrap_mask = (6'(len_low) << size_used) | size_mask;
    end else begin
      wrap_mask = '1;
    end
  end

  // Next address
  assign aligned     = offset & ~size_mask;
  assign step_sum    = aligned + size_bytes;
  assign next_offset = (offset & ~wrap_mask) | (step_sum & wrap_mask);
  assign chunk       = offset[5:4];

  // Byte lanes from the address to the end of its size container
  assign lane_low    = offset[3:0];
  assign lane_end    = {1'b0, lane_low & ~size_mask[3:0]} + (LANE_W + 1)'(size_bytes);

  always_comb begin
    for (int lane = 0; lane < STRB_W; lane++) begin
      lanes[lane] = (LANE_W'(lane) >= lane_low) && ((LANE_W + 1)'(lane) < lane_end);
    end
  end

endmodule
