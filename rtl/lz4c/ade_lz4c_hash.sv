// ============================================================================
// ade_lz4c_hash.sv : window hash pipeline and bank arbitration
// ============================================================================

module ade_lz4c_hash
  import ade_pkg::*;
#(
    parameter int WORD_W = REC_ADDR_W - 3
) (
    input logic clk,
    input logic rst_n,
    input logic step,

    input logic                 beat_valid_q,
    input logic [         63:0] beat_data_q,
    input logic [   WORD_W-1:0] beat_index_q,
    input logic                 beat_last_q,
    input logic [REC_LEN_W-1:0] rec_len_q,

    output logic                                  s3_valid_q,
    output logic                                  s3_first_q,
    output logic                                  s3_last_q,
    output logic [ REC_LEN_W-1:0]                 s3_pos_q,
    output logic [          63:0]                 s3_beat_q,
    output logic [HASH_BANKS-1:0]                 s3_req_q,
    output logic [HASH_BANKS-1:0][HASH_IDX_W-1:0] s3_idx_q,
    output logic [HASH_BANKS-1:0][           2:0] s3_sel_q,
    output logic [HASH_BANKS-1:0][          31:0] s3_word_q
);

  localparam int DIFF_W = REC_LEN_W + 1;

  logic                                         hold_valid_q;
  logic        [          63:0]                 hold_data_q;
  logic        [    WORD_W-1:0]                 hold_index_q;
  logic                                         hold_last_q;

  logic        [          87:0]                 window_bytes;
  logic        [ REC_LEN_W-1:0]                 window_pos;
  logic signed [    DIFF_W-1:0]                 window_left;
  logic        [           7:0]                 window_elig;

  logic                                         s1_valid_q;
  logic                                         s1_first_q;
  logic                                         s1_last_q;
  logic        [ REC_LEN_W-1:0]                 s1_pos_q;
  logic        [          87:0]                 s1_bytes_q;
  logic        [           7:0]                 s1_elig_q;
  logic        [           7:0][          31:0] s1_prod_low_q;
  logic        [           7:0][          15:0] s1_prod_cross_a_q;
  logic        [           7:0][          15:0] s1_prod_cross_b_q;

  logic        [           7:0][          15:0] s1_hash_high;

  logic                                         s2_valid_q;
  logic                                         s2_first_q;
  logic                                         s2_last_q;
  logic        [ REC_LEN_W-1:0]                 s2_pos_q;
  logic        [          87:0]                 s2_bytes_q;
  logic        [           7:0]                 s2_req_q;
  logic        [           7:0][           2:0] s2_bank_q;
  logic        [           7:0][HASH_IDX_W-1:0] s2_idx_q;

  logic        [           7:0]                 s2_win;
  logic        [HASH_BANKS-1:0]                 bank_req;
  logic        [HASH_BANKS-1:0][           2:0] bank_sel;

  // ==========================================================================
  // Window formation
  // ==========================================================================

  // Window w is formed when beat w + 1 arrives, so every position has the
  // three bytes after it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid_q <= 1'b0;
    end else if (step) begin
      hold_valid_q <= beat_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (step) begin
      hold_data_q  <= beat_data_q;
      hold_index_q <= beat_index_q;
      hold_last_q  <= beat_last_q;
    end
  end

  assign window_bytes = {beat_data_q[23:0], hold_data_q};
  assign window_pos   = REC_LEN_W'({hold_index_q, 3'b000});
  assign window_left  = signed'(DIFF_W'(rec_len_q)) - signed'(DIFF_W'(window_pos));

  always_comb begin
    for (int i = 0; i < 8; i++) begin
      window_elig[i] = (window_left >= signed'(DIFF_W'(i + 12)));
    end
  end

  // ==========================================================================
  // Partial products
  // ==========================================================================

  // Only the low 32 bits of x * HASH_MULT are kept, so the high-by-high
  // product drops out and the cross products need their low halves only.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
    end else if (step) begin
      s1_valid_q <= hold_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (step) begin
      s1_first_q <= (hold_index_q == '0);
      s1_last_q  <= hold_last_q;
      s1_pos_q   <= window_pos;
      s1_bytes_q <= window_bytes;
      s1_elig_q  <= hold_valid_q ? window_elig : 8'h00;
      for (int i = 0; i < 8; i++) begin
        s1_prod_low_q[i]     <= 32'(window_bytes[8*i+:16]) * 32'(HASH_MULT[15:0]);
        s1_prod_cross_a_q[i] <= 16'(window_bytes[8*i+16+:16] * HASH_MULT[15:0]);
        s1_prod_cross_b_q[i] <= 16'(window_bytes[8*i+:16] * HASH_MULT[31:16]);
      end
    end
  end

  // ==========================================================================
  // Hash
  // ==========================================================================

  always_comb begin
    for (int i = 0; i < 8; i++) begin
      s1_hash_high[i] = s1_prod_low_q[i][31:16] + s1_prod_cross_a_q[i] + s1_prod_cross_b_q[i];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
    end else if (step) begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (step) begin
      s2_first_q <= s1_first_q;
      s2_last_q  <= s1_last_q;
      s2_pos_q   <= s1_pos_q;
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
      s3_valid_q <= 1'b0;
      s3_req_q   <= '0;
    end else if (step) begin
      s3_valid_q <= s2_valid_q;
      s3_req_q   <= bank_req;
    end
  end

  always_ff @(posedge clk) begin
    if (step) begin
      s3_first_q <= s2_first_q;
      s3_last_q  <= s2_last_q;
      s3_pos_q   <= s2_pos_q;
      s3_beat_q  <= s2_bytes_q[63:0];
      for (int bank = 0; bank < HASH_BANKS; bank++) begin
        s3_sel_q[bank]  <= bank_sel[bank];
        s3_idx_q[bank]  <= s2_idx_q[bank_sel[bank]];
        s3_word_q[bank] <= s2_bytes_q[8*bank_sel[bank]+:32];
      end
    end
  end

endmodule
