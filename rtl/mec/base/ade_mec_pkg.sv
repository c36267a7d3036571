// ============================================================================
// ade_mec_pkg.sv : memory-encryption controller parameters, types and codes
// ============================================================================

`ifndef ADE_MEC_MAX_LINES_LOG
`define ADE_MEC_MAX_LINES_LOG 27
`endif
`ifndef ADE_MEC_REQ_DEPTH
`define ADE_MEC_REQ_DEPTH 32
`endif
`ifndef ADE_MEC_META_ENTRIES
`define ADE_MEC_META_ENTRIES 64
`endif
`ifndef ADE_MEC_WALKS
`define ADE_MEC_WALKS 4
`endif

package ade_mec_pkg;

  // ==========================================================================
  // Build parameters
  // ==========================================================================

  // Set per build by the file list defines, never per instance.
  localparam int MAX_LINES_LOG = `ADE_MEC_MAX_LINES_LOG;
  localparam int REQ_DEPTH = `ADE_MEC_REQ_DEPTH;
  localparam int META_ENTRIES = `ADE_MEC_META_ENTRIES;
  localparam int WALKS = `ADE_MEC_WALKS;

  localparam int MIN_LINES_LOG = 9;

  // ==========================================================================
  // Port widths
  // ==========================================================================

  localparam int AXIL_ADDR_W = 12;
  localparam int AXIL_DATA_W = 32;

  localparam int DATA_W = 128;
  localparam int STRB_W = DATA_W / 8;
  localparam int ID_W = 8;
  localparam int HADDR_W = MAX_LINES_LOG + 6;
  localparam int MADDR_W = 40;
  localparam int KEY_W = 256;
  localparam int BLK_W = 128;

  // ==========================================================================
  // Lines, counters and the tree
  // ==========================================================================

  localparam int LINE_BYTES = 64;
  localparam int LINE_BEATS = 4;
  localparam int BEAT_W = 2;
  localparam int LINE_W = MAX_LINES_LOG;
  localparam int LINES_LOG_W = 5;

  localparam int CTR_W = 56;
  localparam logic [CTR_W-1:0] CTR_MAX = '1;
  localparam int ARITY = 8;
  localparam int DATA_MAC_W = 64;
  localparam int NODE_MAC_W = 56;

  // Levels in memory for the largest region, and top-level nodes held on chip
  localparam int MAX_LEVELS = (MAX_LINES_LOG - 3 + 2) / 3;
  localparam int LEVEL_W = 4;
  localparam int NODE_W = MAX_LINES_LOG - 3;
  localparam int ROOTS = 8;
  localparam int ROOT_W = $clog2(ROOTS);

  // Base registers hold address bits 39:12
  localparam int BASE_W = MADDR_W - 12;

  // ==========================================================================
  // Request table, cache and tree slots
  // ==========================================================================

  localparam int TAG_W = $clog2(REQ_DEPTH);
  localparam int META_IDX_W = $clog2(META_ENTRIES);
  localparam int WALK_W = $clog2(WALKS);
  localparam int WB_DEPTH = WALKS + 2;
  localparam int SLOT_W = $clog2(WB_DEPTH);

  // Cipher and MAC contexts: request entries, then tree slots
  localparam int CTX_W = TAG_W + 1;

  // Memory write data queue, in whole lines. A line holds its place from
  // the start of its data jobs until its W beats leave, about 40 cycles at
  // AES-256, so eight lines carry sequential writes above 8 bytes per cycle.
  localparam int MEM_WQ_LINES = 8;

  localparam int ZEROIZE_CYCLES = 4 * REQ_DEPTH + 64;

  // ==========================================================================
  // Codes
  // ==========================================================================

  typedef enum logic [3:0] {
    ERR_NONE      = 4'd0,
    ERR_DATA_MAC  = 4'd1,
    ERR_NODE_MAC  = 4'd2,
    ERR_COUNTER   = 4'd3,
    ERR_PARENT    = 4'd4,
    ERR_MEM_READ  = 4'd5,
    ERR_MEM_WRITE = 4'd6,
    ERR_BURST     = 4'd7,
    ERR_STATE     = 4'd8,
    ERR_KEY       = 4'd9
  } err_code_e;

  localparam int ERR_CODES = 9;

  typedef enum logic [2:0] {
    ST_OFF    = 3'd0,
    ST_INIT   = 3'd1,
    ST_READY  = 3'd2,
    ST_FLUSH  = 3'd3,
    ST_LOCKED = 3'd4
  } mec_state_e;

  typedef enum logic [1:0] {
    KEY_K1    = 2'd0,
    KEY_K2    = 2'd1,
    KEY_K3    = 2'd2,
    KEY_NONCE = 2'd3
  } key_sel_e;

  typedef enum logic [1:0] {
    RESP_OKAY   = 2'd0,
    RESP_EXOKAY = 2'd1,
    RESP_SLVERR = 2'd2,
    RESP_DECERR = 2'd3
  } axi_resp_e;

  typedef enum logic [1:0] {
    BURST_FIXED = 2'd0,
    BURST_INCR  = 2'd1,
    BURST_WRAP  = 2'd2,
    BURST_RSVD  = 2'd3
  } axi_burst_e;

  // Memory transaction kinds, the top two bits of every memory ID
  typedef enum logic [1:0] {
    MEM_DATA = 2'd0,
    MEM_MAC  = 2'd1,
    MEM_NODE = 2'd2,
    MEM_RSVD = 2'd3
  } mem_kind_e;

  // ==========================================================================
  // Register map (byte offsets)
  // ==========================================================================

  localparam logic [AXIL_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [AXIL_ADDR_W-1:0] REG_BUILD = 12'h004;
  localparam logic [AXIL_ADDR_W-1:0] REG_ZEROIZE_BOUND = 12'h008;
  localparam logic [AXIL_ADDR_W-1:0] REG_DATA_BASE_LO = 12'h010;
  localparam logic [AXIL_ADDR_W-1:0] REG_DATA_BASE_HI = 12'h014;
  localparam logic [AXIL_ADDR_W-1:0] REG_META_BASE_LO = 12'h018;
  localparam logic [AXIL_ADDR_W-1:0] REG_META_BASE_HI = 12'h01C;
  localparam logic [AXIL_ADDR_W-1:0] REG_LINES_LOG = 12'h020;
  localparam logic [AXIL_ADDR_W-1:0] REG_LOCK_ON_FAIL = 12'h024;
  localparam logic [AXIL_ADDR_W-1:0] REG_CMD = 12'h030;
  localparam logic [AXIL_ADDR_W-1:0] REG_STATE = 12'h034;
  localparam logic [AXIL_ADDR_W-1:0] REG_ERR_CODE = 12'h040;
  localparam logic [AXIL_ADDR_W-1:0] REG_ERR_INDEX = 12'h044;
  localparam logic [AXIL_ADDR_W-1:0] REG_ERR_LEVEL = 12'h048;
  localparam logic [AXIL_ADDR_W-1:0] REG_ERR_COUNT = 12'h050;
  localparam logic [AXIL_ADDR_W-1:0] REG_DECERR_COUNT = 12'h074;
  localparam logic [AXIL_ADDR_W-1:0] REG_CNT_READS = 12'h080;
  localparam logic [AXIL_ADDR_W-1:0] REG_CNT_WRITES = 12'h084;
  localparam logic [AXIL_ADDR_W-1:0] REG_CNT_WALKS = 12'h088;
  localparam logic [AXIL_ADDR_W-1:0] REG_CNT_WRITEBACKS = 12'h08C;
  localparam logic [AXIL_ADDR_W-1:0] REG_CNT_HITS = 12'h090;
  localparam logic [AXIL_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h0A0;
  localparam logic [AXIL_ADDR_W-1:0] REG_IRQ_STATUS = 12'h0A4;

  localparam logic [31:0] MEC_ID_VALUE = 32'h4D45_0100;

  localparam int CMD_INIT = 0;
  localparam int CMD_FLUSH = 1;
  localparam int CMD_ZEROIZE = 2;
  localparam int CMD_ERR_CLEAR = 3;

  localparam int IRQ_ERROR = 0;
  localparam int IRQ_INIT_DONE = 1;
  localparam int IRQ_FLUSH_DONE = 2;
  localparam int IRQ_ZEROIZE_DONE = 3;
  localparam int IRQ_LOCKED = 4;
  localparam int IRQ_BITS = 5;

  // ==========================================================================
  // Configuration and control broadcast by the control unit
  // ==========================================================================

  typedef struct packed {
    logic [BASE_W-1:0]      data_base;
    logic [BASE_W-1:0]      meta_base;
    logic [LINES_LOG_W-1:0] lines_log;
    logic                   lock_on_fail;
  } mec_cfg_t;

  // Error event from a unit; the control unit counts every one and logs the first
  typedef struct packed {
    err_code_e          code;
    logic               node;
    logic [LEVEL_W-1:0] level;
    logic [LINE_W-1:0]  index;
  } err_event_t;

  // Round-key write into the XTS unit
  typedef enum logic [1:0] {
    RK_K1   = 2'd0,
    RK_K2   = 2'd1,
    RK_KM   = 2'd2,
    RK_NONE = 2'd3
  } rk_sel_e;

  typedef struct packed {
    rk_sel_e          sel;
    logic [3:0]       round;
    logic [BLK_W-1:0] key;
  } rk_write_t;

  // Powers of H and length-block products, written into the MAC unit
  typedef enum logic [2:0] {
    HP_H2       = 3'd0,
    HP_H3       = 3'd1,
    HP_H4       = 3'd2,
    HP_H5       = 3'd3,
    HP_LEN_LINE = 3'd4,
    HP_LEN_NODE = 3'd5
  } hpow_sel_e;

  typedef struct packed {
    hpow_sel_e        sel;
    logic [BLK_W-1:0] value;
  } hpow_write_t;

  // ==========================================================================
  // Host port to request unit
  // ==========================================================================

  typedef enum logic [1:0] {
    HCHK_OK     = 2'd0,
    HCHK_DECERR = 2'd1,
    HCHK_BURST  = 2'd2,
    HCHK_STATE  = 2'd3
  } host_check_e;

  typedef struct packed {
    logic [ID_W-1:0]    id;
    logic [HADDR_W-1:0] addr;
    logic [7:0]         len;
    logic [2:0]         size;
    axi_burst_e         burst;
    host_check_e        check;
  } host_req_t;

  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic [STRB_W-1:0] strb;
    logic              last;
  } host_wbeat_t;

  typedef struct packed {
    logic [ID_W-1:0]   id;
    logic [DATA_W-1:0] data;
    axi_resp_e         resp;
    logic              last;
  } host_rbeat_t;

  typedef struct packed {
    logic [ID_W-1:0] id;
    axi_resp_e       resp;
  } host_bresp_t;

  // ==========================================================================
  // Request unit to tree unit
  // ==========================================================================

  typedef struct packed {
    logic [TAG_W-1:0]  tag;
    logic [LINE_W-1:0] line;
    logic              incr;
  } tree_lookup_t;

  typedef enum logic [1:0] {
    TREE_OK       = 2'd0,
    TREE_NODE_MAC = 2'd1,
    TREE_COUNTER  = 2'd2,
    TREE_MEM_READ = 2'd3
  } tree_status_e;

  typedef struct packed {
    logic [TAG_W-1:0]   tag;
    tree_status_e       status;
    logic [CTR_W-1:0]   counter;
    logic [LEVEL_W-1:0] level;
  } tree_result_t;

  // ==========================================================================
  // XTS unit jobs and results
  // ==========================================================================

  typedef enum logic [1:0] {
    XJOB_TWEAK = 2'd0,
    XJOB_PAD   = 2'd1,
    XJOB_DATA  = 2'd2,
    XJOB_RSVD  = 2'd3
  } xts_job_e;

  // A MAC lane: read (line reads, node fetches) or write (line writes, write-backs)
  typedef enum logic {
    LANE_READ  = 1'b0,
    LANE_WRITE = 1'b1
  } mac_lane_e;

  // Forward job. block holds the line index (tweak), J0 (pad) or plaintext (data).
  typedef struct packed {
    xts_job_e          kind;
    mac_lane_e         lane;
    logic [CTX_W-1:0]  ctx;
    logic [BEAT_W-1:0] beat;
    logic [BLK_W-1:0]  block;
  } xts_job_t;

  // Cipher block with its context, between units
  typedef struct packed {
    logic [CTX_W-1:0]  ctx;
    logic [BEAT_W-1:0] beat;
    logic [BLK_W-1:0]  block;
  } ctx_block_t;

  typedef struct packed {
    mac_lane_e        lane;
    logic [CTX_W-1:0] ctx;
    logic [BLK_W-1:0] pad;
  } mac_pad_t;

  // Finished GMAC tag; the consumer compares or stores its first bytes
  typedef struct packed {
    logic [CTX_W-1:0] ctx;
    logic [BLK_W-1:0] tag;
  } mac_tag_t;

  // ==========================================================================
  // Memory port commands and responses
  // ==========================================================================

  typedef struct packed {
    logic [TAG_W-1:0]   tag;
    mem_kind_e          kind;
    logic [MADDR_W-1:0] addr;
  } req_rcmd_t;

  // A data command's beats come from the XTS unit's data output in command
  // order. A MAC command carries its beat.
  typedef struct packed {
    logic [TAG_W-1:0]   tag;
    mem_kind_e          kind;
    logic [MADDR_W-1:0] addr;
    logic [DATA_W-1:0]  data;
    logic [STRB_W-1:0]  strb;
  } req_wcmd_t;

  typedef struct packed {
    logic [TAG_W-1:0]  tag;
    mem_kind_e         kind;
    logic [BEAT_W-1:0] beat;
    logic [DATA_W-1:0] data;
    logic              error;
  } req_rbeat_t;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    mem_kind_e        kind;
    logic             error;
  } req_bresp_t;

  typedef struct packed {
    logic [SLOT_W-1:0]  slot;
    logic [MADDR_W-1:0] addr;
  } node_cmd_t;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [BEAT_W-1:0] beat;
    logic [DATA_W-1:0] data;
    logic              error;
  } node_rbeat_t;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic              error;
  } node_bresp_t;

endpackage
