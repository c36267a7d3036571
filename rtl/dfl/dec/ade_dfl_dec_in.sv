// ============================================================================
// ade_dfl_dec_in.sv : inflate input framing and byte register
// ============================================================================

module ade_dfl_dec_in
  import ade_dfl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Job
    input  logic             job_start,
    input  logic [LEN_W-1:0] job_in_len,
    input  logic             job_drop,
    output logic             pkt_done,
    output logic             fault,
    output logic [LEN_W-1:0] in_bytes,

    // Stream
    input  logic        inflate_in_tvalid,
    output logic        inflate_in_tready,
    input  logic [63:0] inflate_in_tdata,
    input  logic [ 7:0] inflate_in_tkeep,
    input  logic        inflate_in_tlast,

    // Usable bytes towards the window
    output logic        beat_valid,
    output logic [63:0] beat_data,
    output logic [ 6:0] beat_bits,
    input  logic        beat_absorb,
    output logic        usable_end
);

  // ==========================================================================
  // Input register
  // ==========================================================================

  // Every beat is registered before it is classed, so no path runs from the
  // stream ports to the framing counters.
  logic        active_q;
  logic        raw_valid_q;
  logic [63:0] raw_data_q;
  logic [ 7:0] raw_keep_q;
  logic        raw_last_q;
  logic        raw_take;
  logic        raw_pop;

  assign inflate_in_tready = active_q && (!raw_valid_q || raw_pop);
  assign raw_take = inflate_in_tvalid && inflate_in_tready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q    <= 1'b0;
      raw_valid_q <= 1'b0;
      raw_keep_q  <= '0;
      raw_last_q  <= 1'b0;
    end else if (job_start) begin
      active_q    <= 1'b1;
      raw_valid_q <= 1'b0;
    end else begin
      if (raw_take) begin
        raw_valid_q <= 1'b1;
        raw_keep_q  <= inflate_in_tkeep;
        raw_last_q  <= inflate_in_tlast;
        if (inflate_in_tlast) active_q <= 1'b0;
      end else if (raw_pop) begin
        raw_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (raw_take) raw_data_q <= inflate_in_tdata;
  end

  // ==========================================================================
  // Beat classes
  // ==========================================================================

  logic             usable_done_q;
  logic             fault_q;
  logic [LEN_W-1:0] left_q;
  logic [LEN_W-1:0] bytes_q;
  logic             beat_valid_q;
  logic [     63:0] beat_data_q;
  logic [      6:0] beat_bits_q;

  logic [      3:0] keep_count;
  logic [     63:0] keep_mask;
  logic             keep_contig;
  logic             keep_full;
  logic             left_small;
  logic             keep_above;
  logic             keep_equal;
  logic             beat_fault;
  logic             beat_used;
  logic             beat_last;
  logic [  LEN_W:0] bytes_sum;

  always_comb begin
    keep_count = '0;
    for (int i = 0; i < 8; i++) keep_count = keep_count + 4'(raw_keep_q[i]);
    for (int i = 0; i < 8; i++) keep_mask[8*i+:8] = {8{raw_keep_q[i]}};
  end

  assign keep_contig = (raw_keep_q != 8'h00) && ((raw_keep_q & (raw_keep_q + 8'h01)) == 8'h00);
  assign keep_full   = (raw_keep_q == 8'hff);
  assign left_small  = (left_q <= LEN_W'(8));
  assign keep_above  = left_small && (LEN_W'(keep_count) > left_q);
  assign keep_equal  = left_small && (LEN_W'(keep_count) == left_q);

  // A beat is classed only while bytes are still expected; after the job's
  // last usable beat every beat up to tlast is dropped.
  always_comb begin
    beat_fault = 1'b0;
    beat_used  = 1'b0;
    if (!keep_contig || keep_above) begin
      beat_fault = 1'b1;
    end else if (keep_equal) begin
      beat_fault = !raw_last_q;
      beat_used  = 1'b1;
    end else if (raw_last_q) begin
      beat_fault = 1'b1;
      beat_used  = 1'b1;
    end else if (!keep_full) begin
      beat_fault = 1'b1;
    end else begin
      beat_used = 1'b1;
    end
  end

  assign beat_last = beat_fault || keep_equal || raw_last_q;

  // A beat leaves the input register when it is dropped, or when the byte
  // register is empty or joins the window in this cycle.
  assign raw_pop   = raw_valid_q && (usable_done_q || !beat_valid_q || beat_absorb);
  assign bytes_sum = {1'b0, bytes_q} + (LEN_W + 1)'(keep_count);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      usable_done_q <= 1'b1;
      fault_q       <= 1'b0;
      left_q        <= '0;
      bytes_q       <= '0;
      beat_valid_q  <= 1'b0;
      beat_bits_q   <= '0;
    end else if (job_start) begin
      usable_done_q <= (job_in_len == '0);
      fault_q       <= 1'b0;
      left_q        <= job_in_len;
      bytes_q       <= '0;
      beat_valid_q  <= 1'b0;
      beat_bits_q   <= '0;
    end else begin
      if (beat_absorb) beat_valid_q <= 1'b0;
      if (job_drop) begin
        usable_done_q <= 1'b1;
        beat_valid_q  <= 1'b0;
      end
      if (raw_pop) begin
        bytes_q <= bytes_sum[LEN_W] ? '1 : bytes_sum[LEN_W-1:0];
        if (!usable_done_q && !job_drop) begin
          left_q <= left_q - LEN_W'(keep_count);
          if (beat_fault) fault_q <= 1'b1;
          if (beat_last) usable_done_q <= 1'b1;
          if (beat_used) begin
            beat_valid_q <= 1'b1;
            beat_bits_q  <= {keep_count, 3'b000};
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (raw_pop && !usable_done_q) beat_data_q <= raw_data_q & keep_mask;
  end

  assign beat_valid = beat_valid_q;
  assign beat_data  = beat_data_q;
  assign beat_bits  = beat_bits_q;
  assign usable_end = usable_done_q && !beat_valid_q;
  assign pkt_done   = !active_q && !raw_valid_q;
  assign fault      = fault_q;
  assign in_bytes   = bytes_q;

endmodule
