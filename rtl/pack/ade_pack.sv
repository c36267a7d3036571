// ============================================================================
// ade_pack.sv : packer, padder and fixed output schedule
// ============================================================================

module ade_pack
  import ade_pkg::*;
  import ade_pack_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic             ctl_all_seal_slot,
    input logic             ctl_all_zeroize_valid,
    input logic [CTX_W-1:0] ctl_all_zeroize_ctx,

    // Compressor
    input  logic                       lz4c_pack_cand_valid,
    input  logic      [ REC_LEN_W-1:0] lz4c_pack_cand_len,
    input  gran_e                      lz4c_pack_cand_gran,
    output logic                       pack_lz4c_admit,
    input  logic                       lz4c_pack_start_valid,
    input  seal_job_t                  lz4c_pack_start_job,
    input  logic                       lz4c_pack_start_buf,
    input  logic                       lz4c_pack_end_valid,
    input  seal_rec_t                  lz4c_pack_end_rec,
    input  logic                       lz4c_pack_seq_valid,
    output logic                       pack_lz4c_seq_ready,
    input  lz4_seq_t                   lz4c_pack_seq,
    input  logic      [     BLK_W-1:0] lz4c_pack_lit_data,
    input  logic      [           4:0] lz4c_pack_lit_avail,
    output logic      [           4:0] pack_lz4c_lit_pop,
    output logic                       pack_lz4c_raw_valid,
    output logic                       pack_lz4c_raw_buf,
    output logic      [REC_ADDR_W-4:0] pack_lz4c_raw_word,
    input  logic      [     BLK_W-1:0] lz4c_pack_raw_data,
    output logic                       pack_lz4c_hist_free,
    output logic                       pack_lz4c_hist_free_buf,

    // AES core and GHASH unit
    output logic     pack_aes_req_valid,
    output aes_req_t pack_aes_req,
    input  logic     aes_seal_rsp_valid,
    input  aes_rsp_t aes_seal_rsp,
    input  logic     ghash_pack_tag_valid,
    input  tag_t     ghash_pack_tag,

    // Completion
    output logic pack_ctl_cpl_valid,
    output cpl_t pack_ctl_cpl,

    // Sealed records
    output logic        seal_out_tvalid,
    input  logic        seal_out_tready,
    output logic [63:0] seal_out_tdata,
    output logic [ 7:0] seal_out_tkeep,
    output logic        seal_out_tlast,
    output logic        seal_out_tuser
);

  // ==========================================================================
  // Internal connections
  // ==========================================================================

  logic      [            1:0] win_valid;
  seq_dec_t                    win_seq        [2];
  logic      [            1:0] win_take;

  logic                        form_rec_valid;
  form_rec_t                   form_rec;
  logic                        form_rec_pop;

  logic                        stage_wr_en;
  logic                        stage_wr_buf;
  logic      [     WORD_W-1:0] stage_wr_addr;
  logic      [      BLK_W-1:0] stage_wr_data;
  logic                        stage_rd_en;
  logic                        stage_rd_buf;
  logic      [      BLK_W-1:0] stage_rd_data  [2];
  logic      [           15:0] stage_ovf_q    [2];
  // Observed by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [   REC_ID_W-1:0] stage_wr_rec;
  logic                        stage_wr_last;
  logic      [     WORD_W-1:0] stage_rd_word;
  logic      [   REC_ID_W-1:0] stage_rd_rec;
  logic                        out_push;
  logic                        out_push_ready;
  logic                        final_slot;
  logic                        phase_active;
  logic                        phase_due;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                        item_valid;
  item_t                       item;
  logic                        desc_push;
  desc_t                       desc;
  logic                        desc_room;
  logic                        marker;
  logic      [            1:0] drop_release;
  logic      [OUT_COUNT_W-1:0] out_count;
  logic                        out_release;
  logic                        out_stall;

  // ==========================================================================
  // Sequence intake
  // ==========================================================================

  ade_pack_seqbuf u_seqbuf (
      .clk                (clk),
      .rst_n              (rst_n),
      .lz4c_pack_seq_valid(lz4c_pack_seq_valid),
      .pack_lz4c_seq_ready(pack_lz4c_seq_ready),
      .lz4c_pack_seq      (lz4c_pack_seq),
      .win_valid          (win_valid),
      .win_seq            (win_seq),
      .win_take           (win_take)
  );

  // ==========================================================================
  // Byte formation
  // ==========================================================================

  ade_pack_form u_form (
      .clk                (clk),
      .rst_n              (rst_n),
      .win_valid          (win_valid),
      .win_seq            (win_seq),
      .win_take           (win_take),
      .lz4c_pack_lit_data (lz4c_pack_lit_data),
      .lz4c_pack_lit_avail(lz4c_pack_lit_avail),
      .pack_lz4c_lit_pop  (pack_lz4c_lit_pop),
      .form_rec_valid     (form_rec_valid),
      .form_rec           (form_rec),
      .form_rec_pop       (form_rec_pop),
      .stage_wr_en        (stage_wr_en),
      .stage_wr_buf       (stage_wr_buf),
      .stage_wr_addr      (stage_wr_addr),
      .stage_wr_data      (stage_wr_data),
      .stage_wr_rec       (stage_wr_rec),
      .stage_wr_last      (stage_wr_last)
  );

  // ==========================================================================
  // Staging buffers
  // ==========================================================================

  // The body byte that falls past the last word of a full-size record is
  // kept in a register, since a compressed body can reach MAX_REC_BYTES + 2.

  for (genvar buffer = 0; buffer < 2; buffer++) begin : g_stage
    logic stage_wr_hit;

    assign stage_wr_hit = stage_wr_en && (stage_wr_buf == 1'(buffer));

    ade_ram_1r1w #(
        .WIDTH(BLK_W),
        .DEPTH(STAGE_DEPTH)
    ) u_ram (
        .clk    (clk),
        .wr_en  (stage_wr_hit && (stage_wr_addr < WORD_W'(STAGE_DEPTH))),
        .wr_addr(STAGE_AW'(stage_wr_addr)),
        .wr_data(stage_wr_data),
        .rd_en  (stage_rd_en && (stage_rd_buf == 1'(buffer))),
        .rd_addr(STAGE_AW'(stage_rd_word)),
        .rd_data(stage_rd_data[buffer])
    );

    always_ff @(posedge clk) begin
      if (stage_wr_hit && (stage_wr_addr == WORD_W'(STAGE_DEPTH))) begin
        stage_ovf_q[buffer] <= stage_wr_data[15:0];
      end
    end
  end

  // ==========================================================================
  // Admission and schedule
  // ==========================================================================

  ade_pack_sched u_sched (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .ctl_all_seal_slot      (ctl_all_seal_slot),
      .ctl_all_zeroize_valid  (ctl_all_zeroize_valid),
      .ctl_all_zeroize_ctx    (ctl_all_zeroize_ctx),
      .lz4c_pack_cand_valid   (lz4c_pack_cand_valid),
      .lz4c_pack_cand_len     (lz4c_pack_cand_len),
      .lz4c_pack_cand_gran    (lz4c_pack_cand_gran),
      .pack_lz4c_admit        (pack_lz4c_admit),
      .lz4c_pack_start_valid  (lz4c_pack_start_valid),
      .lz4c_pack_start_job    (lz4c_pack_start_job),
      .lz4c_pack_start_buf    (lz4c_pack_start_buf),
      .lz4c_pack_end_valid    (lz4c_pack_end_valid),
      .lz4c_pack_end_rec      (lz4c_pack_end_rec),
      .pack_lz4c_hist_free    (pack_lz4c_hist_free),
      .pack_lz4c_hist_free_buf(pack_lz4c_hist_free_buf),
      .form_rec_valid         (form_rec_valid),
      .form_rec               (form_rec),
      .form_rec_pop           (form_rec_pop),
      .out_count              (out_count),
      .out_release            (out_release),
      .drop_release           (drop_release),
      .desc_room              (desc_room),
      .out_stall              (out_stall),
      .item_valid             (item_valid),
      .item                   (item),
      .desc_push              (desc_push),
      .desc                   (desc),
      .phase_active           (phase_active),
      .phase_due              (phase_due)
  );

  // ==========================================================================
  // Block issue
  // ==========================================================================

  ade_pack_issue u_issue (
      .clk                  (clk),
      .rst_n                (rst_n),
      .ctl_all_zeroize_valid(ctl_all_zeroize_valid),
      .ctl_all_zeroize_ctx  (ctl_all_zeroize_ctx),
      .item_valid           (item_valid),
      .item                 (item),
      .pack_lz4c_raw_valid  (pack_lz4c_raw_valid),
      .pack_lz4c_raw_buf    (pack_lz4c_raw_buf),
      .pack_lz4c_raw_word   (pack_lz4c_raw_word),
      .lz4c_pack_raw_data   (lz4c_pack_raw_data),
      .stage_rd_en          (stage_rd_en),
      .stage_rd_buf         (stage_rd_buf),
      .stage_rd_word        (stage_rd_word),
      .stage_rd_rec         (stage_rd_rec),
      .stage_rd_data        (stage_rd_data),
      .stage_ovf            (stage_ovf_q),
      .pack_aes_req_valid   (pack_aes_req_valid),
      .pack_aes_req         (pack_aes_req),
      .marker               (marker),
      .drop_release         (drop_release)
  );

  // ==========================================================================
  // Output
  // ==========================================================================

  ade_pack_out u_out (
      .clk                  (clk),
      .rst_n                (rst_n),
      .ctl_all_zeroize_valid(ctl_all_zeroize_valid),
      .ctl_all_zeroize_ctx  (ctl_all_zeroize_ctx),
      .desc_push            (desc_push),
      .desc                 (desc),
      .desc_room            (desc_room),
      .marker               (marker),
      .aes_seal_rsp_valid   (aes_seal_rsp_valid),
      .aes_seal_rsp         (aes_seal_rsp),
      .ghash_pack_tag_valid (ghash_pack_tag_valid),
      .ghash_pack_tag       (ghash_pack_tag),
      .out_count            (out_count),
      .out_release          (out_release),
      .out_push             (out_push),
      .out_push_ready       (out_push_ready),
      .final_slot           (final_slot),
      .out_stall            (out_stall),
      .pack_ctl_cpl_valid   (pack_ctl_cpl_valid),
      .pack_ctl_cpl         (pack_ctl_cpl),
      .seal_out_tvalid      (seal_out_tvalid),
      .seal_out_tready      (seal_out_tready),
      .seal_out_tdata       (seal_out_tdata),
      .seal_out_tkeep       (seal_out_tkeep),
      .seal_out_tlast       (seal_out_tlast),
      .seal_out_tuser       (seal_out_tuser)
  );

endmodule
