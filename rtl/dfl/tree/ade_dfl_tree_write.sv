// ============================================================================
// ade_dfl_tree_write.sv : tree builder header and table writes
// ============================================================================

module ade_dfl_tree_write
  import ade_dfl_pkg::*;
  import ade_dfl_tree_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input state_e             state,
    input logic   [SYM_W-1:0] index,
    input logic               replay,
    input logic               table_set,

    // Walk
    input logic             walk_out_valid,
    input logic             walk_out_dist,
    input logic [SYM_W-1:0] walk_out_sym,
    input logic [      3:0] walk_len,
    input logic [     14:0] walk_code,

    // Header fields and run-length symbols
    input  logic [      9:0] hlit,
    input  logic [      5:0] hdist,
    input  logic [      4:0] hclen,
    output logic [      4:0] hdr_order_index,
    input  logic [      2:0] order_len,
    output logic             hdr_valid,
    input  logic             rle_out_valid,
    input  logic [RLE_W-1:0] rle_out_index,
    input  logic [      4:0] rle_out_sym,
    input  logic [      6:0] rle_out_extra,
    input  logic [      6:0] run_code,
    input  logic [      2:0] run_len,

    // Encoder tables
    output logic                     tree_enc_wr_en,
    output logic                     tree_enc_wr_set,
    output table_e                   tree_enc_wr_table,
    output logic   [            8:0] tree_enc_wr_addr,
    output logic   [     CODE_W-1:0] tree_enc_wr_code,
    output logic   [CODE_BITS_W-1:0] tree_enc_wr_bits
);

  typedef enum logic {
    HDR_FIRST,
    HDR_CLEN
  } hdr_kind_e;

  // Header pipeline
  logic                        hdr1_valid_q;
  hdr_kind_e                   hdr1_kind_q;
  logic      [            8:0] hdr1_addr_q;
  logic      [            2:0] hdr1_clen_q;
  hdr_kind_e                   hdr_kind;
  logic                        run_write;

  // Table write port
  logic                        wr_en_q;
  table_e                      wr_table_q;
  logic      [            8:0] wr_addr_q;
  logic      [     CODE_W-1:0] wr_code_q;
  logic      [CODE_BITS_W-1:0] wr_bits_q;
  logic      [     DSYM_W-1:0] fixed_dist;

  // ==========================================================================
  // Header
  // ==========================================================================

  // A second walk codes the lengths again, and each run-length symbol is
  // written as it leaves the coder. This saves a store of 316 symbols.
  always_comb begin
    hdr_kind        = (index == '0) ? HDR_FIRST : HDR_CLEN;
    hdr_order_index = 5'(index - 1'b1);
    run_write       = replay && rle_out_valid;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr1_valid_q <= 1'b0;
    end else begin
      hdr1_valid_q <= (state == S_HEADER);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr1_kind_q <= HDR_FIRST;
    end else begin
      hdr1_kind_q <= hdr_kind;
    end
  end

  always_ff @(posedge clk) begin
    hdr1_addr_q <= index;
    hdr1_clen_q <= order_len;
  end

  assign hdr_valid  = hdr1_valid_q;

  // ==========================================================================
  // Table write port
  // ==========================================================================

  assign fixed_dist = DSYM_W'(index - SYM_W'(LITLEN_SYMS));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_en_q <= 1'b0;
    end else begin
      wr_en_q <= (walk_out_valid && !replay) || hdr1_valid_q || run_write || (state == S_FIXED);
    end
  end

  always_ff @(posedge clk) begin
    if (walk_out_valid && !replay) begin
      wr_table_q <= walk_out_dist ? TBL_DIST : TBL_LITLEN;
      wr_addr_q  <= walk_out_sym;
      wr_code_q  <= CODE_W'(walk_code);
      wr_bits_q  <= CODE_BITS_W'(walk_len);
    end else if (hdr1_valid_q) begin
      wr_table_q <= TBL_HEADER;
      wr_addr_q  <= hdr1_addr_q;
      case (hdr1_kind_q)
        HDR_FIRST: begin
          wr_code_q <= CODE_W'({4'(hclen - 5'd4), 5'(hdist - 1'b1), 5'(hlit - 10'd257)});
          wr_bits_q <= CODE_BITS_W'(14);
        end
        default: begin
          wr_code_q <= CODE_W'(hdr1_clen_q);
          wr_bits_q <= CODE_BITS_W'(3);
        end
      endcase
    end else if (run_write) begin
      wr_table_q <= TBL_HEADER;
      wr_addr_q  <= 9'(hclen) + 9'(rle_out_index) + 1'b1;
      wr_code_q  <= CODE_W'(run_code) | (CODE_W'(rle_out_extra) << run_len);
      wr_bits_q  <= CODE_BITS_W'(run_len) + CODE_BITS_W'(run_extra_bits(rle_out_sym));
    end else if (index < SYM_W'(LITLEN_SYMS)) begin
      wr_table_q <= TBL_LITLEN;
      wr_addr_q  <= index;
      wr_code_q  <= CODE_W'(lit_fixed_code(index));
      wr_bits_q  <= CODE_BITS_W'(lit_fixed_len(index));
    end else begin
      wr_table_q <= TBL_DIST;
      wr_addr_q  <= index - SYM_W'(LITLEN_SYMS);
      for (int i = 0; i < 5; i++) wr_code_q[i] <= fixed_dist[4-i];
      wr_code_q[CODE_W-1:5] <= '0;
      wr_bits_q <= CODE_BITS_W'(5);
    end
  end

  assign tree_enc_wr_en    = wr_en_q;
  assign tree_enc_wr_set   = table_set;
  assign tree_enc_wr_table = wr_table_q;
  assign tree_enc_wr_addr  = wr_addr_q;
  assign tree_enc_wr_code  = wr_code_q;
  assign tree_enc_wr_bits  = wr_bits_q;

endmodule
