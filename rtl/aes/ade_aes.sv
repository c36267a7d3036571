// ============================================================================
// ade_aes.sv : shared AES-CTR pipeline with per-context round keys
// ============================================================================

module ade_aes
  import ade_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic             ctl_all_seal_slot,
    input logic             ctl_all_zeroize_valid,
    input logic [CTX_W-1:0] ctl_all_zeroize_ctx,

    // Block requests
    input logic     pack_aes_req_valid,
    input aes_req_t pack_aes_req,
    input logic     obuf_aes_req_valid,
    input aes_req_t obuf_aes_req,

    // Block responses
    output logic     aes_seal_rsp_valid,
    output aes_rsp_t aes_seal_rsp,
    output logic     aes_open_rsp_valid,
    output aes_rsp_t aes_open_rsp,

    // Key setup
    input  logic     ctl_aes_key_valid,
    output logic     aes_ctl_key_ready,
    input  aes_key_t ctl_aes_key,
    output logic     aes_ghash_h_valid,
    output ghash_h_t aes_ghash_h,

    output logic aes_ctl_sweep_done
);

  // ==========================================================================
  // Pipeline shape
  // ==========================================================================

  // Request register, two stages that wait for round key 0, 28 round stages
  // and the output register.
  localparam int ROUNDS = 14;
  localparam int KEYS = ROUNDS + 1;
  localparam int ENTRY_STAGES = 3;
  localparam int PIPE_LAT = ENTRY_STAGES + 2 * ROUNDS + 1;
  localparam int DATA_DEPTH = 32;
  localparam int DATA_PTR_W = $clog2(DATA_DEPTH);
  localparam int DATA_LAG = AES_LAT - 2;

  if (PIPE_LAT != AES_LAT) begin : g_lat_check
    $error("AES_LAT in ade_pkg does not match the pipeline depth");
  end

  logic zeroize_valid;
  logic [CTX_W-1:0] zeroize_ctx;

  assign zeroize_valid = ctl_all_zeroize_valid;
  assign zeroize_ctx   = ctl_all_zeroize_ctx;

  // ==========================================================================
  // Per-context key state
  // ==========================================================================

  logic      [NUM_CTX-1:0] key_loaded_q;
  logic      [NUM_CTX-1:0] key_size_q;

  logic                    kx_done;
  logic      [  CTX_W-1:0] kx_done_ctx;
  key_size_e               kx_done_size;
  logic                    kx_accept;
  logic                    h_valid;

  assign kx_accept = ctl_aes_key_valid && aes_ctl_key_ready;
  assign h_valid   = kx_done && !(zeroize_valid && kx_done_ctx == zeroize_ctx);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_loaded_q <= '0;
      key_size_q   <= '0;
    end else begin
      if (kx_accept) key_loaded_q[ctl_aes_key.ctx] <= 1'b0;
      if (h_valid) begin
        key_loaded_q[kx_done_ctx] <= 1'b1;
        key_size_q[kx_done_ctx]   <= kx_done_size;
      end
      if (zeroize_valid) begin
        key_loaded_q[zeroize_ctx] <= 1'b0;
        key_size_q[zeroize_ctx]   <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Sweep and zeroize writes
  // ==========================================================================

  logic             sweep_done_q;
  logic             zero_wr_q;
  logic [CTX_W-1:0] zero_ctx_q;
  logic             flush_valid_q;
  logic [CTX_W-1:0] flush_ctx_q;
  logic             clear_wr;
  logic [CTX_W-1:0] clear_ctx;

  ade_slot_clear u_slot_clear (
      .clk          (clk),
      .rst_n        (rst_n),
      .zeroize_valid(zeroize_valid),
      .zeroize_ctx  (zeroize_ctx),
      .zero_wr_q    (zero_wr_q),
      .zero_ctx_q   (zero_ctx_q),
      .clear_wr     (clear_wr),
      .clear_ctx    (clear_ctx),
      .flush_valid_q(flush_valid_q),
      .flush_ctx_q  (flush_ctx_q),
      .sweep_done_q (sweep_done_q)
  );

  assign aes_ctl_sweep_done = sweep_done_q;

  // ==========================================================================
  // Key setup
  // ==========================================================================

  logic                  kx_wr_valid;
  logic      [      3:0] kx_wr_round;
  logic      [CTX_W-1:0] kx_wr_ctx;
  logic      [BLK_W-1:0] kx_wr_key;
  logic                  kx_step_valid;
  logic      [      3:0] kx_step;
  logic                  kx_phase;
  key_size_e             kx_size;
  logic      [BLK_W-1:0] kx_round_key;
  logic                  kx_clear;
  logic      [BLK_W-1:0] hash_key;

  // Read by the checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic                  kx_busy;
  /* verilator lint_on UNUSEDSIGNAL */

  ade_aes_keyexp u_keyexp (
      .clk          (clk),
      .rst_n        (rst_n),
      .enable       (sweep_done_q),
      .hold         (clear_wr),
      .zeroize_valid(zero_wr_q),
      .zeroize_ctx  (zero_ctx_q),
      .key_valid    (ctl_aes_key_valid),
      .key_ready    (aes_ctl_key_ready),
      .key          (ctl_aes_key),
      .wr_valid     (kx_wr_valid),
      .wr_round     (kx_wr_round),
      .wr_ctx       (kx_wr_ctx),
      .wr_key       (kx_wr_key),
      .step_valid   (kx_step_valid),
      .step         (kx_step),
      .phase        (kx_phase),
      .size         (kx_size),
      .round_key    (kx_round_key),
      .clear        (kx_clear),
      .busy         (kx_busy),
      .done         (kx_done),
      .done_ctx     (kx_done_ctx),
      .done_size    (kx_done_size)
  );

  ade_aes_hcalc u_hcalc (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (kx_clear),
      .step_valid(kx_step_valid),
      .step      (kx_step),
      .phase     (kx_phase),
      .size      (kx_size),
      .round_key (kx_round_key),
      .h         (hash_key)
  );

  // Only the valid is gated by a zeroize in the same cycle. The data is gated
  // by the registered done, so no wide path runs from the zeroize port to an
  // output port.
  assign aes_ghash_h_valid = h_valid;
  assign aes_ghash_h.ctx   = kx_done ? kx_done_ctx : '0;
  assign aes_ghash_h.h     = kx_done ? hash_key : '0;

  // ==========================================================================
  // Request register
  // ==========================================================================

  logic                 req_valid;
  aes_req_t             req;
  logic                 req_ctx_known;
  logic                 req_kill;
  logic     [BLK_W-1:0] req_data;

  // Each stream owns its slot. A request outside its slot is dropped.
  assign req_valid = ctl_all_seal_slot ? pack_aes_req_valid : obuf_aes_req_valid;
  assign req = ctl_all_seal_slot ? pack_aes_req : obuf_aes_req;

  // A block of a context without a finished key setup is killed at entry.
  assign req_ctx_known = 32'(req.side.ctx) < NUM_CTX;
  assign req_kill = !req_ctx_known || !key_loaded_q[req.side.ctx] ||
      (zeroize_valid && req.side.ctx == zeroize_ctx);
  assign req_data = req_kill ? '0 : req.data;

  logic                  entry_valid_q[ENTRY_STAGES];
  logic                  entry_seal_q [ENTRY_STAGES];
  logic                  entry_kill_q [ENTRY_STAGES];
  key_size_e             entry_size_q [ENTRY_STAGES];
  blk_side_t             entry_side_q [ENTRY_STAGES];
  logic      [BLK_W-1:0] entry_ctr_q  [ENTRY_STAGES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid_q[0] <= 1'b0;
      entry_seal_q[0]  <= 1'b0;
      entry_kill_q[0]  <= 1'b0;
      entry_size_q[0]  <= KEY_128;
      entry_side_q[0]  <= '0;
      entry_ctr_q[0]   <= '0;
    end else begin
      entry_valid_q[0] <= req_valid;
      entry_seal_q[0] <= req_valid && ctl_all_seal_slot;
      entry_kill_q[0] <= req_valid && req_kill;
      entry_size_q[0] <= (req_valid && !req_kill) ? key_size_e'(key_size_q[req.side.ctx]) : KEY_128;
      entry_side_q[0] <= req_valid ? req.side : '0;
      entry_ctr_q[0] <= (req_valid && !req_kill) ? req.ctr : '0;
    end
  end

  // Two stages while round key 0 is read
  for (genvar s = 1; s < ENTRY_STAGES; s++) begin : g_entry
    logic kill_now;

    assign kill_now = entry_kill_q[s-1] ||
        (zeroize_valid && entry_valid_q[s-1] && entry_side_q[s-1].ctx == zeroize_ctx);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        entry_valid_q[s] <= 1'b0;
        entry_seal_q[s]  <= 1'b0;
        entry_kill_q[s]  <= 1'b0;
        entry_size_q[s]  <= KEY_128;
        entry_side_q[s]  <= '0;
        entry_ctr_q[s]   <= '0;
      end else begin
        entry_valid_q[s] <= entry_valid_q[s-1];
        entry_seal_q[s]  <= entry_seal_q[s-1];
        entry_kill_q[s]  <= entry_valid_q[s-1] && kill_now;
        entry_size_q[s]  <= entry_size_q[s-1];
        entry_side_q[s]  <= entry_side_q[s-1];
        entry_ctr_q[s]   <= entry_kill_q[s-1] ? '0 : entry_ctr_q[s-1];
      end
    end
  end

  // ==========================================================================
  // Data line beside the rounds
  // ==========================================================================

  logic [DATA_PTR_W-1:0] data_ptr_q;
  logic [DATA_PTR_W-1:0] data_rd_ptr;
  logic                  data_rd_en;
  logic [     BLK_W-1:0] data_rd;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) data_ptr_q <= '0;
    else data_ptr_q <= data_ptr_q + 1'b1;
  end

  assign data_rd_ptr = data_ptr_q - DATA_PTR_W'(DATA_LAG);

  ade_ram_1r1w #(
      .WIDTH(BLK_W),
      .DEPTH(DATA_DEPTH)
  ) u_data_ram (
      .clk    (clk),
      .wr_en  (req_valid),
      .wr_addr(data_ptr_q),
      .wr_data(req_data),
      .rd_en  (data_rd_en),
      .rd_addr(data_rd_ptr),
      .rd_data(data_rd)
  );

  // ==========================================================================
  // Rounds
  // ==========================================================================

  // Index r holds round r. Index 0 of the out_* arrays is the block entering
  // round 1, and index 0 of the mid_* arrays is the stage before it.
  logic                  mid_valid[ROUNDS+1];
  logic                  mid_kill [ROUNDS+1];
  key_size_e             mid_size [ROUNDS+1];
  blk_side_t             mid_side [ROUNDS+1];
  logic                  out_valid[ROUNDS+1];
  logic                  out_seal [ROUNDS+1];
  logic                  out_kill [ROUNDS+1];
  key_size_e             out_size [ROUNDS+1];
  blk_side_t             out_side [ROUNDS+1];
  logic      [BLK_W-1:0] out_state[ROUNDS+1];
  logic      [BLK_W-1:0] round_key[    KEYS];

  assign mid_valid[0] = entry_valid_q[1];
  assign mid_kill[0]  = entry_kill_q[1];
  assign mid_size[0]  = entry_size_q[1];
  assign mid_side[0]  = entry_side_q[1];

  assign out_valid[0] = entry_valid_q[2];
  assign out_seal[0]  = entry_seal_q[2];
  assign out_kill[0]  = entry_kill_q[2];
  assign out_size[0]  = entry_size_q[2];
  assign out_side[0]  = entry_side_q[2];
  assign out_state[0] = entry_ctr_q[2];

  for (genvar r = 1; r <= ROUNDS; r++) begin : g_round
    ade_aes_round #(
        .ROUND(r)
    ) u_round (
        .clk          (clk),
        .rst_n        (rst_n),
        .zeroize_valid(zeroize_valid),
        .zeroize_ctx  (zeroize_ctx),
        .in_valid     (out_valid[r-1]),
        .in_seal      (out_seal[r-1]),
        .in_kill      (out_kill[r-1]),
        .in_size      (out_size[r-1]),
        .in_side      (out_side[r-1]),
        .in_state     (out_state[r-1]),
        .in_whiten_key((r == 1) ? round_key[0] : '0),
        .round_key    (round_key[r]),
        .mid_valid    (mid_valid[r]),
        .mid_kill     (mid_kill[r]),
        .mid_size     (mid_size[r]),
        .mid_side     (mid_side[r]),
        .out_valid    (out_valid[r]),
        .out_seal     (out_seal[r]),
        .out_kill     (out_kill[r]),
        .out_size     (out_size[r]),
        .out_side     (out_side[r]),
        .out_state    (out_state[r])
    );
  end

  // ==========================================================================
  // Round-key caches
  // ==========================================================================

  // Key r is read while its block sits two stages ahead of the MixColumns
  // stage of round r, that is in mid_*[r-1]. Key 0 is read from the request
  // register.
  logic             ahead_valid[KEYS];
  logic [CTX_W-1:0] ahead_ctx  [KEYS];

  assign ahead_valid[0] = entry_valid_q[0] && !entry_kill_q[0];
  assign ahead_ctx[0]   = entry_side_q[0].ctx;

  for (genvar r = 1; r < KEYS; r++) begin : g_ahead
    assign ahead_valid[r] = mid_valid[r-1] && !mid_kill[r-1] &&
        (r <= 10 || mid_size[r-1] == KEY_256);
    assign ahead_ctx[r] = mid_side[r-1].ctx;
  end

  for (genvar r = 0; r < KEYS; r++) begin : g_rkey
    ade_aes_rkey u_rkey (
        .clk          (clk),
        .rst_n        (rst_n),
        .zeroize_valid(zeroize_valid),
        .zeroize_ctx  (zeroize_ctx),
        .wr_en        (clear_wr || (kx_wr_valid && kx_wr_round == 4'(r))),
        .wr_ctx       (clear_wr ? clear_ctx : kx_wr_ctx),
        .wr_key       (clear_wr ? '0 : kx_wr_key),
        .ahead_valid  (ahead_valid[r]),
        .ahead_ctx    (ahead_ctx[r]),
        .flush_valid  (flush_valid_q),
        .flush_ctx    (flush_ctx_q),
        .round_key    (round_key[r])
    );
  end

  // ==========================================================================
  // Response
  // ==========================================================================

  logic     last_kill_now;
  logic     last_active;
  logic     rsp_valid_q;
  logic     rsp_seal_q;
  aes_rsp_t rsp_q;

  assign data_rd_en = mid_valid[ROUNDS];

  assign last_kill_now = out_kill[ROUNDS] ||
      (zeroize_valid && out_valid[ROUNDS] && out_side[ROUNDS].ctx == zeroize_ctx);
  assign last_active = out_valid[ROUNDS] && !last_kill_now;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid_q <= 1'b0;
      rsp_seal_q  <= 1'b0;
      rsp_q       <= '0;
    end else begin
      rsp_valid_q <= out_valid[ROUNDS];
      rsp_seal_q <= out_seal[ROUNDS];
      rsp_q.side <= out_side[ROUNDS];
      rsp_q.kill <= out_valid[ROUNDS] && last_kill_now;
      rsp_q.din <= last_active ? data_rd : '0;
      rsp_q.dout    <= !last_active ? '0 :
          out_side[ROUNDS].pass ? data_rd : data_rd ^ out_state[ROUNDS];
    end
  end

  assign aes_seal_rsp_valid = rsp_valid_q && rsp_seal_q;
  assign aes_open_rsp_valid = rsp_valid_q && !rsp_seal_q;
  assign aes_seal_rsp = rsp_seal_q ? rsp_q : '0;
  assign aes_open_rsp = rsp_seal_q ? '0 : rsp_q;

endmodule
