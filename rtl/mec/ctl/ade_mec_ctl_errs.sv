// ============================================================================
// ade_mec_ctl_errs.sv : error log and error counters
// ============================================================================

module ade_mec_ctl_errs
  import ade_mec_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic clear,

    // Error events
    input logic             host_err_valid,
    input err_event_t       host_err,
    input logic             host_decerr,
    input logic             req_err_valid,
    input err_event_t       req_err,
    input logic             tree_err_valid,
    input err_event_t       tree_err,
    input logic       [1:0] key_errors,

    // Log and counters
    output logic                           raised,
    output err_event_t                     err_log,
    output logic       [ERR_CODES:1][31:0] counts,
    output logic       [       31:0]       decerr_count
);

  localparam int UNITS = 3;
  localparam int SOURCES = UNITS + 1;
  localparam int SRC_KEY = UNITS;
  localparam int ADD_W = 3;

  // ==========================================================================
  // Events
  // ==========================================================================

  // The unit events are taken into a register first, so the counters and the
  // log start from flops. The KEY errors come from a register already.

  logic       [UNITS-1:0] unit_valid_q;
  err_event_t             unit_event_q [UNITS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unit_valid_q <= '0;
      for (int src = 0; src < UNITS; src++) unit_event_q[src] <= '0;
    end else begin
      unit_valid_q    <= {host_err_valid, tree_err_valid, req_err_valid};
      unit_event_q[0] <= req_err_valid ? req_err : '0;
      unit_event_q[1] <= tree_err_valid ? tree_err : '0;
      unit_event_q[2] <= host_err_valid ? host_err : '0;
    end
  end

  // Sources in tie order: the request unit, the tree unit, the host port,
  // then the KEY errors of this unit.
  logic       [SOURCES-1:0] event_valid;
  err_event_t               events      [SOURCES];

  always_comb begin
    for (int src = 0; src < UNITS; src++) begin
      event_valid[src] = unit_valid_q[src];
      events[src]      = unit_event_q[src];
    end
    event_valid[SRC_KEY] = (key_errors != 2'd0);
    events[SRC_KEY]      = '0;
    events[SRC_KEY].code = ERR_KEY;
  end

  // The lowest code is logged, and of equal codes the earlier source
  logic       first_valid;
  err_event_t first;

  always_comb begin
    first_valid = 1'b0;
    first       = '0;
    for (int src = 0; src < SOURCES; src++) begin
      if (event_valid[src] && (!first_valid || (events[src].code < first.code))) begin
        first_valid = 1'b1;
        first       = events[src];
      end
    end
  end

  assign raised = (event_valid != '0);

  // ==========================================================================
  // Log
  // ==========================================================================

  // A clear acts before the events of its cycle, which are then logged afresh
  err_event_t log_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_q <= '0;
    end else if (first_valid && (clear || (log_q.code == ERR_NONE))) begin
      log_q <= first;
    end else if (clear) begin
      log_q <= '0;
    end
  end

  assign err_log = log_q;

  // ==========================================================================
  // Counters
  // ==========================================================================

  for (genvar code = 1; code <= ERR_CODES; code++) begin : g_count
    logic [31:0] count_q;
    logic [ADD_W-1:0] add;
    logic [32:0] sum;

    always_comb begin
      add = (code == int'(ERR_KEY)) ? ADD_W'(key_errors) : '0;
      for (int src = 0; src < UNITS; src++) begin
        add += ADD_W'(event_valid[src] && (events[src].code == err_code_e'(code)));
      end
    end

    // The clear selects late, so the command decode does not feed the adder
    assign sum = {1'b0, count_q} + 33'(add);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q <= '0;
      end else if (clear) begin
        count_q <= 32'(add);
      end else if (add != '0) begin
        count_q <= sum[32] ? '1 : sum[31:0];
      end
    end

    assign counts[code] = count_q;
  end

  logic [31:0] decerr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decerr_q <= '0;
    end else if (clear) begin
      decerr_q <= 32'(host_decerr);
    end else if (host_decerr && (decerr_q != '1)) begin
      decerr_q <= decerr_q + 32'd1;
    end
  end

  assign decerr_count = decerr_q;

endmodule
