// ============================================================================
// ade_ctl_key.sv : held key load and per-context job counts
// ============================================================================

module ade_ctl_key
  import ade_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic ports_enable,

    // Key port
    input  logic      key_valid,
    output logic      key_ready,
    input  key_load_t key_load,

    // Job accounting
    input logic             job_fire,
    input logic [CTX_W-1:0] job_ctx,
    input logic             cpl_seal_valid,
    input logic [CTX_W-1:0] cpl_seal_ctx,
    input logic             cpl_open_valid,
    input logic [CTX_W-1:0] cpl_open_ctx,

    // Zeroize
    input logic             zeroize_valid,
    input logic [CTX_W-1:0] zeroize_ctx,
    input logic             zeroize_busy,

    // Setup
    output logic     ctl_aes_key_valid,
    input  logic     aes_ctl_key_ready,
    output aes_key_t ctl_aes_key,
    input  logic     ghash_ctl_setup_done,

    // Context table and queues
    output logic                   load_held,
    output logic      [ CTX_W-1:0] load_ctx,
    output logic                   load_start,
    output key_size_e              load_size,
    output logic      [SALT_W-1:0] load_salt,
    output logic      [ SEQ_W-1:0] load_seq,
    output logic                   load_done,
    output logic                   load_open_only,
    output logic                   load_end,
    output logic                   mark_valid,
    output logic      [ CTX_W-1:0] mark_ctx,

    // Observed by the checker
    output logic [$clog2(CPL_DEPTH+1)-1:0] load_older,
    output logic [$clog2(CPL_DEPTH+1)-1:0] load_outstanding
);

  localparam int COUNT_W = $clog2(CPL_DEPTH + 1);
  localparam int SLOTS = 2 ** CTX_W;
  localparam logic [CTX_W:0] CTX_LIMIT = (CTX_W + 1)'(NUM_CTX);

  typedef enum logic [1:0] {
    LOAD_IDLE  = 2'd0,
    LOAD_WAIT  = 2'd1,
    LOAD_SEND  = 2'd2,
    LOAD_SETUP = 2'd3
  } load_phase_e;

  // ==========================================================================
  // Outstanding jobs per context
  // ==========================================================================

  // Counted by the truncated context, as completions carry it, so a job whose
  // context is out of range still balances its own completion.
  logic [COUNT_W-1:0] outstanding[SLOTS];

  for (genvar c = 0; c < SLOTS; c++) begin : g_count
    logic [COUNT_W-1:0] count_q;
    logic               add;
    logic [        1:0] sub;

    assign add = job_fire && (job_ctx == CTX_W'(c));
    assign sub = {1'b0, cpl_seal_valid && (cpl_seal_ctx == CTX_W'(c))} +
                 {1'b0, cpl_open_valid && (cpl_open_ctx == CTX_W'(c))};

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q <= '0;
      end else if (add || (sub != 2'd0)) begin
        count_q <= count_q + COUNT_W'(add) - COUNT_W'(sub);
      end
    end

    assign outstanding[c] = count_q;
  end

  // ==========================================================================
  // Load phase
  // ==========================================================================

  load_phase_e               phase_q;
  logic        [  CTX_W-1:0] ctx_q;
  key_size_e                 size_q;
  logic                      open_only_q;
  logic        [  KEY_W-1:0] key_q;
  logic        [ SALT_W-1:0] salt_q;
  logic        [  SEQ_W-1:0] seq_q;
  logic        [COUNT_W-1:0] older_q;

  logic                      key_fire;
  logic                      key_in_range;
  logic                      load_drop;
  logic                      send_fire;
  logic        [        1:0] accept_done;
  logic        [        1:0] held_done;
  logic        [COUNT_W-1:0] older_accept;

  assign key_ready = ports_enable && (phase_q == LOAD_IDLE);
  assign key_fire = key_valid && key_ready;
  assign key_in_range = {1'b0, key_load.ctx} < CTX_LIMIT;

  assign load_held = (phase_q != LOAD_IDLE);
  assign load_drop = load_held && zeroize_valid && (zeroize_ctx == ctx_q);

  // A setup waits out every zeroize in progress, so no core is still clearing
  // a context while it is set up, and the end pulse of an aborted setup can
  // not be taken for the next load.
  assign load_start = (phase_q == LOAD_WAIT) && (older_q == '0) && !zeroize_busy;

  assign send_fire = ctl_aes_key_valid && aes_ctl_key_ready;
  assign load_done = (phase_q == LOAD_SETUP) && ghash_ctl_setup_done && !load_drop;
  assign load_end = load_done || load_drop;

  // Jobs counted before the load, less those completing in its accepting cycle
  assign accept_done  = {1'b0, cpl_seal_valid && (cpl_seal_ctx == key_load.ctx)} +
                        {1'b0, cpl_open_valid && (cpl_open_ctx == key_load.ctx)};
  assign older_accept = outstanding[key_load.ctx] - COUNT_W'(accept_done);

  // While the load is held every completion of its context is an older job,
  // because the newer ones are marked and cannot dispatch.
  assign held_done = {1'b0, cpl_seal_valid && (cpl_seal_ctx == ctx_q)} +
                     {1'b0, cpl_open_valid && (cpl_open_ctx == ctx_q)};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= LOAD_IDLE;
    end else begin
      case (phase_q)
        LOAD_IDLE:  if (key_fire && key_in_range) phase_q <= LOAD_WAIT;
        LOAD_WAIT:  if (load_drop) phase_q <= LOAD_IDLE;
                    else if (load_start) phase_q <= LOAD_SEND;
        LOAD_SEND:  if (load_drop) phase_q <= LOAD_IDLE;
                    else if (send_fire) phase_q <= LOAD_SETUP;
        LOAD_SETUP: if (load_end) phase_q <= LOAD_IDLE;
        default:    phase_q <= LOAD_IDLE;
      endcase
    end
  end

  // ==========================================================================
  // Held load registers
  // ==========================================================================

  // Key material is cleared once the core has taken it, the rest when the
  // load ends, so nothing of a load stays in the unit beyond its use.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_q       <= '0;
      size_q      <= KEY_128;
      open_only_q <= 1'b0;
      key_q       <= '0;
      salt_q      <= '0;
      seq_q       <= '0;
      older_q     <= '0;
    end else if (key_fire && key_in_range) begin
      ctx_q       <= key_load.ctx;
      size_q      <= key_load.size;
      open_only_q <= key_load.open_only;
      key_q       <= key_load.key;
      salt_q      <= key_load.salt;
      seq_q       <= key_load.seq;
      older_q     <= older_accept;
    end else if (load_end) begin
      ctx_q       <= '0;
      size_q      <= KEY_128;
      open_only_q <= 1'b0;
      key_q       <= '0;
      salt_q      <= '0;
      seq_q       <= '0;
      older_q     <= '0;
    end else begin
      if (phase_q == LOAD_WAIT) older_q <= older_q - COUNT_W'(held_done);
      if (load_start) begin
        salt_q <= '0;
        seq_q  <= '0;
      end
      if (send_fire) key_q <= '0;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign ctl_aes_key_valid = (phase_q == LOAD_SEND) && !load_drop;
  assign ctl_aes_key       = ctl_aes_key_valid ? '{ctx: ctx_q, size: size_q, key: key_q} : '0;

  assign load_ctx          = ctx_q;
  assign load_size         = size_q;
  assign load_salt         = salt_q;
  assign load_seq          = seq_q;
  assign load_open_only    = open_only_q;

  // A job is marked when it arrives with or after a load of its context
  assign mark_valid        = (load_held && !load_end) || (key_fire && key_in_range);
  assign mark_ctx          = load_held ? ctx_q : key_load.ctx;

  assign load_older        = older_q;
  assign load_outstanding  = outstanding[ctx_q];

endmodule
