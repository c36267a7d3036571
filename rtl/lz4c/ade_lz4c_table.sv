// ============================================================================
// ade_lz4c_table.sv : hash table banks, qualification and read addresses
// ============================================================================

module ade_lz4c_table
  import ade_pkg::*;
#(
    parameter int BANK_W = REC_ADDR_W - 5
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 step,
    input logic [REC_LEN_W-1:0] rec_len_q,

    input logic                                  s3_valid_q,
    input logic                                  s3_first_q,
    input logic                                  s3_last_q,
    input logic [ REC_LEN_W-1:0]                 s3_pos_q,
    input logic [          63:0]                 s3_beat_q,
    input logic [HASH_BANKS-1:0]                 s3_req_q,
    input logic [HASH_BANKS-1:0][HASH_IDX_W-1:0] s3_idx_q,
    input logic [HASH_BANKS-1:0][           2:0] s3_sel_q,
    input logic [HASH_BANKS-1:0][          31:0] s3_word_q,

    output logic                                             ps_valid_q,
    output logic                                             ps_first_q,
    output logic                                             ps_last_q,
    output logic [REC_LEN_W-1:0]                             ps_pos_q,
    output logic [         63:0]                             ps_beat_q,
    output logic [          7:0]                             ps_qual_q,
    output logic [          7:0][REC_ADDR_W-1:0]             ps_ref_q,
    output logic [          7:0][           4:0]             ps_ring_q,
    output logic [          7:0][           3:0][BANK_W-1:0] ps_bank_addr_q,
    output logic [         23:0]                             ps_limit_q
);

  localparam int TABLE_DEPTH = 1 << HASH_IDX_W;
  localparam int ENTRY_W = REC_ADDR_W + 32;
  localparam int DIFF_W = REC_LEN_W + 1;
  localparam int WORD_W = REC_ADDR_W - 3;

  logic        [HASH_BANKS-1:0]                  table_access;
  logic        [HASH_BANKS-1:0][    ENTRY_W-1:0] table_wr_data;
  logic        [HASH_BANKS-1:0][    ENTRY_W-1:0] table_rd_data;
  logic        [HASH_BANKS-1:0][TABLE_DEPTH-1:0] entry_valid_q;

  logic                                          s4_valid_q;
  logic                                          s4_first_q;
  logic                                          s4_last_q;
  logic        [ REC_LEN_W-1:0]                  s4_pos_q;
  logic        [          63:0]                  s4_beat_q;
  logic        [HASH_BANKS-1:0]                  s4_req_q;
  logic        [HASH_BANKS-1:0]                  s4_hit_valid_q;
  logic        [HASH_BANKS-1:0][            2:0] s4_sel_q;
  logic        [HASH_BANKS-1:0][           31:0] s4_word_q;

  logic        [HASH_BANKS-1:0]                  bank_qual;
  logic        [           7:0]                  position_qual;
  logic        [           7:0][ REC_ADDR_W-1:0] position_ref;

  logic                                          s5_valid_q;
  logic                                          s5_first_q;
  logic                                          s5_last_q;
  logic        [ REC_LEN_W-1:0]                  s5_pos_q;
  logic        [          63:0]                  s5_beat_q;
  logic        [           7:0]                  s5_qual_q;
  logic        [           7:0][ REC_ADDR_W-1:0] s5_ref_q;

  logic        [           7:0][ REC_ADDR_W-1:0] view_base;
  logic        [           7:0][     WORD_W-1:0] view_word;
  logic signed [    DIFF_W-1:0]                  window_left;
  logic        [          23:0]                  window_limit;

  // ==========================================================================
  // Table banks
  // ==========================================================================

  // A winner reads its entry and writes its own in the same cycle. The RAM
  // returns the old word, and later windows see the new one.
  for (genvar bank = 0; bank < HASH_BANKS; bank++) begin : g_bank
    assign table_access[bank] = step && s3_valid_q && s3_req_q[bank];
    assign table_wr_data[bank] = {
      REC_ADDR_W'(s3_pos_q) + REC_ADDR_W'(s3_sel_q[bank]), s3_word_q[bank]
    };

    ade_ram_1r1w #(
        .WIDTH(ENTRY_W),
        .DEPTH(TABLE_DEPTH)
    ) u_table_ram (
        .clk    (clk),
        .wr_en  (table_access[bank]),
        .wr_addr(s3_idx_q[bank]),
        .wr_data(table_wr_data[bank]),
        .rd_en  (table_access[bank]),
        .rd_addr(s3_idx_q[bank]),
        .rd_data(table_rd_data[bank])
    );
  end

  // Valid bits sit in flops so that the first window of a record can clear
  // them all in one cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid_q <= '0;
    end else if (step && s3_valid_q) begin
      for (int bank = 0; bank < HASH_BANKS; bank++) begin
        for (int entry = 0; entry < TABLE_DEPTH; entry++) begin
          if (s3_req_q[bank] && (s3_idx_q[bank] == HASH_IDX_W'(entry))) begin
            entry_valid_q[bank][entry] <= 1'b1;
          end else if (s3_first_q) begin
            entry_valid_q[bank][entry] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s4_valid_q <= 1'b0;
    end else if (step) begin
      s4_valid_q <= s3_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (step) begin
      s4_first_q <= s3_first_q;
      s4_last_q  <= s3_last_q;
      s4_pos_q   <= s3_pos_q;
      s4_beat_q  <= s3_beat_q;
      s4_req_q   <= s3_valid_q ? s3_req_q : '0;
      s4_sel_q   <= s3_sel_q;
      s4_word_q  <= s3_word_q;
      for (int bank = 0; bank < HASH_BANKS; bank++) begin
        s4_hit_valid_q[bank] <= !s3_first_q && entry_valid_q[bank][s3_idx_q[bank]];
      end
    end
  end

  // ==========================================================================
  // Qualification
  // ==========================================================================

  always_comb begin
    position_qual = '0;
    position_ref  = '0;
    for (int bank = 0; bank < HASH_BANKS; bank++) begin
      bank_qual[bank] = s4_req_q[bank] && s4_hit_valid_q[bank] &&
                        (table_rd_data[bank][31:0] == s4_word_q[bank]);
      if (bank_qual[bank]) begin
        position_qual[s4_sel_q[bank]] = 1'b1;
        position_ref[s4_sel_q[bank]]  = table_rd_data[bank][ENTRY_W-1:32];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s5_valid_q <= 1'b0;
      s5_qual_q  <= '0;
    end else if (step) begin
      s5_valid_q <= s4_valid_q;
      s5_qual_q  <= s4_valid_q ? position_qual : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (step) begin
      s5_first_q <= s4_first_q;
      s5_last_q  <= s4_last_q;
      s5_pos_q   <= s4_pos_q;
      s5_beat_q  <= s4_beat_q;
      s5_ref_q   <= position_ref;
    end
  end

  // ==========================================================================
  // History read addresses
  // ==========================================================================

  // The parser reads the 24 bytes that sit at window bytes -8 to +15 when
  // shifted by the offset, so candidate i reads from r - i - 8. Bank j holds
  // the word of that span whose index is j modulo 4.
  always_comb begin
    for (int i = 0; i < 8; i++) begin
      view_base[i] = s5_ref_q[i] - REC_ADDR_W'(i + 8);
      view_word[i] = view_base[i][REC_ADDR_W-1:3];
    end
  end

  assign window_left = signed'(DIFF_W'(rec_len_q)) - signed'(DIFF_W'(s5_pos_q));

  // View byte k sits at position 8w - 8 + k and may join a match below L - 5.
  always_comb begin
    for (int k = 0; k < 24; k++) begin
      window_limit[k] = (window_left > signed'(DIFF_W'(k - 3)));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ps_valid_q <= 1'b0;
      ps_qual_q  <= '0;
    end else if (step) begin
      ps_valid_q <= s5_valid_q;
      ps_qual_q  <= s5_qual_q;
    end
  end

  always_ff @(posedge clk) begin
    if (step) begin
      ps_first_q <= s5_first_q;
      ps_last_q  <= s5_last_q;
      ps_pos_q   <= s5_pos_q;
      ps_beat_q  <= s5_beat_q;
      ps_ref_q   <= s5_ref_q;
      ps_limit_q <= window_limit;
      for (int i = 0; i < 8; i++) begin
        ps_ring_q[i] <= view_base[i][4:0];
        for (int bank = 0; bank < 4; bank++) begin
          ps_bank_addr_q[i][bank] <= view_word[i][WORD_W-1:2] +
                                     BANK_W'(view_word[i][1:0] > 2'(bank));
        end
      end
    end
  end

endmodule
