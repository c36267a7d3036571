// ============================================================================
// ade_mec_tree_pipe.sv : operation pipeline, node RAM and counter updates
// ============================================================================

module ade_mec_tree_pipe
  import ade_mec_pkg::*;
  import ade_mec_tree_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,

    // Granted operation
    input logic op_valid,
    input op_t  op,

    // C0 stage, compared by the tags
    output logic       c0_valid,
    output op_t        c0_op,
    input  c0_result_t c0_res,

    // C1 stage: compare results, misses
    output logic       c1_valid,
    output op_t        c1_op,
    output c0_result_t c1_res,
    output logic       miss_valid,
    output miss_t      miss,
    output logic       hit_event,

    // Fetched nodes of the walks, read by inserts
    input logic [WALKS-1:0][NODE_BITS-1:0] walk_line,

    // C3 stage: copies into write-back slots
    output logic                 copy_valid,
    output logic [ WB_IDX_W-1:0] copy_slot,
    output logic [NODE_BITS-1:0] copy_line,

    // C4 stage
    output logic             c4_valid,
    output op_t              c4_op,
    output logic             c4_write,
    output logic             c4_limit,
    output logic [CTR_W-1:0] c4_counter,

    output logic         result_valid,
    output tree_result_t result,

    output logic busy
);

  typedef struct packed {
    logic       valid;
    op_t        op;
    c0_result_t res;
  } stage1_t;

  typedef struct packed {
    logic valid;
    op_t  op;
    logic copy;
    logic ram;
    logic from_c4;
    logic from_last;
  } stage2_t;

  typedef struct packed {
    logic                 valid;
    op_t                  op;
    logic                 copy;
    logic                 from_c4;
    logic [NODE_BITS-1:0] line;
  } stage3_t;

  typedef struct packed {
    logic                 valid;
    op_t                  op;
    logic                 write;
    logic                 limit;
    logic [CTR_W-1:0]     counter;
    logic [NODE_BITS-1:0] line;
  } stage4_t;

  logic                    p0_valid_q;
  op_t                     p0_op_q;
  stage1_t                 p1_q;
  stage2_t                 p2_q;
  stage3_t                 p3_q;
  stage4_t                 p4_q;
  logic    [NODE_BITS-1:0] last_q;

  // Operations that carry the node's words from C2 on
  function automatic logic carries(op_e kind);
    return (kind == OP_LOOKUP) || (kind == OP_READ) || (kind == OP_PARENT) || (kind == OP_INSERT) ||
        (kind == OP_FLUSH) || (kind == OP_ALLOC);
  endfunction

  // ==========================================================================
  // C0: operation register
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p0_valid_q <= 1'b0;
      p0_op_q    <= '0;
    end else if (clear) begin
      p0_valid_q <= 1'b0;
      p0_op_q    <= '0;
    end else begin
      p0_valid_q <= op_valid;
      p0_op_q    <= op_valid ? op : p0_op_q;
    end
  end

  assign c0_valid = p0_valid_q;
  assign c0_op    = p0_op_q;

  // ==========================================================================
  // C1: RAM read
  // ==========================================================================

  op_t c0_next_op;

  always_comb begin
    c0_next_op = p0_op_q;
    if ((p0_op_q.kind == OP_LOOKUP) || (p0_op_q.kind == OP_WALK) || (p0_op_q.kind == OP_FIND) ||
        (p0_op_q.kind == OP_ALLOC)) begin
      c0_next_op.entry = c0_res.entry;
    end
    if (c0_res.copy) c0_next_op.slot = c0_res.slot;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_q <= '0;
    end else if (clear) begin
      p1_q <= '0;
    end else begin
      p1_q.valid <= p0_valid_q;
      if (p0_valid_q) begin
        p1_q.op  <= c0_next_op;
        p1_q.res <= c0_res;
      end
    end
  end

  logic c1_ram;
  logic c1_go;
  logic c1_copy;

  assign c1_copy = p1_q.res.copy && ((p1_q.op.kind == OP_ALLOC) || (p1_q.op.kind == OP_FLUSH));
  assign c1_ram = p1_q.valid && (((p1_q.op.kind == OP_LOOKUP) && p1_q.res.hit) ||
      (p1_q.op.kind == OP_READ) || (p1_q.op.kind == OP_PARENT) || c1_copy);
  assign c1_go = c1_ram || (p1_q.valid && ((p1_q.op.kind == OP_INSERT) ||
      (p1_q.op.kind == OP_UNPIN) || (p1_q.op.kind == OP_FAIL)));

  assign c1_valid = p1_q.valid;
  assign c1_op = p1_q.op;
  assign c1_res = p1_q.res;

  assign miss_valid = p1_q.valid && (p1_q.op.kind == OP_LOOKUP) && !p1_q.res.hit;
  always_comb begin
    miss       = '0;
    miss.tag   = p1_q.op.tag;
    miss.index = p1_q.op.node.index;
    miss.k     = p1_q.op.k;
    miss.incr  = p1_q.op.incr;
  end
  assign hit_event = p1_q.valid && (p1_q.op.kind == OP_LOOKUP) && p1_q.res.hit && !p1_q.op.replay;

  logic [NODE_BITS-1:0] ram_data;

  ade_ram_1r1w #(
      .WIDTH(NODE_BITS),
      .DEPTH(META_ENTRIES)
  ) u_ram (
      .clk    (clk),
      .wr_en  (p4_q.valid && p4_q.write),
      .wr_addr(p4_q.op.entry),
      .wr_data(p4_q.line),
      .rd_en  (c1_ram),
      .rd_addr(p1_q.op.entry),
      .rd_data(ram_data)
  );

  // The RAM read of this cycle misses the writes of C4 now and in the next
  // cycle, so the words come from those stages when they name the entry.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p2_q <= '0;
    end else if (clear) begin
      p2_q <= '0;
    end else begin
      p2_q.valid <= c1_go;
      if (c1_go) begin
        p2_q.op        <= p1_q.op;
        p2_q.copy      <= c1_copy;
        p2_q.ram       <= c1_ram;
        p2_q.from_c4   <= p3_q.valid && carries(p3_q.op.kind) && (p3_q.op.entry == p1_q.op.entry);
        p2_q.from_last <= p4_q.valid && carries(p4_q.op.kind) && (p4_q.op.entry == p1_q.op.entry);
      end
    end
  end

  // ==========================================================================
  // C2: RAM data
  // ==========================================================================

  logic [NODE_BITS-1:0] c2_line;

  assign c2_line = p2_q.from_c4 ? p4_q.line : (p2_q.from_last ? last_q : ram_data);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p3_q <= '0;
    end else if (clear) begin
      p3_q <= '0;
    end else begin
      p3_q.valid <= p2_q.valid;
      if (p2_q.valid) begin
        p3_q.op      <= p2_q.op;
        p3_q.copy    <= p2_q.copy;
        p3_q.from_c4 <= p3_q.valid && carries(p3_q.op.kind) && (p3_q.op.entry == p2_q.op.entry);
        p3_q.line    <= p2_q.ram ? c2_line : '0;
      end
    end
  end

  // ==========================================================================
  // C3: counter update
  // ==========================================================================

  logic [NODE_BITS-1:0] base;
  logic [CTR_W-1:0] counter;
  logic [CTR_W-1:0] counter_next;
  logic step;
  logic limit;
  logic write;
  logic [NODE_BITS-1:0] line_next;

  always_comb begin
    if (p3_q.op.kind == OP_INSERT) base = walk_line[p3_q.op.walk];
    else if (p3_q.from_c4) base = p4_q.line;
    else base = p3_q.line;
  end

  assign counter = base[CTR_W*p3_q.op.k+:CTR_W];
  assign counter_next = counter + CTR_W'(1);
  assign step = ((p3_q.op.kind == OP_LOOKUP) && p3_q.op.incr) || (p3_q.op.kind == OP_PARENT);
  assign limit = step && (counter == CTR_MAX);
  assign write = (p3_q.op.kind == OP_INSERT) || (step && !limit);

  always_comb begin
    line_next = base;
    if (step && !limit) line_next[CTR_W*p3_q.op.k+:CTR_W] = counter_next;
  end

  assign copy_valid = p3_q.valid && p3_q.copy;
  assign copy_slot  = p3_q.op.slot;
  assign copy_line  = base;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p4_q <= '0;
    end else if (clear) begin
      p4_q <= '0;
    end else begin
      p4_q.valid <= p3_q.valid;
      if (p3_q.valid) begin
        p4_q.op      <= p3_q.op;
        p4_q.write   <= write;
        p4_q.limit   <= limit;
        p4_q.counter <= (step && !limit) ? counter_next : counter;
        p4_q.line    <= line_next;
      end
    end
  end

  // ==========================================================================
  // C4: RAM write and results
  // ==========================================================================

  // Words of the write of the previous cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_q <= '0;
    end else if (p4_q.valid) begin
      last_q <= p4_q.line;
    end
  end

  assign c4_valid     = p4_q.valid;
  assign c4_op        = p4_q.op;
  assign c4_write     = p4_q.write;
  assign c4_limit     = p4_q.limit;
  assign c4_counter   = p4_q.counter;

  assign result_valid = p4_q.valid && ((p4_q.op.kind == OP_LOOKUP) || (p4_q.op.kind == OP_FAIL));

  always_comb begin
    result     = '0;
    result.tag = p4_q.op.tag;
    if (p4_q.op.kind == OP_FAIL) begin
      result.status = p4_q.op.status;
      result.level  = p4_q.op.node.level;
    end else begin
      result.status  = p4_q.limit ? TREE_COUNTER : TREE_OK;
      result.counter = p4_q.counter;
    end
  end

  assign busy = p0_valid_q || p1_q.valid || p2_q.valid || p3_q.valid || p4_q.valid;

endmodule
