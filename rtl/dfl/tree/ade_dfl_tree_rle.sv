// ============================================================================
// ade_dfl_tree_rle.sv : run-length coding of the code lengths
// ============================================================================

module ade_dfl_tree_rle
  import ade_dfl_pkg::*;
#(
    parameter int RLE_W = $clog2(LITLEN_SYMS + DIST_SYMS + 1)
) (
    input logic clk,
    input logic rst_n,

    input  logic       start,
    input  logic       len_valid,
    input  logic [3:0] len,
    input  logic       flush,
    output logic       idle,

    output logic [CLEN_SYMS-1:0][RLE_W-1:0] clen_count,
    output logic [    RLE_W-1:0]            rle_count,

    // Symbols in order, one a cycle, numbered from 0 after start
    output logic             out_valid,
    output logic [RLE_W-1:0] out_index,
    output logic [      4:0] out_sym,
    output logic [      6:0] out_extra
);

  localparam int SLOTS = 8;
  localparam int ENTRY_W = 12;

  logic               run_valid_q;
  logic [        3:0] run_value_q;
  logic [        7:0] run_count_q;
  logic               run_valid;
  logic [        3:0] run_value;
  logic [        7:0] run_count;

  logic [        1:0] emit_count;
  logic [ENTRY_W-1:0] emit_entry    [        3];
  logic               flush_run;

  logic [ENTRY_W-1:0] queue_q       [    SLOTS];
  logic [        3:0] queue_count_q;
  logic               queue_pop;
  logic [        3:0] queue_kept;

  logic [  RLE_W-1:0] rle_count_q;
  logic [  RLE_W-1:0] clen_count_q  [CLEN_SYMS];

  // ==========================================================================
  // Runs
  // ==========================================================================

  // Runs are coded as they grow: a run of zeros sends symbol 18 each time it
  // reaches 138, and a run of repeats sends 16 each time it reaches 6. The
  // rest goes out when the run ends, so a cycle sends at most three symbols.
  always_comb begin
    emit_count = '0;
    for (int e = 0; e < 3; e++) emit_entry[e] = '0;
    run_valid = run_valid_q;
    run_value = run_value_q;
    run_count = run_count_q;

    flush_run = run_valid_q && (flush || (len_valid && len != run_value_q));

    // End of a run
    if (flush_run) begin
      if (run_value_q == '0) begin
        if (run_count_q >= 8'd11) begin
          emit_entry[0] = {5'd18, 7'(run_count_q - 8'd11)};
          emit_count    = 2'd1;
        end else if (run_count_q >= 8'd3) begin
          emit_entry[0] = {5'd17, 7'(run_count_q - 8'd3)};
          emit_count    = 2'd1;
        end else begin
          emit_entry[0] = '0;
          emit_entry[1] = '0;
          emit_count    = 2'(run_count_q);
        end
      end else begin
        if (run_count_q >= 8'd3) begin
          emit_entry[0] = {5'd16, 7'(run_count_q - 8'd3)};
          emit_count    = 2'd1;
        end else begin
          emit_entry[0] = {1'b0, run_value_q, 7'd0};
          emit_entry[1] = {1'b0, run_value_q, 7'd0};
          emit_count    = 2'(run_count_q);
        end
      end
    end

    // Next length
    if (len_valid) begin
      if (run_valid_q && len == run_value_q) begin
        if (run_value_q == '0 && run_count_q == 8'd137) begin
          emit_entry[0] = {5'd18, 7'd127};
          emit_count    = 2'd1;
          run_count     = '0;
        end else if (run_value_q != '0 && run_count_q == 8'd5) begin
          emit_entry[0] = {5'd16, 7'd3};
          emit_count    = 2'd1;
          run_count     = '0;
        end else begin
          run_count = run_count_q + 1'b1;
        end
      end else begin
        run_valid = 1'b1;
        run_value = len;
        if (len == '0) begin
          run_count = 8'd1;
        end else begin
          emit_entry[emit_count] = {1'b0, len, 7'd0};
          emit_count             = emit_count + 1'b1;
          run_count              = '0;
        end
      end
    end

    if (flush) run_valid = 1'b0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_valid_q <= 1'b0;
      run_value_q <= '0;
      run_count_q <= '0;
    end else if (start) begin
      run_valid_q <= 1'b0;
    end else begin
      run_valid_q <= run_valid;
      run_value_q <= run_value;
      run_count_q <= run_count;
    end
  end

  // ==========================================================================
  // Symbol queue
  // ==========================================================================

  // Up to three symbols enter a cycle and one leaves. Every symbol covers at
  // least one length, so the queue never holds more than a few.
  assign queue_pop  = (queue_count_q != '0);
  assign queue_kept = queue_count_q - 4'(queue_pop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_count_q <= '0;
    end else if (start) begin
      queue_count_q <= '0;
    end else begin
      queue_count_q <= queue_kept + 4'(emit_count);
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < SLOTS; i++) begin
      if (queue_pop && i + 1 < SLOTS) queue_q[i] <= queue_q[(i+1<SLOTS)?i+1 : i];
      for (int e = 0; e < 3; e++) begin
        if (4'(e) < 4'(emit_count) && 4'(i) == queue_kept + 4'(e)) queue_q[i] <= emit_entry[e];
      end
    end
  end

  // ==========================================================================
  // Counts
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rle_count_q <= '0;
      for (int s = 0; s < CLEN_SYMS; s++) clen_count_q[s] <= '0;
    end else if (start) begin
      rle_count_q <= '0;
      for (int s = 0; s < CLEN_SYMS; s++) clen_count_q[s] <= '0;
    end else if (queue_pop) begin
      rle_count_q <= rle_count_q + 1'b1;
      for (int s = 0; s < CLEN_SYMS; s++) begin
        if (queue_q[0][11:7] == 5'(s)) clen_count_q[s] <= clen_count_q[s] + 1'b1;
      end
    end
  end

  for (genvar s = 0; s < CLEN_SYMS; s++) begin : g_count
    assign clen_count[s] = clen_count_q[s];
  end

  assign rle_count = rle_count_q;
  assign out_valid = queue_pop;
  assign out_index = rle_count_q;
  assign out_sym   = queue_q[0][11:7];
  assign out_extra = queue_q[0][6:0];
  assign idle      = !run_valid_q && (queue_count_q == '0);

endmodule
