// ============================================================================
// ade_dfl_tree_clen.sv : code-length code, HCLEN and header size
// ============================================================================

module ade_dfl_tree_clen
  import ade_dfl_pkg::*;
#(
    parameter int RLE_W  = 9,
    parameter int SIZE_W = 20
) (
    input logic clk,
    input logic rst_n,

    // Run-length symbol counts, stable from start to done
    input  logic                            start,
    input  logic [CLEN_SYMS-1:0][RLE_W-1:0] clen_count,
    output logic                            done,
    output logic [          4:0]            hclen,
    output logic [   SIZE_W-1:0]            head_bits,

    // Header entries
    input  logic [4:0] order_index,
    output logic [2:0] order_len,
    input  logic [4:0] run_sym,
    output logic [6:0] run_code,
    output logic [2:0] run_len
);

  localparam int SYM_W = 5;

  typedef enum logic [2:0] {
    CL_IDLE,
    CL_SCAN,
    CL_BUILD,
    CL_WALK,
    CL_SUM,
    CL_DONE
  } phase_e;

  phase_e              phase_q;
  logic   [ SYM_W-1:0] index_q;

  logic                scan_valid_q;
  logic   [ SYM_W-1:0] scan_sym_q;
  logic   [ RLE_W-1:0] scan_count_q;
  logic                build_done;
  logic                walk;
  logic                code_valid;
  logic   [       2:0] code_len;
  logic   [       6:0] code_bits;

  logic                walk1_valid_q;
  logic                walk_mid_valid_q;
  logic                walk2_valid_q;
  logic   [ SYM_W-1:0] walk1_sym_q;
  logic   [ SYM_W-1:0] walk_mid_sym_q;
  logic   [ SYM_W-1:0] walk2_sym_q;
  logic   [ RLE_W-1:0] walk2_count;

  logic   [       2:0] len_q            [CLEN_SYMS];
  logic   [       6:0] code_q           [CLEN_SYMS];
  logic   [SIZE_W-1:0] symbol_bits_q;
  logic   [       4:0] hclen_next;
  logic   [       4:0] hclen_q;
  logic   [SIZE_W-1:0] head_bits_q;

  function automatic logic [4:0] clen_order(logic [4:0] index);
    case (index)
      5'd0:    return 5'd16;
      5'd1:    return 5'd17;
      5'd2:    return 5'd18;
      5'd3:    return 5'd0;
      5'd4:    return 5'd8;
      5'd5:    return 5'd7;
      5'd6:    return 5'd9;
      5'd7:    return 5'd6;
      5'd8:    return 5'd10;
      5'd9:    return 5'd5;
      5'd10:   return 5'd11;
      5'd11:   return 5'd4;
      5'd12:   return 5'd12;
      5'd13:   return 5'd3;
      5'd14:   return 5'd13;
      5'd15:   return 5'd2;
      5'd16:   return 5'd14;
      5'd17:   return 5'd1;
      default: return 5'd15;
    endcase
  endfunction

  // ==========================================================================
  // Phases
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= CL_IDLE;
      index_q <= '0;
    end else begin
      case (phase_q)
        CL_SCAN: begin
          index_q <= index_q + 1'b1;
          if (index_q == SYM_W'(CLEN_SYMS - 1)) phase_q <= CL_BUILD;
        end

        CL_BUILD: begin
          if (build_done) begin
            phase_q <= CL_WALK;
            index_q <= '0;
          end
        end

        CL_WALK: begin
          if (index_q < SYM_W'(CLEN_SYMS)) index_q <= index_q + 1'b1;
          if (walk2_valid_q && walk2_sym_q == SYM_W'(CLEN_SYMS - 1)) phase_q <= CL_SUM;
        end

        CL_SUM: phase_q <= CL_DONE;

        default: ;
      endcase

      if (start) begin
        phase_q <= CL_SCAN;
        index_q <= '0;
      end
    end
  end

  // ==========================================================================
  // Builder
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_valid_q <= 1'b0;
    end else begin
      scan_valid_q <= (phase_q == CL_SCAN);
    end
  end

  always_ff @(posedge clk) begin
    scan_sym_q   <= index_q;
    scan_count_q <= '0;
    for (int s = 0; s < CLEN_SYMS; s++) begin
      if (index_q == SYM_W'(s)) scan_count_q <= clen_count[s];
    end
  end

  assign walk = (phase_q == CL_WALK) && (index_q < SYM_W'(CLEN_SYMS));

  ade_dfl_tree_build #(
      .SYMS   (CLEN_SYMS),
      .LIMIT  (CLEN_MAX_BITS),
      .COUNT_W(RLE_W)
  ) u_build (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (start),
      .scan_valid(scan_valid_q),
      .scan_sym  (scan_sym_q),
      .scan_count(scan_count_q),
      .done      (build_done),
      // The code-length alphabet is always sent up to HCLEN instead.
      /* verilator lint_off PINCONNECTEMPTY */
      .top_sym   (),
      /* verilator lint_on PINCONNECTEMPTY */
      .walk_valid(walk),
      .walk_sym  (index_q),
      .code_valid(code_valid),
      .code_len  (code_len),
      .code_bits (code_bits)
  );

  // ==========================================================================
  // Walk
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk1_valid_q    <= 1'b0;
      walk_mid_valid_q <= 1'b0;
      walk2_valid_q    <= 1'b0;
      walk1_sym_q      <= '0;
      walk_mid_sym_q   <= '0;
      walk2_sym_q      <= '0;
    end else begin
      walk1_valid_q    <= walk;
      walk_mid_valid_q <= walk1_valid_q;
      walk2_valid_q    <= walk_mid_valid_q;
      walk1_sym_q      <= index_q;
      walk_mid_sym_q   <= walk1_sym_q;
      walk2_sym_q      <= walk_mid_sym_q;
    end
  end

  always_comb begin
    walk2_count = '0;
    for (int s = 0; s < CLEN_SYMS; s++) begin
      if (walk2_sym_q == SYM_W'(s)) walk2_count = clen_count[s];
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      symbol_bits_q <= '0;
    end else if (code_valid) begin
      symbol_bits_q <= symbol_bits_q + SIZE_W'(walk2_count) * SIZE_W'(code_len);
    end
    for (int s = 0; s < CLEN_SYMS; s++) begin
      if (code_valid && walk2_sym_q == SYM_W'(s)) begin
        len_q[s]  <= code_len;
        code_q[s] <= code_bits;
      end
    end
  end

  // ==========================================================================
  // HCLEN and header size
  // ==========================================================================

  // 3 bits per code-length length, the run-length symbols, and their extra
  // bits of 2, 3 and 7
  always_comb begin
    hclen_next = 5'd4;
    for (int i = 4; i < CLEN_SYMS; i++) begin
      if (len_q[clen_order(5'(i))] != '0) hclen_next = 5'(i + 1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hclen_q <= 5'd4;
    end else if (phase_q == CL_SUM) begin
      hclen_q <= hclen_next;
    end
  end

  always_ff @(posedge clk) begin
    if (phase_q == CL_SUM) begin
      head_bits_q <= SIZE_W'(3) * SIZE_W'(hclen_next) + symbol_bits_q +
          SIZE_W'(2) * SIZE_W'(clen_count[16]) + SIZE_W'(3) * SIZE_W'(clen_count[17]) +
          SIZE_W'(7) * SIZE_W'(clen_count[18]);
    end
  end

  // ==========================================================================
  // Header entries
  // ==========================================================================

  always_comb begin
    order_len = '0;
    run_code  = '0;
    run_len   = '0;
    for (int s = 0; s < CLEN_SYMS; s++) begin
      if (clen_order(order_index) == 5'(s)) order_len = len_q[s];
      if (run_sym == 5'(s)) begin
        run_code = code_q[s];
        run_len  = len_q[s];
      end
    end
  end

  assign done      = (phase_q == CL_DONE);
  assign hclen     = hclen_q;
  assign head_bits = head_bits_q;

endmodule
