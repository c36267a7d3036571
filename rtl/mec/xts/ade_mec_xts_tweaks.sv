// ============================================================================
// ade_mec_xts_tweaks.sv : tweak table with alpha-power read ports
// ============================================================================

module ade_mec_xts_tweaks
  import ade_mec_pkg::*;
#(
    parameter int READS = 4
) (
    input logic clk,
    input logic rst_n,

    input logic clear,

    // Tweak job accepted: the entry waits for its new tweak
    input logic [1:0]            start_valid,
    input logic [1:0][TAG_W-1:0] start_tag,

    // Tweak leaving the forward pipeline
    input logic             write_valid,
    input logic [TAG_W-1:0] write_tag,
    input logic [BLK_W-1:0] write_value,

    output logic [REQ_DEPTH-1:0] ready_mask,

    // T x alpha^beat of an entry
    input  logic [READS-1:0][ TAG_W-1:0] read_tag,
    input  logic [READS-1:0][BEAT_W-1:0] read_beat,
    output logic [READS-1:0][ BLK_W-1:0] read_tweak
);

  logic [REQ_DEPTH-1:0][BLK_W-1:0] tweak_q;
  logic [REQ_DEPTH-1:0]            ready_q;

  // ==========================================================================
  // Entries
  // ==========================================================================

  // A new tweak job for an entry wins over a tweak of the same entry that
  // leaves in the same cycle.
  for (genvar entry = 0; entry < REQ_DEPTH; entry++) begin : g_entry
    logic write_entry;
    logic start_entry;

    assign write_entry = write_valid && write_tag == TAG_W'(entry);
    assign start_entry = (start_valid[0] && start_tag[0] == TAG_W'(entry)) ||
        (start_valid[1] && start_tag[1] == TAG_W'(entry));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tweak_q[entry] <= '0;
      end else if (clear || write_entry) begin
        tweak_q[entry] <= clear ? '0 : write_value;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ready_q[entry] <= 1'b0;
      end else if (clear || start_entry || write_entry) begin
        ready_q[entry] <= !clear && !start_entry;
      end
    end
  end

  assign ready_mask = ready_q;

  // ==========================================================================
  // Read ports
  // ==========================================================================

  // IEEE 1619 multiply by alpha on a little-endian 128-bit value
  function automatic logic [BLK_W-1:0] times_alpha(logic [BLK_W-1:0] value);
    return {value[BLK_W-2:0], 1'b0} ^ (value[BLK_W-1] ? BLK_W'(8'h87) : '0);
  endfunction

  for (genvar port = 0; port < READS; port++) begin : g_read
    logic [BLK_W-1:0] alpha0;
    logic [BLK_W-1:0] alpha1;
    logic [BLK_W-1:0] alpha2;
    logic [BLK_W-1:0] alpha3;

    assign alpha0 = tweak_q[read_tag[port]];
    assign alpha1 = times_alpha(alpha0);
    assign alpha2 = times_alpha(alpha1);
    assign alpha3 = times_alpha(alpha2);

    always_comb begin
      case (read_beat[port])
        2'd0:    read_tweak[port] = alpha0;
        2'd1:    read_tweak[port] = alpha1;
        2'd2:    read_tweak[port] = alpha2;
        default: read_tweak[port] = alpha3;
      endcase
    end
  end

endmodule
