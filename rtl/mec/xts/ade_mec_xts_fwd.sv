// ============================================================================
// ade_mec_xts_fwd.sv : forward AES pipeline for tweaks, pads and data
// ============================================================================

module ade_mec_xts_fwd
  import ade_mec_pkg::*;
#(
    parameter int RK_COUNT = 15
) (
    input logic clk,
    input logic rst_n,

    input logic clear,
    input logic key_256_in,

    input logic [RK_COUNT-1:0][BLK_W-1:0] k1_keys,
    input logic [RK_COUNT-1:0][BLK_W-1:0] k2_keys,
    input logic [RK_COUNT-1:0][BLK_W-1:0] km_keys,

    // Job granted by the arbiter
    input logic     job_valid,
    input xts_job_t job,

    // Tweak reads: whitening, then the output
    output logic [1:0][ TAG_W-1:0] tweak_tag,
    output logic [1:0][BEAT_W-1:0] tweak_beat,
    input  logic [1:0][ BLK_W-1:0] tweak_value,

    // Tweak into the table
    output logic             tweak_write_valid,
    output logic [TAG_W-1:0] tweak_write_tag,
    output logic [BLK_W-1:0] tweak_write_value,

    // Results
    output logic                   done_valid,
    output logic      [ TAG_W-1:0] done_tag,
    output logic                   pad_valid,
    output logic                   data_valid,
    output mac_lane_e              out_lane,
    output logic      [ CTX_W-1:0] out_ctx,
    output logic      [BEAT_W-1:0] out_beat,
    output logic      [ BLK_W-1:0] out_block
);

  localparam int ROUNDS = RK_COUNT - 1;
  localparam int LAST_OF_128 = 10;

  typedef struct packed {
    xts_job_e          kind;
    mac_lane_e         lane;
    logic [CTX_W-1:0]  ctx;
    logic [BEAT_W-1:0] beat;
  } side_t;

  localparam int SIDE_W = $bits(side_t);

  // The key size changes only while no block is in flight
  logic key_256;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_256 <= 1'b0;
    end else if (key_256 != key_256_in) begin
      key_256 <= key_256_in;
    end
  end

  function automatic rk_sel_e key_of(xts_job_e kind);
    case (kind)
      XJOB_TWEAK: return RK_K2;
      XJOB_PAD:   return RK_KM;
      default:    return RK_K1;
    endcase
  endfunction

  // ==========================================================================
  // Stage 0: granted job
  // ==========================================================================

  logic                job_valid_q;
  rk_sel_e             job_key_q;
  side_t               job_side_q;
  logic    [BLK_W-1:0] job_block_q;
  logic                job_take;
  logic                job_load;

  // A reserved kind is dropped here
  assign job_take = job_valid && !clear && job.kind != XJOB_RSVD;
  assign job_load = job_take || job_valid_q || clear;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_valid_q <= 1'b0;
      job_key_q   <= RK_K1;
      job_side_q  <= '0;
      job_block_q <= '0;
    end else if (job_load) begin
      job_valid_q <= job_take;
      job_key_q   <= job_take ? key_of(job.kind) : RK_K1;
      job_side_q  <= job_take ? side_t'{job.kind, job.lane, job.ctx, job.beat} : '0;
      job_block_q <= job_take ? job.block : '0;
    end
  end

  // ==========================================================================
  // Stage 1: tweak and round-key whitening
  // ==========================================================================

  logic                white_valid_q;
  rk_sel_e             white_key_q;
  side_t               white_side_q;
  logic    [BLK_W-1:0] white_state_q;
  logic    [BLK_W-1:0] white_tweak;
  logic    [BLK_W-1:0] white_key;
  logic                white_take;
  logic                white_load;

  assign tweak_tag[0]  = job_side_q.ctx[TAG_W-1:0];
  assign tweak_beat[0] = job_side_q.beat;
  assign white_tweak   = (job_side_q.kind == XJOB_DATA) ? tweak_value[0] : '0;

  always_comb begin
    case (job_key_q)
      RK_K2:   white_key = k2_keys[0];
      RK_KM:   white_key = km_keys[0];
      default: white_key = k1_keys[0];
    endcase
  end

  assign white_take = job_valid_q && !clear;
  assign white_load = job_valid_q || white_valid_q || clear;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      white_valid_q <= 1'b0;
      white_key_q   <= RK_K1;
      white_side_q  <= '0;
      white_state_q <= '0;
    end else if (white_load) begin
      white_valid_q <= white_take;
      white_key_q   <= white_take ? job_key_q : RK_K1;
      white_side_q  <= white_take ? job_side_q : '0;
      white_state_q <= white_take ? job_block_q ^ white_tweak ^ white_key : '0;
    end
  end

  // ==========================================================================
  // Rounds
  // ==========================================================================

  // AES-128 leaves after round 10, whose MixColumns is then skipped, and
  // rounds 11 to 14 stay empty.
  // The key select of the last round has no reader
  logic    [ROUNDS:0]             round_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  rk_sel_e [ROUNDS:0]             round_key;
  /* verilator lint_on UNUSEDSIGNAL */
  logic    [ROUNDS:0][SIDE_W-1:0] round_side;
  logic    [ROUNDS:0][ BLK_W-1:0] round_state;

  assign round_valid[0] = white_valid_q;
  assign round_key[0]   = white_key_q;
  assign round_side[0]  = white_side_q;
  assign round_state[0] = white_state_q;

  for (genvar round = 1; round <= ROUNDS; round++) begin : g_round
    logic enter;
    logic mix_en;

    if (round > LAST_OF_128) begin : g_extra
      assign enter = round_valid[round-1] && key_256;
    end else begin : g_base
      assign enter = round_valid[round-1];
    end

    if (round == ROUNDS) begin : g_last
      assign mix_en = 1'b0;
    end else if (round == LAST_OF_128) begin : g_last_of_128
      assign mix_en = key_256;
    end else begin : g_inner
      assign mix_en = 1'b1;
    end

    ade_mec_xts_fround #(
        .SIDE_W(SIDE_W)
    ) u_round (
        .clk      (clk),
        .rst_n    (rst_n),
        .clear    (clear),
        .mix_en   (mix_en),
        .key_k1   (k1_keys[round]),
        .key_k2   (k2_keys[round]),
        .key_km   (km_keys[round]),
        .in_valid (enter),
        .in_key   (round_key[round-1]),
        .in_side  (round_side[round-1]),
        .in_state (round_state[round-1]),
        .out_valid(round_valid[round]),
        .out_key  (round_key[round]),
        .out_side (round_side[round]),
        .out_state(round_state[round])
    );
  end

  // ==========================================================================
  // Output: key size select, tweak XOR and routing
  // ==========================================================================

  logic              last_valid;
  side_t             last_side;
  logic  [BLK_W-1:0] last_state;
  logic              fin_valid;
  side_t             fin_side;
  logic  [BLK_W-1:0] fin_state;
  logic  [BLK_W-1:0] fin_tweak;
  logic              fin_take;
  logic              fin_load;
  logic              out_load;

  assign last_valid = key_256 ? round_valid[ROUNDS] : round_valid[LAST_OF_128];
  assign last_side  = key_256 ? side_t'(round_side[ROUNDS]) : side_t'(round_side[LAST_OF_128]);
  assign last_state = key_256 ? round_state[ROUNDS] : round_state[LAST_OF_128];

  // The block of the last round is registered before the tweak read, so the
  // key size select and the table read fall in different cycles.
  assign fin_load   = last_valid || fin_valid || clear;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fin_valid <= 1'b0;
      fin_side  <= '0;
      fin_state <= '0;
    end else if (fin_load) begin
      fin_valid <= last_valid && !clear;
      fin_side  <= (last_valid && !clear) ? last_side : '0;
      fin_state <= (last_valid && !clear) ? last_state : '0;
    end
  end

  assign tweak_tag[1] = fin_side.ctx[TAG_W-1:0];
  assign tweak_beat[1] = fin_side.beat;
  assign fin_tweak = (fin_side.kind == XJOB_DATA) ? tweak_value[1] : '0;
  assign fin_take = fin_valid && !clear;

  // A tweak is written into the table from its own register, at the end of
  // the cycle in which its done leaves.
  logic [BLK_W-1:0] tweak_q;
  logic             tweak_load;
  logic             tweak_take;

  assign tweak_take = fin_take && fin_side.kind == XJOB_TWEAK;
  assign tweak_load = tweak_take || done_valid || clear;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tweak_q <= '0;
    end else if (tweak_load) begin
      tweak_q <= tweak_take ? fin_state : '0;
    end
  end

  assign tweak_write_valid = done_valid;
  assign tweak_write_tag = done_tag;
  assign tweak_write_value = tweak_q;

  assign out_load = fin_valid || done_valid || pad_valid || data_valid || clear;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_valid <= 1'b0;
      done_tag   <= '0;
      pad_valid  <= 1'b0;
      data_valid <= 1'b0;
      out_lane   <= LANE_READ;
      out_ctx    <= '0;
      out_beat   <= '0;
      out_block  <= '0;
    end else if (out_load) begin
      done_valid <= tweak_take;
      done_tag   <= fin_take ? fin_side.ctx[TAG_W-1:0] : '0;
      pad_valid  <= fin_take && fin_side.kind == XJOB_PAD;
      data_valid <= fin_take && fin_side.kind == XJOB_DATA;
      out_lane   <= fin_take ? fin_side.lane : LANE_READ;
      out_ctx    <= fin_take ? fin_side.ctx : '0;
      out_beat   <= fin_take ? fin_side.beat : '0;
      out_block  <= (fin_take && fin_side.kind != XJOB_TWEAK) ? fin_state ^ fin_tweak : '0;
    end
  end

endmodule
