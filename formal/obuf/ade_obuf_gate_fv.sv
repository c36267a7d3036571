// ============================================================================
// ade_obuf_gate_fv.sv : release gate proof wrapper
// ============================================================================

module ade_obuf_gate_fv
  import ade_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  ctl_all_zeroize_valid,
    input logic [     CTX_W-1:0] ctl_all_zeroize_ctx,
    input logic                  in_gate_take,
    input logic [     CTX_W-1:0] in_gate_take_ctx,
    input logic [ JOB_TAG_W-1:0] in_gate_take_tag,
    input err_e                  in_gate_take_err,
    input logic                  in_gate_err_valid,
    input err_e                  in_gate_err,
    input logic                  in_gate_drop,
    input logic                  in_gate_open,
    input logic [ BKT_LEN_W-1:0] in_gate_bucket,
    input logic                  in_gate_end,
    input logic                  in_gate_end_opened,
    input logic                  in_gate_rx_valid,
    input logic                  in_gate_rx_high,
    input logic [          63:0] in_gate_rx_data,
    input logic                  wr_gate_prefix_valid,
    input logic                  wr_gate_prefix_buf,
    input logic [          15:0] wr_gate_inner_len,
    input logic [           7:0] wr_gate_flag,
    input logic                  wr_gate_tag_valid,
    input logic                  wr_gate_tag_buf,
    input tag_t                  wr_gate_tag,
    input logic                  wr_ram_en,
    input logic                  wr_ram_buf,
    input logic [REC_ADDR_W-5:0] wr_ram_addr,
    input logic                  lz4d_obuf_rel_ready,
    input logic                  lz4d_obuf_free_valid
);

  logic                            gate_in_take_ok;
  logic                            gate_in_buf;
  logic      [1:0]                 gate_ram_sweep_en;
  logic      [1:0][REC_ADDR_W-5:0] gate_ram_sweep_addr;
  logic                            obuf_lz4d_rel_valid;
  open_rel_t                       obuf_lz4d_rel;
  logic      [1:0]                 gate_verdict;
  err_e                            gate_verdict_err;
  logic      [1:0]                 gate_buf_busy;
  logic      [1:0]                 gate_buf_released;
  logic      [1:0][     BLK_W-1:0] gate_rx_tag;
  logic      [1:0][     BLK_W-1:0] gate_ghash_tag;
  logic      [1:0]                 gate_ghash_ok;

  ade_obuf_gate u_gate (.*);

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
  // Input side as ade_obuf_in drives it
  // ==========================================================================

  // One record at a time from take to end, with its buffer dropped only
  // before decryption and its end flagged as decrypted exactly when it was
  logic record_active_q;
  logic record_buf_q;
  logic record_opened_q;
  logic [3:0] handed_q;
  logic rel_fire;

  assign rel_fire = obuf_lz4d_rel_valid && lz4d_obuf_rel_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_active_q <= 1'b0;
      record_buf_q    <= 1'b0;
      record_opened_q <= 1'b0;
      handed_q        <= '0;
    end else begin
      if (in_gate_take) begin
        record_active_q <= 1'b1;
        record_buf_q    <= (in_gate_take_err == ERR_OK);
        record_opened_q <= 1'b0;
      end
      if (in_gate_drop) record_buf_q <= 1'b0;
      if (in_gate_open) record_opened_q <= 1'b1;
      if (in_gate_end) record_active_q <= 1'b0;
      handed_q <= handed_q + 4'(rel_fire) - 4'(lz4d_obuf_free_valid);
    end
  end

  always_comb begin
    if (in_gate_take) assume (gate_in_take_ok && !record_active_q);
    if (in_gate_err_valid || in_gate_drop || in_gate_open || in_gate_end || in_gate_rx_valid) begin
      assume (record_active_q);
    end
    if (in_gate_drop) assume (record_buf_q && !record_opened_q);
    if (in_gate_open) assume (record_buf_q && !record_opened_q && !in_gate_drop);
    if (in_gate_rx_valid) assume (record_buf_q);
    if (in_gate_end) assume (in_gate_end_opened == record_opened_q);
    if (lz4d_obuf_free_valid) assume (handed_q != '0);
    assume (handed_q != 4'hF);
  end

  // ==========================================================================
  // Release gate
  // ==========================================================================

  // The gate compares the tags in the cycle before the verdict, and a buffer
  // passes only if that comparison found them equal.
  logic [1:0] equal_q;
  logic [1:0] passed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      equal_q  <= '0;
      passed_q <= '0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        equal_q[b] <= gate_ghash_ok[b] && (gate_ghash_tag[b] == gate_rx_tag[b]);
        if (in_gate_take && (in_gate_take_err == ERR_OK) && (gate_in_buf == 1'(b))) begin
          passed_q[b] <= 1'b0;
        end else if (gate_verdict[b]) begin
          passed_q[b] <= equal_q[b];
        end
      end
    end
  end

  // ==========================================================================
  // Invariants for the induction
  // ==========================================================================

  localparam int RECORDS = 4;

  logic [1:0] fifo_holds;
  logic [1:0] fifo_twice;

  always_comb begin
    fifo_holds = '0;
    fifo_twice = '0;
    for (int k = 0; k < 4; k++) begin
      if (k < int'(handed_q)) begin
        if (u_gate.free_q[u_gate.free_head_q+2'(k)].has_buf) begin
          if (fifo_holds[u_gate.free_q[u_gate.free_head_q+2'(k)].buf_sel]) begin
            fifo_twice[u_gate.free_q[u_gate.free_head_q+2'(k)].buf_sel] = 1'b1;
          end
          fifo_holds[u_gate.free_q[u_gate.free_head_q+2'(k)].buf_sel] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      // Frees pair with handed-over releases
      assert (4'(u_gate.free_count_q) == handed_q + 4'(u_gate.rel_valid_q));
      assert (u_gate.free_count_q <= 3'd4);
      assert (u_gate.free_tail_q == u_gate.free_head_q + 2'(u_gate.free_count_q));
      if (u_gate.rel_valid_q) begin
        assert (u_gate.free_q[u_gate.free_head_q+2'(handed_q)].has_buf == u_gate.rel_has_buf_q);
        assert (u_gate.free_q[u_gate.free_head_q+2'(handed_q)].buf_sel == u_gate.rel_q.buf_sel);
      end

      for (int b = 0; b < 2; b++) begin
        // Released buffers wait for their one free
        assert (!fifo_twice[b]);
        if (fifo_holds[b]) begin
          assert (u_gate.busy_q[b] && !u_gate.freed_q[b]);
          assert (!(u_gate.rel_valid_q && u_gate.rel_has_buf_q && (u_gate.rel_q.buf_sel == 1'(b))));
        end

        // A running timer belongs to the record that holds the buffer
        if (u_gate.timer_active_q[b]) begin
          assert (u_gate.record_q[u_gate.buf_record_q[b]].valid);
          assert (u_gate.record_q[u_gate.buf_record_q[b]].has_buf);
          assert (u_gate.record_q[u_gate.buf_record_q[b]].buf_sel == 1'(b));
          assert (!u_gate.record_q[u_gate.buf_record_q[b]].ready);
          assert (u_gate.timer_q[b] < 6'(VERDICT_LAT - 2));
          if (u_gate.timer_q[b] == '0) assert (u_gate.compare_ok_q[b] == equal_q[b]);
        end
      end

      // Valid records lie between head and tail
      assert (u_gate.record_count_q <= 3'(RECORDS));
      assert (u_gate.record_tail_q == u_gate.record_head_q + 2'(u_gate.record_count_q));
      for (int e = 0; e < RECORDS; e++) begin
        assert (u_gate.record_q[e].valid
                == ((3'(2'(2'(e) - u_gate.record_head_q)) < 3'(u_gate.record_count_q))
                    || (3'(u_gate.record_count_q) == 3'(RECORDS))));
      end

      for (int e = 0; e < RECORDS; e++) begin
        if (u_gate.record_q[e].valid && u_gate.record_q[e].has_buf) begin
          assert (u_gate.busy_q[u_gate.record_q[e].buf_sel]);
          assert (!u_gate.freed_q[u_gate.record_q[e].buf_sel]);
          assert (u_gate.buf_record_q[u_gate.record_q[e].buf_sel] == 2'(e));
          assert (!fifo_holds[u_gate.record_q[e].buf_sel]);
          assert (!(u_gate.rel_valid_q && u_gate.rel_has_buf_q
                    && (u_gate.rel_q.buf_sel == u_gate.record_q[e].buf_sel)));
        end
        if (u_gate.record_q[e].valid && u_gate.record_q[e].ready
            && (u_gate.record_q[e].err == ERR_OK)) begin
          assert (u_gate.record_q[e].has_buf);
          assert (passed_q[u_gate.record_q[e].buf_sel]);
          assert (!u_gate.timer_active_q[u_gate.record_q[e].buf_sel]);
        end
      end

      if (u_gate.rel_valid_q && u_gate.rel_has_buf_q) begin
        assert (u_gate.busy_q[u_gate.rel_q.buf_sel] && !u_gate.freed_q[u_gate.rel_q.buf_sel]);
        assert (!u_gate.timer_active_q[u_gate.rel_q.buf_sel]);
      end
      if (u_gate.rel_valid_q && (u_gate.rel_q.err == ERR_OK)) begin
        assert (u_gate.rel_has_buf_q);
        assert (passed_q[u_gate.rel_q.buf_sel]);
      end

      // The record being received
      if (record_active_q) begin
        assert (u_gate.current_q == u_gate.record_tail_q - 2'(1));
        assert (u_gate.record_q[u_gate.current_q].valid);
        assert (!u_gate.record_q[u_gate.current_q].ready);
        assert (u_gate.record_q[u_gate.current_q].has_buf == record_buf_q);
        if (record_buf_q) begin
          assert (u_gate.record_q[u_gate.current_q].buf_sel == u_gate.current_buf_q);
          assert (!u_gate.timer_active_q[u_gate.current_buf_q]);
        end
      end
      if (record_opened_q) assert (record_buf_q);
    end
  end

  a_release_gate :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    !(rel_fire && (obuf_lz4d_rel.err == ERR_OK)) || passed_q[obuf_lz4d_rel.buf_sel]
  );

  c_release_pass :
  cover property (@(posedge clk) rel_fire && (obuf_lz4d_rel.err == ERR_OK));

endmodule
