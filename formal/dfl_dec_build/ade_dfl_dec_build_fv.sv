// ============================================================================
// ade_dfl_dec_build_fv.sv : decoder table builder cycle bound wrapper
// ============================================================================

module ade_dfl_dec_build_fv
  import ade_dfl_dec_pkg::*;
#(
    parameter int SYMS      = LL_SYMS,
    parameter int PRIM_BITS = LL_PRIM_BITS,
    parameter int SEC_W     = LL_SEC_W
) (
    input logic clk,
    input logic rst_n,

    input logic                         lens_clear,
    input logic                         lens_wr_valid,
    input logic        [      9:0]      lens_wr_lo,
    input logic        [      9:0]      lens_wr_hi,
    input logic        [      3:0]      lens_wr_value,
    input logic                         lens_load,
    input logic        [ SYMS-1:0][3:0] lens_load_value,
    input logic        [MAX_LEN:0][8:0] lens_load_count,
    input logic                         codes_start,
    input build_mode_e                  codes_mode,
    input logic                         fill_start,
    input logic        [      8:0]      fill_syms
);

  // ==========================================================================
  // Design
  // ==========================================================================

  logic   [      3:0]                lens_eob;
  logic                              codes_done;
  logic                              over;
  logic                              incomplete;
  logic                              single_one;
  logic                              empty;
  logic                              fill_busy;
  logic                              tbl_clear;
  logic   [      1:0]                prim_wr_en;
  logic   [      1:0][PRIM_BITS-1:0] prim_wr_pat;
  logic   [      1:0][PRIM_BITS-1:0] prim_wr_mask;
  entry_t [      1:0]                prim_wr_entry;
  logic   [      1:0]                sec_wr_en;
  logic   [      1:0][    SEC_W-1:0] sec_wr_idx;
  entry_t [      1:0]                sec_wr_entry;
  logic   [MAX_LEN:0][         15:0] limit;
  logic   [MAX_LEN:0][         15:0] delta;

  ade_dfl_dec_build #(
      .SYMS     (SYMS),
      .PRIM_BITS(PRIM_BITS),
      .SEC_W    (SEC_W)
  ) u_build (
      .*
  );

  // ==========================================================================
  // Reset
  // ==========================================================================

  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb begin
    if (!started_q)
      assume (!rst_n);
      else assume (rst_n);
  end

  // ==========================================================================
  // Decode control
  // ==========================================================================

  // The decode control starts a fill only once the codes are done and no
  // fill runs, never loads or writes lengths or starts the codes during a
  // fill, and asks for at most the alphabet.
  logic codes_busy;

  assign codes_busy = u_build.codes_busy_q;

  always_comb begin
    if (rst_n) begin
      if (fill_start) assume (!fill_busy && !codes_busy && !codes_start && (fill_syms <= 9'(SYMS)));
      if (fill_busy) assume (!lens_load && !lens_clear && !lens_wr_valid && !codes_start);
    end
  end

  // ==========================================================================
  // Cycle bounds
  // ==========================================================================

  localparam int CODES_CYCLES = MAX_LEN + 1;

  logic [4:0] codes_age_q;
  logic       codes_seen_q;
  logic [8:0] fill_age_q;
  logic [8:0] fill_need_q;

  ade_dfl_dec_build_track u_track (
      .clk        (clk),
      .rst_n      (rst_n),
      .codes_start(codes_start),
      .fill_start (fill_start),
      .fill_syms  (fill_syms),
      .codes_age  (codes_age_q),
      .codes_seen (codes_seen_q),
      .fill_age   (fill_age_q),
      .fill_need  (fill_need_q)
  );

  always_comb begin
    if (rst_n) begin
      // The codes are done exactly 16 cycles after their start
      if (codes_seen_q)
        assert (codes_done == (codes_age_q == 5'(CODES_CYCLES)));
        else assert (!codes_done);

      // A fill of n symbols is busy for at most ceil(n/2) + 2 cycles
      if (fill_age_q >= fill_need_q) assert (!fill_busy);

      // Written entries: a secondary entry holds a symbol and its bits, and
      // a primary entry that is not SUB consumes at least one bit
      for (int port = 0; port < 2; port++) begin
        if (sec_wr_en[port]) begin
          assert (sec_wr_entry[port].kind != K_SUB);
          assert (sec_wr_entry[port].total != '0);
        end
        if (prim_wr_en[port] && (prim_wr_entry[port].kind != K_SUB)) begin
          assert (prim_wr_entry[port].total != '0);
        end
      end
    end
  end

  // ==========================================================================
  // Induction helpers
  // ==========================================================================

  always_comb begin
    if (rst_n) begin
      assert (codes_busy == (codes_seen_q && (codes_age_q < 5'(CODES_CYCLES))));
      if (codes_busy) assert (32'(u_build.len_q) == 32'(codes_age_q));
      if (codes_age_q == '0) assert (!codes_seen_q);
      assert (u_build.fill_busy_q == (fill_age_q + 9'd2 < fill_need_q));
      if (u_build.fill_busy_q) begin
        assert (32'(u_build.fill_sym_q) == 2 * (32'(fill_age_q) - 1));
        assert (fill_age_q + 9'd2 < fill_need_q);
        assert (fill_need_q == ((u_build.fill_end_q == '0) ? 9'd1 :
                                (u_build.fill_end_q + 9'd1) >> 1) + 9'd3);
      end
      assert (u_build.clear_q == (fill_age_q == 9'd1));
      assert (fill_need_q <= 9'((SYMS + 1) / 2 + 3));
      if (fill_age_q >= fill_need_q) begin
        assert (!u_build.fill_busy_q && (u_build.f1_valid_q == '0) && (prim_wr_en == '0) &&
                (sec_wr_en == '0));
      end
      if (u_build.f1_valid_q != '0)
        assert ((fill_age_q >= 9'd2) && (fill_age_q + 9'd2 <= fill_need_q));
      if ((prim_wr_en != '0) || (sec_wr_en != '0)) begin
        assert ((fill_age_q >= 9'd3) && (fill_age_q + 9'd1 <= fill_need_q));
      end
      for (int port = 0; port < 2; port++) begin
        if (u_build.f1_valid_q[port]) assert (u_build.f1_len_q[port] != '0);
        if (sec_wr_en[port] || prim_wr_en[port]) begin
          assert (prim_wr_en[port]);
        end
      end
    end
  end

endmodule
