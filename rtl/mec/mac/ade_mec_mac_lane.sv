// ============================================================================
// ade_mec_mac_lane.sv : one GHASH lane with per-context accumulators
// ============================================================================

module ade_mec_mac_lane
  import ade_mec_pkg::*;
#(
    parameter int NODE_CTXS = WALKS
) (
    input logic clk,
    input logic rst_n,

    input logic clear,

    // Powers and length-block products, in GCM bit order
    input logic [LINE_BEATS-1:0][BLK_W-1:0] powers,
    input logic [     BLK_W-1:0]            len_line,
    input logic [     BLK_W-1:0]            len_node,

    input logic       block_valid,
    input ctx_block_t block,

    input logic             pad_valid,
    input logic [CTX_W-1:0] pad_ctx,
    input logic [BLK_W-1:0] pad_value,

    output logic     data_tag_valid,
    output logic     node_tag_valid,
    output mac_tag_t tag
);

  localparam int CTXS = REQ_DEPTH + NODE_CTXS;

  // GCM keeps the coefficient of x^0 in the top bit of byte 0. The multiplier
  // works with bit i holding x^i, so every byte is bit-reversed at the edges.
  function automatic logic [BLK_W-1:0] to_poly(logic [BLK_W-1:0] value);
    for (int byte_idx = 0; byte_idx < BLK_W / 8; byte_idx++) begin
      for (int bit_idx = 0; bit_idx < 8; bit_idx++) begin
        to_poly[8*byte_idx+bit_idx] = value[8*byte_idx+7-bit_idx];
      end
    end
  endfunction

  // Accumulator index: data contexts first, then node contexts
  function automatic int unsigned ctx_index(logic [CTX_W-1:0] ctx);
    if (ctx[TAG_W]) return REQ_DEPTH + 32'(ctx[TAG_W-1:0]);
    return 32'(ctx[TAG_W-1:0]);
  endfunction

  // ==========================================================================
  // Stage 0: operands
  // ==========================================================================

  // Node bytes 56 to 63 (bytes 8 to 15 of beat 3) are not hashed
  localparam int MASK_BEAT = LINE_BEATS - 1;
  localparam int MASK_LOW = 64;

  logic [ BLK_W-1:0] hashed;
  logic              op_take;
  logic              op_load;
  logic              op_valid_q;
  logic [ CTX_W-1:0] op_ctx_q;
  logic [BEAT_W-1:0] op_beat_q;
  logic [ BLK_W-1:0] op_a_q;
  logic [ BLK_W-1:0] op_b_q;

  always_comb begin
    hashed = block.block;
    if (block.ctx[TAG_W] && block.beat == BEAT_W'(MASK_BEAT)) begin
      hashed[BLK_W-1:MASK_LOW] = '0;
    end
  end

  assign op_take = block_valid && !clear;
  assign op_load = block_valid || op_valid_q || clear;

  // Beat j of a context is multiplied by H^(5-j), held in powers[j]
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid_q <= 1'b0;
      op_ctx_q   <= '0;
      op_beat_q  <= '0;
      op_a_q     <= '0;
      op_b_q     <= '0;
    end else if (op_load) begin
      op_valid_q <= op_take;
      op_ctx_q   <= op_take ? block.ctx : '0;
      op_beat_q  <= op_take ? block.beat : '0;
      op_a_q     <= op_take ? to_poly(hashed) : '0;
      op_b_q     <= op_take ? to_poly(powers[block.beat]) : '0;
    end
  end

  // ==========================================================================
  // Stages 1 and 2: multiply
  // ==========================================================================

  logic              part_valid_q;
  logic [ CTX_W-1:0] part_ctx_q;
  logic [BEAT_W-1:0] part_beat_q;
  logic [ BLK_W-1:0] product;
  logic              prod_valid_q;
  logic [ CTX_W-1:0] prod_ctx_q;
  logic [BEAT_W-1:0] prod_beat_q;
  logic [ BLK_W-1:0] prod_q;
  logic              part_load;
  logic              prod_load;

  ade_ghash_mul u_mul (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (op_valid_q),
      .in_a       (op_a_q),
      .in_b       (op_b_q),
      .out_product(product)
  );

  assign part_load = op_valid_q || part_valid_q || clear;
  assign prod_load = part_valid_q || prod_valid_q || clear;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      part_valid_q <= 1'b0;
      part_ctx_q   <= '0;
      part_beat_q  <= '0;
    end else if (part_load) begin
      part_valid_q <= op_valid_q && !clear;
      part_ctx_q   <= (op_valid_q && !clear) ? op_ctx_q : '0;
      part_beat_q  <= (op_valid_q && !clear) ? op_beat_q : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prod_valid_q <= 1'b0;
      prod_ctx_q   <= '0;
      prod_beat_q  <= '0;
      prod_q       <= '0;
    end else if (prod_load) begin
      prod_valid_q <= part_valid_q && !clear;
      prod_ctx_q   <= (part_valid_q && !clear) ? part_ctx_q : '0;
      prod_beat_q  <= (part_valid_q && !clear) ? part_beat_q : '0;
      prod_q       <= (part_valid_q && !clear) ? product : '0;
    end
  end

  // ==========================================================================
  // Stage 3: context accumulators
  // ==========================================================================

  logic [ CTXS-1:0][     BLK_W-1:0] acc_q;
  logic [ CTXS-1:0][LINE_BEATS-1:0] beats_q;
  logic [ CTXS-1:0]                 pad_q;
  logic [ CTXS-1:0]                 done;
  logic [ CTXS-1:0]                 pick;
  logic [BLK_W-1:0]                 pad_poly;

  assign pad_poly = to_poly(pad_value);

  for (genvar index = 0; index < CTXS; index++) begin : g_ctx
    logic prod_hit;
    logic pad_hit;
    logic acc_load;

    assign prod_hit = prod_valid_q && ctx_index(prod_ctx_q) == index;
    assign pad_hit  = pad_valid && !clear && ctx_index(pad_ctx) == index;
    assign acc_load = clear || pick[index] || prod_hit || pad_hit;

    // A finishing context is emptied for its next use
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        acc_q[index]   <= '0;
        beats_q[index] <= '0;
        pad_q[index]   <= 1'b0;
      end else if (acc_load) begin
        if (clear || pick[index]) begin
          acc_q[index]   <= '0;
          beats_q[index] <= '0;
          pad_q[index]   <= 1'b0;
        end else begin
          acc_q[index] <= acc_q[index] ^ (prod_hit ? prod_q : '0) ^ (pad_hit ? pad_poly : '0);
          if (prod_hit) beats_q[index][prod_beat_q] <= 1'b1;
          if (pad_hit) pad_q[index] <= 1'b1;
        end
      end
    end

    assign done[index] = beats_q[index] == '1 && pad_q[index];
  end

  // ==========================================================================
  // Finish: one context per cycle, the lowest index first
  // ==========================================================================

  logic             fin_valid;
  logic             fin_node;
  logic [CTX_W-1:0] fin_ctx;
  logic [BLK_W-1:0] fin_sum;
  logic [BLK_W-1:0] fin_tag;
  logic             tag_load;

  // Pick is one-hot, so the context is read by AND-OR
  always_comb begin
    logic seen;
    seen = 1'b0;
    for (int index = 0; index < CTXS; index++) begin
      pick[index] = done[index] && !seen && !clear;
      seen = seen || done[index];
    end
  end

  assign fin_valid = pick != '0;
  assign fin_node  = pick[CTXS-1:REQ_DEPTH] != '0;

  always_comb begin
    fin_ctx = '0;
    fin_sum = '0;
    for (int index = 0; index < CTXS; index++) begin
      fin_ctx |= pick[index] ? CTX_W'(index < REQ_DEPTH ? index : index - REQ_DEPTH) : '0;
      fin_sum |= pick[index] ? acc_q[index] : '0;
    end
    fin_ctx[TAG_W] = fin_node;
  end

  assign fin_tag  = to_poly(fin_sum) ^ (fin_node ? len_node : len_line);
  assign tag_load = fin_valid || data_tag_valid || node_tag_valid || clear;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_tag_valid <= 1'b0;
      node_tag_valid <= 1'b0;
      tag            <= '0;
    end else if (tag_load) begin
      data_tag_valid <= fin_valid && !fin_node;
      node_tag_valid <= fin_valid && fin_node;
      tag            <= fin_valid ? mac_tag_t'{fin_ctx, fin_tag} : '0;
    end
  end

endmodule
