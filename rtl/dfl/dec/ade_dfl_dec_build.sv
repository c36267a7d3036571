// ============================================================================
// ade_dfl_dec_build.sv : code lengths, canonical codes and table fill
// ============================================================================

module ade_dfl_dec_build
  import ade_dfl_dec_pkg::*;
#(
    parameter int SYMS      = LL_SYMS,
    parameter int PRIM_BITS = LL_PRIM_BITS,
    parameter int SEC_W     = LL_SEC_W
) (
    input logic clk,
    input logic rst_n,

    // Code lengths
    input  logic                  lens_clear,
    input  logic                  lens_wr_valid,
    input  logic [      9:0]      lens_wr_lo,
    input  logic [      9:0]      lens_wr_hi,
    input  logic [      3:0]      lens_wr_value,
    input  logic                  lens_load,
    input  logic [ SYMS-1:0][3:0] lens_load_value,
    input  logic [MAX_LEN:0][8:0] lens_load_count,
    output logic [      3:0]      lens_eob,

    // Canonical codes and checks
    input  logic        codes_start,
    input  build_mode_e codes_mode,
    output logic        codes_done,
    output logic        over,
    output logic        incomplete,
    output logic        single_one,
    output logic        empty,

    // Table fill
    input  logic       fill_start,
    input  logic [8:0] fill_syms,
    output logic       fill_busy,

    // Table writes
    output logic                              tbl_clear,
    output logic   [      1:0]                prim_wr_en,
    output logic   [      1:0][PRIM_BITS-1:0] prim_wr_pat,
    output logic   [      1:0][PRIM_BITS-1:0] prim_wr_mask,
    output entry_t [      1:0]                prim_wr_entry,
    output logic   [      1:0]                sec_wr_en,
    output logic   [      1:0][    SEC_W-1:0] sec_wr_idx,
    output entry_t [      1:0]                sec_wr_entry,
    output logic   [MAX_LEN:0][         15:0] limit,
    output logic   [MAX_LEN:0][         15:0] delta
);

  localparam int EOB_INDEX = (SYMS > 256) ? 256 : 0;

  // ==========================================================================
  // Code lengths and counts
  // ==========================================================================

  logic [ SYMS-1:0][3:0] lens_q;
  logic [MAX_LEN:0][8:0] count_q;
  logic                  fill_shift;
  logic [      8:0]      range_bits;

  assign range_bits = 9'(lens_wr_hi - lens_wr_lo);

  for (genvar s = 0; s < SYMS; s++) begin : g_lens
    logic in_range;
    assign in_range = lens_wr_valid && ($signed(
        lens_wr_lo
    ) <= $signed(
        10'(s)
    )) && ($signed(
        10'(s)
    ) < $signed(
        lens_wr_hi
    ));
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        lens_q[s] <= '0;
      end else if (lens_clear) begin
        lens_q[s] <= '0;
      end else if (lens_load) begin
        lens_q[s] <= lens_load_value[s];
      end else if (in_range) begin
        lens_q[s] <= lens_wr_value;
      end else if (fill_shift) begin
        lens_q[s] <= (s + 2 < SYMS) ? lens_q[(s+2)%SYMS] : 4'd0;
      end
    end
  end

  // Range writes come clipped to this table, so hi - lo is the count added
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (lens_clear) begin
      count_q <= '0;
    end else if (lens_load) begin
      count_q <= lens_load_count;
    end else if (lens_wr_valid && ($signed(
            lens_wr_hi
        ) > $signed(
            lens_wr_lo
        )) && (lens_wr_value != 4'd0)) begin
      count_q[lens_wr_value] <= count_q[lens_wr_value] + range_bits;
    end
  end

  assign lens_eob = lens_q[EOB_INDEX];

  // ==========================================================================
  // Canonical codes
  // ==========================================================================

  // One length per cycle: first code, limit and rank offset of each length,
  // and the Kraft balance, which goes negative for an over-subscribed code.
  logic                          codes_busy_q;
  logic                          codes_done_q;
  build_mode_e                   mode_q;
  logic        [      3:0]       len_q;
  logic        [     15:0]       code_q;
  logic        [     16:0]       left_q;
  logic                          over_q;
  logic        [      8:0]       rank_q;
  logic        [      8:0]       codes_total_q;
  logic        [MAX_LEN:0][15:0] next_q;
  logic        [MAX_LEN:0][15:0] limit_q;
  logic        [MAX_LEN:0][15:0] delta_q;
  logic        [     15:0]       code_new;
  logic        [     16:0]       left_new;
  logic        [      8:0]       prev_count;

  assign prev_count = (len_q == 4'd1) ? 9'd0 : count_q[len_q-4'd1];
  assign code_new   = (code_q + 16'(prev_count)) << 1;
  assign left_new   = (left_q << 1) - 17'(count_q[len_q]);

  // Fill pass state
  logic             fill_busy_q;
  logic [8:0]       fill_sym_q;
  logic [8:0]       fill_end_q;
  logic [1:0]       f1_valid_q;
  logic [1:0][ 8:0] f1_sym_q;
  logic [1:0][ 3:0] f1_len_q;
  logic [1:0][15:0] f1_code_q;
  logic             clear_q;
  logic [1:0]       inc_valid;
  logic [1:0][ 3:0] inc_len;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      codes_busy_q  <= 1'b0;
      codes_done_q  <= 1'b0;
      mode_q        <= MODE_LITLEN;
      len_q         <= '0;
      code_q        <= '0;
      left_q        <= '0;
      over_q        <= 1'b0;
      rank_q        <= '0;
      codes_total_q <= '0;
      next_q        <= '0;
      limit_q       <= '0;
      delta_q       <= '0;
    end else if (codes_start) begin
      codes_busy_q  <= 1'b1;
      codes_done_q  <= 1'b0;
      mode_q        <= codes_mode;
      len_q         <= 4'd1;
      code_q        <= '0;
      left_q        <= 17'd1;
      over_q        <= 1'b0;
      rank_q        <= '0;
      codes_total_q <= '0;
      limit_q       <= '0;
    end else if (codes_busy_q) begin
      next_q[len_q]  <= code_new;
      limit_q[len_q] <= code_new + 16'(count_q[len_q]);
      if (32'(len_q) > PRIM_BITS) begin
        delta_q[len_q] <= 16'(rank_q) - code_new;
        rank_q <= rank_q + count_q[len_q];
      end
      code_q        <= code_new;
      codes_total_q <= codes_total_q + count_q[len_q];
      if (left_new[16] || over_q) begin
        over_q <= 1'b1;
        left_q <= '0;
      end else begin
        left_q <= left_new;
      end
      if (len_q == 4'(MAX_LEN)) begin
        codes_busy_q <= 1'b0;
        codes_done_q <= 1'b1;
      end
      len_q <= len_q + 4'd1;
    end else begin
      // Next codes advance while the fill hands them out
      for (int len = 1; len <= MAX_LEN; len++) begin
        next_q[len] <= next_q[len] + 16'(inc_valid[0] && (inc_len[0] == 4'(len)))
                                   + 16'(inc_valid[1] && (inc_len[1] == 4'(len)));
      end
    end
  end

  assign codes_done = codes_done_q;
  assign over       = over_q;
  assign incomplete = (left_q != '0);
  assign single_one = (codes_total_q == 9'd1) && (count_q[1] == 9'd1);
  assign empty      = (codes_total_q == 9'd0);
  assign limit      = limit_q;
  assign delta      = delta_q;

  // ==========================================================================
  // Table fill
  // ==========================================================================

  // Two symbols per cycle leave the head of the length register in symbol
  // order. Each takes the next code of its length, the second one past the
  // first when both lengths are equal.
  logic [1:0] head_valid;
  logic [1:0][3:0] head_len;

  assign head_len[0] = lens_q[0];
  assign head_len[1] = lens_q[1];
  assign head_valid[0] = fill_busy_q && (fill_sym_q < fill_end_q) && (head_len[0] != 4'd0);
  assign head_valid[1] = fill_busy_q && ((fill_sym_q + 9'd1) < fill_end_q) && (head_len[1] != 4'd0);
  assign fill_shift = fill_busy_q;
  assign inc_valid = head_valid;
  assign inc_len = head_len;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_busy_q <= 1'b0;
      fill_sym_q  <= '0;
      fill_end_q  <= '0;
      clear_q     <= 1'b0;
      f1_valid_q  <= '0;
      f1_sym_q    <= '0;
      f1_len_q    <= '0;
      f1_code_q   <= '0;
    end else begin
      clear_q <= fill_start;
      if (fill_start) begin
        fill_busy_q <= 1'b1;
        fill_sym_q  <= '0;
        fill_end_q  <= fill_syms;
      end else if (fill_busy_q) begin
        fill_sym_q <= fill_sym_q + 9'd2;
        if ((fill_sym_q + 9'd2) >= fill_end_q) fill_busy_q <= 1'b0;
      end
      f1_valid_q   <= head_valid;
      f1_sym_q[0]  <= fill_sym_q;
      f1_sym_q[1]  <= fill_sym_q + 9'd1;
      f1_len_q     <= head_len;
      f1_code_q[0] <= next_q[head_len[0]];
      f1_code_q[1] <= next_q[head_len[1]] + 16'(head_valid[0] && (head_len[0] == head_len[1]));
    end
  end

  assign fill_busy = fill_busy_q || (f1_valid_q != '0) || clear_q || (prim_wr_en != '0) ||
                     (sec_wr_en != '0);

  // Entries and write patterns
  logic   [1:0]                prim_en_d;
  logic   [1:0][PRIM_BITS-1:0] prim_pat_d;
  logic   [1:0][PRIM_BITS-1:0] prim_mask_d;
  entry_t [1:0]                prim_entry_d;
  logic   [1:0]                sec_en_d;
  logic   [1:0][    SEC_W-1:0] sec_idx_d;
  entry_t [1:0]                sec_entry_d;

  always_comb begin
    for (int port = 0; port < 2; port++) begin
      logic   [PRIM_BITS-1:0] reversed;
      entry_t                 sym_entry;
      kind_e                  kind;
      logic   [          3:0] len;
      len = f1_len_q[port];
      reversed = '0;
      for (int b = 0; b < PRIM_BITS; b++) begin
        if (b < 32'(len)) reversed[b] = f1_code_q[port][(32'(len)-1-b)%16];
      end
      kind = sym_kind(mode_q, f1_sym_q[port]);
      sym_entry.kind = kind;
      sym_entry.sym = f1_sym_q[port];
      sym_entry.clen = len;
      sym_entry.total = (kind == K_ERR) ? 5'(len) :
          5'(len) + 5'(extra_bits(mode_q, f1_sym_q[port]));
      prim_pat_d[port] = reversed;
      sec_idx_d[port] = SEC_W'(f1_code_q[port] + delta_q[len]);
      sec_entry_d[port] = sym_entry;
      if (32'(len) <= PRIM_BITS) begin
        prim_en_d[port] = f1_valid_q[port];
        prim_mask_d[port] = PRIM_BITS'((1 << len) - 1);
        prim_entry_d[port] = sym_entry;
        sec_en_d[port] = 1'b0;
      end else begin
        prim_en_d[port] = f1_valid_q[port];
        prim_mask_d[port] = '1;
        prim_entry_d[port] = '{kind: K_SUB, sym: 9'd0, clen: 4'(PRIM_BITS), total: 5'd0};
        sec_en_d[port] = f1_valid_q[port];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prim_wr_en <= '0;
      sec_wr_en  <= '0;
    end else begin
      prim_wr_en <= prim_en_d;
      sec_wr_en  <= sec_en_d;
    end
  end

  always_ff @(posedge clk) begin
    prim_wr_pat   <= prim_pat_d;
    prim_wr_mask  <= prim_mask_d;
    prim_wr_entry <= prim_entry_d;
    sec_wr_idx    <= sec_idx_d;
    sec_wr_entry  <= sec_entry_d;
  end

  assign tbl_clear = clear_q;

endmodule
