// ============================================================================
// ade_dfl_match_hash.sv : window formation, hash pipeline and bank arbiter
// ============================================================================

module ade_dfl_match_hash
  import ade_dfl_pkg::*;
  import ade_dfl_match_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic out_free,
    input  logic parse_hold,
    output logic step,

    // Beats from the input stage
    input  logic              beat_valid,
    output logic              beat_ready,
    input  slot_kind_e        beat_kind,
    input  slot_t             beat_slot,
    input  logic       [63:0] beat_data,

    // History ring write
    output logic                   ring_wr_en,
    output logic [RING_WORD_W-1:0] ring_wr_word,
    output logic [           63:0] ring_wr_data,

    output slot_kind_e                                  s3_kind_q,
    output slot_t                                       s3_slot_q,
    output logic       [          63:0]                 s3_data_q,
    output logic       [HASH_BANKS-1:0]                 s3_req_q,
    output logic       [HASH_BANKS-1:0][HASH_IDX_W-1:0] s3_idx_q,
    output logic       [HASH_BANKS-1:0][           2:0] s3_sel_q,
    output logic       [HASH_BANKS-1:0][          31:0] s3_word_q
);

  logic                                        hold_valid_q;
  slot_t                                       hold_slot_q;
  logic       [          63:0]                 hold_data_q;

  logic                                        tail_open;
  logic                                        beat_window;
  logic                                        load_hold;
  logic                                        take_beat;
  slot_kind_e                                  form_kind;
  logic       [           7:0]                 form_elig;

  slot_kind_e                                  s1_kind_q;
  slot_t                                       s1_slot_q;
  logic       [          87:0]                 s1_bytes_q;
  logic       [           7:0]                 s1_elig_q;
  logic       [           7:0][          23:0] s1_prod_low_q;
  logic       [           7:0][          23:0] s1_prod_mid_q;
  logic       [           7:0][           8:0] s1_low_carry;
  logic       [           7:0][          15:0] s1_prod_cross_a_q;
  logic       [           7:0][          15:0] s1_prod_cross_b_q;
  logic       [           7:0][          15:0] s1_hash_high;

  slot_kind_e                                  s2_kind_q;
  slot_t                                       s2_slot_q;
  logic       [          87:0]                 s2_bytes_q;
  logic       [           7:0]                 s2_req_q;
  logic       [           7:0][           2:0] s2_bank_q;
  logic       [           7:0][HASH_IDX_W-1:0] s2_idx_q;

  logic       [           7:0]                 s2_win;
  logic       [HASH_BANKS-1:0]                 bank_req;
  logic       [HASH_BANKS-1:0][           2:0] bank_sel;

  // ==========================================================================
  // Window formation
  // ==========================================================================

  // Window w leaves the hold register when beat w + 1 is there, so that every
  // position has its three following bytes. The last window of a block needs
  // no following beat, because its last three positions are never eligible.
  // Bubbles enter only between blocks, so the windows of a block always sit
  // in adjacent stages.
  assign tail_open   = hold_valid_q && !hold_slot_q.blk_last;
  assign step        = out_free && !parse_hold && !(tail_open && !beat_valid);
  assign beat_window = beat_valid && (beat_kind == SLOT_WINDOW);

  always_comb begin
    form_kind = SLOT_NONE;
    load_hold = 1'b0;
    take_beat = 1'b0;
    if (hold_valid_q) begin
      if (hold_slot_q.blk_last || beat_window) begin
        form_kind = SLOT_WINDOW;
        load_hold = beat_window;
        take_beat = beat_window;
      end else begin
        form_kind = SLOT_ABORT;
        take_beat = 1'b1;
      end
    end else if (beat_valid) begin
      form_kind = beat_window ? SLOT_NONE : beat_kind;
      load_hold = beat_window;
      take_beat = 1'b1;
    end
  end

  assign beat_ready   = step && take_beat;
  assign ring_wr_en   = step && load_hold;
  assign ring_wr_word = beat_slot.ring;
  assign ring_wr_data = beat_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid_q <= 1'b0;
    end else if (step) begin
      hold_valid_q <= load_hold;
    end
  end

  always_ff @(posedge clk) begin
    if (step && load_hold) begin
      hold_slot_q <= beat_slot;
      hold_data_q <= beat_data;
    end
  end

  // Position i is eligible when i + 4 fits in the block.
  always_comb begin
    for (int i = 0; i < 8; i++) begin
      form_elig[i] = (form_kind == SLOT_WINDOW) && (hold_slot_q.left >= LEFT_W'(i + 4));
    end
  end

  // ==========================================================================
  // Partial products
  // ==========================================================================

  // Only the low 32 bits of x * HASH_MULT are kept, so the high-by-high
  // product drops out and the cross products need their low halves only.
  logic [87:0] form_bytes;
  assign form_bytes = {beat_data[23:0], hold_data_q};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_kind_q <= SLOT_NONE;
    end else if (step) begin
      s1_kind_q <= form_kind;
    end
  end

  always_ff @(posedge clk) begin
    if (step) begin
      s1_slot_q  <= (hold_valid_q && form_kind == SLOT_WINDOW) ? hold_slot_q : beat_slot;
      s1_bytes_q <= form_bytes;
      s1_elig_q  <= form_elig;
      for (int i = 0; i < 8; i++) begin
        s1_prod_low_q[i]     <= 24'(form_bytes[8*i+:8]) * 24'(HASH_MULT[15:0]);
        s1_prod_mid_q[i]     <= 24'(form_bytes[8*i+8+:8]) * 24'(HASH_MULT[15:0]);
        s1_prod_cross_a_q[i] <= 16'(form_bytes[8*i+16+:16] * HASH_MULT[15:0]);
        s1_prod_cross_b_q[i] <= 16'(form_bytes[8*i+:16] * HASH_MULT[31:16]);
      end
    end
  end

  // ==========================================================================
  // Hash
  // ==========================================================================

  // The low 16 x 16 product comes as two 8 x 16 products, and only the carry
  // of their low bytes reaches the upper half.
  always_comb begin
    for (int i = 0; i < 8; i++) begin
      s1_low_carry[i] = 9'(s1_prod_low_q[i][15:8]) + 9'(s1_prod_mid_q[i][7:0]);
      s1_hash_high[i] = s1_prod_mid_q[i][23:8] + 16'(s1_prod_low_q[i][23:16]) +
                        16'(s1_low_carry[i][8]) + s1_prod_cross_a_q[i] + s1_prod_cross_b_q[i];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_kind_q <= SLOT_NONE;
    end else if (step) begin
      s2_kind_q <= s1_kind_q;
    end
  end

  always_ff @(posedge clk) begin
    if (step) begin
      s2_slot_q  <= s1_slot_q;
      s2_bytes_q <= s1_bytes_q;
      s2_req_q   <= s1_elig_q;
      for (int i = 0; i < 8; i++) begin
        s2_bank_q[i] <= s1_hash_high[i][16-HASH_LOG+:3];
        s2_idx_q[i]  <= s1_hash_high[i][15-:HASH_IDX_W];
      end
    end
  end

  // ==========================================================================
  // Bank arbitration
  // ==========================================================================

  // The lowest position asking for a bank wins it, and the others are dropped.
  always_comb begin
    for (int i = 0; i < 8; i++) begin
      s2_win[i] = s2_req_q[i];
      for (int j = 0; j < i; j++) begin
        if (s2_req_q[j] && (s2_bank_q[j] == s2_bank_q[i])) s2_win[i] = 1'b0;
      end
    end
    for (int bank = 0; bank < HASH_BANKS; bank++) begin
      bank_req[bank] = 1'b0;
      bank_sel[bank] = '0;
      for (int i = 0; i < 8; i++) begin
        if (s2_win[i] && (s2_bank_q[i] == 3'(bank))) begin
          bank_req[bank] = 1'b1;
          bank_sel[bank] = 3'(i);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_kind_q <= SLOT_NONE;
      s3_req_q  <= '0;
    end else if (step) begin
      s3_kind_q <= s2_kind_q;
      s3_req_q  <= (s2_kind_q == SLOT_WINDOW) ? bank_req : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (step) begin
      s3_slot_q <= s2_slot_q;
      s3_data_q <= s2_bytes_q[63:0];
      for (int bank = 0; bank < HASH_BANKS; bank++) begin
        s3_sel_q[bank]  <= bank_sel[bank];
        s3_idx_q[bank]  <= s2_idx_q[bank_sel[bank]];
        s3_word_q[bank] <= s2_bytes_q[8*bank_sel[bank]+:32];
      end
    end
  end

endmodule
