// ============================================================================
// ade_mec_ctl_keys.sv : key store and INIT admission
// ============================================================================

module ade_mec_ctl_keys
  import ade_mec_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic ports_enable,

    // Key port
    input  logic             key_valid,
    output logic             key_ready,
    input  logic [      1:0] key_sel,
    input  logic             key_256,
    input  logic [KEY_W-1:0] key_data,

    // Block state
    input logic                   open,
    input logic                   clear,
    input logic                   wipe,
    input logic [     BASE_W-1:0] data_base,
    input logic [     BASE_W-1:0] meta_base,
    input logic [LINES_LOG_W-1:0] lines_log,

    // INIT command
    input  logic init_request,
    output logic init_accept,

    // Key material for the setup sequence
    output logic [KEY_W-1:0] k1,
    output logic [KEY_W-1:0] k2,
    output logic [KEY_W-1:0] k3,
    output logic [BLK_W-1:0] nonce,
    output logic             keys_256,

    // Status and KEY errors
    output logic [3:0] loaded,
    output logic [1:0] key_errors
);

  localparam int UNITS_W = BASE_W + 1;
  localparam int LL_VALUES = 2 ** LINES_LOG_W;
  localparam logic [UNITS_W-1:0] SpaceEnd = UNITS_W'(1) << BASE_W;

  // ==========================================================================
  // Area sizes in 4 KiB units
  // ==========================================================================

  // Metadata bytes: the MAC area (8 per line) and every node level, rounded
  // up to whole units because the top levels can be smaller than one.
  function automatic logic [UNITS_W-1:0] meta_units_of(int log_lines);
    logic [63:0] bytes;
    int          levels;
    bytes = '0;
    if (log_lines >= MIN_LINES_LOG) begin
      levels = (log_lines - 3 + 2) / 3;
      bytes  = 64'd1 << (log_lines + 3);
      for (int level = 0; level < levels; level++) begin
        bytes += 64'd1 << (log_lines + 3 - 3 * level);
      end
    end
    return UNITS_W'((bytes + 64'd4095) >> 12);
  endfunction

  function automatic logic [UNITS_W-1:0] data_units_of(int log_lines);
    return (log_lines >= MIN_LINES_LOG) ? UNITS_W'(64'd1 << (log_lines - 6)) : '0;
  endfunction

  // Constant tables over every LINES_LOG value
  logic [UNITS_W-1:0] meta_table[LL_VALUES];
  logic [UNITS_W-1:0] data_table[LL_VALUES];

  for (genvar entry = 0; entry < LL_VALUES; entry++) begin : g_table
    assign meta_table[entry] = meta_units_of(entry);
    assign data_table[entry] = data_units_of(entry);
  end

  // ==========================================================================
  // Configuration check
  // ==========================================================================

  // The area ends are summed in the cycle after a configuration write, and
  // the register port leaves at least one cycle before the next write, so
  // the sums are current for any INIT.
  logic [UNITS_W-1:0] data_end_q;
  logic [UNITS_W-1:0] meta_end_q;
  logic               lines_ok;
  logic               cfg_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_end_q <= '0;
      meta_end_q <= '0;
    end else begin
      data_end_q <= {1'b0, data_base} + data_table[lines_log];
      meta_end_q <= {1'b0, meta_base} + meta_table[lines_log];
    end
  end

  assign lines_ok = (lines_log >= LINES_LOG_W'(MIN_LINES_LOG)) &&
                    (lines_log <= LINES_LOG_W'(MAX_LINES_LOG));

  assign cfg_ok = lines_ok && (data_end_q <= SpaceEnd) && (meta_end_q <= SpaceEnd) &&
                  ((data_end_q <= {1'b0, meta_base}) || (meta_end_q <= {1'b0, data_base}));

  // ==========================================================================
  // Key writes
  // ==========================================================================

  logic [KEY_W-1:0] k1_q;
  logic [KEY_W-1:0] k2_q;
  logic [KEY_W-1:0] k3_q;
  logic [BLK_W-1:0] nonce_q;
  logic [      3:0] loaded_q;
  logic [      2:0] size_q;
  logic             xts_equal_q;
  logic             keys_256_q;

  logic             key_fire;
  logic             store;
  logic             drop;
  logic [      3:0] store_sel;
  logic [KEY_W-1:0] key_in;
  logic [KEY_W-1:0] key_other;
  logic             key_match;

  // Every key write is taken. Outside OFF, or during a zeroize, it is dropped.
  assign key_ready = ports_enable;
  assign key_fire  = key_valid && key_ready;
  assign store     = key_fire && open;
  assign drop      = key_fire && !open;

  always_comb begin
    store_sel = '0;
    store_sel[key_sel] = store;
  end

  assign key_in = key_256 ? key_data : {128'd0, key_data[127:0]};

  // K1 and K2 are compared when either is written, against the one held
  assign key_other = (key_sel == KEY_K1) ? k2_q : k1_q;
  assign key_match = (key_in == key_other);

  // ==========================================================================
  // INIT admission
  // ==========================================================================

  // A key written in the cycle of the command counts for it.
  logic [3:0] loaded_now;
  logic [2:0] size_now;
  logic       xts_equal_now;
  logic       sizes_agree;

  always_comb begin
    loaded_now = loaded_q | store_sel;
    size_now   = size_q;
    for (int sel = 0; sel < 3; sel++) begin
      if (store_sel[sel]) size_now[sel] = key_256;
    end
  end

  assign xts_equal_now = (store_sel[KEY_K1] || store_sel[KEY_K2]) ? key_match : xts_equal_q;
  assign sizes_agree = (size_now == 3'b000) || (size_now == 3'b111);

  assign init_accept = init_request && open && (loaded_now == 4'hf) && sizes_agree &&
                       !xts_equal_now && cfg_ok;

  // ==========================================================================
  // Key registers
  // ==========================================================================

  // A zeroize clears the marks in the cycle after its command and the values
  // a cycle later, from a register, so the command decode drives no wide
  // clear. A key written in the cycle of the command is wiped with the
  // others. The values also go once the setup sequence has used them.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loaded_q <= '0;
      size_q   <= '0;
    end else if (clear) begin
      loaded_q <= '0;
      size_q   <= '0;
    end else begin
      loaded_q <= init_accept ? 4'h0 : loaded_now;
      size_q   <= size_now;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      k1_q        <= '0;
      k2_q        <= '0;
      k3_q        <= '0;
      nonce_q     <= '0;
      xts_equal_q <= 1'b1;
    end else if (wipe) begin
      k1_q        <= '0;
      k2_q        <= '0;
      k3_q        <= '0;
      nonce_q     <= '0;
      xts_equal_q <= 1'b1;
    end else begin
      if (store_sel[KEY_K1]) k1_q <= key_in;
      if (store_sel[KEY_K2]) k2_q <= key_in;
      if (store_sel[KEY_K3]) k3_q <= key_in;
      if (store_sel[KEY_NONCE]) nonce_q <= key_data[BLK_W-1:0];
      if (store_sel[KEY_K1] || store_sel[KEY_K2]) xts_equal_q <= key_match;
    end
  end

  // Key size fixed by the last accepted INIT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      keys_256_q <= 1'b0;
    end else if (clear) begin
      keys_256_q <= 1'b0;
    end else if (init_accept) begin
      keys_256_q <= size_now[0];
    end
  end

  // ==========================================================================
  // KEY errors
  // ==========================================================================

  // A dropped key write and a refused INIT can meet in one cycle, and both
  // count. They are raised from a register, a cycle after the cause.
  logic [1:0] key_errors_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_errors_q <= '0;
    end else begin
      key_errors_q <= 2'(drop) + 2'(init_request && !init_accept);
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign k1         = k1_q;
  assign k2         = k2_q;
  assign k3         = k3_q;
  assign nonce      = nonce_q;
  assign keys_256   = keys_256_q;
  assign loaded     = loaded_q;
  assign key_errors = key_errors_q;

endmodule
