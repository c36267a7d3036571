// ============================================================================
// ade_mec_tree_pkg.sv : tree unit operations and slot types
// ============================================================================

package ade_mec_tree_pkg;

  import ade_mec_pkg::*;

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int NODE_BITS = ARITY * CTR_W;
  localparam int ENTRY_W = (META_ENTRIES > 1) ? $clog2(META_ENTRIES) : 1;
  localparam int WALK_IDX_W = (WALKS > 1) ? $clog2(WALKS) : 1;
  localparam int WB_IDX_W = (WB_DEPTH > 1) ? $clog2(WB_DEPTH) : 1;
  localparam int K_W = 3;
  localparam int LEVEL_SLOTS = 1 << LEVEL_W;
  localparam int WB_SLOTS = 1 << WB_IDX_W;
  localparam int PIN_W = 4;
  localparam int KIDS_W = 4;

  // ==========================================================================
  // Types
  // ==========================================================================

  typedef struct packed {
    logic [LEVEL_W-1:0] level;
    logic [NODE_W-1:0]  index;
  } node_tag_t;

  typedef enum logic [3:0] {
    OP_LOOKUP = 4'd0,
    OP_FAIL   = 4'd1,
    OP_WALK   = 4'd2,
    OP_FIND   = 4'd3,
    OP_ALLOC  = 4'd4,
    OP_READ   = 4'd5,
    OP_INSERT = 4'd6,
    OP_UNPIN  = 4'd7,
    OP_PARENT = 4'd8,
    OP_FLUSH  = 4'd9
  } op_e;

  // One operation of the pipeline. node is the compare key, the node of an
  // insert or the failed node; k is the counter within the node.
  typedef struct packed {
    op_e                   kind;
    node_tag_t             node;
    logic [K_W-1:0]        k;
    logic [ENTRY_W-1:0]    entry;
    logic [ENTRY_W-1:0]    parent;
    logic                  top;
    logic [TAG_W-1:0]      tag;
    logic                  incr;
    logic                  replay;
    tree_status_e          status;
    logic [WALK_IDX_W-1:0] walk;
    logic [WB_IDX_W-1:0]   slot;
    logic                  evict;
  } op_t;

  // Outcome of the C0 stage
  typedef struct packed {
    logic                hit;
    logic                infetch;
    logic                ok;
    logic                copy;
    logic [ENTRY_W-1:0]  entry;
    logic [WB_IDX_W-1:0] slot;
  } c0_result_t;

  typedef enum logic [1:0] {
    WB_EVICT = 2'd0,
    WB_FLUSH = 2'd1,
    WB_INIT  = 2'd2
  } wb_kind_e;

  // A write-back slot taken by an eviction, a flush or the init engine
  typedef struct packed {
    logic [WB_IDX_W-1:0] slot;
    wb_kind_e            kind;
    node_tag_t           node;
    logic [ENTRY_W-1:0]  parent;
    logic                top;
  } wb_claim_t;

  // A lookup that missed, handed to the walks
  typedef struct packed {
    logic [TAG_W-1:0]  tag;
    logic [NODE_W-1:0] index;
    logic [K_W-1:0]    k;
    logic              incr;
  } miss_t;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  // J0 of a node MAC: parent counter, kind m + 1, node index, then 00 00 00 01
  function automatic logic [BLK_W-1:0] node_j0(logic [CTR_W-1:0] counter, node_tag_t node);
    logic [BLK_W-1:0] j0;
    j0          = '0;
    j0[55:0]    = counter;
    j0[63:56]   = 8'(node.level) + 8'd1;
    j0[95:64]   = 32'(node.index);
    j0[127:120] = 8'h01;
    return j0;
  endfunction

  // Ancestor index of a level-0 node at level m
  function automatic logic [NODE_W-1:0] ancestor(logic [NODE_W-1:0] index,
                                                 logic [LEVEL_W-1:0] level);
    return index >> (3 * 32'(level));
  endfunction

  // Address of a node from the level bases
  function automatic logic [MADDR_W-1:0] node_addr(logic [MADDR_W-1:0] base,
                                                   logic [NODE_W-1:0] index);
    return base + (MADDR_W'(index) << 6);
  endfunction

endpackage
