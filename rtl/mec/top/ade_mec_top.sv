// ============================================================================
// ade_mec_top.sv : Addison-CTE memory-encryption controller top level
// ============================================================================

module ade_mec_top
  import ade_mec_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // AXI4-Lite registers
    input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic                   s_axil_awvalid,
    output logic                   s_axil_awready,
    input  logic [AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic [            3:0] s_axil_wstrb,
    input  logic                   s_axil_wvalid,
    output logic                   s_axil_wready,
    output logic [            1:0] s_axil_bresp,
    output logic                   s_axil_bvalid,
    input  logic                   s_axil_bready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic                   s_axil_arvalid,
    output logic                   s_axil_arready,
    output logic [AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [            1:0] s_axil_rresp,
    output logic                   s_axil_rvalid,
    input  logic                   s_axil_rready,

    // Key port
    input  logic             key_valid,
    output logic             key_ready,
    input  logic [      1:0] key_sel,
    input  logic             key_256,
    input  logic [KEY_W-1:0] key_data,

    // Host AXI4 slave
    input  logic [   ID_W-1:0] host_awid,
    input  logic [HADDR_W-1:0] host_awaddr,
    input  logic [        7:0] host_awlen,
    input  logic [        2:0] host_awsize,
    input  logic [        1:0] host_awburst,
    input  logic               host_awlock,
    input  logic [        3:0] host_awcache,
    input  logic [        2:0] host_awprot,
    input  logic               host_awvalid,
    output logic               host_awready,
    input  logic [ DATA_W-1:0] host_wdata,
    input  logic [ STRB_W-1:0] host_wstrb,
    input  logic               host_wlast,
    input  logic               host_wvalid,
    output logic               host_wready,
    output logic [   ID_W-1:0] host_bid,
    output logic [        1:0] host_bresp,
    output logic               host_bvalid,
    input  logic               host_bready,
    input  logic [   ID_W-1:0] host_arid,
    input  logic [HADDR_W-1:0] host_araddr,
    input  logic [        7:0] host_arlen,
    input  logic [        2:0] host_arsize,
    input  logic [        1:0] host_arburst,
    input  logic               host_arlock,
    input  logic [        3:0] host_arcache,
    input  logic [        2:0] host_arprot,
    input  logic               host_arvalid,
    output logic               host_arready,
    output logic [   ID_W-1:0] host_rid,
    output logic [ DATA_W-1:0] host_rdata,
    output logic [        1:0] host_rresp,
    output logic               host_rlast,
    output logic               host_rvalid,
    input  logic               host_rready,

    // Memory AXI4 master
    output logic [   ID_W-1:0] mem_awid,
    output logic [MADDR_W-1:0] mem_awaddr,
    output logic [        7:0] mem_awlen,
    output logic [        2:0] mem_awsize,
    output logic [        1:0] mem_awburst,
    output logic               mem_awvalid,
    input  logic               mem_awready,
    output logic [ DATA_W-1:0] mem_wdata,
    output logic [ STRB_W-1:0] mem_wstrb,
    output logic               mem_wlast,
    output logic               mem_wvalid,
    input  logic               mem_wready,
    input  logic [   ID_W-1:0] mem_bid,
    input  logic [        1:0] mem_bresp,
    input  logic               mem_bvalid,
    output logic               mem_bready,
    output logic [   ID_W-1:0] mem_arid,
    output logic [MADDR_W-1:0] mem_araddr,
    output logic [        7:0] mem_arlen,
    output logic [        2:0] mem_arsize,
    output logic [        1:0] mem_arburst,
    output logic               mem_arvalid,
    input  logic               mem_arready,
    input  logic [   ID_W-1:0] mem_rid,
    input  logic [ DATA_W-1:0] mem_rdata,
    input  logic [        1:0] mem_rresp,
    input  logic               mem_rlast,
    input  logic               mem_rvalid,
    output logic               mem_rready,

    output logic irq
);

  // ==========================================================================
  // Unit connections
  // ==========================================================================


  // Control broadcast and acknowledgements
  mec_state_e                ctl_state;
  mec_cfg_t                  ctl_cfg;
  logic                      ctl_zeroize;
  logic                      ctl_xts_rk_write_valid;
  rk_write_t                 ctl_xts_rk_write;
  logic                      ctl_xts_key_256;
  logic                      ctl_mac_hpow_write_valid;
  hpow_write_t               ctl_mac_hpow_write;
  logic                      ctl_tree_init_start;
  logic                      tree_ctl_init_done;
  logic                      ctl_tree_flush_start;
  logic                      tree_ctl_flush_done;
  logic                      xts_ctl_zeroized;
  logic                      mac_ctl_zeroized;
  logic                      req_ctl_zeroized;
  logic                      tree_ctl_zeroized;
  logic                      mem_ctl_idle;

  // Errors and traffic events
  logic                      host_ctl_err_valid;
  err_event_t                host_ctl_err;
  logic                      host_ctl_decerr;
  logic                      req_ctl_err_valid;
  err_event_t                req_ctl_err;
  logic                      tree_ctl_err_valid;
  err_event_t                tree_ctl_err;
  logic                      host_ctl_read_done;
  logic                      host_ctl_write_done;
  logic                      tree_ctl_walk;
  logic                      tree_ctl_writeback;
  logic                      tree_ctl_hit;

  // Host port to request unit
  logic                      host_req_ar_valid;
  logic                      host_req_ar_ready;
  host_req_t                 host_req_ar;
  logic                      host_req_aw_valid;
  logic                      host_req_aw_ready;
  host_req_t                 host_req_aw;
  logic                      host_req_w_valid;
  logic                      host_req_w_ready;
  host_wbeat_t               host_req_w;
  logic                      req_host_r_valid;
  logic                      req_host_r_ready;
  host_rbeat_t               req_host_r;
  logic                      req_host_b_valid;
  logic                      req_host_b_ready;
  host_bresp_t               req_host_b;

  // Request unit to tree unit
  logic                      req_tree_lookup_valid;
  logic                      req_tree_lookup_ready;
  tree_lookup_t              req_tree_lookup;
  logic                      tree_req_result_valid;
  tree_result_t              tree_req_result;
  logic                      req_tree_idle;

  // XTS unit
  logic                      req_xts_rd_job_valid;
  logic                      req_xts_rd_job_ready;
  xts_job_t                  req_xts_rd_job;
  logic                      req_xts_wr_job_valid;
  logic                      req_xts_wr_job_ready;
  xts_job_t                  req_xts_wr_job;
  logic                      xts_req_tweak_done_valid;
  logic         [ TAG_W-1:0] xts_req_tweak_done;
  logic                      xts_req_plain_valid;
  ctx_block_t                xts_req_plain;
  logic                      tree_xts_job_valid;
  logic                      tree_xts_job_ready;
  xts_job_t                  tree_xts_job;
  logic                      mem_xts_cipher_valid;
  logic                      mem_xts_cipher_ready;
  ctx_block_t                mem_xts_cipher;
  logic                      xts_mem_wdata_valid;
  logic         [DATA_W-1:0] xts_mem_wdata;
  logic                      xts_mac_wr_block_valid;
  ctx_block_t                xts_mac_wr_block;
  logic                      xts_mac_pad_valid;
  mac_pad_t                  xts_mac_pad;

  // MAC unit
  logic                      mac_req_rd_tag_valid;
  mac_tag_t                  mac_req_rd_tag;
  logic                      mac_req_wr_tag_valid;
  mac_tag_t                  mac_req_wr_tag;
  logic                      mem_mac_rd_block_valid;
  ctx_block_t                mem_mac_rd_block;
  logic                      mac_tree_rd_tag_valid;
  mac_tag_t                  mac_tree_rd_tag;
  logic                      tree_mac_wr_block_valid;
  logic                      tree_mac_wr_block_ready;
  ctx_block_t                tree_mac_wr_block;
  logic                      mac_tree_wr_tag_valid;
  mac_tag_t                  mac_tree_wr_tag;

  // Memory port
  logic                      req_mem_rcmd_valid;
  logic                      req_mem_rcmd_ready;
  req_rcmd_t                 req_mem_rcmd;
  logic                      req_mem_wcmd_valid;
  logic                      req_mem_wcmd_ready;
  req_wcmd_t                 req_mem_wcmd;
  logic                      mem_req_wline_sent;
  logic                      mem_req_rbeat_valid;
  req_rbeat_t                mem_req_rbeat;
  logic                      mem_req_bresp_valid;
  req_bresp_t                mem_req_bresp;
  logic                      tree_mem_rcmd_valid;
  logic                      tree_mem_rcmd_ready;
  node_cmd_t                 tree_mem_rcmd;
  logic                      tree_mem_wcmd_valid;
  logic                      tree_mem_wcmd_ready;
  node_cmd_t                 tree_mem_wcmd;
  logic                      tree_mem_wbeat_valid;
  logic                      tree_mem_wbeat_ready;
  logic         [DATA_W-1:0] tree_mem_wbeat;
  logic                      mem_tree_rbeat_valid;
  node_rbeat_t               mem_tree_rbeat;
  logic                      mem_tree_bresp_valid;
  node_bresp_t               mem_tree_bresp;

  // ==========================================================================
  // Control
  // ==========================================================================

  ade_mec_ctl u_ctl (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .s_axil_awaddr           (s_axil_awaddr),
      .s_axil_awvalid          (s_axil_awvalid),
      .s_axil_awready          (s_axil_awready),
      .s_axil_wdata            (s_axil_wdata),
      .s_axil_wstrb            (s_axil_wstrb),
      .s_axil_wvalid           (s_axil_wvalid),
      .s_axil_wready           (s_axil_wready),
      .s_axil_bresp            (s_axil_bresp),
      .s_axil_bvalid           (s_axil_bvalid),
      .s_axil_bready           (s_axil_bready),
      .s_axil_araddr           (s_axil_araddr),
      .s_axil_arvalid          (s_axil_arvalid),
      .s_axil_arready          (s_axil_arready),
      .s_axil_rdata            (s_axil_rdata),
      .s_axil_rresp            (s_axil_rresp),
      .s_axil_rvalid           (s_axil_rvalid),
      .s_axil_rready           (s_axil_rready),
      .key_valid               (key_valid),
      .key_ready               (key_ready),
      .key_sel                 (key_sel),
      .key_256                 (key_256),
      .key_data                (key_data),
      .irq                     (irq),
      .ctl_state               (ctl_state),
      .ctl_cfg                 (ctl_cfg),
      .ctl_zeroize             (ctl_zeroize),
      .ctl_xts_rk_write_valid  (ctl_xts_rk_write_valid),
      .ctl_xts_rk_write        (ctl_xts_rk_write),
      .ctl_xts_key_256         (ctl_xts_key_256),
      .ctl_mac_hpow_write_valid(ctl_mac_hpow_write_valid),
      .ctl_mac_hpow_write      (ctl_mac_hpow_write),
      .ctl_tree_init_start     (ctl_tree_init_start),
      .tree_ctl_init_done      (tree_ctl_init_done),
      .ctl_tree_flush_start    (ctl_tree_flush_start),
      .tree_ctl_flush_done     (tree_ctl_flush_done),
      .xts_ctl_zeroized        (xts_ctl_zeroized),
      .mac_ctl_zeroized        (mac_ctl_zeroized),
      .req_ctl_zeroized        (req_ctl_zeroized),
      .tree_ctl_zeroized       (tree_ctl_zeroized),
      .mem_ctl_idle            (mem_ctl_idle),
      .host_ctl_err_valid      (host_ctl_err_valid),
      .host_ctl_err            (host_ctl_err),
      .host_ctl_decerr         (host_ctl_decerr),
      .req_ctl_err_valid       (req_ctl_err_valid),
      .req_ctl_err             (req_ctl_err),
      .tree_ctl_err_valid      (tree_ctl_err_valid),
      .tree_ctl_err            (tree_ctl_err),
      .host_ctl_read_done      (host_ctl_read_done),
      .host_ctl_write_done     (host_ctl_write_done),
      .tree_ctl_walk           (tree_ctl_walk),
      .tree_ctl_writeback      (tree_ctl_writeback),
      .tree_ctl_hit            (tree_ctl_hit)
  );

  // ==========================================================================
  // Host port
  // ==========================================================================

  ade_mec_host u_host (
      .clk                (clk),
      .rst_n              (rst_n),
      .ctl_state          (ctl_state),
      .ctl_cfg            (ctl_cfg),
      .ctl_zeroize        (ctl_zeroize),
      .host_awid          (host_awid),
      .host_awaddr        (host_awaddr),
      .host_awlen         (host_awlen),
      .host_awsize        (host_awsize),
      .host_awburst       (host_awburst),
      .host_awlock        (host_awlock),
      .host_awcache       (host_awcache),
      .host_awprot        (host_awprot),
      .host_wlast         (host_wlast),
      .host_arlock        (host_arlock),
      .host_arcache       (host_arcache),
      .host_arprot        (host_arprot),
      .host_awvalid       (host_awvalid),
      .host_awready       (host_awready),
      .host_wdata         (host_wdata),
      .host_wstrb         (host_wstrb),
      .host_wvalid        (host_wvalid),
      .host_wready        (host_wready),
      .host_bid           (host_bid),
      .host_bresp         (host_bresp),
      .host_bvalid        (host_bvalid),
      .host_bready        (host_bready),
      .host_arid          (host_arid),
      .host_araddr        (host_araddr),
      .host_arlen         (host_arlen),
      .host_arsize        (host_arsize),
      .host_arburst       (host_arburst),
      .host_arvalid       (host_arvalid),
      .host_arready       (host_arready),
      .host_rid           (host_rid),
      .host_rdata         (host_rdata),
      .host_rresp         (host_rresp),
      .host_rlast         (host_rlast),
      .host_rvalid        (host_rvalid),
      .host_rready        (host_rready),
      .host_req_ar_valid  (host_req_ar_valid),
      .host_req_ar_ready  (host_req_ar_ready),
      .host_req_ar        (host_req_ar),
      .host_req_aw_valid  (host_req_aw_valid),
      .host_req_aw_ready  (host_req_aw_ready),
      .host_req_aw        (host_req_aw),
      .host_req_w_valid   (host_req_w_valid),
      .host_req_w_ready   (host_req_w_ready),
      .host_req_w         (host_req_w),
      .req_host_r_valid   (req_host_r_valid),
      .req_host_r_ready   (req_host_r_ready),
      .req_host_r         (req_host_r),
      .req_host_b_valid   (req_host_b_valid),
      .req_host_b_ready   (req_host_b_ready),
      .req_host_b         (req_host_b),
      .host_ctl_err_valid (host_ctl_err_valid),
      .host_ctl_err       (host_ctl_err),
      .host_ctl_decerr    (host_ctl_decerr),
      .host_ctl_read_done (host_ctl_read_done),
      .host_ctl_write_done(host_ctl_write_done)
  );

  // ==========================================================================
  // Request unit
  // ==========================================================================

  ade_mec_req u_req (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .ctl_state               (ctl_state),
      .ctl_cfg                 (ctl_cfg),
      .ctl_zeroize             (ctl_zeroize),
      .req_ctl_zeroized        (req_ctl_zeroized),
      .host_req_ar_valid       (host_req_ar_valid),
      .host_req_ar_ready       (host_req_ar_ready),
      .host_req_ar             (host_req_ar),
      .host_req_aw_valid       (host_req_aw_valid),
      .host_req_aw_ready       (host_req_aw_ready),
      .host_req_aw             (host_req_aw),
      .host_req_w_valid        (host_req_w_valid),
      .host_req_w_ready        (host_req_w_ready),
      .host_req_w              (host_req_w),
      .req_host_r_valid        (req_host_r_valid),
      .req_host_r_ready        (req_host_r_ready),
      .req_host_r              (req_host_r),
      .req_host_b_valid        (req_host_b_valid),
      .req_host_b_ready        (req_host_b_ready),
      .req_host_b              (req_host_b),
      .req_tree_lookup_valid   (req_tree_lookup_valid),
      .req_tree_lookup_ready   (req_tree_lookup_ready),
      .req_tree_lookup         (req_tree_lookup),
      .tree_req_result_valid   (tree_req_result_valid),
      .tree_req_result         (tree_req_result),
      .req_tree_idle           (req_tree_idle),
      .req_xts_rd_job_valid    (req_xts_rd_job_valid),
      .req_xts_rd_job_ready    (req_xts_rd_job_ready),
      .req_xts_rd_job          (req_xts_rd_job),
      .req_xts_wr_job_valid    (req_xts_wr_job_valid),
      .req_xts_wr_job_ready    (req_xts_wr_job_ready),
      .req_xts_wr_job          (req_xts_wr_job),
      .xts_req_tweak_done_valid(xts_req_tweak_done_valid),
      .xts_req_tweak_done      (xts_req_tweak_done),
      .xts_req_plain_valid     (xts_req_plain_valid),
      .xts_req_plain           (xts_req_plain),
      .mac_req_rd_tag_valid    (mac_req_rd_tag_valid),
      .mac_req_rd_tag          (mac_req_rd_tag),
      .mac_req_wr_tag_valid    (mac_req_wr_tag_valid),
      .mac_req_wr_tag          (mac_req_wr_tag),
      .req_mem_rcmd_valid      (req_mem_rcmd_valid),
      .req_mem_rcmd_ready      (req_mem_rcmd_ready),
      .req_mem_rcmd            (req_mem_rcmd),
      .req_mem_wcmd_valid      (req_mem_wcmd_valid),
      .req_mem_wcmd_ready      (req_mem_wcmd_ready),
      .req_mem_wcmd            (req_mem_wcmd),
      .mem_req_wline_sent      (mem_req_wline_sent),
      .mem_req_rbeat_valid     (mem_req_rbeat_valid),
      .mem_req_rbeat           (mem_req_rbeat),
      .mem_req_bresp_valid     (mem_req_bresp_valid),
      .mem_req_bresp           (mem_req_bresp),
      .req_ctl_err_valid       (req_ctl_err_valid),
      .req_ctl_err             (req_ctl_err)
  );

  // ==========================================================================
  // XTS unit
  // ==========================================================================

  ade_mec_xts u_xts (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .ctl_zeroize             (ctl_zeroize),
      .ctl_xts_rk_write_valid  (ctl_xts_rk_write_valid),
      .ctl_xts_rk_write        (ctl_xts_rk_write),
      .ctl_xts_key_256         (ctl_xts_key_256),
      .xts_ctl_zeroized        (xts_ctl_zeroized),
      .req_xts_rd_job_valid    (req_xts_rd_job_valid),
      .req_xts_rd_job_ready    (req_xts_rd_job_ready),
      .req_xts_rd_job          (req_xts_rd_job),
      .tree_xts_job_valid      (tree_xts_job_valid),
      .tree_xts_job_ready      (tree_xts_job_ready),
      .tree_xts_job            (tree_xts_job),
      .req_xts_wr_job_valid    (req_xts_wr_job_valid),
      .req_xts_wr_job_ready    (req_xts_wr_job_ready),
      .req_xts_wr_job          (req_xts_wr_job),
      .xts_req_tweak_done_valid(xts_req_tweak_done_valid),
      .xts_req_tweak_done      (xts_req_tweak_done),
      .mem_xts_cipher_valid    (mem_xts_cipher_valid),
      .mem_xts_cipher_ready    (mem_xts_cipher_ready),
      .mem_xts_cipher          (mem_xts_cipher),
      .xts_req_plain_valid     (xts_req_plain_valid),
      .xts_req_plain           (xts_req_plain),
      .xts_mem_wdata_valid     (xts_mem_wdata_valid),
      .xts_mem_wdata           (xts_mem_wdata),
      .xts_mac_wr_block_valid  (xts_mac_wr_block_valid),
      .xts_mac_wr_block        (xts_mac_wr_block),
      .xts_mac_pad_valid       (xts_mac_pad_valid),
      .xts_mac_pad             (xts_mac_pad)
  );

  // ==========================================================================
  // MAC unit
  // ==========================================================================

  ade_mec_mac u_mac (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .ctl_zeroize             (ctl_zeroize),
      .ctl_mac_hpow_write_valid(ctl_mac_hpow_write_valid),
      .ctl_mac_hpow_write      (ctl_mac_hpow_write),
      .mac_ctl_zeroized        (mac_ctl_zeroized),
      .mem_mac_rd_block_valid  (mem_mac_rd_block_valid),
      .mem_mac_rd_block        (mem_mac_rd_block),
      .mac_req_rd_tag_valid    (mac_req_rd_tag_valid),
      .mac_req_rd_tag          (mac_req_rd_tag),
      .mac_tree_rd_tag_valid   (mac_tree_rd_tag_valid),
      .mac_tree_rd_tag         (mac_tree_rd_tag),
      .xts_mac_wr_block_valid  (xts_mac_wr_block_valid),
      .xts_mac_wr_block        (xts_mac_wr_block),
      .tree_mac_wr_block_valid (tree_mac_wr_block_valid),
      .tree_mac_wr_block_ready (tree_mac_wr_block_ready),
      .tree_mac_wr_block       (tree_mac_wr_block),
      .mac_req_wr_tag_valid    (mac_req_wr_tag_valid),
      .mac_req_wr_tag          (mac_req_wr_tag),
      .mac_tree_wr_tag_valid   (mac_tree_wr_tag_valid),
      .mac_tree_wr_tag         (mac_tree_wr_tag),
      .xts_mac_pad_valid       (xts_mac_pad_valid),
      .xts_mac_pad             (xts_mac_pad)
  );

  // ==========================================================================
  // Tree unit
  // ==========================================================================

  ade_mec_tree u_tree (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .ctl_state              (ctl_state),
      .ctl_cfg                (ctl_cfg),
      .ctl_zeroize            (ctl_zeroize),
      .tree_ctl_zeroized      (tree_ctl_zeroized),
      .ctl_tree_init_start    (ctl_tree_init_start),
      .tree_ctl_init_done     (tree_ctl_init_done),
      .ctl_tree_flush_start   (ctl_tree_flush_start),
      .tree_ctl_flush_done    (tree_ctl_flush_done),
      .req_tree_lookup_valid  (req_tree_lookup_valid),
      .req_tree_lookup_ready  (req_tree_lookup_ready),
      .req_tree_lookup        (req_tree_lookup),
      .tree_req_result_valid  (tree_req_result_valid),
      .tree_req_result        (tree_req_result),
      .req_tree_idle          (req_tree_idle),
      .tree_xts_job_valid     (tree_xts_job_valid),
      .tree_xts_job_ready     (tree_xts_job_ready),
      .tree_xts_job           (tree_xts_job),
      .tree_mac_wr_block_valid(tree_mac_wr_block_valid),
      .tree_mac_wr_block_ready(tree_mac_wr_block_ready),
      .tree_mac_wr_block      (tree_mac_wr_block),
      .mac_tree_rd_tag_valid  (mac_tree_rd_tag_valid),
      .mac_tree_rd_tag        (mac_tree_rd_tag),
      .mac_tree_wr_tag_valid  (mac_tree_wr_tag_valid),
      .mac_tree_wr_tag        (mac_tree_wr_tag),
      .tree_mem_rcmd_valid    (tree_mem_rcmd_valid),
      .tree_mem_rcmd_ready    (tree_mem_rcmd_ready),
      .tree_mem_rcmd          (tree_mem_rcmd),
      .tree_mem_wcmd_valid    (tree_mem_wcmd_valid),
      .tree_mem_wcmd_ready    (tree_mem_wcmd_ready),
      .tree_mem_wcmd          (tree_mem_wcmd),
      .tree_mem_wbeat_valid   (tree_mem_wbeat_valid),
      .tree_mem_wbeat_ready   (tree_mem_wbeat_ready),
      .tree_mem_wbeat         (tree_mem_wbeat),
      .mem_tree_rbeat_valid   (mem_tree_rbeat_valid),
      .mem_tree_rbeat         (mem_tree_rbeat),
      .mem_tree_bresp_valid   (mem_tree_bresp_valid),
      .mem_tree_bresp         (mem_tree_bresp),
      .tree_ctl_err_valid     (tree_ctl_err_valid),
      .tree_ctl_err           (tree_ctl_err),
      .tree_ctl_walk          (tree_ctl_walk),
      .tree_ctl_writeback     (tree_ctl_writeback),
      .tree_ctl_hit           (tree_ctl_hit)
  );

  // ==========================================================================
  // Memory port
  // ==========================================================================

  ade_mec_mem u_mem (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ctl_state             (ctl_state),
      .ctl_zeroize           (ctl_zeroize),
      .mem_ctl_idle          (mem_ctl_idle),
      .req_mem_rcmd_valid    (req_mem_rcmd_valid),
      .req_mem_rcmd_ready    (req_mem_rcmd_ready),
      .req_mem_rcmd          (req_mem_rcmd),
      .req_mem_wcmd_valid    (req_mem_wcmd_valid),
      .req_mem_wcmd_ready    (req_mem_wcmd_ready),
      .req_mem_wcmd          (req_mem_wcmd),
      .mem_req_wline_sent    (mem_req_wline_sent),
      .mem_req_rbeat_valid   (mem_req_rbeat_valid),
      .mem_req_rbeat         (mem_req_rbeat),
      .mem_req_bresp_valid   (mem_req_bresp_valid),
      .mem_req_bresp         (mem_req_bresp),
      .tree_mem_rcmd_valid   (tree_mem_rcmd_valid),
      .tree_mem_rcmd_ready   (tree_mem_rcmd_ready),
      .tree_mem_rcmd         (tree_mem_rcmd),
      .tree_mem_wcmd_valid   (tree_mem_wcmd_valid),
      .tree_mem_wcmd_ready   (tree_mem_wcmd_ready),
      .tree_mem_wcmd         (tree_mem_wcmd),
      .tree_mem_wbeat_valid  (tree_mem_wbeat_valid),
      .tree_mem_wbeat_ready  (tree_mem_wbeat_ready),
      .tree_mem_wbeat        (tree_mem_wbeat),
      .mem_tree_rbeat_valid  (mem_tree_rbeat_valid),
      .mem_tree_rbeat        (mem_tree_rbeat),
      .mem_tree_bresp_valid  (mem_tree_bresp_valid),
      .mem_tree_bresp        (mem_tree_bresp),
      .xts_mem_wdata_valid   (xts_mem_wdata_valid),
      .xts_mem_wdata         (xts_mem_wdata),
      .mem_xts_cipher_valid  (mem_xts_cipher_valid),
      .mem_xts_cipher_ready  (mem_xts_cipher_ready),
      .mem_xts_cipher        (mem_xts_cipher),
      .mem_mac_rd_block_valid(mem_mac_rd_block_valid),
      .mem_mac_rd_block      (mem_mac_rd_block),
      .mem_awid              (mem_awid),
      .mem_awaddr            (mem_awaddr),
      .mem_awlen             (mem_awlen),
      .mem_awsize            (mem_awsize),
      .mem_awburst           (mem_awburst),
      .mem_awvalid           (mem_awvalid),
      .mem_awready           (mem_awready),
      .mem_wdata             (mem_wdata),
      .mem_wstrb             (mem_wstrb),
      .mem_wlast             (mem_wlast),
      .mem_wvalid            (mem_wvalid),
      .mem_wready            (mem_wready),
      .mem_bid               (mem_bid),
      .mem_bresp             (mem_bresp),
      .mem_bvalid            (mem_bvalid),
      .mem_bready            (mem_bready),
      .mem_arid              (mem_arid),
      .mem_araddr            (mem_araddr),
      .mem_arlen             (mem_arlen),
      .mem_arsize            (mem_arsize),
      .mem_arburst           (mem_arburst),
      .mem_arvalid           (mem_arvalid),
      .mem_arready           (mem_arready),
      .mem_rid               (mem_rid),
      .mem_rdata             (mem_rdata),
      .mem_rresp             (mem_rresp),
      .mem_rlast             (mem_rlast),
      .mem_rvalid            (mem_rvalid),
      .mem_rready            (mem_rready)
  );

endmodule
