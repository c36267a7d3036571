// ============================================================================
// ade_pack_out.sv : sealed record writer, output FIFO and seal_out
// ============================================================================

module ade_pack_out
  import ade_pkg::*;
  import ade_pack_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic             ctl_all_zeroize_valid,
    input logic [CTX_W-1:0] ctl_all_zeroize_ctx,

    // Records in schedule order
    input  logic  desc_push,
    input  desc_t desc,
    output logic  desc_room,

    // Schedule markers, aligned with requests
    input logic marker,

    input logic     aes_seal_rsp_valid,
    // The seal side hashes dout, so din is not read
    /* verilator lint_off UNUSEDSIGNAL */
    input aes_rsp_t aes_seal_rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic     ghash_pack_tag_valid,
    input tag_t     ghash_pack_tag,

    // Output accounting
    output logic [OUT_COUNT_W-1:0] out_count,
    output logic                   out_release,
    output logic                   out_push,
    output logic                   out_push_ready,
    output logic                   final_slot,
    output logic                   out_stall,

    output logic pack_ctl_cpl_valid,
    output cpl_t pack_ctl_cpl,

    output logic        seal_out_tvalid,
    input  logic        seal_out_tready,
    output logic [63:0] seal_out_tdata,
    output logic [ 7:0] seal_out_tkeep,
    output logic        seal_out_tlast,
    output logic        seal_out_tuser
);

  logic             zeroize_valid;
  logic [CTX_W-1:0] zeroize_ctx;

  assign zeroize_valid = ctl_all_zeroize_valid;
  assign zeroize_ctx   = ctl_all_zeroize_ctx;

  function automatic logic zero_match(logic valid, logic [CTX_W-1:0] zero_ctx,
                                      logic [CTX_W-1:0] ctx);
    return valid && (zero_ctx == ctx);
  endfunction

  // ==========================================================================
  // Response stream
  // ==========================================================================

  // Markers wait out the AES latency beside the core. Every entry then waits
  // TAG_LAT more, so the tag of a record lands in the slot of its length
  // block and the next record's header can never pass it.

  typedef struct packed {
    logic             valid;
    logic             final_entry;
    logic             marker;
    logic             kill;
    logic [BLK_W-1:0] data;
  } entry_t;

  logic   [AES_LAT-1:0] marker_line_q;
  entry_t               entry_d;
  logic   [TAG_LAT-1:0] tag_valid_q;
  entry_t               tag_line_q    [TAG_LAT];
  entry_t               entry;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      marker_line_q <= '0;
    end else begin
      marker_line_q <= {marker_line_q[AES_LAT-2:0], marker};
    end
  end

  always_comb begin
    entry_d             = '0;
    entry_d.data        = aes_seal_rsp.dout;
    entry_d.kill        = aes_seal_rsp.kill;
    entry_d.marker      = marker_line_q[AES_LAT-1];
    entry_d.final_entry = entry_d.marker || (aes_seal_rsp_valid && aes_seal_rsp.side.last);
    entry_d.valid       = entry_d.marker || (aes_seal_rsp_valid && !aes_seal_rsp.side.mask);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_valid_q <= '0;
    end else begin
      tag_valid_q <= {tag_valid_q[TAG_LAT-2:0], entry_d.valid};
    end
  end

  always_ff @(posedge clk) begin
    tag_line_q[0].valid       <= 1'b0;
    tag_line_q[0].final_entry <= entry_d.final_entry;
    tag_line_q[0].marker      <= entry_d.marker;
    tag_line_q[0].kill        <= entry_d.kill;
    if (entry_d.valid && !entry_d.final_entry) begin
      tag_line_q[0].data <= entry_d.data;
    end
    for (int i = 1; i < TAG_LAT; i++) begin
      tag_line_q[i].valid       <= 1'b0;
      tag_line_q[i].final_entry <= tag_line_q[i-1].final_entry;
      tag_line_q[i].marker      <= tag_line_q[i-1].marker;
      tag_line_q[i].kill        <= tag_line_q[i-1].kill;
      if (tag_valid_q[i-1] && !tag_line_q[i-1].final_entry) begin
        tag_line_q[i].data <= tag_line_q[i-1].data;
      end
    end
  end

  always_comb begin
    entry       = tag_line_q[TAG_LAT-1];
    entry.valid = tag_valid_q[TAG_LAT-1];
  end

  assign final_slot = entry.valid && entry.final_entry && !entry.marker;

  // ==========================================================================
  // Record descriptors
  // ==========================================================================

  localparam int DESC_AW = $clog2(DESC_DEPTH);

  desc_t                  desc_q       [DESC_DEPTH];
  logic  [DESC_DEPTH-1:0] desc_kill_q;
  logic  [   DESC_AW-1:0] desc_wr_q;
  logic  [   DESC_AW-1:0] desc_rd_q;
  logic  [     DESC_AW:0] desc_count_q;
  logic                   desc_pop;
  desc_t                  head;
  logic                   head_killed;

  function automatic logic [DESC_AW-1:0] desc_next(logic [DESC_AW-1:0] ptr);
    return (ptr == DESC_AW'(DESC_DEPTH - 1)) ? '0 : ptr + DESC_AW'(1);
  endfunction

  assign desc_room   = (desc_count_q < (DESC_AW + 1)'(DESC_DEPTH));
  assign head        = desc_q[desc_rd_q];
  assign head_killed = desc_kill_q[desc_rd_q] || zero_match(zeroize_valid, zeroize_ctx, head.ctx);
  assign desc_pop    = entry.valid && entry.final_entry;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_wr_q    <= '0;
      desc_rd_q    <= '0;
      desc_count_q <= '0;
      desc_kill_q  <= '0;
    end else begin
      for (int i = 0; i < DESC_DEPTH; i++) begin
        if (zero_match(zeroize_valid, zeroize_ctx, desc_q[i].ctx)) begin
          desc_kill_q[i] <= 1'b1;
        end
      end
      if (desc_push) begin
        desc_kill_q[desc_wr_q] <= zero_match(zeroize_valid, zeroize_ctx, desc.ctx);
        desc_wr_q              <= desc_next(desc_wr_q);
      end
      if (desc_pop) begin
        desc_rd_q <= desc_next(desc_rd_q);
      end
      if (desc_push != desc_pop) begin
        desc_count_q <= desc_push ? desc_count_q + 1'b1 : desc_count_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (desc_push) begin
      desc_q[desc_wr_q] <= desc;
    end
  end

  // ==========================================================================
  // Writer
  // ==========================================================================

  logic       fifo_in_valid;
  logic       fifo_in_ready;
  out_entry_t fifo_in;
  logic       tag_good;

  assign tag_good = !entry.marker && !entry.kill && !head_killed && ghash_pack_tag_valid &&
                    !ghash_pack_tag.kill;

  always_comb begin
    fifo_in         = '0;
    fifo_in.kind    = OUT_DATA;
    fifo_in.data    = entry.data;
    fifo_in.cpl.op  = OP_SEAL;
    fifo_in.cpl.ctx = head.ctx;
    fifo_in.cpl.tag = head.tag;
    fifo_in_valid   = 1'b0;
    if (entry.valid && entry.final_entry) begin
      fifo_in_valid = 1'b1;
      if (tag_good) begin
        fifo_in.kind    = OUT_TAG;
        fifo_in.data    = ghash_pack_tag.tag;
        fifo_in.cpl.err = ERR_OK;
        fifo_in.cpl.len = head.sealed_len;
      end else begin
        fifo_in.kind    = OUT_ERR;
        fifo_in.data    = '0;
        fifo_in.cpl.err = (head.err != ERR_OK) ? head.err : ERR_ZEROIZED;
        fifo_in.cpl.len = '0;
      end
    end else if (entry.valid) begin
      fifo_in_valid = !entry.kill && !head_killed;
    end
  end

  assign out_release    = entry.valid;
  assign out_push       = fifo_in_valid;
  assign out_push_ready = fifo_in_ready;

  // ==========================================================================
  // Output FIFO
  // ==========================================================================

  logic       fifo_out_valid;
  logic       fifo_out_ready;
  out_entry_t fifo_out;

  ade_fifo #(
      .WIDTH($bits(out_entry_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fifo_in_valid),
      .in_ready (fifo_in_ready),
      .in_data  (fifo_in),
      .out_valid(fifo_out_valid),
      .out_ready(fifo_out_ready),
      .out_data (fifo_out),
      .count    (out_count)
  );

  // ==========================================================================
  // seal_out
  // ==========================================================================

  logic beat_q;
  logic accept;
  logic is_err;

  assign is_err = (fifo_out.kind == OUT_ERR);
  assign accept = seal_out_tvalid && seal_out_tready;
  assign out_stall = seal_out_tvalid && !seal_out_tready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q <= 1'b0;
    end else if (accept && !is_err) begin
      beat_q <= !beat_q;
    end
  end

  assign fifo_out_ready     = accept && (is_err || beat_q);
  assign seal_out_tvalid    = fifo_out_valid;
  assign seal_out_tdata     = is_err ? 64'h0 : beat_q ? fifo_out.data[127:64] : fifo_out.data[63:0];
  assign seal_out_tkeep     = is_err ? 8'h00 : 8'hFF;
  assign seal_out_tlast     = is_err || (beat_q && (fifo_out.kind == OUT_TAG));
  assign seal_out_tuser     = is_err;

  assign pack_ctl_cpl_valid = accept && seal_out_tlast;
  assign pack_ctl_cpl       = fifo_out.cpl;

endmodule
