// ============================================================================
// ade_lz4c_chk.sv : compressor assertions, bound into ade_lz4c
// ============================================================================

module ade_lz4c_chk
  import ade_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic        seal_in_tvalid,
    input logic        seal_in_tready,
    input logic [63:0] seal_in_tdata,
    input logic [ 7:0] seal_in_tkeep,
    input logic        seal_in_tlast,

    input logic      ctl_lz4c_job_valid,
    input logic      lz4c_ctl_job_ready,
    input seal_job_t ctl_lz4c_job,
    input logic      ctl_all_seal_slot,
    input logic      pack_lz4c_admit,

    input logic             ctl_all_zeroize_valid,
    input logic [CTX_W-1:0] ctl_all_zeroize_ctx,

    input logic      lz4c_pack_start_valid,
    // Only the error code of the started job is checked here.
    /* verilator lint_off UNUSEDSIGNAL */
    input seal_job_t lz4c_pack_start_job,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      lz4c_pack_start_buf,
    input logic      lz4c_pack_end_valid,

    input logic           lz4c_pack_seq_valid,
    input logic           pack_lz4c_seq_ready,
    input lz4_seq_t       lz4c_pack_seq,
    input logic     [4:0] lz4c_pack_lit_avail,
    input logic     [4:0] pack_lz4c_lit_pop,

    input logic pack_lz4c_raw_valid,
    input logic pack_lz4c_raw_buf,
    input logic pack_lz4c_hist_free,
    input logic pack_lz4c_hist_free_buf,

    input logic                  beat_valid_q,
    input logic                  beat_last_q,
    input logic [REC_ADDR_W-4:0] beat_index_q,
    input logic [ REC_LEN_W-1:0] ps_pos_q,
    input logic                  rec_busy_q,
    input logic                  rec_buf_q,
    input logic [           1:0] hist_owned_q,
    input logic                  end_result_ready,
    input logic                  parse_rd_en,
    input logic                  parse_rd_buf,
    input logic                  seq_push_q,
    input logic                  seq_push_ready,
    input logic [           1:0] lit_entry_push,
    input logic [           1:0] lit_entry_ready
);

  logic [1:0] open_records_q;
  logic [REC_ADDR_W-3:0] words_written_q;
  logic all_written_q;
  logic in_packet_q;

  // ==========================================================================
  // Port handshakes
  // ==========================================================================

  a_seal_in_hold :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    seal_in_tvalid && !seal_in_tready |=>
      seal_in_tvalid && $stable(
      seal_in_tdata
  ) && $stable(
      seal_in_tkeep
  ) && $stable(
      seal_in_tlast
  ));

  // A zeroize may turn a waiting job's code into ZEROIZED in its own cycle
  a_job_hold :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    ctl_lz4c_job_valid && !lz4c_ctl_job_ready |=>
      ctl_lz4c_job_valid
      && ($stable(
      ctl_lz4c_job
  ) || (ctl_all_zeroize_valid && ctl_all_zeroize_ctx == ctl_lz4c_job.ctx &&
        ctl_lz4c_job.err == ERR_ZEROIZED)));

  a_seq_hold :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    lz4c_pack_seq_valid && !pack_lz4c_seq_ready |=> lz4c_pack_seq_valid && $stable(
      lz4c_pack_seq
  ));

  a_lit_pop_range :
  assert property (@(posedge clk) disable iff (!rst_n) pack_lz4c_lit_pop <= lz4c_pack_lit_avail);

  // The first beat of a record waits for a seal slot and the admit.
  a_start_admitted :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    lz4c_pack_start_valid |-> ctl_all_seal_slot && pack_lz4c_admit
  );

  // ==========================================================================
  // Queues
  // ==========================================================================

  a_seq_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) seq_push_q |-> seq_push_ready);

  a_lit_no_overflow :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    (lit_entry_push & ~lit_entry_ready) == 2'b00
  );

  // ==========================================================================
  // End timing
  // ==========================================================================

  // beat_valid_q follows the accepted beat by one cycle.
  a_end_fixed :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    beat_valid_q && beat_last_q |-> ##(LZ4C_DRAIN - 1) lz4c_pack_end_valid
  );

  a_end_result :
  assert property (@(posedge clk) disable iff (!rst_n) lz4c_pack_end_valid |-> end_result_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_records_q <= '0;
    end else begin
      open_records_q <= open_records_q + 2'(lz4c_pack_start_valid) - 2'(lz4c_pack_end_valid);
    end
  end

  a_end_after_start :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    lz4c_pack_end_valid |-> (open_records_q != 2'd0) || lz4c_pack_start_valid
  );

  a_open_records :
  assert property (@(posedge clk) disable iff (!rst_n) open_records_q <= 2'd2);

  // ==========================================================================
  // History ownership
  // ==========================================================================

  a_write_owned :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid_q |-> hist_owned_q[rec_buf_q]);

  a_start_free_buffer :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    lz4c_pack_start_valid && (lz4c_pack_start_job.err == ERR_OK) |->
      !hist_owned_q[lz4c_pack_start_buf]
  );

  a_free_owned :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    pack_lz4c_hist_free |-> hist_owned_q[pack_lz4c_hist_free_buf]
  );

  a_read_ports_apart :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    parse_rd_en && pack_lz4c_raw_valid |-> parse_rd_buf != pack_lz4c_raw_buf
  );

  a_raw_not_in_compression :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    rec_busy_q && pack_lz4c_raw_valid |-> pack_lz4c_raw_buf != rec_buf_q
  );

  // ==========================================================================
  // Input flow
  // ==========================================================================

  // Once a packet has started, every offered beat is taken up to tlast.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_packet_q <= 1'b0;
    end else if (seal_in_tvalid && seal_in_tready) begin
      in_packet_q <= !seal_in_tlast;
    end
  end

  a_no_stall_in_packet :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    in_packet_q && seal_in_tvalid |-> seal_in_tready
  );

  // ==========================================================================
  // History reads
  // ==========================================================================

  // The parse runs far enough behind the input that every byte it reads for
  // window w (up to 8w + 15) was written in an earlier cycle, so no bypass of
  // the history RAM is needed.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      words_written_q <= '0;
      all_written_q   <= 1'b0;
    end else if (beat_valid_q) begin
      words_written_q <= (REC_ADDR_W - 2)'(beat_index_q) + 1'b1;
      all_written_q   <= beat_last_q;
    end
  end

  a_read_written :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    parse_rd_en |-> all_written_q ||
      ({words_written_q, 3'b000} >= (REC_ADDR_W + 1)'(ps_pos_q) + (REC_ADDR_W + 1)'(16))
  );

endmodule

bind ade_lz4c ade_lz4c_chk u_chk (.*);
