// ============================================================================
// ade_dfl_pkg.sv : DEFLATE engine parameters, types and codes
// ============================================================================

`ifndef ADE_DFL_HASH_LOG
`define ADE_DFL_HASH_LOG 13
`endif
`ifndef ADE_DFL_BLOCK_LOG
`define ADE_DFL_BLOCK_LOG 14
`endif
`ifndef ADE_DFL_DEF_WINDOW_LOG
`define ADE_DFL_DEF_WINDOW_LOG 15
`endif
`ifndef ADE_DFL_INF_WINDOW_LOG
`define ADE_DFL_INF_WINDOW_LOG 15
`endif

package ade_dfl_pkg;

  // ==========================================================================
  // Build parameters
  // ==========================================================================

  // Set per build by the file list defines, never per instance.
  localparam int HASH_LOG = `ADE_DFL_HASH_LOG;
  localparam int BLOCK_LOG = `ADE_DFL_BLOCK_LOG;
  localparam int DEF_WINDOW_LOG = `ADE_DFL_DEF_WINDOW_LOG;
  localparam int INF_WINDOW_LOG = `ADE_DFL_INF_WINDOW_LOG;

  // ==========================================================================
  // Derived sizes
  // ==========================================================================

  localparam int BLOCK_BYTES = 2 ** BLOCK_LOG;
  localparam int BLOCK_WORDS = BLOCK_BYTES / 8;
  localparam int BLK_LEN_W = BLOCK_LOG + 1;
  localparam int BLK_WORD_W = BLOCK_LOG - 3;
  localparam int SEQ_DEPTH = BLOCK_WORDS + 1;
  localparam int SEQ_ADDR_W = $clog2(SEQ_DEPTH);
  localparam int SEQ_CNT_W = $clog2(SEQ_DEPTH + 1);
  localparam int CNT_W = BLOCK_LOG + 1;

  localparam int DEF_WINDOW = 2 ** DEF_WINDOW_LOG;
  localparam int INF_WINDOW = 2 ** INF_WINDOW_LOG;
  localparam int DIST_GUARD = 256;
  localparam int DIST_MAX = DEF_WINDOW - DIST_GUARD;

  localparam int HASH_BANKS = 8;
  localparam int HASH_IDX_W = HASH_LOG - 3;
  localparam logic [31:0] HASH_MULT = 32'd2654435761;

  // ==========================================================================
  // Port widths
  // ==========================================================================

  localparam int AXIL_ADDR_W = 12;
  localparam int AXIL_DATA_W = 32;
  localparam int TAG_W = 16;
  localparam int LEN_W = 24;
  localparam int OUT_CNT_W = 25;
  localparam int DIST_W = 16;
  localparam int MLEN_W = 9;

  localparam int QUEUE_DEPTH = 8;
  localparam int CPL_DEPTH = 16;

  // ==========================================================================
  // Alphabets
  // ==========================================================================

  localparam int LITLEN_SYMS = 286;
  localparam int DIST_SYMS = 30;
  localparam int CLEN_SYMS = 19;
  localparam int EOB_SYM = 256;
  localparam int LITLEN_MAX_BITS = 15;
  localparam int DIST_MAX_BITS = 15;
  localparam int CLEN_MAX_BITS = 7;

  // Header list entries: one for HLIT/HDIST/HCLEN, 19 code-length lengths and
  // at most one run-length symbol per length of both alphabets
  localparam int HDR_DEPTH = 1 + CLEN_SYMS + LITLEN_SYMS + DIST_SYMS;
  localparam int HDR_ADDR_W = $clog2(HDR_DEPTH);

  localparam int CODE_W = 16;
  localparam int CODE_BITS_W = 5;

  // ==========================================================================
  // Codes
  // ==========================================================================

  typedef enum logic [3:0] {
    ST_OK         = 4'd0,
    ST_LENGTH     = 4'd1,
    ST_FRAMING    = 4'd2,
    ST_BLOCK_TYPE = 4'd3,
    ST_STORED     = 4'd4,
    ST_HEADER     = 4'd5,
    ST_SYMBOL     = 4'd6,
    ST_DISTANCE   = 4'd7,
    ST_OVERRUN    = 4'd8,
    ST_TRUNCATED  = 4'd9,
    ST_TRAILING   = 4'd10
  } status_e;

  localparam int STATUS_CODES = 11;

  typedef enum logic {
    OP_COMPRESS   = 1'b0,
    OP_DECOMPRESS = 1'b1
  } op_e;

  typedef enum logic [1:0] {
    BTYPE_STORED = 2'd0,
    BTYPE_FIXED = 2'd1,
    BTYPE_DYNAMIC = 2'd2,
    BTYPE_RESERVED = 2'd3
  } btype_e;

  typedef enum logic [1:0] {
    TBL_LITLEN = 2'd0,
    TBL_DIST   = 2'd1,
    TBL_HEADER = 2'd2
  } table_e;

  typedef enum logic [1:0] {
    TOK_START = 2'd0,
    TOK_LIT   = 2'd1,
    TOK_MATCH = 2'd2,
    TOK_END   = 2'd3
  } token_e;

  // ==========================================================================
  // Jobs and completions
  // ==========================================================================

  typedef struct packed {
    op_e              op;
    logic [TAG_W-1:0] tag;
    logic [LEN_W-1:0] in_len;
    logic [LEN_W-1:0] out_max;
  } job_t;

  typedef struct packed {
    logic [TAG_W-1:0]     tag;
    op_e                  op;
    status_e              status;
    logic [LEN_W-1:0]     in_bytes;
    logic [OUT_CNT_W-1:0] out_bytes;
    logic [31:0]          crc;
  } cpl_t;

  // ==========================================================================
  // Compress path transfers
  // ==========================================================================

  // One sequence: a literal run, then a match of match_len bytes at distance.
  // The last sequence of a block has match_len zero.
  typedef struct packed {
    logic [BLK_LEN_W-1:0] lit_len;
    logic [BLK_LEN_W-1:0] match_len;
    logic [DIST_W-1:0]    distance;
  } seq_t;

  localparam int SEQ_W = $bits(seq_t);

  // Matcher to block buffer, one beat per cycle at most. A beat carries any of
  // a window (8 bytes at the next word offset of the block, with a literal
  // mask), a sequence, and the end of the block. The end comes in or after
  // the beat with the block's last window and last sequence. An abort drops
  // the partial block and ends the job's stream.
  typedef struct packed {
    logic                 win_valid;
    logic [63:0]          win_data;
    logic [7:0]           win_lit;
    logic                 seq_valid;
    seq_t                 seq;
    logic                 blk_end;
    logic                 blk_final;
    logic [BLK_LEN_W-1:0] blk_bytes;
    logic                 abort;
  } mb_beat_t;

  // Block buffer to tree builder, and tree builder to encoder
  typedef struct packed {
    logic                 buffer;
    logic                 final_blk;
    logic                 abort;
    logic [BLK_LEN_W-1:0] bytes;
    logic [SEQ_CNT_W-1:0] seq_count;
  } blk_desc_t;

  typedef struct packed {
    logic                 set;
    logic                 buffer;
    btype_e               btype;
    logic                 final_blk;
    logic                 abort;
    logic [BLK_LEN_W-1:0] bytes;
    logic [SEQ_CNT_W-1:0] seq_count;
    logic [HDR_ADDR_W:0]  hdr_count;
  } enc_desc_t;

  // ==========================================================================
  // Decompress path transfers
  // ==========================================================================

  // START carries out_max in data[23:0]. LIT carries count bytes from
  // data[7:0] up. MATCH carries the length in data[8:0] and the distance in
  // data[31:16]. END carries the decoder's status in data[3:0].
  typedef struct packed {
    token_e      kind;
    logic [3:0]  count;
    logic [63:0] data;
  } token_t;

  // ==========================================================================
  // Registers
  // ==========================================================================

  localparam logic [31:0] DFL_ID = 32'h4144_4631;
  localparam logic [31:0] DFL_VERSION = 32'h0001_0000;

  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_VERSION = 12'h004;
  localparam logic [11:0] REG_PARAM = 12'h008;
  localparam logic [11:0] REG_CTRL = 12'h010;
  localparam logic [11:0] REG_STATUS = 12'h014;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h018;
  localparam logic [11:0] REG_CPL0 = 12'h020;
  localparam logic [11:0] REG_CPL1 = 12'h024;
  localparam logic [11:0] REG_CPL2 = 12'h028;
  localparam logic [11:0] REG_CPL3 = 12'h02C;
  localparam logic [11:0] REG_JOBS_CMP = 12'h030;
  localparam logic [11:0] REG_JOBS_DEC = 12'h034;
  localparam logic [11:0] REG_ERR_BASE = 12'h040;

endpackage
