// ============================================================================
// ade_mec_tree_park.sv : lookups waiting on a walk
// ============================================================================

module ade_mec_tree_park
  import ade_mec_pkg::*;
  import ade_mec_tree_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,

    // Misses from C1 with the walk they wait on
    input logic                   miss_valid,
    input miss_t                  miss,
    input logic                   park_nowalk,
    input logic  [WALK_IDX_W-1:0] park_walk,

    // Walk outcome
    input logic         [WALKS-1:0] walk_done,
    input logic         [WALKS-1:0] walk_fail,
    input logic                     walk_idle_any,
    input tree_status_e [WALKS-1:0] fail_status,
    input node_tag_t    [WALKS-1:0] fail_node,

    // Replays and failure results
    output logic req_valid,
    output op_t  req_op,
    input  logic grant,

    output logic [WALKS-1:0] waiters,
    output logic             empty
);

  localparam int N = REQ_DEPTH;

  logic [    N-1:0]                 valid_q;
  logic [    N-1:0]                 nowalk_q;
  logic [    N-1:0][WALK_IDX_W-1:0] walk_q;
  logic [    N-1:0][    NODE_W-1:0] index_q;
  logic [    N-1:0][       K_W-1:0] k_q;
  logic [    N-1:0]                 incr_q;

  // ==========================================================================
  // Ready lookups
  // ==========================================================================

  // A lookup is ready when its walk has ended, or, parked without a walk,
  // when a walk is idle, so that it can start one.
  logic [    N-1:0]                 ready;
  logic [TAG_W-1:0]                 pick;

  always_comb begin
    pick = '0;
    for (int t = N - 1; t >= 0; t--) begin
      ready[t] = valid_q[t] && (nowalk_q[t] ? walk_idle_any : (walk_done[walk_q[t]] || walk_fail[walk_q[t]]));
      if (ready[t]) pick = TAG_W'(t);
    end
  end

  assign req_valid = |ready;

  always_comb begin
    req_op            = '0;
    req_op.tag        = pick;
    req_op.k          = k_q[pick];
    req_op.incr       = incr_q[pick];
    req_op.replay     = 1'b1;
    req_op.node.index = index_q[pick];
    if (!nowalk_q[pick] && walk_fail[walk_q[pick]]) begin
      req_op.kind   = OP_FAIL;
      req_op.status = fail_status[walk_q[pick]];
      req_op.node   = fail_node[walk_q[pick]];
    end else begin
      req_op.kind = OP_LOOKUP;
    end
  end

  // ==========================================================================
  // Table
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q  <= '0;
      nowalk_q <= '0;
      walk_q   <= '0;
      index_q  <= '0;
      k_q      <= '0;
      incr_q   <= '0;
    end else if (clear) begin
      valid_q <= '0;
    end else begin
      for (int t = 0; t < N; t++) begin
        if (grant && (pick == TAG_W'(t))) valid_q[t] <= 1'b0;
        if (miss_valid && (miss.tag == TAG_W'(t))) begin
          valid_q[t]  <= 1'b1;
          nowalk_q[t] <= park_nowalk;
          walk_q[t]   <= park_walk;
          index_q[t]  <= miss.index;
          k_q[t]      <= miss.k;
          incr_q[t]   <= miss.incr;
        end
      end
    end
  end

  always_comb begin
    for (int w = 0; w < WALKS; w++) begin
      waiters[w] = 1'b0;
      for (int t = 0; t < N; t++) begin
        if (valid_q[t] && !nowalk_q[t] && (walk_q[t] == WALK_IDX_W'(w))) waiters[w] = 1'b1;
      end
    end
  end

  assign empty = !(|valid_q);

endmodule
