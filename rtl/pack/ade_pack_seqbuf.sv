// ============================================================================
// ade_pack_seqbuf.sv : sequence intake banks and decoded window
// ============================================================================

module ade_pack_seqbuf
  import ade_pkg::*;
  import ade_pack_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic     lz4c_pack_seq_valid,
    output logic     pack_lz4c_seq_ready,
    input  lz4_seq_t lz4c_pack_seq,

    // Oldest two sequences, decoded
    output logic     [1:0] win_valid,
    output seq_dec_t       win_seq  [2],
    input  logic     [1:0] win_take
);

  // ==========================================================================
  // Banks
  // ==========================================================================

  // Sequence k goes to bank k mod 2, so the oldest two sit at the heads of
  // the two banks and both can leave in one cycle.

  localparam int BANK_COUNT_W = $clog2(SEQ_BANK_DEPTH + 1);

  logic                        wr_sel_q;
  logic                        rd_sel_q;
  logic     [             1:0] bank_in_valid;
  logic     [             1:0] bank_in_ready;
  logic     [             1:0] bank_out_valid;
  logic     [             1:0] bank_out_ready;
  lz4_seq_t                    bank_out_data  [2];
  // The banks refuse when full, so their counts are not read
  /* verilator lint_off UNUSEDSIGNAL */
  logic     [BANK_COUNT_W-1:0] bank_count     [2];
  /* verilator lint_on UNUSEDSIGNAL */

  assign pack_lz4c_seq_ready = bank_in_ready[wr_sel_q];

  always_comb begin
    bank_in_valid           = '0;
    bank_in_valid[wr_sel_q] = lz4c_pack_seq_valid;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_sel_q <= 1'b0;
    end else if (lz4c_pack_seq_valid && pack_lz4c_seq_ready) begin
      wr_sel_q <= !wr_sel_q;
    end
  end

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    ade_fifo #(
        .WIDTH($bits(lz4_seq_t)),
        .DEPTH(SEQ_BANK_DEPTH)
    ) u_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (bank_in_valid[bank]),
        .in_ready (bank_in_ready[bank]),
        .in_data  (lz4c_pack_seq),
        .out_valid(bank_out_valid[bank]),
        .out_ready(bank_out_ready[bank]),
        .out_data (bank_out_data[bank]),
        .count    (bank_count[bank])
    );
  end

  // ==========================================================================
  // Decoded window
  // ==========================================================================

  logic     [1:0] win_valid_q;
  seq_dec_t       win_seq_q   [2];
  logic           head_valid  [2];
  seq_dec_t       head_dec    [2];
  logic           keep_valid  [2];
  seq_dec_t       keep_seq    [2];
  logic     [1:0] win_valid_d;
  seq_dec_t       win_seq_d   [2];
  logic           head_take   [2];

  assign win_valid = win_valid_q;
  assign win_seq = win_seq_q;

  // Bank heads in age order
  assign head_valid[0] = bank_out_valid[rd_sel_q];
  assign head_valid[1] = bank_out_valid[rd_sel_q] && bank_out_valid[!rd_sel_q];
  assign head_dec[0] = seq_decode(bank_out_data[rd_sel_q]);
  assign head_dec[1] = seq_decode(bank_out_data[!rd_sel_q]);

  // Entries left after the former takes its share
  always_comb begin
    keep_valid[0] = 1'b0;
    keep_valid[1] = 1'b0;
    keep_seq[0]   = win_seq_q[0];
    keep_seq[1]   = win_seq_q[1];
    case (win_take)
      2'd0: begin
        keep_valid[0] = win_valid_q[0];
        keep_valid[1] = win_valid_q[1];
      end
      2'd1: begin
        keep_valid[0] = win_valid_q[1];
        keep_seq[0]   = win_seq_q[1];
      end
      default: ;
    endcase
  end

  // Refill from the bank heads
  always_comb begin
    head_take[0]   = 1'b0;
    head_take[1]   = 1'b0;
    win_valid_d[0] = keep_valid[0];
    win_seq_d[0]   = keep_seq[0];
    win_valid_d[1] = keep_valid[1];
    win_seq_d[1]   = keep_seq[1];

    if (!keep_valid[0]) begin
      win_valid_d[0] = head_valid[0];
      win_seq_d[0]   = head_dec[0];
      win_valid_d[1] = head_valid[1];
      win_seq_d[1]   = head_dec[1];
      head_take[0]   = head_valid[0];
      head_take[1]   = head_valid[1];
    end else if (!keep_valid[1]) begin
      win_valid_d[1] = head_valid[0];
      win_seq_d[1]   = head_dec[0];
      head_take[0]   = head_valid[0];
    end
  end

  always_comb begin
    bank_out_ready            = '0;
    bank_out_ready[rd_sel_q]  = head_take[0];
    bank_out_ready[!rd_sel_q] = head_take[1];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_sel_q    <= 1'b0;
      win_valid_q <= '0;
    end else begin
      if (head_take[0] && !head_take[1]) begin
        rd_sel_q <= !rd_sel_q;
      end
      win_valid_q <= win_valid_d;
    end
  end

  always_ff @(posedge clk) begin
    win_seq_q[0] <= win_seq_d[0];
    win_seq_q[1] <= win_seq_d[1];
  end

endmodule
