// ============================================================================
// ade_obuf.sv : open buffer and tag gate
// ============================================================================

module ade_obuf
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

    // AES core and GHASH
    output logic     obuf_aes_req_valid,
    output aes_req_t obuf_aes_req,
    input  logic     aes_open_rsp_valid,
    input  aes_rsp_t aes_open_rsp,
    input  logic     ghash_obuf_tag_valid,
    input  tag_t     ghash_obuf_tag,

    // Decompressor
    output logic                       obuf_lz4d_rel_valid,
    input  logic                       lz4d_obuf_rel_ready,
    output open_rel_t                  obuf_lz4d_rel,
    input  logic                       lz4d_obuf_rd_valid,
    input  logic                       lz4d_obuf_rd_buf,
    input  logic      [REC_ADDR_W-5:0] lz4d_obuf_rd_addr,
    output logic      [     BLK_W-1:0] obuf_lz4d_rd_data,
    input  logic                       lz4d_obuf_free_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // Frees pair with releases in order, so only the checker reads the index
    input  logic                       lz4d_obuf_free_buf
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int WORD_W = REC_ADDR_W - 4;

  // ==========================================================================
  // Unit connections
  // ==========================================================================

  logic                             gate_in_take_ok;
  logic                             gate_in_buf;
  logic                             in_gate_take;
  logic [    CTX_W-1:0]             in_gate_take_ctx;
  logic [JOB_TAG_W-1:0]             in_gate_take_tag;
  err_e                             in_gate_take_err;
  logic                             in_gate_err_valid;
  err_e                             in_gate_err;
  logic                             in_gate_drop;
  logic                             in_gate_open;
  logic [BKT_LEN_W-1:0]             in_gate_bucket;
  logic                             in_gate_end;
  logic                             in_gate_end_opened;
  logic                             in_gate_rx_valid;
  logic                             in_gate_rx_high;
  logic [         63:0]             in_gate_rx_data;
  logic                             in_wr_issue_buf;
  logic                             ram_in_clear_done;

  logic                             wr_ram_en;
  logic                             wr_ram_buf;
  logic [   WORD_W-1:0]             wr_ram_addr;
  logic [    BLK_W-1:0]             wr_ram_data;
  logic                             wr_gate_prefix_valid;
  logic                             wr_gate_prefix_buf;
  logic [         15:0]             wr_gate_inner_len;
  logic [          7:0]             wr_gate_flag;
  logic                             wr_gate_tag_valid;
  logic                             wr_gate_tag_buf;
  tag_t                             wr_gate_tag;

  logic [          1:0]             gate_ram_sweep_en;
  logic [          1:0][WORD_W-1:0] gate_ram_sweep_addr;

  /* verilator lint_off UNUSEDSIGNAL */
  // Observed by the checker only
  logic [          1:0]             gate_verdict;
  err_e                             gate_verdict_err;
  logic [          1:0]             gate_buf_busy;
  logic [          1:0]             gate_buf_released;
  logic [          1:0][ BLK_W-1:0] gate_rx_tag;
  logic [          1:0][ BLK_W-1:0] gate_ghash_tag;
  logic [          1:0]             gate_ghash_ok;
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Input and issue
  // ==========================================================================

  ade_obuf_in u_in (
      .clk                  (clk),
      .rst_n                (rst_n),
      .ctl_all_seal_slot    (ctl_all_seal_slot),
      .ctl_all_zeroize_valid(ctl_all_zeroize_valid),
      .ctl_all_zeroize_ctx  (ctl_all_zeroize_ctx),
      .open_in_tvalid       (open_in_tvalid),
      .open_in_tready       (open_in_tready),
      .open_in_tdata        (open_in_tdata),
      .open_in_tkeep        (open_in_tkeep),
      .open_in_tlast        (open_in_tlast),
      .ctl_obuf_job_valid   (ctl_obuf_job_valid),
      .obuf_ctl_job_ready   (obuf_ctl_job_ready),
      .ctl_obuf_job         (ctl_obuf_job),
      .obuf_aes_req_valid   (obuf_aes_req_valid),
      .obuf_aes_req         (obuf_aes_req),
      .in_wr_issue_buf      (in_wr_issue_buf),
      .ram_in_clear_done    (ram_in_clear_done),
      .gate_in_take_ok      (gate_in_take_ok),
      .gate_in_buf          (gate_in_buf),
      .in_gate_take         (in_gate_take),
      .in_gate_take_ctx     (in_gate_take_ctx),
      .in_gate_take_tag     (in_gate_take_tag),
      .in_gate_take_err     (in_gate_take_err),
      .in_gate_err_valid    (in_gate_err_valid),
      .in_gate_err          (in_gate_err),
      .in_gate_drop         (in_gate_drop),
      .in_gate_open         (in_gate_open),
      .in_gate_bucket       (in_gate_bucket),
      .in_gate_end          (in_gate_end),
      .in_gate_end_opened   (in_gate_end_opened),
      .in_gate_rx_valid     (in_gate_rx_valid),
      .in_gate_rx_high      (in_gate_rx_high),
      .in_gate_rx_data      (in_gate_rx_data)
  );

  // ==========================================================================
  // Plaintext writer
  // ==========================================================================

  ade_obuf_wr u_wr (
      .clk                 (clk),
      .rst_n               (rst_n),
      .obuf_aes_req_valid  (obuf_aes_req_valid),
      .in_wr_issue_buf     (in_wr_issue_buf),
      .aes_open_rsp_valid  (aes_open_rsp_valid),
      .aes_open_rsp        (aes_open_rsp),
      .ghash_obuf_tag_valid(ghash_obuf_tag_valid),
      .ghash_obuf_tag      (ghash_obuf_tag),
      .wr_ram_en           (wr_ram_en),
      .wr_ram_buf          (wr_ram_buf),
      .wr_ram_addr         (wr_ram_addr),
      .wr_ram_data         (wr_ram_data),
      .wr_gate_prefix_valid(wr_gate_prefix_valid),
      .wr_gate_prefix_buf  (wr_gate_prefix_buf),
      .wr_gate_inner_len   (wr_gate_inner_len),
      .wr_gate_flag        (wr_gate_flag),
      .wr_gate_tag_valid   (wr_gate_tag_valid),
      .wr_gate_tag_buf     (wr_gate_tag_buf),
      .wr_gate_tag         (wr_gate_tag)
  );

  // ==========================================================================
  // Tag gate
  // ==========================================================================

  ade_obuf_gate u_gate (
      .clk                  (clk),
      .rst_n                (rst_n),
      .ctl_all_zeroize_valid(ctl_all_zeroize_valid),
      .ctl_all_zeroize_ctx  (ctl_all_zeroize_ctx),
      .gate_in_take_ok      (gate_in_take_ok),
      .gate_in_buf          (gate_in_buf),
      .in_gate_take         (in_gate_take),
      .in_gate_take_ctx     (in_gate_take_ctx),
      .in_gate_take_tag     (in_gate_take_tag),
      .in_gate_take_err     (in_gate_take_err),
      .in_gate_err_valid    (in_gate_err_valid),
      .in_gate_err          (in_gate_err),
      .in_gate_drop         (in_gate_drop),
      .in_gate_open         (in_gate_open),
      .in_gate_bucket       (in_gate_bucket),
      .in_gate_end          (in_gate_end),
      .in_gate_end_opened   (in_gate_end_opened),
      .in_gate_rx_valid     (in_gate_rx_valid),
      .in_gate_rx_high      (in_gate_rx_high),
      .in_gate_rx_data      (in_gate_rx_data),
      .wr_gate_prefix_valid (wr_gate_prefix_valid),
      .wr_gate_prefix_buf   (wr_gate_prefix_buf),
      .wr_gate_inner_len    (wr_gate_inner_len),
      .wr_gate_flag         (wr_gate_flag),
      .wr_gate_tag_valid    (wr_gate_tag_valid),
      .wr_gate_tag_buf      (wr_gate_tag_buf),
      .wr_gate_tag          (wr_gate_tag),
      .wr_ram_en            (wr_ram_en),
      .wr_ram_buf           (wr_ram_buf),
      .wr_ram_addr          (wr_ram_addr),
      .gate_ram_sweep_en    (gate_ram_sweep_en),
      .gate_ram_sweep_addr  (gate_ram_sweep_addr),
      .obuf_lz4d_rel_valid  (obuf_lz4d_rel_valid),
      .lz4d_obuf_rel_ready  (lz4d_obuf_rel_ready),
      .obuf_lz4d_rel        (obuf_lz4d_rel),
      .lz4d_obuf_free_valid (lz4d_obuf_free_valid),
      .gate_verdict         (gate_verdict),
      .gate_verdict_err     (gate_verdict_err),
      .gate_buf_busy        (gate_buf_busy),
      .gate_buf_released    (gate_buf_released),
      .gate_rx_tag          (gate_rx_tag),
      .gate_ghash_tag       (gate_ghash_tag),
      .gate_ghash_ok        (gate_ghash_ok)
  );

  // ==========================================================================
  // Buffers
  // ==========================================================================

  // The read address is registered before the RAM, which gives OBUF_RD_LAT.
  logic              rd_valid_s1;
  logic              rd_buf_s1;
  logic [WORD_W-1:0] rd_addr_s1;
  logic              rd_buf_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_s1 <= 1'b0;
      rd_buf_s1   <= 1'b0;
      rd_addr_s1  <= '0;
      rd_buf_s2   <= 1'b0;
    end else begin
      rd_valid_s1 <= lz4d_obuf_rd_valid;
      if (lz4d_obuf_rd_valid) begin
        rd_buf_s1  <= lz4d_obuf_rd_buf;
        rd_addr_s1 <= lz4d_obuf_rd_addr;
      end
      if (rd_valid_s1) rd_buf_s2 <= rd_buf_s1;
    end
  end

  logic [1:0]             ram_en;
  logic [1:0]             ram_wr_en;
  logic [1:0]             ram_rd_en;
  logic [1:0]             ram_plain_wr;
  logic [1:0][WORD_W-1:0] ram_addr;
  logic [1:0][ BLK_W-1:0] ram_wr_data;
  logic [1:0][ BLK_W-1:0] ram_rd_data;
  logic [1:0]             ram_clear_done;

  for (genvar b = 0; b < 2; b++) begin : g_buf

    // The writer, the sweep and the decompressor never own one buffer at
    // the same time, so the port needs no arbitration.
    always_comb begin
      ram_plain_wr[b] = wr_ram_en && (wr_ram_buf == 1'(b));
      ram_rd_en[b]    = rd_valid_s1 && (rd_buf_s1 == 1'(b));
      ram_wr_en[b]    = ram_plain_wr[b] || gate_ram_sweep_en[b];
      ram_en[b]       = ram_wr_en[b] || ram_rd_en[b];
      ram_wr_data[b]  = gate_ram_sweep_en[b] ? '0 : wr_ram_data;
      if (gate_ram_sweep_en[b]) begin
        ram_addr[b] = gate_ram_sweep_addr[b];
      end else if (ram_plain_wr[b]) begin
        ram_addr[b] = wr_ram_addr;
      end else begin
        ram_addr[b] = rd_addr_s1;
      end
    end

    ade_obuf_ram #(
        .WIDTH(BLK_W),
        .DEPTH(REC_WORDS16)
    ) u_ram (
        .clk       (clk),
        .rst_n     (rst_n),
        .en        (ram_en[b]),
        .wr_en     (ram_wr_en[b]),
        .addr      (ram_addr[b]),
        .wr_data   (ram_wr_data[b]),
        .rd_data   (ram_rd_data[b]),
        .clear_done(ram_clear_done[b])
    );

  end

  // Both buffers clear in step, and open_in waits for them
  assign ram_in_clear_done = &ram_clear_done;

  assign obuf_lz4d_rd_data = ram_rd_data[rd_buf_s2];

endmodule
