// ============================================================================
// ade_mec_req_mac.sv : stored MACs, write tags and the read compare
// ============================================================================

module ade_mec_req_mac
  import ade_mec_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Entries taken this cycle start with an empty cell
    input logic [REQ_DEPTH-1:0] entry_alloc,

    // Stored MAC of a line, from its MAC beat
    input logic                  stored_valid,
    input logic [     TAG_W-1:0] stored_tag,
    input logic [DATA_MAC_W-1:0] stored_mac,

    // Read-lane tag of a line
    input logic                  rd_tag_valid,
    input logic [     TAG_W-1:0] rd_tag_entry,
    input logic [DATA_MAC_W-1:0] rd_tag_mac,

    // Write-lane tag, kept for the MAC write
    input logic                  wr_tag_valid,
    input logic [     TAG_W-1:0] wr_tag_entry,
    input logic [DATA_MAC_W-1:0] wr_tag_mac,

    // Cell of one entry for the MAC write command
    input  logic [     TAG_W-1:0] cell_tag,
    output logic [DATA_MAC_W-1:0] cell_mac,

    // Compare results, one cycle after the second value arrived
    output logic [1:0]            cmp_valid,
    output logic [1:0][TAG_W-1:0] cmp_tag,
    output logic [1:0]            cmp_equal
);

  // A cell holds whichever of the stored MAC and the read tag arrives first,
  // and the second is compared with it. Two lanes cover a MAC beat and a tag
  // of different entries in one cycle.
  logic [ REQ_DEPTH-1:0]                 full_q;
  logic [DATA_MAC_W-1:0]                 cell_q       [REQ_DEPTH];

  logic                                  same_entry;
  logic [           1:0]                 lane_valid;
  logic [           1:0][     TAG_W-1:0] lane_tag;
  logic [           1:0][DATA_MAC_W-1:0] lane_in;
  logic [           1:0][DATA_MAC_W-1:0] lane_other;
  logic [           1:0]                 lane_compare;
  logic [           1:0]                 lane_store;

  logic [           1:0]                 cmp_valid_q;
  logic [           1:0][     TAG_W-1:0] cmp_tag_q;
  logic [           1:0][DATA_MAC_W-1:0] cmp_a_q;
  logic [           1:0][DATA_MAC_W-1:0] cmp_b_q;

  // ==========================================================================
  // Lanes
  // ==========================================================================

  assign same_entry = stored_valid && rd_tag_valid && (stored_tag == rd_tag_entry);

  assign lane_valid = {rd_tag_valid && !same_entry, stored_valid};
  assign lane_tag   = {rd_tag_entry, stored_tag};
  assign lane_in    = {rd_tag_mac, stored_mac};

  // A MAC beat and a tag of one entry in one cycle meet in lane 0
  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      lane_other[lane]   = cell_q[lane_tag[lane]];
      lane_compare[lane] = lane_valid[lane] && full_q[lane_tag[lane]];
      lane_store[lane]   = lane_valid[lane] && !full_q[lane_tag[lane]];
    end
    if (same_entry) begin
      lane_other[0]   = rd_tag_mac;
      lane_compare[0] = 1'b1;
      lane_store[0]   = 1'b0;
    end
  end

  // ==========================================================================
  // Cells
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      full_q <= '0;
    end else begin
      for (int entry = 0; entry < REQ_DEPTH; entry++) begin
        if (entry_alloc[entry]) begin
          full_q[entry] <= 1'b0;
        end else begin
          for (int lane = 0; lane < 2; lane++) begin
            if (lane_valid[lane] && (lane_tag[lane] == TAG_W'(entry))) begin
              full_q[entry] <= lane_store[lane];
            end
          end
        end
      end
    end
  end

  // The write tag of an entry never meets a read value of the same entry
  always_ff @(posedge clk) begin
    for (int entry = 0; entry < REQ_DEPTH; entry++) begin
      if (wr_tag_valid && (wr_tag_entry == TAG_W'(entry))) begin
        cell_q[entry] <= wr_tag_mac;
      end else begin
        for (int lane = 0; lane < 2; lane++) begin
          if (lane_store[lane] && (lane_tag[lane] == TAG_W'(entry))) begin
            cell_q[entry] <= lane_in[lane];
          end
        end
      end
    end
  end

  assign cell_mac = cell_q[cell_tag];

  // ==========================================================================
  // Compare
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmp_valid_q <= '0;
      cmp_tag_q   <= '0;
    end else begin
      cmp_valid_q <= lane_compare;
      cmp_tag_q   <= lane_tag;
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < 2; lane++) begin
      if (lane_compare[lane]) begin
        cmp_a_q[lane] <= lane_in[lane];
        cmp_b_q[lane] <= lane_other[lane];
      end
    end
  end

  assign cmp_valid = cmp_valid_q;
  assign cmp_tag   = cmp_tag_q;

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      cmp_equal[lane] = (cmp_a_q[lane] == cmp_b_q[lane]);
    end
  end

endmodule
