// ============================================================================
// ade_dfl_match_in.sv : deflate input, framing, byte count and CRC
// ============================================================================

module ade_dfl_match_in
  import ade_dfl_pkg::*;
  import ade_dfl_match_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic             ctl_match_job_valid,
    output logic             ctl_match_job_ready,
    input  logic [LEN_W-1:0] ctl_match_job_len,

    input  logic        deflate_in_tvalid,
    output logic        deflate_in_tready,
    input  logic [63:0] deflate_in_tdata,
    input  logic [ 7:0] deflate_in_tkeep,
    input  logic        deflate_in_tlast,

    output logic                match_ctl_done,
    output status_e             match_ctl_status,
    output logic    [LEN_W-1:0] match_ctl_in_bytes,
    output logic    [     31:0] match_ctl_crc,

    // Beats for window formation
    output logic              beat_valid,
    input  logic              beat_ready,
    output slot_kind_e        beat_kind,
    output slot_t             beat_slot,
    output logic       [63:0] beat_data
);

  localparam int ENTRY_BITS = 2 + $bits(slot_t) + 64;

  logic                         serving_q;
  logic                         drain_q;
  logic                         first_q;
  logic       [      LEN_W-1:0] remain_q;
  logic       [ BLK_WORD_W-1:0] word_q;
  logic       [      LEN_W-4:0] pos_word_q;
  logic       [RING_WORD_W-1:0] ring_q;
  logic       [      LEN_W-1:0] bytes_q;

  logic                         job_take;
  logic                         take;
  logic       [            3:0] keep_count;
  logic                         keep_contiguous;
  logic                         remain_zero;
  logic                         remain_small;
  logic                         count_over;
  logic                         count_exact;
  logic                         count_under;
  logic                         fault;
  logic                         ok_last;
  logic                         ok_more;
  logic       [        LEN_W:0] bytes_sum;

  logic                         push;
  logic                         push_ready;
  slot_kind_e                   push_kind;
  slot_t                        push_slot;

  logic                         job_take_q;

  logic                         crc_valid_q;

  logic       [           63:0] crc_data_q;

  logic       [            3:0] crc_count_q;

  logic                         end_q;

  status_e                      end_status_q;

  logic       [      LEN_W-1:0] end_bytes_q;

  logic                         done_q;
  status_e                      status_q;
  logic       [      LEN_W-1:0] in_bytes_q;

  // ==========================================================================
  // Job intake
  // ==========================================================================

  assign ctl_match_job_ready = !serving_q;
  assign job_take            = ctl_match_job_valid && !serving_q;
  assign deflate_in_tready   = serving_q && (drain_q || push_ready);
  assign take                = deflate_in_tvalid && deflate_in_tready;

  // ==========================================================================
  // Beat classification
  // ==========================================================================

  always_comb begin
    keep_count = '0;
    for (int i = 0; i < 8; i++) keep_count = keep_count + 4'(deflate_in_tkeep[i]);
  end

  assign keep_contiguous = (deflate_in_tkeep != 8'h00) &&
                           ((deflate_in_tkeep & (deflate_in_tkeep + 8'd1)) == 8'h00);
  assign remain_zero = (remain_q == '0);
  assign remain_small = (remain_q[LEN_W-1:4] == '0);
  assign count_over = remain_small && (keep_count > remain_q[3:0]);
  assign count_exact = remain_small && (keep_count == remain_q[3:0]);
  assign count_under = !count_over && !count_exact;

  always_comb begin
    if (remain_zero) begin
      fault = (deflate_in_tkeep != 8'h00) || !deflate_in_tlast;
    end else begin
      fault = !keep_contiguous || count_over ||
              (count_under && (deflate_in_tlast || (deflate_in_tkeep != 8'hFF))) ||
              (count_exact && !deflate_in_tlast);
    end
  end

  assign ok_last = !remain_zero && !fault && count_exact;
  assign ok_more = !remain_zero && !fault && count_under;

  // ==========================================================================
  // Job state
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      serving_q  <= 1'b0;
      drain_q    <= 1'b0;
      first_q    <= 1'b0;
      remain_q   <= '0;
      word_q     <= '0;
      pos_word_q <= '0;
      ring_q     <= '0;
      bytes_q    <= '0;
    end else if (job_take) begin
      serving_q  <= 1'b1;
      drain_q    <= 1'b0;
      first_q    <= 1'b1;
      remain_q   <= ctl_match_job_len;
      word_q     <= '0;
      pos_word_q <= '0;
      bytes_q    <= '0;
    end else if (take) begin
      bytes_q <= bytes_sum[LEN_W-1:0];
      first_q <= 1'b0;
      if (deflate_in_tlast) serving_q <= 1'b0;
      if (!drain_q && fault) drain_q <= !deflate_in_tlast;
      if (!drain_q && (ok_more || ok_last)) ring_q <= ring_q + RING_WORD_W'(1);
      if (!drain_q && ok_more) begin
        remain_q   <= remain_q - LEN_W'(8);
        word_q     <= word_q + BLK_WORD_W'(1);
        pos_word_q <= pos_word_q + (LEN_W - 3)'(1);
      end
    end
  end

  // The count takes every beat of the packet, drained ones too.
  always_comb begin
    bytes_sum = (LEN_W + 1)'(bytes_q) + (LEN_W + 1)'(keep_count);
    if (bytes_sum[LEN_W]) bytes_sum = '1;
  end

  // ==========================================================================
  // Beats to the window stage
  // ==========================================================================

  assign push = take && !drain_q;

  always_comb begin
    push_kind           = fault ? SLOT_ABORT : (remain_zero ? SLOT_EMPTY : SLOT_WINDOW);
    push_slot.job_first = first_q;
    push_slot.blk_first = (word_q == '0);
    push_slot.blk_last  = (word_q == '1) || ok_last || remain_zero;
    push_slot.blk_final = ok_last || remain_zero;
    push_slot.blk_bytes = remain_zero ? '0 : {1'b0, word_q, 3'b000} + BLK_LEN_W'(keep_count);
    push_slot.pos       = {pos_word_q, 3'b000};
    push_slot.word      = word_q;
    push_slot.ring      = ring_q;
    if (!remain_small) begin
      push_slot.left = (word_q == '1) ? LEFT_W'(8) : LEFT_W'(16);
    end else if (word_q == '1 && remain_q[3:0] > 4'd8) begin
      push_slot.left = LEFT_W'(8);
    end else begin
      push_slot.left = LEFT_W'(remain_q[3:0]);
    end
  end

  ade_fifo #(
      .WIDTH(ENTRY_BITS),
      .DEPTH(2)
  ) u_beat_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push),
      .in_ready (push_ready),
      .in_data  ({push_kind, push_slot, deflate_in_tdata}),
      .out_valid(beat_valid),
      .out_ready(beat_ready),
      .out_data ({beat_kind, beat_slot, beat_data}),
      // The FIFO checker covers the count.
      /* verilator lint_off PINCONNECTEMPTY */
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // ==========================================================================
  // CRC and done
  // ==========================================================================

  // The CRC takes each beat a cycle after the port, so that neither the
  // port nor the job handshake drives its byte chain.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_valid_q <= 1'b0;
    end else begin
      crc_valid_q <= push && (ok_more || ok_last);
    end
  end

  always_ff @(posedge clk) begin
    crc_data_q  <= deflate_in_tdata;
    crc_count_q <= keep_count;
  end

  ade_dfl_crc u_crc (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(job_take_q),
      .valid(crc_valid_q),
      .data (crc_data_q),
      .count(crc_count_q),
      .crc  (match_ctl_crc)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_take_q   <= 1'b0;
      end_q        <= 1'b0;
      end_status_q <= ST_OK;
      end_bytes_q  <= '0;
      done_q       <= 1'b0;
      status_q     <= ST_OK;
      in_bytes_q   <= '0;
    end else begin
      job_take_q <= job_take;
      end_q      <= take && deflate_in_tlast;
      done_q     <= end_q;
      if (take && deflate_in_tlast) begin
        end_status_q <= (drain_q || fault) ? ST_FRAMING : ST_OK;
        end_bytes_q  <= bytes_sum[LEN_W-1:0];
      end
      if (end_q) begin
        status_q   <= end_status_q;
        in_bytes_q <= end_bytes_q;
      end
    end
  end

  assign match_ctl_done     = done_q;
  assign match_ctl_status   = status_q;
  assign match_ctl_in_bytes = in_bytes_q;

endmodule
