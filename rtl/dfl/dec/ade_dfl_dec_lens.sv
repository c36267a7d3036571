// ============================================================================
// ade_dfl_dec_lens.sv : decoder code-length reading and builder loads
// ============================================================================

module ade_dfl_dec_lens
  import ade_dfl_dec_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Block header
    input logic        fixed,
    input logic [ 8:0] hlit,
    input logic [ 8:0] total,
    input logic [ 5:0] hclen_bits,
    input logic [63:0] win_low,
    input logic        lens_phase,
    input logic        lens_restart,

    // Loop results
    input logic        res_valid,
    input kind_e       res_kind,
    input logic        res_trunc,
    input logic  [3:0] res_sym,
    input logic  [6:0] res_repeat_extra,

    // Run-length state to the sequencer
    output logic       rep_pending,
    output logic       rep_bad,
    output logic [9:0] rep_end,
    output logic       lens_step,
    output logic       lens_last,

    // Builder writes and loads
    output logic                    lens_wr_valid,
    output logic [        9:0]      ll_wr_lo,
    output logic [        9:0]      ll_wr_hi,
    output logic [        9:0]      d_wr_lo,
    output logic [        9:0]      d_wr_hi,
    output logic [        3:0]      lens_wr_value,
    output logic [LL_SYMS-1:0][3:0] ll_load_value,
    output logic [  MAX_LEN:0][8:0] ll_load_count,
    output logic [ D_SYMS-1:0][3:0] d_load_value,
    output logic [  MAX_LEN:0][8:0] d_load_count
);

  // Code-length code order of RFC 1951
  localparam logic [18:0][4:0] CLEN_ORDER = {
    5'd15,
    5'd1,
    5'd14,
    5'd2,
    5'd13,
    5'd3,
    5'd12,
    5'd4,
    5'd11,
    5'd5,
    5'd10,
    5'd6,
    5'd9,
    5'd7,
    5'd8,
    5'd0,
    5'd18,
    5'd17,
    5'd16
  };

  // ==========================================================================
  // Code-length code
  // ==========================================================================

  logic [     18:0][3:0] clen_value;
  logic [MAX_LEN:0][8:0] clen_count;

  // Code-length code lengths in symbol order, and their counts
  always_comb begin
    clen_value = '0;
    for (int i = 0; i < 19; i++) begin
      if (6'(3 * i) < hclen_bits) clen_value[CLEN_ORDER[i]] = {1'b0, win_low[3*i+:3]};
    end
    clen_count = '0;
    for (int len = 1; len <= 7; len++) begin
      for (int sym = 0; sym < 19; sym++) begin
        clen_count[len] = clen_count[len] + 9'(clen_value[sym] == 4'(len));
      end
    end
  end

  // Builder loads: the fixed code lengths, or the code-length code
  always_comb begin
    for (int sym = 0; sym < LL_SYMS; sym++) begin
      if (fixed) begin
        if (sym < 144) ll_load_value[sym] = 4'd8;
        else if (sym < 256) ll_load_value[sym] = 4'd9;
        else if (sym < 280) ll_load_value[sym] = 4'd7;
        else ll_load_value[sym] = 4'd8;
      end else begin
        ll_load_value[sym] = (sym < 19) ? clen_value[sym%19] : 4'd0;
      end
    end
    ll_load_count = '0;
    if (fixed) begin
      ll_load_count[7] = 9'd24;
      ll_load_count[8] = 9'd152;
      ll_load_count[9] = 9'd112;
    end else begin
      ll_load_count = clen_count;
    end
    for (int sym = 0; sym < D_SYMS; sym++) d_load_value[sym] = 4'd5;
    d_load_count    = '0;
    d_load_count[5] = 9'd32;
  end

  // ==========================================================================
  // Run-length coded lengths
  // ==========================================================================

  // A repeat symbol is finished over two cycles after its result, first its
  // run and then its end, check and write, so the loop stays idle for two.
  logic [8:0] pos_q;
  logic [3:0] prev_q;
  logic       lens_single;
  logic       lens_repeat;
  logic       rep_pending_q;
  logic       rep_copy_q;
  logic [7:0] rep_run_q;
  logic [7:0] rep_run;
  logic [9:0] step_end;
  logic [3:0] step_value;
  logic       lens_wr_valid_q;
  logic [9:0] ll_wr_lo_q;
  logic [9:0] ll_wr_hi_q;
  logic [9:0] d_wr_lo_q;
  logic [9:0] d_wr_hi_q;
  logic [3:0] lens_wr_value_q;

  assign lens_single = lens_phase && res_valid && !res_trunc && (res_kind == K_LIT);
  assign lens_repeat = lens_phase && res_valid && !res_trunc && (res_kind == K_LEN);
  assign rep_run     = ((res_sym[1:0] == 2'd2) ? 8'd11 : 8'd3) + 8'(res_repeat_extra);

  assign rep_end     = 10'(pos_q) + 10'(rep_run_q);
  assign rep_bad     = (rep_copy_q && (pos_q == '0)) || (rep_end > 10'(total));
  assign lens_step   = lens_single || (rep_pending_q && !rep_bad);
  assign step_end    = lens_single ? 10'(pos_q) + 10'd1 : rep_end;
  assign step_value  = lens_single ? res_sym[3:0] : (rep_copy_q ? prev_q : 4'd0);
  assign lens_last   = (step_end == 10'(total));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pos_q           <= '0;
      prev_q          <= '0;
      rep_pending_q   <= 1'b0;
      rep_copy_q      <= 1'b0;
      rep_run_q       <= '0;
      lens_wr_valid_q <= 1'b0;
      ll_wr_lo_q      <= '0;
      ll_wr_hi_q      <= '0;
      d_wr_lo_q       <= '0;
      d_wr_hi_q       <= '0;
      lens_wr_value_q <= '0;
    end else begin
      rep_pending_q <= lens_repeat;
      if (lens_repeat) begin
        rep_copy_q <= (res_sym[1:0] == 2'd0);
        rep_run_q  <= rep_run;
      end
      lens_wr_valid_q <= lens_step;
      if (lens_restart) begin
        pos_q <= '0;
      end else if (lens_step) begin
        pos_q  <= 9'(step_end);
        prev_q <= step_value;
      end
      ll_wr_lo_q      <= 10'(pos_q);
      ll_wr_hi_q      <= (step_end < 10'(hlit)) ? step_end : 10'(hlit);
      d_wr_lo_q       <= (pos_q < hlit) ? 10'd0 : 10'(pos_q - hlit);
      d_wr_hi_q       <= step_end - 10'(hlit);
      lens_wr_value_q <= step_value;
    end
  end

  assign rep_pending   = rep_pending_q;
  assign lens_wr_valid = lens_wr_valid_q;
  assign ll_wr_lo      = ll_wr_lo_q;
  assign ll_wr_hi      = ll_wr_hi_q;
  assign d_wr_lo       = d_wr_lo_q;
  assign d_wr_hi       = d_wr_hi_q;
  assign lens_wr_value = lens_wr_value_q;

endmodule
