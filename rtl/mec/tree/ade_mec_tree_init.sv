// ============================================================================
// ade_mec_tree_init.sv : level bases, init engine and flush engine
// ============================================================================

module ade_mec_tree_init
  import ade_mec_pkg::*;
  import ade_mec_tree_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic zeroize,
    input logic locked,

    // The tree reads META_BASE and LINES_LOG only
    /* verilator lint_off UNUSEDSIGNAL */
    input mec_cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic [LEVEL_SLOTS-1:0][MADDR_W-1:0] level_base,
    output logic [    LEVEL_W-1:0]              top_level,

    // Init engine
    input  logic      init_start,
    output logic      init_done,
    output logic      init_clear,
    output logic      claim_valid,
    output wb_claim_t claim,
    input  logic      claim_ready,

    // Flush engine
    input  logic               flush_start,
    output logic               flush_done,
    input  logic               req_idle,
    input  logic               units_idle,
    input  logic               wb_all_free,
    input  logic               wb_any_fill,
    input  logic               wb_free,
    output logic [LEVEL_W-1:0] flush_level,
    input  logic               flush_found,
    input  logic [ENTRY_W-1:0] flush_entry,
    output logic               flush_req_valid,
    output op_t                flush_req_op,
    input  logic               flush_grant,
    input  logic               flush_back
);

  // ==========================================================================
  // Level bases
  // ==========================================================================

  // Level m starts at META_BASE + 8N + 64 x (nodes of the levels below). The
  // sum of the levels below is 2^(L + 6 - 3m) times 1 + 8 + ... + 8^(m-1),
  // a fixed pattern of ones every third bit, so a shift gives it.
  localparam int LOG_W = LINES_LOG_W + 1;

  function automatic logic [MADDR_W-1:0] ones_every_third(int count);
    logic [MADDR_W-1:0] value;
    value = '0;
    for (int t = 0; t < count; t++) value[3*t] = 1'b1;
    return value;
  endfunction

  function automatic logic [LEVEL_W-1:0] levels_of(logic [LINES_LOG_W-1:0] log);
    if (log <= 5'd9) return LEVEL_W'(2);
    if (log <= 5'd12) return LEVEL_W'(3);
    if (log <= 5'd15) return LEVEL_W'(4);
    if (log <= 5'd18) return LEVEL_W'(5);
    if (log <= 5'd21) return LEVEL_W'(6);
    if (log <= 5'd24) return LEVEL_W'(7);
    return LEVEL_W'(8);
  endfunction

  localparam int HALF_W = MADDR_W / 2;
  localparam int HIGH_W = MADDR_W - HALF_W;

  // The configuration is registered first, and each step after it, because
  // it holds still outside OFF and the bases are needed only from INIT on.
  logic [     BASE_W-1:0]              meta_q;
  logic [LINES_LOG_W-1:0]              log_q;
  logic [    MADDR_W-1:0]              mac_area_q;
  logic [ MAX_LEVELS-1:0][MADDR_W-1:0] span_q;
  logic [    MADDR_W-1:0]              start_q;
  logic [ MAX_LEVELS-1:0][   HALF_W:0] low_q;
  logic [ MAX_LEVELS-1:0][ HIGH_W-1:0] high_a_q;
  logic [ MAX_LEVELS-1:0][ HIGH_W-1:0] high_b_q;
  logic [ MAX_LEVELS-1:0][MADDR_W-1:0] base_q;
  logic [    LEVEL_W-1:0]              top_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meta_q     <= '0;
      log_q      <= '0;
      mac_area_q <= '0;
      span_q     <= '0;
      start_q    <= '0;
      low_q      <= '0;
      high_a_q   <= '0;
      high_b_q   <= '0;
      base_q     <= '0;
      top_q      <= '0;
    end else begin
      meta_q     <= cfg.meta_base;
      log_q      <= cfg.lines_log;
      mac_area_q <= MADDR_W'(1) << (LOG_W'(log_q) + LOG_W'(3));
      start_q    <= {meta_q, 12'h000} + mac_area_q;
      for (int m = 0; m < MAX_LEVELS; m++) begin
        if (32'(log_q) + 6 >= 3 * m) begin
          span_q[m] <= ones_every_third(m) << (32'(log_q) + 6 - 3 * m);
        end else begin
          span_q[m] <= '0;
        end
        // The add is split at the middle, with the carry registered
        low_q[m] <= (HALF_W + 1)'(start_q[HALF_W-1:0]) + (HALF_W + 1)'(span_q[m][HALF_W-1:0]);
        high_a_q[m] <= start_q[MADDR_W-1:HALF_W];
        high_b_q[m] <= span_q[m][MADDR_W-1:HALF_W];
        base_q[m] <= {high_a_q[m] + high_b_q[m] + HIGH_W'(low_q[m][HALF_W]), low_q[m][HALF_W-1:0]};
      end
      top_q <= levels_of(log_q) - LEVEL_W'(1);
    end
  end

  always_comb begin
    level_base = '0;
    for (int m = 0; m < MAX_LEVELS; m++) level_base[m] = base_q[m];
  end
  assign top_level = top_q;

  // ==========================================================================
  // Init engine
  // ==========================================================================

  typedef enum logic [1:0] {
    I_IDLE  = 2'd0,
    I_SETUP = 2'd1,
    I_RUN   = 2'd2,
    I_WAIT  = 2'd3
  } init_state_e;

  init_state_e               init_q;
  logic        [        2:0] setup_q;
  logic        [LEVEL_W-1:0] level_q;
  logic        [ NODE_W-1:0] index_q;
  logic        [ NODE_W-1:0] last_q;
  logic                      level_end;

  // Last node index of a level: 2^(L - 3(m + 1)) - 1
  function automatic logic [NODE_W-1:0] last_index(logic [LINES_LOG_W-1:0] log,
                                                   logic [LEVEL_W-1:0] level);
    return (NODE_W'(1) << (32'(log) - 3 * (32'(level) + 1))) - NODE_W'(1);
  endfunction

  assign level_end   = (index_q == last_q);
  assign claim_valid = (init_q == I_RUN) && !locked;

  always_comb begin
    claim            = '0;
    claim.kind       = WB_INIT;
    claim.node.level = level_q;
    claim.node.index = index_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_q  <= I_IDLE;
      setup_q <= '0;
      level_q <= '0;
      index_q <= '0;
      last_q  <= '0;
    end else if (zeroize || locked) begin
      init_q <= I_IDLE;
    end else begin
      case (init_q)
        I_IDLE: begin
          if (init_start) begin
            init_q  <= I_SETUP;
            setup_q <= '0;
          end
        end
        // The level bases settle in the cycles after the clear
        I_SETUP: begin
          setup_q <= setup_q + 3'd1;
          level_q <= '0;
          index_q <= '0;
          last_q  <= last_index(log_q, '0);
          if (setup_q == 3'd7) init_q <= I_RUN;
        end
        I_RUN: begin
          if (claim_ready) begin
            if (!level_end) begin
              index_q <= index_q + NODE_W'(1);
            end else if (level_q == top_q) begin
              init_q <= I_WAIT;
            end else begin
              level_q <= level_q + LEVEL_W'(1);
              index_q <= '0;
              last_q  <= last_index(log_q, level_q + LEVEL_W'(1));
            end
          end
        end
        I_WAIT: begin
          if (wb_all_free) init_q <= I_IDLE;
        end
        default: init_q <= I_IDLE;
      endcase
    end
  end

  assign init_clear = (init_q == I_IDLE) && init_start && !zeroize;
  assign init_done  = (init_q == I_WAIT) && wb_all_free && !zeroize && !locked;

  // ==========================================================================
  // Flush engine
  // ==========================================================================

  typedef enum logic [2:0] {
    F_IDLE   = 3'd0,
    F_DRAIN  = 3'd1,
    F_SETTLE = 3'd2,
    F_LEVEL  = 3'd3,
    F_BACK   = 3'd4,
    F_FINISH = 3'd5
  } flush_state_e;

  flush_state_e               flush_q;
  logic         [LEVEL_W-1:0] flush_level_q;
  logic         [        1:0] settle_q;

  assign flush_level = flush_level_q;
  assign flush_req_valid = (flush_q == F_LEVEL) && flush_found && wb_free;

  always_comb begin
    flush_req_op       = '0;
    flush_req_op.kind  = OP_FLUSH;
    flush_req_op.entry = flush_entry;
  end

  // Each level waits until the parent increments of the level below have
  // been written, so that its dirty entries are all known.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_q       <= F_IDLE;
      flush_level_q <= '0;
      settle_q      <= '0;
    end else if (zeroize || locked) begin
      flush_q <= F_IDLE;
    end else begin
      case (flush_q)
        F_IDLE: begin
          if (flush_start) flush_q <= F_DRAIN;
        end
        F_DRAIN: begin
          flush_level_q <= '0;
          settle_q      <= '0;
          if (req_idle && units_idle && wb_all_free) flush_q <= F_SETTLE;
        end
        F_SETTLE: begin
          settle_q <= settle_q + 2'd1;
          if (settle_q == 2'd2) flush_q <= F_LEVEL;
        end
        F_LEVEL: begin
          settle_q <= '0;
          if (flush_grant) begin
            flush_q <= F_BACK;
          end else if (!flush_found && !wb_any_fill) begin
            if (flush_level_q == top_q) begin
              flush_q <= F_FINISH;
            end else begin
              flush_level_q <= flush_level_q + LEVEL_W'(1);
              flush_q       <= F_SETTLE;
            end
          end
        end
        F_BACK: begin
          if (flush_back) flush_q <= F_SETTLE;
        end
        F_FINISH: begin
          if (wb_all_free) flush_q <= F_IDLE;
        end
        default: flush_q <= F_IDLE;
      endcase
    end
  end

  assign flush_done = (flush_q == F_FINISH) && wb_all_free && !zeroize && !locked;

endmodule
