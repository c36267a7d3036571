// ============================================================================
// tb_mec_tree.sv : flat-port wrapper around the tree unit
// ============================================================================

module tb_mec_tree
  import ade_mec_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Control
    input  logic [            2:0] ctl_state,
    input  logic [     BASE_W-1:0] cfg_data_base,
    input  logic [     BASE_W-1:0] cfg_meta_base,
    input  logic [LINES_LOG_W-1:0] cfg_lines_log,
    input  logic                   cfg_lock_on_fail,
    input  logic                   ctl_zeroize,
    input  logic                   ctl_tree_init_start,
    output logic                   tree_ctl_init_done,
    input  logic                   ctl_tree_flush_start,
    output logic                   tree_ctl_flush_done,
    output logic                   tree_ctl_zeroized,
    output logic                   err_valid,
    output logic [            3:0] err_code,
    output logic                   err_node,
    output logic [    LEVEL_W-1:0] err_level,
    output logic [     LINE_W-1:0] err_index,
    output logic                   tree_ctl_walk,
    output logic                   tree_ctl_writeback,
    output logic                   tree_ctl_hit,

    // Lookups
    input  logic               lookup_valid,
    output logic               lookup_ready,
    input  logic [  TAG_W-1:0] lookup_tag,
    input  logic [ LINE_W-1:0] lookup_line,
    input  logic               lookup_incr,
    output logic               result_valid,
    output logic [  TAG_W-1:0] result_tag,
    output logic [        1:0] result_status,
    output logic [  CTR_W-1:0] result_counter,
    output logic [LEVEL_W-1:0] result_level,
    input  logic               req_tree_idle,

    // Pad jobs
    output logic              job_valid,
    input  logic              job_ready,
    output logic [       1:0] job_kind,
    output logic              job_lane,
    output logic [ CTX_W-1:0] job_ctx,
    output logic [BEAT_W-1:0] job_beat,
    output logic [ BLK_W-1:0] job_block,

    // MAC lanes
    output logic              block_valid,
    input  logic              block_ready,
    output logic [ CTX_W-1:0] block_ctx,
    output logic [BEAT_W-1:0] block_beat,
    output logic [ BLK_W-1:0] block_data,
    input  logic              rd_tag_valid,
    input  logic [ CTX_W-1:0] rd_tag_ctx,
    input  logic [ BLK_W-1:0] rd_tag_value,
    input  logic              wr_tag_valid,
    input  logic [ CTX_W-1:0] wr_tag_ctx,
    input  logic [ BLK_W-1:0] wr_tag_value,

    // Memory
    output logic               rcmd_valid,
    input  logic               rcmd_ready,
    output logic [ SLOT_W-1:0] rcmd_slot,
    output logic [MADDR_W-1:0] rcmd_addr,
    output logic               wcmd_valid,
    input  logic               wcmd_ready,
    output logic [ SLOT_W-1:0] wcmd_slot,
    output logic [MADDR_W-1:0] wcmd_addr,
    output logic               wbeat_valid,
    input  logic               wbeat_ready,
    output logic [ DATA_W-1:0] wbeat_data,
    input  logic               rbeat_valid,
    input  logic [ SLOT_W-1:0] rbeat_slot,
    input  logic [ BEAT_W-1:0] rbeat_beat,
    input  logic [ DATA_W-1:0] rbeat_data,
    input  logic               rbeat_error,
    input  logic               bresp_valid,
    input  logic [ SLOT_W-1:0] bresp_slot,
    input  logic               bresp_error,

    // Events the tests aim at
    output logic cov_hold,
    output logic cov_wait,
    output logic cov_fwd_last,
    output logic cov_fwd_c4,
    output logic cov_evict_dirty,
    output logic cov_nowalk
);

  mec_state_e   state;
  mec_cfg_t     cfg;
  err_event_t   err;
  tree_lookup_t lookup;
  tree_result_t result;
  xts_job_t     job;
  ctx_block_t   block;
  mac_tag_t     rd_tag;
  mac_tag_t     wr_tag;
  node_cmd_t    rcmd;
  node_cmd_t    wcmd;
  node_rbeat_t  rbeat;
  node_bresp_t  bresp;

  // Struct packing
  assign state            = mec_state_e'(ctl_state);
  assign cfg.data_base    = cfg_data_base;
  assign cfg.meta_base    = cfg_meta_base;
  assign cfg.lines_log    = cfg_lines_log;
  assign cfg.lock_on_fail = cfg_lock_on_fail;
  assign lookup.tag       = lookup_tag;
  assign lookup.line      = lookup_line;
  assign lookup.incr      = lookup_incr;
  assign rd_tag.ctx       = rd_tag_ctx;
  assign rd_tag.tag       = rd_tag_value;
  assign wr_tag.ctx       = wr_tag_ctx;
  assign wr_tag.tag       = wr_tag_value;
  assign rbeat.slot       = rbeat_slot;
  assign rbeat.beat       = rbeat_beat;
  assign rbeat.data       = rbeat_data;
  assign rbeat.error      = rbeat_error;
  assign bresp.slot       = bresp_slot;
  assign bresp.error      = bresp_error;

  ade_mec_tree u_tree (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .ctl_state              (state),
      .ctl_cfg                (cfg),
      .ctl_zeroize            (ctl_zeroize),
      .ctl_tree_init_start    (ctl_tree_init_start),
      .tree_ctl_init_done     (tree_ctl_init_done),
      .ctl_tree_flush_start   (ctl_tree_flush_start),
      .tree_ctl_flush_done    (tree_ctl_flush_done),
      .tree_ctl_zeroized      (tree_ctl_zeroized),
      .tree_ctl_err_valid     (err_valid),
      .tree_ctl_err           (err),
      .tree_ctl_walk          (tree_ctl_walk),
      .tree_ctl_writeback     (tree_ctl_writeback),
      .tree_ctl_hit           (tree_ctl_hit),
      .req_tree_lookup_valid  (lookup_valid),
      .req_tree_lookup_ready  (lookup_ready),
      .req_tree_lookup        (lookup),
      .tree_req_result_valid  (result_valid),
      .tree_req_result        (result),
      .req_tree_idle          (req_tree_idle),
      .tree_xts_job_valid     (job_valid),
      .tree_xts_job_ready     (job_ready),
      .tree_xts_job           (job),
      .tree_mac_wr_block_valid(block_valid),
      .tree_mac_wr_block_ready(block_ready),
      .tree_mac_wr_block      (block),
      .mac_tree_rd_tag_valid  (rd_tag_valid),
      .mac_tree_rd_tag        (rd_tag),
      .mac_tree_wr_tag_valid  (wr_tag_valid),
      .mac_tree_wr_tag        (wr_tag),
      .tree_mem_rcmd_valid    (rcmd_valid),
      .tree_mem_rcmd_ready    (rcmd_ready),
      .tree_mem_rcmd          (rcmd),
      .tree_mem_wcmd_valid    (wcmd_valid),
      .tree_mem_wcmd_ready    (wcmd_ready),
      .tree_mem_wcmd          (wcmd),
      .tree_mem_wbeat_valid   (wbeat_valid),
      .tree_mem_wbeat_ready   (wbeat_ready),
      .tree_mem_wbeat         (wbeat_data),
      .mem_tree_rbeat_valid   (rbeat_valid),
      .mem_tree_rbeat         (rbeat),
      .mem_tree_bresp_valid   (bresp_valid),
      .mem_tree_bresp         (bresp)
  );

  // A walk held by a write-back of its node, a walk waiting on another
  // walk's fetch, forwarding into C2 and C3, and a dirty eviction
  always_comb begin
    cov_hold = 1'b0;
    cov_wait = 1'b0;
    for (int w = 0; w < WALKS; w++) begin
      if ((4'(u_tree.u_walk.state_q[w]) == 4'd4) && !u_tree.u_walk.wb_clear[w]) cov_hold = 1'b1;
      if (4'(u_tree.u_walk.state_q[w]) == 4'd3) cov_wait = 1'b1;
    end
  end

  assign cov_fwd_last    = u_tree.u_pipe.p2_q.valid && u_tree.u_pipe.p2_q.from_last;
  assign cov_fwd_c4      = u_tree.u_pipe.p3_q.valid && u_tree.u_pipe.p3_q.from_c4;
  assign cov_evict_dirty = u_tree.u_tags.alloc_dirty;
  assign cov_nowalk      = u_tree.miss_valid && u_tree.park_nowalk;

  // Struct unpacking
  assign err_code        = err.code;
  assign err_node        = err.node;
  assign err_level       = err.level;
  assign err_index       = err.index;
  assign result_tag      = result.tag;
  assign result_status   = result.status;
  assign result_counter  = result.counter;
  assign result_level    = result.level;
  assign job_kind        = job.kind;
  assign job_lane        = job.lane;
  assign job_ctx         = job.ctx;
  assign job_beat        = job.beat;
  assign job_block       = job.block;
  assign block_ctx       = block.ctx;
  assign block_beat      = block.beat;
  assign block_data      = block.block;
  assign rcmd_slot       = rcmd.slot;
  assign rcmd_addr       = rcmd.addr;
  assign wcmd_slot       = wcmd.slot;
  assign wcmd_addr       = wcmd.addr;

endmodule
