// ============================================================================
// ade_dfl_match_table.sv : hash table banks, qualification, read addresses
// ============================================================================

module ade_dfl_match_table
  import ade_dfl_pkg::*;
  import ade_dfl_match_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic step,

    input slot_kind_e                                  s3_kind_q,
    input slot_t                                       s3_slot_q,
    input logic       [          63:0]                 s3_data_q,
    input logic       [HASH_BANKS-1:0]                 s3_req_q,
    input logic       [HASH_BANKS-1:0][HASH_IDX_W-1:0] s3_idx_q,
    input logic       [HASH_BANKS-1:0][           2:0] s3_sel_q,
    input logic       [HASH_BANKS-1:0][          31:0] s3_word_q,

    output slot_kind_e                                     ps_kind_q,
    output slot_t                                          ps_slot_q,
    output logic       [63:0]                              ps_data_q,
    output logic       [ 7:0]                              ps_qual_q,
    output logic       [ 7:0]                              ps_alias_q,
    output logic       [23:0]                              ps_next_bytes,
    output logic       [ 7:0][DIST_W-1:0]                  ps_dist_q,
    output logic       [ 7:0][       3:0]                  ps_ref_cap_q,
    output logic       [ 7:0][       4:0]                  ps_ring_q,
    output logic       [ 7:0][       3:0][RING_BANK_W-1:0] ps_bank_addr_q,
    output logic       [23:0]                              ps_limit_q
);

  localparam int TABLE_DEPTH = 1 << HASH_IDX_W;

  logic       [HASH_BANKS-1:0]                                      table_access;
  logic       [HASH_BANKS-1:0][       ENTRY_W-1:0]                  table_wr_data;
  logic       [HASH_BANKS-1:0][       ENTRY_W-1:0]                  table_rd_data;
  logic       [HASH_BANKS-1:0][   TABLE_DEPTH-1:0]                  entry_valid_q;
  logic                                                             s3_window;

  slot_kind_e                                                       s4_kind_q;
  slot_t                                                            s4_slot_q;
  logic       [          63:0]                                      s4_data_q;
  logic       [HASH_BANKS-1:0]                                      s4_req_q;
  logic       [HASH_BANKS-1:0]                                      s4_hit_valid_q;
  logic       [HASH_BANKS-1:0][               2:0]                  s4_sel_q;
  logic       [HASH_BANKS-1:0][              31:0]                  s4_word_q;

  logic       [HASH_BANKS-1:0]                                      bank_hit;

  slot_kind_e                                                       s5_kind_q;
  slot_t                                                            s5_slot_q;
  logic       [          63:0]                                      s5_data_q;
  logic       [HASH_BANKS-1:0]                                      s5_hit_q;
  logic       [HASH_BANKS-1:0][               2:0]                  s5_sel_q;
  logic       [HASH_BANKS-1:0][         LEN_W-1:0]                  s5_stored_q;

  logic       [HASH_BANKS-1:0][         LEN_W-1:0]                  bank_dist;
  logic       [HASH_BANKS-1:0][               3:0]                  bank_ref_cap;

  slot_kind_e                                                       s6_kind_q;
  slot_t                                                            s6_slot_q;
  logic       [          63:0]                                      s6_data_q;
  logic       [HASH_BANKS-1:0]                                      s6_hit_q;
  logic       [HASH_BANKS-1:0][               2:0]                  s6_sel_q;
  logic       [HASH_BANKS-1:0][         LEN_W-1:0]                  s6_dist_q;
  logic       [HASH_BANKS-1:0][               3:0]                  s6_ref_cap_q;

  logic       [HASH_BANKS-1:0]                                      bank_qual;
  logic       [HASH_BANKS-1:0]                                      bank_alias;
  logic       [HASH_BANKS-1:0][DEF_WINDOW_LOG-1:0]                  view_base;
  logic       [HASH_BANKS-1:0][   RING_WORD_W-1:0]                  view_word;
  logic       [HASH_BANKS-1:0][               3:0][RING_BANK_W-1:0] view_bank_addr;
  logic       [           7:0]                                      position_qual;
  logic       [           7:0]                                      position_alias;
  logic       [           7:0][        DIST_W-1:0]                  position_dist;
  logic       [           7:0][               3:0]                  position_ref_cap;
  logic       [           7:0][               4:0]                  position_ring;
  logic       [           7:0][               3:0][RING_BANK_W-1:0] position_bank_addr;
  logic       [          23:0]                                      window_limit;

  // ==========================================================================
  // Table banks
  // ==========================================================================

  // A winner reads its entry and writes its own in the same cycle. The RAM
  // returns the old word, and later windows see the new one. The entry keeps
  // the whole job position, so that the distance is exact and an entry 2^16
  // or more bytes old is known as an alias.
  assign s3_window = (s3_kind_q == SLOT_WINDOW);

  for (genvar bank = 0; bank < HASH_BANKS; bank++) begin : g_bank
    assign table_access[bank]  = step && s3_window && s3_req_q[bank];
    assign table_wr_data[bank] = {s3_slot_q.pos[LEN_W-1:3], s3_sel_q[bank], s3_word_q[bank]};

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

  // Valid bits sit in flops so that the first window of a job clears them all
  // in one cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid_q <= '0;
    end else if (step && s3_window) begin
      for (int bank = 0; bank < HASH_BANKS; bank++) begin
        for (int entry = 0; entry < TABLE_DEPTH; entry++) begin
          if (s3_req_q[bank] && (s3_idx_q[bank] == HASH_IDX_W'(entry))) begin
            entry_valid_q[bank][entry] <= 1'b1;
          end else if (s3_slot_q.job_first) begin
            entry_valid_q[bank][entry] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s4_kind_q <= SLOT_NONE;
      s4_req_q  <= '0;
    end else if (step) begin
      s4_kind_q <= s3_kind_q;
      s4_req_q  <= s3_window ? s3_req_q : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (step) begin
      s4_slot_q <= s3_slot_q;
      s4_data_q <= s3_data_q;
      s4_sel_q  <= s3_sel_q;
      s4_word_q <= s3_word_q;
      for (int bank = 0; bank < HASH_BANKS; bank++) begin
        s4_hit_valid_q[bank] <= !s3_slot_q.job_first && entry_valid_q[bank][s3_idx_q[bank]];
      end
    end
  end

  // ==========================================================================
  // Entry compare
  // ==========================================================================

  // The compare and the distance take a stage each, behind the RAM's read
  // row select.
  always_comb begin
    for (int bank = 0; bank < HASH_BANKS; bank++) begin
      bank_hit[bank] = s4_req_q[bank] && s4_hit_valid_q[bank] &&
                       (table_rd_data[bank][31:0] == s4_word_q[bank]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s5_kind_q <= SLOT_NONE;
      s5_hit_q  <= '0;
    end else if (step) begin
      s5_kind_q <= s4_kind_q;
      s5_hit_q  <= (s4_kind_q == SLOT_WINDOW) ? bank_hit : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (step) begin
      s5_slot_q <= s4_slot_q;
      s5_data_q <= s4_data_q;
      s5_sel_q  <= s4_sel_q;
      for (int bank = 0; bank < HASH_BANKS; bank++) begin
        s5_stored_q[bank] <= table_rd_data[bank][ENTRY_W-1:32];
      end
    end
  end

  always_comb begin
    for (int bank = 0; bank < HASH_BANKS; bank++) begin
      bank_dist[bank] = {s5_slot_q.pos[LEN_W-1:3], s5_sel_q[bank]} - s5_stored_q[bank];
      // The source position p - d is the stored position.
      bank_ref_cap[bank] = (s5_stored_q[bank][LEN_W-1:3] == '0) ?
                           {1'b0, s5_stored_q[bank][2:0]} : 4'd8;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s6_kind_q <= SLOT_NONE;
      s6_hit_q  <= '0;
    end else if (step) begin
      s6_kind_q <= s5_kind_q;
      s6_hit_q  <= s5_hit_q;
    end
  end

  always_ff @(posedge clk) begin
    if (step) begin
      s6_slot_q    <= s5_slot_q;
      s6_data_q    <= s5_data_q;
      s6_sel_q     <= s5_sel_q;
      s6_dist_q    <= bank_dist;
      s6_ref_cap_q <= bank_ref_cap;
    end
  end

  // ==========================================================================
  // Qualification and history read addresses
  // ==========================================================================

  // An entry stored 2^16 or more bytes ago gives a distance modulo 2^16 that
  // points at other bytes than the stored ones. Such an alias qualifies only
  // when the history at that distance holds the position's own 4 bytes, which
  // the parser checks before it uses the candidate. Every other candidate that
  // passes the distance limit has those bytes in the history already.
  always_comb begin
    for (int bank = 0; bank < HASH_BANKS; bank++) begin
      bank_alias[bank] = s6_hit_q[bank] && (s6_dist_q[bank][LEN_W-1:16] != '0) &&
                         (s6_dist_q[bank][15:0] != '0) &&
                         (s6_dist_q[bank][15:0] <= 16'(DIST_MAX));
      bank_qual[bank] = (s6_hit_q[bank] && (s6_dist_q[bank] <= LEN_W'(DIST_MAX))) ||
                        bank_alias[bank];
    end
  end

  // The parser reads the 24 bytes at window bytes -8 to +15 shifted back by
  // d, so every candidate of a window starts its view at 8w - 8 - d. Bank j
  // of the ring holds the words whose index is j modulo 4.
  always_comb begin
    for (int bank = 0; bank < HASH_BANKS; bank++) begin
      view_base[bank] = {s6_slot_q.ring, 3'b000} - DEF_WINDOW_LOG'(8) -
                        s6_dist_q[bank][DEF_WINDOW_LOG-1:0];
      view_word[bank] = view_base[bank][DEF_WINDOW_LOG-1:3];
      for (int ring_bank = 0; ring_bank < 4; ring_bank++) begin
        view_bank_addr[bank][ring_bank] = view_word[bank][RING_WORD_W-1:2] +
                                          RING_BANK_W'(view_word[bank][1:0] > 2'(ring_bank));
      end
    end
  end

  // Bank to position, one-hot because a position asks for one bank at most
  always_comb begin
    position_qual      = '0;
    position_alias     = '0;
    position_dist      = '0;
    position_ref_cap   = '0;
    position_ring      = '0;
    position_bank_addr = '0;
    for (int bank = 0; bank < HASH_BANKS; bank++) begin
      if (bank_qual[bank]) begin
        position_qual[s6_sel_q[bank]]      = 1'b1;
        position_alias[s6_sel_q[bank]]     = bank_alias[bank];
        position_dist[s6_sel_q[bank]]      = s6_dist_q[bank][DIST_W-1:0];
        position_ref_cap[s6_sel_q[bank]]   = bank_alias[bank] ? 4'd8 : s6_ref_cap_q[bank];
        position_ring[s6_sel_q[bank]]      = view_base[bank][4:0];
        position_bank_addr[s6_sel_q[bank]] = view_bank_addr[bank];
      end
    end
  end

  // The slot behind the one entering the parser holds the bytes that the
  // last positions of a window need for the alias check.
  assign ps_next_bytes = s6_data_q[23:0];

  // View byte k sits at 8w - 8 + k and may join a match only inside the block.
  always_comb begin
    for (int k = 0; k < 24; k++) begin
      window_limit[k] = (k < 32'(s6_slot_q.left) + 8);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ps_kind_q  <= SLOT_NONE;
      ps_qual_q  <= '0;
      ps_alias_q <= '0;
    end else if (step) begin
      ps_kind_q  <= s6_kind_q;
      ps_qual_q  <= position_qual;
      ps_alias_q <= position_alias;
    end
  end

  always_ff @(posedge clk) begin
    if (step) begin
      ps_slot_q      <= s6_slot_q;
      ps_data_q      <= s6_data_q;
      ps_limit_q     <= window_limit;
      ps_dist_q      <= position_dist;
      ps_ref_cap_q   <= position_ref_cap;
      ps_ring_q      <= position_ring;
      ps_bank_addr_q <= position_bank_addr;
    end
  end

endmodule
