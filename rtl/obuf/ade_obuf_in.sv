// ============================================================================
// ade_obuf_in.sv : open input, header check and block issue
// ============================================================================

module ade_obuf_in
  import ade_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Broadcasts
    input logic             ctl_all_seal_slot,
    input logic             ctl_all_zeroize_valid,
    input logic [CTX_W-1:0] ctl_all_zeroize_ctx,

    // Open input stream
    input  logic        open_in_tvalid,
    output logic        open_in_tready,
    input  logic [63:0] open_in_tdata,
    input  logic [ 7:0] open_in_tkeep,
    input  logic        open_in_tlast,

    // Dispatch
    input  logic      ctl_obuf_job_valid,
    output logic      obuf_ctl_job_ready,
    input  open_job_t ctl_obuf_job,

    // AES requests
    output logic     obuf_aes_req_valid,
    output aes_req_t obuf_aes_req,
    output logic     in_wr_issue_buf,

    // Buffer clear after reset
    input logic ram_in_clear_done,

    // Record events to the gate
    input  logic                 gate_in_take_ok,
    input  logic                 gate_in_buf,
    output logic                 in_gate_take,
    output logic [    CTX_W-1:0] in_gate_take_ctx,
    output logic [JOB_TAG_W-1:0] in_gate_take_tag,
    output err_e                 in_gate_take_err,
    output logic                 in_gate_err_valid,
    output err_e                 in_gate_err,
    output logic                 in_gate_drop,
    output logic                 in_gate_open,
    output logic [BKT_LEN_W-1:0] in_gate_bucket,
    output logic                 in_gate_end,
    output logic                 in_gate_end_opened,
    output logic                 in_gate_rx_valid,
    output logic                 in_gate_rx_high,
    output logic [         63:0] in_gate_rx_data
);

  localparam int BEAT_W = JOB_LEN_W - 3;
  localparam int QUEUE_SLOTS = 4;
  localparam int QPTR_W = $clog2(QUEUE_SLOTS);
  localparam int QCNT_W = $clog2(QUEUE_SLOTS + 1);

  localparam logic [HPOW_W-1:0] HPOW_MAX = HPOW_W'(GHASH_LANES);

  typedef enum logic [1:0] {
    IN_IDLE  = 2'd0,
    IN_DATA  = 2'd1,
    IN_DRAIN = 2'd2
  } in_state_e;

  typedef struct packed {
    aes_req_t req;
    logic     buf_sel;
    logic     killed;
  } issue_entry_t;

  function automatic logic [HPOW_W-1:0] hpow_of(logic [BKT_BLK_W-1:0] left);
    return (left >= BKT_BLK_W'(GHASH_LANES)) ? HPOW_MAX : HPOW_W'(left);
  endfunction

  function automatic logic [63:0] byte_reverse64(logic [63:0] value);
    logic [63:0] result;
    for (int i = 0; i < 8; i++) begin
      result[8*i+:8] = value[8*(7-i)+:8];
    end
    return result;
  endfunction

  // ==========================================================================
  // State
  // ==========================================================================

  in_state_e state_q, state_d;
  logic [BEAT_W-1:0] beat_q, beat_d;
  logic [BEAT_W-1:0] last_q, last_d;
  logic [63:0] low_q, low_d;
  logic [CTX_W-1:0] ctx_q, ctx_d;
  logic [JOB_LEN_W-1:0] sealed_len_q, sealed_len_d;
  logic [SALT_W-1:0] salt_q, salt_d;
  logic [SALT_W-1:0] iv_q, iv_d;
  logic buf_q, buf_d;
  logic has_buf_q, has_buf_d;
  logic opened_q, opened_d;
  logic len_pend_q, len_pend_d;
  logic len_done_q, len_done_d;
  logic [BKT_LEN_W-1:0] bucket_q, bucket_d;
  logic [BKT_BLK_W-1:0] block_q, block_d;
  logic [BKT_BLK_W-1:0] left_q, left_d;

  logic              beat_take;
  logic              job_take;
  logic              kill_cur;
  logic              kill_job;
  err_e              take_err;

  // ==========================================================================
  // Beat classes
  // ==========================================================================

  logic              beat_header1;
  logic              beat_body;
  logic              beat_tag0;
  logic              beat_last;
  logic              beat_push;
  logic              beat_framing;
  logic              beat_odd;
  logic [BEAT_W-1:0] last_minus1;

  assign last_minus1 = last_q - BEAT_W'(1);
  assign beat_odd = beat_q[0];
  assign beat_header1 = (beat_q == BEAT_W'(1));
  assign beat_body = (beat_q >= BEAT_W'(2)) && (beat_q < last_minus1);
  assign beat_tag0 = (beat_q == last_minus1);
  assign beat_last = (beat_q == last_q);
  assign beat_push = beat_odd && (beat_q < last_minus1);

  assign beat_framing = (open_in_tkeep != 8'hFF)
                      || (open_in_tlast && !beat_last)
                      || (!open_in_tlast && beat_last);

  // ==========================================================================
  // Header check
  // ==========================================================================

  // Bytes 0..7 come from the held first beat, so the check is ready when the
  // second beat arrives.
  logic [         15:0] header_code;
  logic [         21:0] header_sealed;
  logic                 header_bad;
  logic [BKT_LEN_W-1:0] header_bucket;
  logic [BKT_BLK_W-1:0] header_blocks;
  logic [   SALT_W-1:0] header_iv;

  assign header_code = low_q[31:16];
  assign header_sealed = {header_code, 6'd0} + 22'd32;
  assign header_bad    = (low_q[7:0] != RECORD_VERSION)
                       || (low_q[15:8] != 8'(ctx_q))
                       || (header_code == 16'd0)
                       || (header_code > 16'(BUCKET_CODE_MAX))
                       || (low_q[63:32] != 32'd0)
                       || (header_sealed != 22'(sealed_len_q));
  assign header_bucket = BKT_LEN_W'({header_code, 6'd0});
  assign header_blocks = BKT_BLK_W'({header_code, 2'd0}) + BKT_BLK_W'(2);
  assign header_iv = gcm_iv(salt_q, open_in_tdata);

  // ==========================================================================
  // Issue queue
  // ==========================================================================

  issue_entry_t [QUEUE_SLOTS-1:0] queue_q;
  logic         [QUEUE_SLOTS-1:0] queue_valid_q;
  logic         [     QPTR_W-1:0] queue_head_q;
  logic         [     QPTR_W-1:0] queue_tail_q;
  logic         [     QCNT_W-1:0] queue_count_q;
  logic         [            1:0] header_issued_q;

  logic                           queue_room;
  logic                           queue_push;
  issue_entry_t                   queue_push_entry;
  logic                           queue_pop;
  issue_entry_t                   head;
  logic                           head_valid;
  logic                           head_is_length;
  logic                           head_killed;
  logic                           head_drop;
  logic                           issue;

  logic                           push_data;
  logic                           push_length;
  aes_req_t                       data_req;
  aes_req_t                       length_req;

  assign queue_room = (queue_count_q < QCNT_W'(QUEUE_SLOTS));
  assign head = queue_q[queue_head_q];
  assign head_valid = queue_valid_q[queue_head_q];
  assign head_is_length = head.req.side.pass;
  assign head_killed    = head.killed
                        || (ctl_all_zeroize_valid && (ctl_all_zeroize_ctx == head.req.side.ctx));

  // A killed record keeps its length block only when its header went out,
  // so that the GHASH lanes see the record end.
  assign head_drop = head_is_length ? !header_issued_q[head.buf_sel] : head_killed;
  assign issue = head_valid && ctl_all_seal_slot && !head_drop;
  assign queue_pop = head_valid && (ctl_all_seal_slot || head_drop);

  always_comb begin
    queue_push               = push_data || push_length;
    queue_push_entry         = '0;
    queue_push_entry.buf_sel = buf_q;
    queue_push_entry.req     = push_length ? length_req : data_req;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_valid_q   <= '0;
      queue_head_q    <= '0;
      queue_tail_q    <= '0;
      queue_count_q   <= '0;
      queue_q         <= '0;
      header_issued_q <= '0;
    end else begin
      // Entries of a zeroized context lose their counter and data at once
      for (int i = 0; i < QUEUE_SLOTS; i++) begin
        if (queue_valid_q[i] && !queue_q[i].req.side.pass && ctl_all_zeroize_valid
            && (ctl_all_zeroize_ctx == queue_q[i].req.side.ctx)) begin
          queue_q[i].killed   <= 1'b1;
          queue_q[i].req.ctr  <= '0;
          queue_q[i].req.data <= '0;
        end
      end

      if (queue_pop) begin
        queue_valid_q[queue_head_q] <= 1'b0;
        queue_q[queue_head_q]       <= '0;
        queue_head_q                <= queue_head_q + QPTR_W'(1);
      end

      if (queue_push) begin
        queue_valid_q[queue_tail_q] <= 1'b1;
        queue_q[queue_tail_q]       <= queue_push_entry;
        queue_tail_q                <= queue_tail_q + QPTR_W'(1);
      end

      if (queue_push && !queue_pop) begin
        queue_count_q <= queue_count_q + QCNT_W'(1);
      end else if (!queue_push && queue_pop) begin
        queue_count_q <= queue_count_q - QCNT_W'(1);
      end

      if (job_take && (take_err == ERR_OK)) begin
        header_issued_q[gate_in_buf] <= 1'b0;
      end
      if (issue && head.req.side.mask) begin
        header_issued_q[head.buf_sel] <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Request register
  // ==========================================================================

  // Loaded in a seal slot, so the request is seen in the open slot after it.
  // It loads zero when idle so that no counter outlives its slot.
  aes_req_t req_q;
  logic     req_valid_q;
  logic     req_buf_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
      req_q       <= '0;
      req_buf_q   <= 1'b0;
    end else begin
      req_valid_q <= issue;
      req_q       <= issue ? head.req : '0;
      req_buf_q   <= issue ? head.buf_sel : 1'b0;
    end
  end

  assign obuf_aes_req_valid = req_valid_q;
  assign obuf_aes_req       = req_q;
  assign in_wr_issue_buf    = req_buf_q;

  // ==========================================================================
  // Block formation
  // ==========================================================================

  always_comb begin
    data_req          = '0;
    data_req.side.ctx = ctx_q;
    data_req.data     = {open_in_tdata, low_q};
    if (beat_header1) begin
      data_req.side.mask = 1'b1;
      data_req.side.hpow = hpow_of(header_blocks);
      data_req.ctr       = gcm_j0(header_iv);
    end else begin
      data_req.side.hpow = hpow_of(left_q);
      data_req.ctr       = gcm_inc32(gcm_j0(iv_q), 32'(block_q));
    end
  end

  // Lengths in bits, big-endian: 128 for the header, then the bucket
  always_comb begin
    length_req           = '0;
    length_req.side.ctx  = ctx_q;
    length_req.side.pass = 1'b1;
    length_req.side.hpow = HPOW_W'(1);
    length_req.side.last = 1'b1;
    length_req.data      = {byte_reverse64(64'({bucket_q, 3'd0})), byte_reverse64(64'd128)};
  end

  // ==========================================================================
  // Packet control
  // ==========================================================================

  assign kill_cur = ctl_all_zeroize_valid && (state_q != IN_IDLE) && (ctl_all_zeroize_ctx == ctx_q);
  assign kill_job = ctl_all_zeroize_valid && (ctl_all_zeroize_ctx == ctl_obuf_job.ctx);

  // Job ready stays low through reset
  logic intake_enable_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      intake_enable_q <= 1'b0;
    end else begin
      intake_enable_q <= 1'b1;
    end
  end

  assign obuf_ctl_job_ready = intake_enable_q && (state_q == IN_IDLE) && gate_in_take_ok && !len_pend_q;
  assign job_take = ctl_obuf_job_valid && obuf_ctl_job_ready;

  always_comb begin
    take_err = ctl_obuf_job.err;
    if ((ctl_obuf_job.err == ERR_OK) && kill_job) take_err = ERR_ZEROIZED;
  end

  // No beat is taken until both buffers have been cleared after reset
  always_comb begin
    case (state_q)
      IN_DATA:  open_in_tready = ram_in_clear_done && (!beat_push || queue_room);
      IN_DRAIN: open_in_tready = ram_in_clear_done;
      default:  open_in_tready = 1'b0;
    endcase
  end

  assign beat_take = open_in_tvalid && open_in_tready;

  always_comb begin
    state_d           = state_q;
    beat_d            = beat_q;
    last_d            = last_q;
    low_d             = low_q;
    ctx_d             = ctx_q;
    sealed_len_d      = sealed_len_q;
    salt_d            = salt_q;
    iv_d              = iv_q;
    buf_d             = buf_q;
    has_buf_d         = has_buf_q;
    opened_d          = opened_q;
    len_pend_d        = len_pend_q;
    len_done_d        = len_done_q;
    bucket_d          = bucket_q;
    block_d           = block_q;
    left_d            = left_q;

    push_data         = 1'b0;
    push_length       = 1'b0;
    in_gate_err_valid = 1'b0;
    in_gate_err       = ERR_OK;
    in_gate_drop      = 1'b0;
    in_gate_open      = 1'b0;
    in_gate_end       = 1'b0;
    in_gate_rx_valid  = 1'b0;
    in_gate_rx_high   = 1'b0;

    // Job intake
    if (job_take) begin
      state_d      = (take_err == ERR_OK) ? IN_DATA : IN_DRAIN;
      beat_d       = '0;
      last_d       = ctl_obuf_job.sealed_len[JOB_LEN_W-1:3] - BEAT_W'(1);
      ctx_d        = ctl_obuf_job.ctx;
      sealed_len_d = ctl_obuf_job.sealed_len;
      salt_d       = (take_err == ERR_OK) ? ctl_obuf_job.salt : '0;
      iv_d         = '0;
      buf_d        = gate_in_buf;
      has_buf_d    = (take_err == ERR_OK);
      opened_d     = 1'b0;
      len_done_d   = 1'b0;
      bucket_d     = '0;
      block_d      = '0;
      left_d       = '0;
    end

    // Zeroize of the current record
    if (kill_cur) begin
      salt_d = '0;
      iv_d   = '0;
      if (has_buf_q && !opened_q) begin
        in_gate_drop = 1'b1;
        has_buf_d    = 1'b0;
      end
      if (opened_q && !len_done_q && !len_pend_q) len_pend_d = 1'b1;
      if (state_q == IN_DATA) state_d = IN_DRAIN;
    end

    // Beats
    if (beat_take && (state_q == IN_DATA) && !kill_cur) begin
      beat_d = beat_q + BEAT_W'(1);

      if (beat_framing) begin
        in_gate_err_valid = 1'b1;
        in_gate_err       = ERR_FRAMING;
        salt_d            = '0;
        if (has_buf_q && !opened_q) begin
          in_gate_drop = 1'b1;
          has_buf_d    = 1'b0;
        end
        if (opened_q && !len_done_q && !len_pend_q) len_pend_d = 1'b1;
        state_d = IN_DRAIN;

      end else if (beat_header1) begin
        salt_d = '0;
        if (header_bad) begin
          in_gate_err_valid = 1'b1;
          in_gate_err       = ERR_HEADER;
          in_gate_drop      = 1'b1;
          has_buf_d         = 1'b0;
          state_d           = IN_DRAIN;
        end else begin
          push_data    = 1'b1;
          in_gate_open = 1'b1;
          opened_d     = 1'b1;
          iv_d         = header_iv;
          bucket_d     = header_bucket;
          block_d      = BKT_BLK_W'(1);
          left_d       = header_blocks - BKT_BLK_W'(1);
        end

      end else if (beat_body && beat_odd) begin
        push_data = 1'b1;
        block_d   = block_q + BKT_BLK_W'(1);
        left_d    = left_q - BKT_BLK_W'(1);
        if (beat_q == last_q - BEAT_W'(2)) len_pend_d = 1'b1;

      end else if (beat_tag0 || beat_last) begin
        in_gate_rx_valid = 1'b1;
        in_gate_rx_high  = beat_last;

      end else begin
        low_d = open_in_tdata;
      end
    end

    // Packet end
    if (beat_take && open_in_tlast && (state_q != IN_IDLE)) begin
      state_d     = IN_IDLE;
      in_gate_end = 1'b1;
      iv_d        = '0;
      salt_d      = '0;

      // A packet that ends before its header returns the buffer. The gate
      // gives such a record FRAMING unless it already has an error.
      if (!opened_q && has_buf_q) begin
        in_gate_drop = 1'b1;
        has_buf_d    = 1'b0;
      end
    end

    // Length block of a record that has stopped issuing data blocks
    if (len_pend_q && queue_room && !push_data) begin
      push_length = 1'b1;
      len_pend_d  = 1'b0;
      len_done_d  = 1'b1;
    end
  end

  assign in_gate_take       = job_take;
  assign in_gate_take_ctx   = ctl_obuf_job.ctx;
  assign in_gate_take_tag   = ctl_obuf_job.tag;
  assign in_gate_take_err   = take_err;
  assign in_gate_bucket     = header_bucket;
  assign in_gate_end_opened = opened_q;
  assign in_gate_rx_data    = open_in_tdata;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= IN_IDLE;
      beat_q       <= '0;
      last_q       <= '0;
      low_q        <= '0;
      ctx_q        <= '0;
      sealed_len_q <= '0;
      salt_q       <= '0;
      iv_q         <= '0;
      buf_q        <= 1'b0;
      has_buf_q    <= 1'b0;
      opened_q     <= 1'b0;
      len_pend_q   <= 1'b0;
      len_done_q   <= 1'b0;
      bucket_q     <= '0;
      block_q      <= '0;
      left_q       <= '0;
    end else begin
      state_q      <= state_d;
      beat_q       <= beat_d;
      last_q       <= last_d;
      low_q        <= low_d;
      ctx_q        <= ctx_d;
      sealed_len_q <= sealed_len_d;
      salt_q       <= salt_d;
      iv_q         <= iv_d;
      buf_q        <= buf_d;
      has_buf_q    <= has_buf_d;
      opened_q     <= opened_d;
      len_pend_q   <= len_pend_d;
      len_done_q   <= len_done_d;
      bucket_q     <= bucket_d;
      block_q      <= block_d;
      left_q       <= left_d;
    end
  end

endmodule
