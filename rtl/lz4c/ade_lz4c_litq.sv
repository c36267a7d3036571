// ============================================================================
// ade_lz4c_litq.sv : literal byte queue with a 16-byte output window
// ============================================================================

module ade_lz4c_litq
  import ade_pkg::*;
#(
    parameter int ENTRY_DEPTH = REC_WORDS8 / 2 + 8
) (
    input logic clk,
    input logic rst_n,

    input logic        lit_valid_q,
    input logic [ 7:0] lit_mask_q,
    input logic [63:0] lit_beat_q,

    output logic [BLK_W-1:0] lz4c_pack_lit_data,
    output logic [      4:0] lz4c_pack_lit_avail,
    input  logic [      4:0] pack_lz4c_lit_pop,

    output logic [1:0] entry_push,
    output logic [1:0] entry_ready
);

  localparam int ENTRY_W = 68;

  logic [ 63:0]              pack_data;
  logic [  3:0]              pack_count;
  logic                      packed_valid_q;
  logic [ 63:0]              packed_data_q;
  logic [  3:0]              packed_count_q;
  logic                      write_sel_q;
  logic                      read_sel_q;

  logic [  1:0]              entry_out_valid;
  logic [  1:0]              entry_pop;
  logic [  1:0][ENTRY_W-1:0] entry_out_data;

  logic                      head_valid        [2];
  logic [  3:0]              head_count        [2];
  logic [ 63:0]              head_data         [2];
  logic                      take_first;
  logic                      take_second;
  logic [  5:0]              fill_count;
  logic [  5:0]              window_count_q;
  logic [255:0]              window_q;
  logic [255:0]              window_fill;
  logic [255:0]              window_next;
  logic [  5:0]              window_count_next;

  // ==========================================================================
  // Byte packing
  // ==========================================================================

  // The literal bytes of one window are packed to the low end, so each queue
  // entry holds 1 to 8 bytes and the count.
  always_comb begin
    logic [3:0] rank;
    pack_data = '0;
    rank      = '0;
    for (int i = 0; i < 8; i++) begin
      if (lit_mask_q[i]) begin
        pack_data[8*rank[2:0]+:8] = lit_beat_q[8*i+:8];
        rank = rank + 4'd1;
      end
    end
    pack_count = rank;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      packed_valid_q <= 1'b0;
    end else begin
      packed_valid_q <= lit_valid_q && (lit_mask_q != '0);
    end
  end

  always_ff @(posedge clk) begin
    if (lit_valid_q) begin
      packed_data_q  <= pack_data;
      packed_count_q <= pack_count;
    end
  end

  // ==========================================================================
  // Entry queues
  // ==========================================================================

  // Two queues take alternate entries so that two can leave per cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_sel_q <= 1'b0;
      read_sel_q  <= 1'b0;
    end else begin
      if (packed_valid_q) write_sel_q <= !write_sel_q;
      if (take_first != take_second) read_sel_q <= !read_sel_q;
    end
  end

  for (genvar queue = 0; queue < 2; queue++) begin : g_queue
    assign entry_push[queue] = packed_valid_q && (write_sel_q == queue[0]);

    ade_fifo #(
        .WIDTH(ENTRY_W),
        .DEPTH(ENTRY_DEPTH)
    ) u_entry_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (entry_push[queue]),
        .in_ready (entry_ready[queue]),
        .in_data  ({packed_count_q, packed_data_q}),
        .out_valid(entry_out_valid[queue]),
        .out_ready(entry_pop[queue]),
        .out_data (entry_out_data[queue]),
        // The FIFO checker covers the count.
        /* verilator lint_off PINCONNECTEMPTY */
        .count    ()
        /* verilator lint_on PINCONNECTEMPTY */
    );
  end

  // ==========================================================================
  // Output window
  // ==========================================================================

  // Entries join the window before the pop is applied, so the pop only
  // drives the final shift.
  always_comb begin
    for (int head = 0; head < 2; head++) begin
      head_valid[head] = entry_out_valid[read_sel_q^head[0]];
      head_count[head] = entry_out_data[read_sel_q^head[0]][67:64];
      head_data[head]  = entry_out_data[read_sel_q^head[0]][63:0];
    end
    take_first = head_valid[0] && (window_count_q <= 6'd24);
    take_second = take_first && head_valid[1] && ((window_count_q + 6'(head_count[0])) <= 6'd24);
    entry_pop[read_sel_q] = take_first;
    entry_pop[!read_sel_q] = take_second;

    window_fill = 256'(window_q);
    fill_count = window_count_q;
    if (take_first) begin
      window_fill = window_fill | (256'(head_data[0]) << (8 * fill_count));
      fill_count  = fill_count + 6'(head_count[0]);
    end
    if (take_second) begin
      window_fill = window_fill | (256'(head_data[1]) << (8 * fill_count));
      fill_count  = fill_count + 6'(head_count[1]);
    end
    window_next       = window_fill >> (8 * pack_lz4c_lit_pop);
    window_count_next = fill_count - 6'(pack_lz4c_lit_pop);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_q       <= '0;
      window_count_q <= '0;
    end else begin
      window_q       <= window_next;
      window_count_q <= window_count_next;
    end
  end

  assign lz4c_pack_lit_data  = window_q[BLK_W-1:0];
  assign lz4c_pack_lit_avail = (window_count_q > 6'd16) ? 5'd16 : 5'(window_count_q);

endmodule
