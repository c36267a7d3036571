// ============================================================================
// ade_dfl_tree_build.sv : length-limited Huffman code of one alphabet
// ============================================================================

module ade_dfl_tree_build #(
    parameter int SYMS    = 286,
    parameter int LIMIT   = 15,
    parameter int COUNT_W = 15,
    parameter int SYM_W   = $clog2(SYMS),
    parameter int LEN_W   = $clog2(LIMIT + 1)
) (
    input logic clk,
    input logic rst_n,

    // Counts in symbol order, one a cycle after start
    input logic               start,
    input logic               scan_valid,
    input logic [  SYM_W-1:0] scan_sym,
    input logic [COUNT_W-1:0] scan_count,

    output logic             done,
    output logic [SYM_W-1:0] top_sym,

    // Every symbol in ascending order, result three cycles later
    input  logic             walk_valid,
    input  logic [SYM_W-1:0] walk_sym,
    output logic             code_valid,
    output logic [LEN_W-1:0] code_len,
    output logic [LIMIT-1:0] code_bits
);

  localparam int NUM_W = SYM_W + 1;
  localparam int NODES = SYMS / 2;
  localparam int STACK = SYMS - 1;
  localparam int DEPTH_STEP = 8;
  localparam int TAKE_W = $clog2(2 * DEPTH_STEP + 1);

  typedef enum logic [2:0] {
    PH_IDLE,
    PH_SCAN,
    PH_FEW,
    PH_MERGE,
    PH_DEPTH,
    PH_FIX,
    PH_CODES,
    PH_DONE
  } phase_e;

  phase_e                  phase_q;

  // Leaves sorted by count, then symbol
  logic   [      SYMS-1:0] leaf_valid_q;
  logic   [   COUNT_W-1:0] leaf_count_q       [        SYMS];
  logic   [     SYM_W-1:0] leaf_sym_q         [        SYMS];
  logic   [      SYMS-1:0] leaf_stays;

  // Node queue and internal children per node, newest first
  logic   [     NODES-1:0] node_valid_q;
  logic   [   COUNT_W-1:0] node_weight_q      [       NODES];
  logic   [           1:0] child_q            [       STACK];

  // Rank of each symbol along the sorted list
  logic   [      SYMS-1:0] has_len_q;
  logic   [     SYM_W-1:0] rank_q             [        SYMS];
  logic   [     SYM_W-1:0] rank_next_q;

  logic   [     NUM_W-1:0] used_q;
  logic   [     SYM_W-1:0] first_used_q;
  logic   [     SYM_W-1:0] top_sym_q;
  logic   [     SYM_W-1:0] steps_left_q;
  logic   [     SYM_W-1:0] few_first;
  logic   [     SYM_W-1:0] few_other;

  // Merge step
  logic                    first_leaf;
  logic                    second_leaf;
  logic   [   COUNT_W-1:0] sum_leaves;
  logic   [   COUNT_W-1:0] sum_mixed;
  logic   [   COUNT_W-1:0] sum_nodes;
  logic   [   COUNT_W-1:0] weight_sum;
  logic   [           1:0] leaf_take;
  logic   [           1:0] node_take;
  logic   [     NODES-1:0] node_kept;
  logic   [     NODES-1:0] node_append;

  // Depth pass
  logic   [     SYM_W-1:0] depth_q;
  logic   [     SYM_W-1:0] level_nodes_q;
  logic   [     SYM_W-1:0] level_left_q;
  logic   [     SYM_W-1:0] child_sum_q;
  logic   [     SYM_W-1:0] depth_take;
  logic   [DEPTH_STEP-1:0] child_mask;
  logic   [           2:0] child_pair         [DEPTH_STEP/2];
  logic   [    TAKE_W-1:0] child_take;
  logic   [     SYM_W-1:0] child_sum;
  logic   [     SYM_W-1:0] level_left;
  logic   [     NUM_W-1:0] level_leaves;
  logic   [     LEN_W-1:0] level_index;
  logic                    level_deep;

  // Length counts and overflow fix
  logic   [     NUM_W-1:0] bl_count_q         [     LIMIT+1];
  logic   [     NUM_W-1:0] overflow_q;
  logic   [     LEN_W-1:0] fix_index;
  logic                    fix_batch;
  logic                    fix_pair;
  logic   [           1:0] fix_follow;
  logic   [     NUM_W-1:0] fix_half;
  logic   [     NUM_W-1:0] fix_steps;
  logic   [     NUM_W-1:0] fix_drop;
  logic                    fix_found;

  // Canonical codes and rank bounds
  logic   [     LEN_W-1:0] code_step_q;
  logic   [       LIMIT:0] code_run_q;
  logic   [       LIMIT:0] code_run;
  logic   [       LIMIT:0] code_run_pair;
  logic   [     NUM_W-1:0] bound_run_q;
  logic   [     NUM_W-1:0] bound_run;
  logic   [     NUM_W-1:0] bound_run_pair;
  logic   [     LEN_W-1:0] bound_index;
  logic   [     LEN_W-1:0] bound_index_pair;
  logic                    code_pair;
  logic   [     LEN_W-1:0] fetch_step;
  logic   [     NUM_W-1:0] code_low_q;
  logic   [     NUM_W-1:0] code_high_q;
  logic   [     NUM_W-1:0] bound_high_q;
  logic   [     NUM_W-1:0] bound_low_q;
  logic   [     LIMIT-1:0] next_code_q        [     LIMIT+1];
  logic   [     NUM_W-1:0] bound_q            [     LIMIT+1];

  // Walk
  logic                    walk_valid_q;
  logic   [     LEN_W-1:0] walk_len_q;
  logic   [     LEN_W-1:0] walk_len;
  logic   [     SYM_W-1:0] walk_rank;
  logic                    walk_has_len;
  logic                    rank_valid_q;
  logic   [     SYM_W-1:0] walk_rank_q;
  logic                    walk_has_len_q;
  logic   [     LIMIT-1:0] walk_code;
  logic   [     LIMIT-1:0] walk_code_reversed;
  logic   [       LEN_W:0] walk_shift;
  logic                    code_valid_q;
  logic   [     LEN_W-1:0] code_len_q;
  logic   [     LIMIT-1:0] code_bits_q;

  // ==========================================================================
  // Insertion into the sorted list
  // ==========================================================================

  // A new leaf goes after every leaf whose count is not above its own. The
  // counts arrive in symbol order, so equal counts stay in symbol order.
  always_comb begin
    for (int i = 0; i < SYMS; i++) begin
      leaf_stays[i] = leaf_valid_q[i] && (leaf_count_q[i] <= scan_count);
    end
  end

  // ==========================================================================
  // Merge step
  // ==========================================================================

  // Two picks a cycle from the heads of both queues, the leaf on a tie. The
  // three possible sums are formed beside the compares, which keeps the
  // adder off the path through the picks.
  always_comb begin
    sum_leaves = leaf_count_q[0] + leaf_count_q[1];
    sum_mixed  = leaf_count_q[0] + node_weight_q[0];
    sum_nodes  = node_weight_q[0] + node_weight_q[1];

    first_leaf = leaf_valid_q[0] && (!node_valid_q[0] || (leaf_count_q[0] <= node_weight_q[0]));
    if (first_leaf) begin
      second_leaf = leaf_valid_q[1] && (!node_valid_q[0] || (leaf_count_q[1] <= node_weight_q[0]));
    end else begin
      second_leaf = leaf_valid_q[0] && (!node_valid_q[1] || (leaf_count_q[0] <= node_weight_q[1]));
    end

    if (first_leaf && second_leaf) weight_sum = sum_leaves;
    else if (first_leaf || second_leaf) weight_sum = sum_mixed;
    else weight_sum = sum_nodes;
    leaf_take = 2'(first_leaf) + 2'(second_leaf);
    node_take = 2'd2 - leaf_take;
  end

  // The new node goes to the first free cell after the taken nodes leave
  always_comb begin
    node_kept = node_valid_q >> node_take;
    for (int i = 0; i < NODES; i++) begin
      node_append[i] = !node_kept[i] && ((i == 0) || node_kept[(i>0)?i-1 : 0]);
    end
  end

  // ==========================================================================
  // Depth pass
  // ==========================================================================

  // The nodes leave the stack root first, which is breadth-first order, so
  // the internal nodes of one depth are consecutive. Up to eight are taken a
  // cycle, never across a depth.
  always_comb begin
    depth_take = (level_left_q < SYM_W'(DEPTH_STEP)) ? level_left_q : SYM_W'(DEPTH_STEP);
    for (int j = 0; j < DEPTH_STEP; j++) child_mask[j] = (level_left_q > SYM_W'(j));

    // Masked pairs, then one sum, which keeps the eight adds off a chain
    child_take = '0;
    for (int p = 0; p < DEPTH_STEP / 2; p++) begin
      child_pair[p] = 3'(child_q[2*p] & {2{child_mask[2*p]}}) +
          3'(child_q[2*p+1] & {2{child_mask[2*p+1]}});
      child_take = child_take + TAKE_W'(child_pair[p]);
    end
    child_sum = child_sum_q + SYM_W'(child_take);
    level_left = level_left_q - depth_take;
    level_leaves = {level_nodes_q, 1'b0} - NUM_W'(child_sum);
    level_deep = (NUM_W'(depth_q) + 1'b1) > NUM_W'(LIMIT);
    level_index = level_deep ? LEN_W'(LIMIT) : LEN_W'(depth_q + 1'b1);
  end

  // ==========================================================================
  // Overflow fix and codes
  // ==========================================================================

  always_comb begin
    fix_index = '0;
    fix_found = 1'b0;
    for (int k = 1; k < LIMIT; k++) begin
      if (bl_count_q[k] != '0) begin
        fix_index = LEN_W'(k);
        fix_found = 1'b1;
      end
    end
  end

  // Steps at LIMIT-1 repeat with the same index: one per pair of
  // overflowing leaves, at most the leaves there. A step at LIMIT-2 leaves
  // two leaves at LIMIT-1, and the up to two steps that follow there are
  // taken with it.
  always_comb begin
    fix_batch  = (fix_index == LEN_W'(LIMIT - 1));
    fix_pair   = (fix_index == LEN_W'(LIMIT - 2));
    fix_half   = (overflow_q + 1'b1) >> 1;
    fix_follow = '0;
    if (fix_pair && overflow_q > NUM_W'(4)) fix_follow = 2'd2;
    else if (fix_pair && overflow_q > NUM_W'(2)) fix_follow = 2'd1;
    if (!fix_batch) fix_steps = NUM_W'(1) + NUM_W'(fix_follow);
    else if (bl_count_q[LIMIT-1] < fix_half) fix_steps = bl_count_q[LIMIT-1];
    else fix_steps = fix_half;
    fix_drop = {fix_steps[NUM_W-2:0], 1'b0};
  end

  // Two lengths a cycle, the second one only while it is within the limit.
  // The counts of each step are read a cycle ahead, which keeps the count
  // multiplexers off the path through the adds.
  always_comb begin
    fetch_step = (phase_q == PH_CODES) ? code_step_q + LEN_W'(2) : LEN_W'(1);
    code_run = (code_run_q + (LIMIT + 1)'(code_low_q)) << 1;
    bound_index = LEN_W'((LEN_W + 1)'(LIMIT + 1) - (LEN_W + 1)'(code_step_q));
    bound_run = bound_run_q + bound_high_q;
    code_pair = (code_step_q < LEN_W'(LIMIT));
    bound_index_pair = bound_index - 1'b1;
    code_run_pair = (code_run_q << 2) + ((LIMIT + 1)'(code_low_q) << 2) +
        ((LIMIT + 1)'(code_high_q) << 1);
    bound_run_pair = bound_run_q + bound_high_q + bound_low_q;
  end

  // The step that follows PH_FEW sees the two lengths of 1 that it writes
  always_ff @(posedge clk) begin
    if (phase_q == PH_FIX || phase_q == PH_FEW || phase_q == PH_CODES) begin
      code_low_q   <= bl_count_q[fetch_step-1'b1];
      code_high_q  <= (phase_q == PH_FEW) ? NUM_W'(2) : bl_count_q[fetch_step];
      bound_high_q <= bl_count_q[LEN_W'((LEN_W+1)'(LIMIT+1)-(LEN_W+1)'(fetch_step))];
      bound_low_q  <= bl_count_q[LEN_W'((LEN_W+1)'(LIMIT)-(LEN_W+1)'(fetch_step))];
    end
  end

  // ==========================================================================
  // Few symbols
  // ==========================================================================

  // With one used symbol the lowest other one gets length 1 beside it
  assign few_first = (used_q == '0) ? '0 : first_used_q;
  assign few_other = (few_first == '0) ? SYM_W'(1) : '0;

  // ==========================================================================
  // Phases
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q      <= PH_IDLE;
      leaf_valid_q <= '0;
      node_valid_q <= '0;
      has_len_q    <= '0;
      used_q       <= '0;
      steps_left_q <= '0;
      rank_next_q  <= '0;
      overflow_q   <= '0;
      code_step_q  <= '0;
    end else begin
      case (phase_q)
        PH_SCAN: begin
          if (scan_valid) begin
            if (scan_count != '0) begin
              leaf_valid_q <= {leaf_valid_q[SYMS-2:0], 1'b1};
              used_q       <= used_q + 1'b1;
            end
            if (scan_sym == SYM_W'(SYMS - 1)) begin
              if ((used_q + NUM_W'(scan_count != '0)) < NUM_W'(2)) begin
                phase_q <= PH_FEW;
              end else begin
                phase_q      <= PH_MERGE;
                steps_left_q <= SYM_W'(used_q + NUM_W'(scan_count != '0) - 1'b1);
              end
            end
          end
        end

        PH_FEW: begin
          has_len_q[few_first] <= 1'b1;
          has_len_q[few_other] <= 1'b1;
          code_step_q          <= LEN_W'(1);
          phase_q              <= PH_CODES;
        end

        PH_MERGE: begin
          leaf_valid_q <= leaf_valid_q >> leaf_take;
          node_valid_q <= node_kept | node_append;
          rank_next_q  <= rank_next_q + SYM_W'(leaf_take);
          if (leaf_take != '0) has_len_q[leaf_sym_q[0]] <= 1'b1;
          if (leaf_take == 2'd2) has_len_q[leaf_sym_q[1]] <= 1'b1;
          steps_left_q <= steps_left_q - 1'b1;
          if (steps_left_q == SYM_W'(1)) phase_q <= PH_DEPTH;
        end

        PH_DEPTH: begin
          if (level_left == '0 && child_sum == '0) phase_q <= PH_FIX;
          // Every node below the limit counts, leaves and internal nodes alike
          if (level_left == '0 && level_deep) overflow_q <= overflow_q + {level_nodes_q, 1'b0};
        end

        PH_FIX: begin
          if (overflow_q == '0 || !fix_found) begin
            code_step_q <= LEN_W'(1);
            phase_q     <= PH_CODES;
          end else begin
            overflow_q <= (overflow_q > fix_drop) ? overflow_q - fix_drop : '0;
          end
        end

        PH_CODES: begin
          code_step_q <= code_step_q + LEN_W'(2);
          if (code_step_q >= LEN_W'(LIMIT - 1)) phase_q <= PH_DONE;
        end

        default: ;
      endcase

      if (start) begin
        phase_q      <= PH_SCAN;
        leaf_valid_q <= '0;
        node_valid_q <= '0;
        has_len_q    <= '0;
        used_q       <= '0;
        rank_next_q  <= '0;
        overflow_q   <= '0;
      end
    end
  end

  // ==========================================================================
  // Sorted list, node queue and stack
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (phase_q == PH_SCAN && scan_valid && scan_count != '0) begin
      for (int i = 0; i < SYMS; i++) begin
        if (!leaf_stays[i]) begin
          if (i == 0 || leaf_stays[(i>0)?i-1 : 0]) begin
            leaf_count_q[i] <= scan_count;
            leaf_sym_q[i]   <= scan_sym;
          end else begin
            leaf_count_q[i] <= leaf_count_q[(i>0)?i-1 : 0];
            leaf_sym_q[i]   <= leaf_sym_q[(i>0)?i-1 : 0];
          end
        end
      end
    end

    if (phase_q == PH_MERGE) begin
      for (int i = 0; i < SYMS; i++) begin
        if (leaf_take == 2'd1 && i + 1 < SYMS) begin
          leaf_count_q[i] <= leaf_count_q[(i+1<SYMS)?i+1 : i];
          leaf_sym_q[i]   <= leaf_sym_q[(i+1<SYMS)?i+1 : i];
        end
        if (leaf_take == 2'd2 && i + 2 < SYMS) begin
          leaf_count_q[i] <= leaf_count_q[(i+2<SYMS)?i+2 : i];
          leaf_sym_q[i]   <= leaf_sym_q[(i+2<SYMS)?i+2 : i];
        end
      end

      for (int i = 0; i < NODES; i++) begin
        if (node_append[i]) begin
          node_weight_q[i] <= weight_sum;
        end else if (node_take == 2'd1 && i + 1 < NODES) begin
          node_weight_q[i] <= node_weight_q[(i+1<NODES)?i+1 : i];
        end else if (node_take == 2'd2 && i + 2 < NODES) begin
          node_weight_q[i] <= node_weight_q[(i+2<NODES)?i+2 : i];
        end
      end

      child_q[0] <= node_take;
      for (int i = 1; i < STACK; i++) child_q[i] <= child_q[i-1];

      if (leaf_take != '0) rank_q[leaf_sym_q[0]] <= rank_next_q;
      if (leaf_take == 2'd2) rank_q[leaf_sym_q[1]] <= rank_next_q + 1'b1;
    end

    if (phase_q == PH_DEPTH) begin
      for (int i = 0; i < STACK; i++) begin
        for (int j = 1; j <= DEPTH_STEP; j++) begin
          if (depth_take == SYM_W'(j) && i + j < STACK) child_q[i] <= child_q[(i+j<STACK)?i+j : i];
        end
      end
    end

    if (phase_q == PH_FEW) begin
      rank_q[few_first] <= '0;
      rank_q[few_other] <= SYM_W'(1);
    end
  end

  // ==========================================================================
  // Scan results
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (phase_q == PH_SCAN && scan_valid && scan_count != '0) begin
      if (used_q == '0) first_used_q <= scan_sym;
      top_sym_q <= scan_sym;
    end
    if (phase_q == PH_FEW) begin
      top_sym_q <= (few_first > few_other) ? few_first : few_other;
    end
  end

  // ==========================================================================
  // Depth pass, fix and code steps
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k <= LIMIT; k++) bl_count_q[k] <= '0;
      depth_q       <= '0;
      level_nodes_q <= '0;
      level_left_q  <= '0;
      child_sum_q   <= '0;
      code_run_q    <= '0;
      bound_run_q   <= '0;
    end else if (start) begin
      for (int k = 0; k <= LIMIT; k++) bl_count_q[k] <= '0;
      depth_q       <= '0;
      level_nodes_q <= SYM_W'(1);
      level_left_q  <= SYM_W'(1);
      child_sum_q   <= '0;
      code_run_q    <= '0;
      bound_run_q   <= '0;
    end else begin
      if (phase_q == PH_FEW) bl_count_q[1] <= NUM_W'(2);

      if (phase_q == PH_DEPTH) begin
        if (level_left == '0) begin
          bl_count_q[level_index] <= bl_count_q[level_index] + level_leaves;
          depth_q                 <= depth_q + 1'b1;
          level_nodes_q           <= child_sum;
          level_left_q            <= child_sum;
          child_sum_q             <= '0;
        end else begin
          level_left_q <= level_left;
          child_sum_q  <= child_sum;
        end
      end

      // One leaf of the deepest length below the limit moves down a level,
      // making room for two leaves there, and one leaf leaves the limit.
      // While that length is LIMIT-1, the steps repeat with the same index,
      // so they are taken together.
      if (phase_q == PH_FIX && overflow_q != '0 && fix_found && fix_batch) begin
        bl_count_q[LIMIT-1] <= bl_count_q[LIMIT-1] - fix_steps;
        bl_count_q[LIMIT]   <= bl_count_q[LIMIT] + fix_steps;
      end else if (phase_q == PH_FIX && overflow_q != '0 && fix_found && fix_pair) begin
        bl_count_q[LIMIT-2] <= bl_count_q[LIMIT-2] - 1'b1;
        bl_count_q[LIMIT-1] <= bl_count_q[LIMIT-1] + NUM_W'(2) - NUM_W'(fix_follow);
        bl_count_q[LIMIT]   <= bl_count_q[LIMIT] - 1'b1 + NUM_W'(fix_follow);
      end else if (phase_q == PH_FIX && overflow_q != '0 && fix_found) begin
        for (int k = 1; k <= LIMIT; k++) begin
          if (LEN_W'(k) == fix_index) begin
            bl_count_q[k] <= bl_count_q[k] - 1'b1;
          end else if (LEN_W'(k) == fix_index + 1'b1 && k == LIMIT) begin
            bl_count_q[k] <= bl_count_q[k] + 1'b1;
          end else if (LEN_W'(k) == fix_index + 1'b1) begin
            bl_count_q[k] <= bl_count_q[k] + NUM_W'(2);
          end else if (k == LIMIT) begin
            bl_count_q[k] <= bl_count_q[k] - 1'b1;
          end
        end
      end

      if (phase_q == PH_CODES) begin
        code_run_q  <= code_pair ? code_run_pair : code_run;
        bound_run_q <= code_pair ? bound_run_pair : bound_run;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (phase_q == PH_CODES) begin
      next_code_q[code_step_q] <= code_run[LIMIT-1:0];
      bound_q[bound_index]     <= bound_run;
      if (code_pair) begin
        next_code_q[code_step_q+1'b1] <= code_run_pair[LIMIT-1:0];
        bound_q[bound_index_pair]     <= bound_run_pair;
      end
    end

    if (walk_valid_q && walk_len_q != '0) begin
      next_code_q[walk_len_q] <= next_code_q[walk_len_q] + 1'b1;
    end
  end

  // ==========================================================================
  // Walk
  // ==========================================================================

  // The length of a symbol follows from its rank: the first bl_count[LIMIT]
  // ranks get LIMIT, the next bl_count[LIMIT-1] get LIMIT-1, and so on.
  always_comb begin
    walk_rank    = '0;
    walk_has_len = 1'b0;
    for (int s = 0; s < SYMS; s++) begin
      if (walk_sym == SYM_W'(s)) begin
        walk_rank    = rank_q[s];
        walk_has_len = has_len_q[s];
      end
    end
    walk_len = '0;
    for (int k = 1; k <= LIMIT; k++) begin
      if (NUM_W'(walk_rank_q) < bound_q[k]) walk_len = walk_len + 1'b1;
    end
    if (!walk_has_len_q) walk_len = '0;
  end

  always_comb begin
    walk_code = next_code_q[walk_len_q];
    for (int i = 0; i < LIMIT; i++) walk_code_reversed[i] = walk_code[LIMIT-1-i];
    walk_shift = (LEN_W + 1)'(LIMIT) - (LEN_W + 1)'(walk_len_q);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rank_valid_q <= 1'b0;
      walk_valid_q <= 1'b0;
      code_valid_q <= 1'b0;
    end else begin
      rank_valid_q <= walk_valid && (phase_q == PH_DONE);
      walk_valid_q <= rank_valid_q;
      code_valid_q <= walk_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    walk_rank_q    <= walk_rank;
    walk_has_len_q <= walk_has_len;
    walk_len_q     <= walk_len;
    code_len_q     <= walk_len_q;
    code_bits_q    <= (walk_len_q == '0) ? '0 : walk_code_reversed >> walk_shift;
  end

  assign done       = (phase_q == PH_DONE);
  assign top_sym    = top_sym_q;
  assign code_valid = code_valid_q;
  assign code_len   = code_len_q;
  assign code_bits  = code_bits_q;

endmodule
