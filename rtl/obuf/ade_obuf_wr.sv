// ============================================================================
// ade_obuf_wr.sv : plaintext realignment and buffer writes
// ============================================================================

module ade_obuf_wr
  import ade_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Issued blocks and their responses
    input logic     obuf_aes_req_valid,
    input logic     in_wr_issue_buf,
    input logic     aes_open_rsp_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // GHASH takes din, and a killed block already carries zero data
    input aes_rsp_t aes_open_rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic     ghash_obuf_tag_valid,
    input tag_t     ghash_obuf_tag,

    // Buffer write port
    output logic                  wr_ram_en,
    output logic                  wr_ram_buf,
    output logic [REC_ADDR_W-5:0] wr_ram_addr,
    output logic [     BLK_W-1:0] wr_ram_data,

    // Record fields to the gate
    output logic        wr_gate_prefix_valid,
    output logic        wr_gate_prefix_buf,
    output logic [15:0] wr_gate_inner_len,
    output logic [ 7:0] wr_gate_flag,
    output logic        wr_gate_tag_valid,
    output logic        wr_gate_tag_buf,
    output tag_t        wr_gate_tag
);

  localparam int HOLD_W = BLK_W - 24;

  // ==========================================================================
  // Buffer tags
  // ==========================================================================

  // The core answers exactly AES_LAT cycles after the request and GHASH
  // exactly TAG_LAT cycles after the last block, so shift registers carry
  // the buffer index of every block and tag.
  logic [AES_LAT-1:0] issue_valid_pipe_q;
  logic [AES_LAT-1:0] issue_buf_pipe_q;
  logic [TAG_LAT-1:0] tag_valid_pipe_q;
  logic [TAG_LAT-1:0] tag_buf_pipe_q;

  logic rsp_buf;
  logic rsp_take;
  logic rsp_header;
  logic rsp_length;
  logic rsp_body;

  assign rsp_buf    = issue_buf_pipe_q[AES_LAT-1];
  assign rsp_take   = aes_open_rsp_valid && issue_valid_pipe_q[AES_LAT-1];
  assign rsp_header = rsp_take && aes_open_rsp.side.mask;
  assign rsp_length = rsp_take && aes_open_rsp.side.pass;
  assign rsp_body   = rsp_take && !aes_open_rsp.side.mask && !aes_open_rsp.side.pass;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_valid_pipe_q <= '0;
      issue_buf_pipe_q   <= '0;
      tag_valid_pipe_q   <= '0;
      tag_buf_pipe_q     <= '0;
    end else begin
      issue_valid_pipe_q <= {issue_valid_pipe_q[AES_LAT-2:0], obuf_aes_req_valid};
      issue_buf_pipe_q   <= {issue_buf_pipe_q[AES_LAT-2:0], in_wr_issue_buf};
      tag_valid_pipe_q   <= {tag_valid_pipe_q[TAG_LAT-2:0], rsp_length};
      tag_buf_pipe_q     <= {tag_buf_pipe_q[TAG_LAT-2:0], rsp_buf};
    end
  end

  // ==========================================================================
  // Realignment
  // ==========================================================================

  // Payload byte i is body byte i + 3, so buffer word w joins bytes 3..15 of
  // body block w with bytes 0..2 of block w + 1. The length block flushes the
  // last partial word.
  logic [BKT_BLK_W-1:0] body_count_q;
  logic [   HOLD_W-1:0] hold_q;
  logic [BKT_BLK_W-1:0] word_index;
  logic                 word_ready;
  logic                 word_stored;

  assign word_index  = body_count_q - BKT_BLK_W'(1);
  assign word_ready  = (rsp_body || rsp_length) && (body_count_q != '0);
  assign word_stored = word_ready && (word_index < BKT_BLK_W'(REC_WORDS16));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      body_count_q <= '0;
      hold_q       <= '0;
    end else begin
      if (rsp_header) begin
        body_count_q <= '0;
      end else if (rsp_body) begin
        body_count_q <= body_count_q + BKT_BLK_W'(1);
      end

      if (rsp_body) begin
        hold_q <= aes_open_rsp.dout[BLK_W-1:24];
      end else if (rsp_header || rsp_length) begin
        hold_q <= '0;
      end
    end
  end

  // ==========================================================================
  // Write register
  // ==========================================================================

  logic                  wr_en_q;
  logic                  wr_buf_q;
  logic [REC_ADDR_W-5:0] wr_addr_q;
  logic [     BLK_W-1:0] wr_data_q;
  logic [     BLK_W-1:0] wr_data_d;

  assign wr_data_d = rsp_body ? {aes_open_rsp.dout[23:0], hold_q} : {24'd0, hold_q};

  // The data register holds a word only in its write cycle, so no plaintext
  // stays in it after a record or across a reset.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_en_q   <= 1'b0;
      wr_buf_q  <= 1'b0;
      wr_addr_q <= '0;
      wr_data_q <= '0;
    end else begin
      wr_en_q   <= word_stored;
      wr_data_q <= word_stored ? wr_data_d : '0;
      if (word_stored) begin
        wr_buf_q  <= rsp_buf;
        wr_addr_q <= (REC_ADDR_W - 4)'(word_index);
      end
    end
  end

  assign wr_ram_en            = wr_en_q;
  assign wr_ram_buf           = wr_buf_q;
  assign wr_ram_addr          = wr_addr_q;
  assign wr_ram_data          = wr_data_q;

  // ==========================================================================
  // Prefix and tag
  // ==========================================================================

  assign wr_gate_prefix_valid = rsp_body && (body_count_q == '0);
  assign wr_gate_prefix_buf   = rsp_buf;
  assign wr_gate_inner_len    = aes_open_rsp.dout[15:0];
  assign wr_gate_flag         = aes_open_rsp.dout[23:16];

  assign wr_gate_tag_valid    = ghash_obuf_tag_valid && tag_valid_pipe_q[TAG_LAT-1];
  assign wr_gate_tag_buf      = tag_buf_pipe_q[TAG_LAT-1];
  assign wr_gate_tag          = ghash_obuf_tag;

endmodule
