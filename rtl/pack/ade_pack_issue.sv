// ============================================================================
// ade_pack_issue.sv : block reads, formation and AES requests
// ============================================================================

module ade_pack_issue
  import ade_pkg::*;
  import ade_pack_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic             ctl_all_zeroize_valid,
    input logic [CTX_W-1:0] ctl_all_zeroize_ctx,

    input logic  item_valid,
    input item_t item,

    // Raw record reads from the history buffer
    output logic                  pack_lz4c_raw_valid,
    output logic                  pack_lz4c_raw_buf,
    output logic [REC_ADDR_W-4:0] pack_lz4c_raw_word,
    input  logic [     BLK_W-1:0] lz4c_pack_raw_data,

    // Staging reads
    output logic                stage_rd_en,
    output logic                stage_rd_buf,
    output logic [  WORD_W-1:0] stage_rd_word,
    output logic [REC_ID_W-1:0] stage_rd_rec,
    input  logic [   BLK_W-1:0] stage_rd_data[2],
    input  logic [        15:0] stage_ovf    [2],

    // AES requests and schedule markers
    output logic           pack_aes_req_valid,
    output aes_req_t       pack_aes_req,
    output logic           marker,
    output logic     [1:0] drop_release
);

  if (RAW_RD_LAT != 2) begin : g_bad_raw_lat
    $error("the issue pipeline reads raw words two cycles ahead of formation");
  end

  logic             zeroize_valid;
  logic [CTX_W-1:0] zeroize_ctx;

  assign zeroize_valid = ctl_all_zeroize_valid;
  assign zeroize_ctx   = ctl_all_zeroize_ctx;

  function automatic logic zero_match(logic valid, logic [CTX_W-1:0] zero_ctx,
                                      logic [CTX_W-1:0] ctx);
    return valid && (zero_ctx == ctx);
  endfunction

  // A zeroized item leaves no request behind. A length item turns into a
  // marker, because the writer closes the record at its slot.
  function automatic logic survives(logic valid, logic hit, item_kind_e kind);
    return valid && (!hit || (kind inside {ITEM_LEN, ITEM_MARK}));
  endfunction

  function automatic item_t scrub(item_t it, logic hit);
    item_t out;
    out = it;
    if (hit) begin
      out.iv = '0;
      if (it.kind == ITEM_LEN) begin
        out.kind = ITEM_MARK;
      end
    end
    return out;
  endfunction

  function automatic logic dropped_reserved(logic valid, logic hit, item_kind_e kind);
    return valid && hit && (kind inside {ITEM_HDR, ITEM_BODY});
  endfunction

  logic              s1_hit;
  logic              s2_hit;
  logic              s3_hit;

  // ==========================================================================
  // Stage 1: raw read, counter
  // ==========================================================================

  logic              s2_valid_q;
  item_t             s2_q;
  logic  [BLK_W-1:0] s2_ctr_q;
  logic  [BLK_W-1:0] ctr_d;

  assign pack_lz4c_raw_valid = item_valid && (item.kind == ITEM_BODY) && item.src_raw;
  assign pack_lz4c_raw_buf   = item.hist_buf;
  assign pack_lz4c_raw_word  = (REC_ADDR_W - 3)'(item.word);

  always_comb begin
    ctr_d = '0;
    if (item.kind == ITEM_J0) begin
      ctr_d = gcm_j0(item.iv);
    end else if (item.kind == ITEM_BODY) begin
      ctr_d = gcm_inc32(gcm_j0(item.iv), 32'(item.word) + 32'd1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= survives(item_valid, s1_hit, item.kind);
    end
  end

  always_ff @(posedge clk) begin
    if (item_valid) begin
      s2_q     <= scrub(item, s1_hit);
      s2_ctr_q <= s1_hit ? '0 : ctr_d;
    end else if (s2_hit) begin
      s2_q.iv  <= '0;
      s2_ctr_q <= '0;
    end
  end

  // ==========================================================================
  // Stage 2: staging read
  // ==========================================================================

  logic              s3_valid_q;
  // The IV, history buffer and record id are spent by this stage
  /* verilator lint_off UNUSEDSIGNAL */
  item_t             s3_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic  [BLK_W-1:0] s3_ctr_q;

  assign stage_rd_en   = s2_valid_q && (s2_q.kind == ITEM_BODY) && s2_q.src_stage &&
                         (s2_q.word < WORD_W'(STAGE_DEPTH));
  assign stage_rd_buf = s2_q.stage_buf;
  assign stage_rd_word = s2_q.word;
  assign stage_rd_rec = s2_q.rec;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid_q <= 1'b0;
    end else begin
      s3_valid_q <= survives(s2_valid_q, s2_hit, s2_q.kind);
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid_q) begin
      s3_q     <= scrub(s2_q, s2_hit);
      s3_ctr_q <= s2_hit ? '0 : s2_ctr_q;
    end else if (s3_hit) begin
      s3_q.iv  <= '0;
      s3_ctr_q <= '0;
    end
  end

  // ==========================================================================
  // Stage 3: block formation
  // ==========================================================================

  logic [BLK_W-1:0] body_src;
  logic [BLK_W-1:0] block_d;

  always_comb begin
    body_src = '0;
    if (s3_q.src_raw) begin
      body_src = lz4c_pack_raw_data;
    end else if (s3_q.src_stage) begin
      body_src = (s3_q.word < WORD_W'(STAGE_DEPTH)) ? stage_rd_data[s3_q.stage_buf] :
                                                     BLK_W'(stage_ovf[s3_q.stage_buf]);
    end

    // Prefix: inner length, then the raw or LZ4 flag
    if (s3_q.word == '0) begin
      body_src[15:0]  = 16'(s3_q.len);
      body_src[23:16] = s3_q.compressed ? FLAG_LZ4 : FLAG_RAW;
    end

    for (int i = 0; i < 16; i++) begin
      if (5'(i) >= s3_q.nbytes) begin
        body_src[8*i+:8] = 8'h00;
      end
    end

    case (s3_q.kind)
      ITEM_BODY:          block_d = body_src;
      ITEM_HDR, ITEM_LEN: block_d = s3_q.data;
      default:            block_d = '0;
    endcase
  end

  // ==========================================================================
  // Request register
  // ==========================================================================

  logic       req_valid_q;
  logic       marker_q;
  aes_req_t   req_q;
  item_kind_e s3_kind;

  assign s3_kind = (s3_hit && (s3_q.kind == ITEM_LEN)) ? ITEM_MARK : s3_q.kind;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
      marker_q    <= 1'b0;
    end else begin
      req_valid_q <= survives(s3_valid_q, s3_hit, s3_q.kind) && (s3_kind != ITEM_MARK);
      marker_q    <= survives(s3_valid_q, s3_hit, s3_q.kind) && (s3_kind == ITEM_MARK);
    end
  end

  always_ff @(posedge clk) begin
    if (s3_valid_q) begin
      req_q.side.ctx  <= s3_q.ctx;
      req_q.side.pass <= s3_q.kind inside {ITEM_HDR, ITEM_LEN};
      req_q.side.mask <= (s3_q.kind == ITEM_J0);
      req_q.side.hpow <= (s3_q.kind == ITEM_J0) ? '0 : s3_q.hpow;
      req_q.side.last <= (s3_q.kind == ITEM_LEN);
      req_q.ctr       <= s3_hit ? '0 : s3_ctr_q;
      req_q.data      <= s3_hit ? '0 : block_d;
    end else if (zero_match(zeroize_valid, zeroize_ctx, req_q.side.ctx)) begin
      req_q.ctr <= '0;
    end
  end

  assign pack_aes_req_valid = req_valid_q;
  assign pack_aes_req = req_q;
  assign marker = marker_q;

  assign s1_hit = zero_match(zeroize_valid, zeroize_ctx, item.ctx);
  assign s2_hit = zero_match(zeroize_valid, zeroize_ctx, s2_q.ctx);
  assign s3_hit = zero_match(zeroize_valid, zeroize_ctx, s3_q.ctx);

  assign drop_release = 2'(dropped_reserved(
      item_valid, s1_hit, item.kind
  )) + 2'(dropped_reserved(
      s2_valid_q, s2_hit, s2_q.kind
  )) + 2'(dropped_reserved(
      s3_valid_q, s3_hit, s3_q.kind
  ));

endmodule
