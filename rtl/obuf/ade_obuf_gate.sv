// ============================================================================
// ade_obuf_gate.sv : tag compare, verdict, release and zero sweep
// ============================================================================

module ade_obuf_gate
  import ade_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             ctl_all_zeroize_valid,
    input logic [CTX_W-1:0] ctl_all_zeroize_ctx,

    // Record events from the input
    output logic                 gate_in_take_ok,
    output logic                 gate_in_buf,
    input  logic                 in_gate_take,
    input  logic [    CTX_W-1:0] in_gate_take_ctx,
    input  logic [JOB_TAG_W-1:0] in_gate_take_tag,
    input  err_e                 in_gate_take_err,
    input  logic                 in_gate_err_valid,
    input  err_e                 in_gate_err,
    input  logic                 in_gate_drop,
    input  logic                 in_gate_open,
    input  logic [BKT_LEN_W-1:0] in_gate_bucket,
    input  logic                 in_gate_end,
    input  logic                 in_gate_end_opened,
    input  logic                 in_gate_rx_valid,
    input  logic                 in_gate_rx_high,
    input  logic [         63:0] in_gate_rx_data,

    // Record fields from the writer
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

    // Zero sweep
    output logic [1:0]                 gate_ram_sweep_en,
    output logic [1:0][REC_ADDR_W-5:0] gate_ram_sweep_addr,

    // Release and free
    output logic      obuf_lz4d_rel_valid,
    input  logic      lz4d_obuf_rel_ready,
    output open_rel_t obuf_lz4d_rel,
    input  logic      lz4d_obuf_free_valid,

    // Observation for the checker
    output logic [1:0]            gate_verdict,
    output err_e                  gate_verdict_err,
    output logic [1:0]            gate_buf_busy,
    output logic [1:0]            gate_buf_released,
    output logic [1:0][BLK_W-1:0] gate_rx_tag,
    output logic [1:0][BLK_W-1:0] gate_ghash_tag,
    output logic [1:0]            gate_ghash_ok
);

  localparam int RECORDS = 4;
  localparam int RPTR_W = $clog2(RECORDS);
  localparam int RCNT_W = $clog2(RECORDS + 1);
  localparam int FREES = 4;
  localparam int FPTR_W = $clog2(FREES);
  localparam int FCNT_W = $clog2(FREES + 1);
  // The release is offered two cycles after the verdict
  localparam int VERDICT_AT = VERDICT_LAT - 2;
  localparam int TIMER_W = $clog2(VERDICT_AT);
  localparam int WORD_W = REC_ADDR_W - 4;
  localparam int WCOUNT_W = REC_ADDR_W - 3;

  typedef struct packed {
    logic                 valid;
    logic                 ready;
    logic [CTX_W-1:0]     ctx;
    logic [JOB_TAG_W-1:0] tag;
    err_e                 err;
    logic                 has_buf;
    logic                 buf_sel;
  } record_t;

  typedef struct packed {
    logic has_buf;
    logic buf_sel;
  } free_entry_t;

  // ==========================================================================
  // Record table
  // ==========================================================================

  record_t [RECORDS-1:0] record_q, record_d;
  logic      [RPTR_W-1:0]                record_head_q;
  logic      [RPTR_W-1:0]                record_tail_q;
  logic      [RCNT_W-1:0]                record_count_q;
  logic      [RPTR_W-1:0]                current_q;
  logic                                  current_buf_q;

  // Per buffer
  logic      [       1:0]                busy_q;
  logic      [       1:0][    CTX_W-1:0] buf_ctx_q;
  logic      [       1:0][   RPTR_W-1:0] buf_record_q;
  logic      [       1:0]                killed_q;
  logic      [       1:0]                failed_q;
  logic      [       1:0]                freed_q;
  logic      [       1:0]                released_q;
  logic      [       1:0][BKT_LEN_W-1:0] bucket_q;
  logic      [       1:0][         15:0] inner_len_q;
  logic      [       1:0][          7:0] flag_q;
  logic      [       1:0][    BLK_W-1:0] rx_tag_q;
  logic      [       1:0][    BLK_W-1:0] ghash_tag_q;
  logic      [       1:0]                ghash_valid_q;
  logic      [       1:0]                ghash_kill_q;
  logic      [       1:0]                timer_active_q;
  logic      [       1:0][  TIMER_W-1:0] timer_q;
  logic      [       1:0]                compare_ok_q;
  logic      [       1:0][ WCOUNT_W-1:0] words_q;
  logic      [       1:0]                sweep_q;
  logic      [       1:0][   WORD_W-1:0] sweep_addr_q;
  logic                                  last_alloc_q;

  logic                                  alloc;
  logic                                  alloc_buf;
  logic      [       1:0]                verdict;
  logic      [       1:0]                sweep_start;
  logic      [       1:0]                verdict_fail;
  logic      [       1:0]                free_buf;
  logic                                  release_load;
  logic                                  kill;

  record_t                               head;
  err_e                                  head_err;
  logic                                  rel_valid_q;
  open_rel_t                             rel_q;
  open_rel_t                             rel_d;
  logic                                  rel_has_buf_q;

  assign kill = ctl_all_zeroize_valid;

  // ==========================================================================
  // Intake
  // ==========================================================================

  // Alternate the buffers when both are free
  always_comb begin
    alloc_buf = !last_alloc_q;
    if (busy_q[alloc_buf]) alloc_buf = last_alloc_q;
  end

  assign gate_in_take_ok = (record_count_q < RCNT_W'(RECORDS)) && !(&busy_q);
  assign gate_in_buf     = alloc_buf;
  assign alloc           = in_gate_take && (in_gate_take_err == ERR_OK);

  // ==========================================================================
  // Verdict
  // ==========================================================================

  // The XOR of the two tags is reduced in full one cycle before the verdict.
  // The verdict cycle itself never depends on the tags, the error or the
  // buffer contents.
  for (genvar b = 0; b < 2; b++) begin : g_verdict

    logic [BLK_W-1:0] tag_diff;

    assign tag_diff   = ghash_tag_q[b] ^ rx_tag_q[b];
    assign verdict[b] = timer_active_q[b] && (timer_q[b] == '0);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        compare_ok_q[b] <= 1'b0;
      end else if (timer_active_q[b] && (timer_q[b] == TIMER_W'(1))) begin
        compare_ok_q[b] <= ghash_valid_q[b] && !ghash_kill_q[b] && !(|tag_diff);
      end
    end

  end

  // ==========================================================================
  // Record updates
  // ==========================================================================

  always_comb begin
    record_d = record_q;

    for (int e = 0; e < RECORDS; e++) begin
      if (in_gate_take && (RPTR_W'(e) == record_tail_q)) begin
        record_d[e].valid   = 1'b1;
        record_d[e].ready   = 1'b0;
        record_d[e].ctx     = in_gate_take_ctx;
        record_d[e].tag     = in_gate_take_tag;
        record_d[e].err     = in_gate_take_err;
        record_d[e].has_buf = alloc;
        record_d[e].buf_sel = alloc ? alloc_buf : 1'b0;
      end

      if (RPTR_W'(e) == current_q) begin
        if (in_gate_err_valid && (record_d[e].err == ERR_OK)) record_d[e].err = in_gate_err;
        if (in_gate_drop) begin
          record_d[e].has_buf = 1'b0;
          record_d[e].buf_sel = 1'b0;
        end
        // A record that ends without decryption can only leave with an error
        if (in_gate_end && !in_gate_end_opened) begin
          record_d[e].ready = 1'b1;
          if (record_d[e].err == ERR_OK) record_d[e].err = ERR_FRAMING;
        end
      end

      for (int b = 0; b < 2; b++) begin
        if (verdict[b] && (RPTR_W'(e) == buf_record_q[b]) && record_d[e].has_buf
            && (record_d[e].buf_sel == 1'(b))) begin
          record_d[e].ready = 1'b1;
          if ((record_d[e].err == ERR_OK) && !compare_ok_q[b]) record_d[e].err = ERR_AUTH;
        end
      end

      if (kill && record_d[e].valid && (record_d[e].ctx == ctl_all_zeroize_ctx)
          && (record_d[e].err == ERR_OK)) begin
        record_d[e].err = ERR_ZEROIZED;
      end

      if (release_load && (RPTR_W'(e) == record_head_q)) record_d[e] = '0;
    end
  end

  // The verdict outcome is formed from registered state alone, so that the
  // sweep start does not wait for the job intake in the same cycle.
  always_comb begin
    for (int b = 0; b < 2; b++) begin
      verdict_fail[b] = (record_q[buf_record_q[b]].err != ERR_OK) || !compare_ok_q[b]
                      || (kill && (record_q[buf_record_q[b]].ctx == ctl_all_zeroize_ctx));
      sweep_start[b] = verdict[b] && verdict_fail[b];
      if (free_buf[b] && killed_q[b] && !failed_q[b]) sweep_start[b] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_q       <= '0;
      record_head_q  <= '0;
      record_tail_q  <= '0;
      record_count_q <= '0;
      current_q      <= '0;
      current_buf_q  <= 1'b0;
      last_alloc_q   <= 1'b1;
    end else begin
      record_q <= record_d;

      if (in_gate_take) begin
        record_tail_q <= record_tail_q + RPTR_W'(1);
        current_q     <= record_tail_q;
        current_buf_q <= alloc_buf;
      end
      if (release_load) record_head_q <= record_head_q + RPTR_W'(1);

      if (in_gate_take && !release_load) begin
        record_count_q <= record_count_q + RCNT_W'(1);
      end else if (!in_gate_take && release_load) begin
        record_count_q <= record_count_q - RCNT_W'(1);
      end

      if (alloc) last_alloc_q <= alloc_buf;
    end
  end

  // ==========================================================================
  // Buffers
  // ==========================================================================

  for (genvar b = 0; b < 2; b++) begin : g_buf

    logic alloc_here;
    logic current_here;

    assign alloc_here   = alloc && (alloc_buf == 1'(b));
    assign current_here = (current_buf_q == 1'(b));

    // Ownership and verdict timer
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        busy_q[b]         <= 1'b0;
        buf_ctx_q[b]      <= '0;
        buf_record_q[b]   <= '0;
        killed_q[b]       <= 1'b0;
        failed_q[b]       <= 1'b0;
        freed_q[b]        <= 1'b0;
        released_q[b]     <= 1'b0;
        timer_active_q[b] <= 1'b0;
        timer_q[b]        <= '0;
      end else begin
        if (alloc_here) begin
          busy_q[b]       <= 1'b1;
          buf_ctx_q[b]    <= in_gate_take_ctx;
          buf_record_q[b] <= record_tail_q;
          killed_q[b]     <= 1'b0;
          failed_q[b]     <= 1'b0;
          freed_q[b]      <= 1'b0;
          released_q[b]   <= 1'b0;
        end else if (in_gate_drop && current_here) begin
          busy_q[b] <= 1'b0;
        end else if (freed_q[b] && !sweep_q[b]) begin
          busy_q[b]  <= 1'b0;
          freed_q[b] <= 1'b0;
        end else if (free_buf[b]) begin
          freed_q[b]    <= 1'b1;
          released_q[b] <= 1'b0;
        end

        if (busy_q[b] && kill && (buf_ctx_q[b] == ctl_all_zeroize_ctx)) killed_q[b] <= 1'b1;
        if (verdict[b] && sweep_start[b]) failed_q[b] <= 1'b1;

        if (obuf_lz4d_rel_valid && lz4d_obuf_rel_ready && rel_has_buf_q
            && (obuf_lz4d_rel.buf_sel == 1'(b))) begin
          released_q[b] <= 1'b1;
        end

        if (in_gate_end && in_gate_end_opened && current_here) begin
          timer_active_q[b] <= 1'b1;
          timer_q[b]        <= TIMER_W'(VERDICT_AT - 1);
        end else if (timer_active_q[b]) begin
          if (timer_q[b] == '0) timer_active_q[b] <= 1'b0;
          timer_q[b] <= timer_q[b] - TIMER_W'(1);
        end
      end
    end

    // Record fields
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        bucket_q[b]      <= '0;
        inner_len_q[b]   <= '0;
        flag_q[b]        <= '0;
        rx_tag_q[b]      <= '0;
        ghash_tag_q[b]   <= '0;
        ghash_valid_q[b] <= 1'b0;
        ghash_kill_q[b]  <= 1'b0;
      end else begin
        if (alloc_here) begin
          bucket_q[b]      <= '0;
          inner_len_q[b]   <= '0;
          flag_q[b]        <= '0;
          rx_tag_q[b]      <= '0;
          ghash_tag_q[b]   <= '0;
          ghash_valid_q[b] <= 1'b0;
          ghash_kill_q[b]  <= 1'b0;
        end

        if (in_gate_open && current_here) bucket_q[b] <= in_gate_bucket;

        if (wr_gate_prefix_valid && (wr_gate_prefix_buf == 1'(b))) begin
          inner_len_q[b] <= wr_gate_inner_len;
          flag_q[b]      <= wr_gate_flag;
        end

        if (in_gate_rx_valid && current_here) begin
          if (in_gate_rx_high) begin
            rx_tag_q[b][127:64] <= in_gate_rx_data;
          end else begin
            rx_tag_q[b][63:0] <= in_gate_rx_data;
          end
        end

        if (wr_gate_tag_valid && (wr_gate_tag_buf == 1'(b))) begin
          ghash_tag_q[b]   <= wr_gate_tag.tag;
          ghash_valid_q[b] <= 1'b1;
          ghash_kill_q[b]  <= wr_gate_tag.kill;
        end
      end
    end

    // Zero sweep over every word written for the record
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        words_q[b]      <= '0;
        sweep_q[b]      <= 1'b0;
        sweep_addr_q[b] <= '0;
      end else begin
        if (alloc_here) begin
          words_q[b] <= '0;
        end else if (wr_ram_en && (wr_ram_buf == 1'(b))) begin
          words_q[b] <= WCOUNT_W'(wr_ram_addr) + WCOUNT_W'(1);
        end

        if (sweep_start[b] && !sweep_q[b]) begin
          sweep_q[b]      <= (words_q[b] != '0);
          sweep_addr_q[b] <= '0;
        end else if (sweep_q[b]) begin
          if (WCOUNT_W'(sweep_addr_q[b]) == words_q[b] - WCOUNT_W'(1)) sweep_q[b] <= 1'b0;
          sweep_addr_q[b] <= sweep_addr_q[b] + WORD_W'(1);
        end
      end
    end

    assign gate_ram_sweep_en[b]   = sweep_q[b];
    assign gate_ram_sweep_addr[b] = sweep_addr_q[b];

  end

  // ==========================================================================
  // Release
  // ==========================================================================

  free_entry_t [ FREES-1:0] free_q;
  logic        [FPTR_W-1:0] free_head_q;
  logic        [FPTR_W-1:0] free_tail_q;
  logic        [FCNT_W-1:0] free_count_q;
  logic                     free_pop;
  free_entry_t              free_head;

  assign head = record_q[record_head_q];

  // A zeroize in the loading cycle still reaches the offered record
  always_comb begin
    head_err = head.err;
    if (kill && (head.ctx == ctl_all_zeroize_ctx) && (head.err == ERR_OK)) head_err = ERR_ZEROIZED;
  end

  assign release_load = head.valid && head.ready && (free_count_q < FCNT_W'(FREES))
                      && (!rel_valid_q || lz4d_obuf_rel_ready);

  // Fields of a failed record read zero, because they come from plaintext
  // that was never authenticated.
  always_comb begin
    rel_d         = '0;
    rel_d.ctx     = head.ctx;
    rel_d.tag     = head.tag;
    rel_d.err     = head_err;
    rel_d.buf_sel = head.buf_sel;
    if (head.has_buf && (head_err == ERR_OK)) begin
      rel_d.inner_len   = inner_len_q[head.buf_sel];
      rel_d.flag        = flag_q[head.buf_sel];
      rel_d.payload_len = bucket_q[head.buf_sel] - BKT_LEN_W'(3);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rel_valid_q   <= 1'b0;
      rel_q         <= '0;
      rel_has_buf_q <= 1'b0;
    end else if (release_load) begin
      rel_valid_q   <= 1'b1;
      rel_q         <= rel_d;
      rel_has_buf_q <= head.has_buf;
    end else if (lz4d_obuf_rel_ready) begin
      rel_valid_q   <= 1'b0;
      rel_q         <= '0;
      rel_has_buf_q <= 1'b0;
    end
  end

  assign obuf_lz4d_rel_valid = rel_valid_q;
  assign obuf_lz4d_rel       = rel_q;

  // Every release gets one free from the decompressor, in release order
  assign free_head           = free_q[free_head_q];
  assign free_pop            = lz4d_obuf_free_valid && (free_count_q != '0);

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      free_buf[b] = free_pop && free_head.has_buf && (free_head.buf_sel == 1'(b));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_q       <= '0;
      free_head_q  <= '0;
      free_tail_q  <= '0;
      free_count_q <= '0;
    end else begin
      if (release_load) begin
        free_q[free_tail_q] <= '{has_buf: head.has_buf, buf_sel: head.buf_sel};
        free_tail_q         <= free_tail_q + FPTR_W'(1);
      end
      if (free_pop) free_head_q <= free_head_q + FPTR_W'(1);

      if (release_load && !free_pop) begin
        free_count_q <= free_count_q + FCNT_W'(1);
      end else if (!release_load && free_pop) begin
        free_count_q <= free_count_q - FCNT_W'(1);
      end
    end
  end

  // ==========================================================================
  // Observation
  // ==========================================================================

  assign gate_verdict = verdict;
  assign gate_verdict_err = verdict[1] ? record_d[buf_record_q[1]].err : record_d[buf_record_q[0]].err;
  assign gate_buf_busy = busy_q;
  assign gate_buf_released = released_q;
  assign gate_rx_tag = rx_tag_q;
  assign gate_ghash_tag = ghash_tag_q;
  assign gate_ghash_ok = ghash_valid_q & ~ghash_kill_q;

endmodule
