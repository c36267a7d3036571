// ============================================================================
// ade_ctl_ctx.sv : context table of state, salt and sequence
// ============================================================================

module ade_ctl_ctx
  import ade_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Seal dispatch
    input  logic       [ CTX_W-1:0] seal_ctx,
    output ctx_state_e              seal_state,
    output logic       [SALT_W-1:0] seal_salt,
    output logic       [ SEQ_W-1:0] seal_seq,
    output gran_e                   seal_gran,
    input  logic                    seal_take,

    // Open dispatch
    input  logic       [ CTX_W-1:0] open_ctx,
    output ctx_state_e              open_state,
    output logic       [SALT_W-1:0] open_salt,

    // Register window
    input  logic       [CTX_W-1:0] window_ctx,
    output ctx_state_e             window_state,
    output key_size_e              window_size,
    output logic       [SEQ_W-1:0] window_seq,
    output gran_e                  window_gran,
    input  logic                   gran_write_valid,
    input  gran_e                  gran_write_value,

    // Key load
    input logic      [ CTX_W-1:0] load_ctx,
    input logic                   load_start,
    input key_size_e              load_size,
    input logic      [SALT_W-1:0] load_salt,
    input logic      [ SEQ_W-1:0] load_seq,
    input logic                   load_done,
    input logic                   load_open_only,

    // Zeroize
    input logic             zeroize_valid,
    input logic [CTX_W-1:0] zeroize_ctx
);

  localparam logic [CTX_W:0] CTX_LIMIT = (CTX_W + 1)'(NUM_CTX);

  function automatic logic in_range(logic [CTX_W-1:0] ctx);
    return {1'b0, ctx} < CTX_LIMIT;
  endfunction

  // ==========================================================================
  // Sequence step
  // ==========================================================================

  // The counter stops at all ones, the value that locks the context
  logic             seal_last;
  logic [SEQ_W-1:0] seal_seq_next;

  assign seal_last     = (seal_seq == '1);
  assign seal_seq_next = seal_last ? seal_seq : seal_seq + 1'b1;

  // ==========================================================================
  // Entries
  // ==========================================================================

  ctx_state_e              states[NUM_CTX];
  key_size_e               sizes [NUM_CTX];
  logic       [SALT_W-1:0] salts [NUM_CTX];
  logic       [ SEQ_W-1:0] seqs  [NUM_CTX];
  gran_e                   grans [NUM_CTX];

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_ctx
    ctx_state_e              state_q;
    ctx_state_e              state_d;
    logic                    state_en;
    key_size_e               size_q;
    logic       [SALT_W-1:0] salt_q;
    logic       [ SEQ_W-1:0] seq_q;
    logic       [ SEQ_W-1:0] seq_d;
    logic                    seq_en;
    gran_e                   gran_q;
    logic                    zeroize_hit;
    logic                    start_hit;
    logic                    done_hit;
    logic                    take_hit;
    logic                    gran_hit;

    assign zeroize_hit = zeroize_valid && (zeroize_ctx == CTX_W'(c));
    assign start_hit   = load_start && (load_ctx == CTX_W'(c));
    assign done_hit    = load_done && (load_ctx == CTX_W'(c));
    assign take_hit    = seal_take && (seal_ctx == CTX_W'(c));
    assign gran_hit    = gran_write_valid && (window_ctx == CTX_W'(c));

    // Zeroize wins over every other update of the entry
    always_comb begin
      state_en = 1'b0;
      state_d  = state_q;
      seq_en   = 1'b0;
      seq_d    = seq_q;
      if (zeroize_hit) begin
        state_en = 1'b1;
        state_d  = CTX_EMPTY;
        seq_en   = 1'b1;
        seq_d    = '0;
      end else if (start_hit) begin
        state_en = 1'b1;
        state_d  = CTX_LOADING;
        seq_en   = 1'b1;
        seq_d    = load_seq;
      end else if (done_hit) begin
        state_en = 1'b1;
        state_d  = load_open_only ? CTX_LOCKED : CTX_READY;
      end else if (take_hit) begin
        state_en = seal_last;
        state_d  = CTX_LOCKED;
        seq_en   = 1'b1;
        seq_d    = seal_seq_next;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        state_q <= CTX_EMPTY;
        size_q  <= KEY_128;
        salt_q  <= '0;
        seq_q   <= '0;
        gran_q  <= GRAN_64;
      end else begin
        if (state_en) state_q <= state_d;
        if (seq_en) seq_q <= seq_d;
        if (zeroize_hit) begin
          size_q <= KEY_128;
          salt_q <= '0;
        end else if (start_hit) begin
          size_q <= load_size;
          salt_q <= load_salt;
        end
        if (gran_hit) gran_q <= gran_write_value;
      end
    end

    assign states[c] = state_q;
    assign sizes[c]  = size_q;
    assign salts[c]  = salt_q;
    assign seqs[c]   = seq_q;
    assign grans[c]  = gran_q;
  end

  // ==========================================================================
  // Read ports
  // ==========================================================================

  // A context outside the table reads as EMPTY with zero fields
  always_comb begin
    seal_state   = CTX_EMPTY;
    seal_salt    = '0;
    seal_seq     = '0;
    seal_gran    = GRAN_64;
    open_state   = CTX_EMPTY;
    open_salt    = '0;
    window_state = CTX_EMPTY;
    window_size  = KEY_128;
    window_seq   = '0;
    window_gran  = GRAN_64;

    if (in_range(seal_ctx)) begin
      seal_state = states[seal_ctx];
      seal_salt  = salts[seal_ctx];
      seal_seq   = seqs[seal_ctx];
      seal_gran  = grans[seal_ctx];
    end

    if (in_range(open_ctx)) begin
      open_state = states[open_ctx];
      open_salt  = salts[open_ctx];
    end

    if (in_range(window_ctx)) begin
      window_state = states[window_ctx];
      window_size  = sizes[window_ctx];
      window_seq   = seqs[window_ctx];
      window_gran  = grans[window_ctx];
    end
  end

endmodule
