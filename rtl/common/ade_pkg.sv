// ============================================================================
// ade_pkg.sv : shared parameters, types and codes
// ============================================================================

`ifndef ADE_NUM_CTX
`define ADE_NUM_CTX 64
`endif
`ifndef ADE_MAX_REC_BYTES
`define ADE_MAX_REC_BYTES 16384
`endif
`ifndef ADE_HASH_LOG
`define ADE_HASH_LOG 12
`endif

package ade_pkg;

  // ==========================================================================
  // Build parameters
  // ==========================================================================

  // Set per build by the file list defines, never per instance.
  localparam int NUM_CTX = `ADE_NUM_CTX;
  localparam int MAX_REC_BYTES = `ADE_MAX_REC_BYTES;
  localparam int HASH_LOG = `ADE_HASH_LOG;

  // ==========================================================================
  // Derived widths
  // ==========================================================================

  localparam int CTX_W = $clog2(NUM_CTX);
  localparam int REC_LEN_W = $clog2(MAX_REC_BYTES + 1);
  localparam int REC_ADDR_W = $clog2(MAX_REC_BYTES);
  localparam int REC_WORDS8 = MAX_REC_BYTES / 8;
  localparam int REC_WORDS16 = MAX_REC_BYTES / 16;

  localparam int GRANULE_MAX = 4096;
  localparam int BUCKET_MAX = ((MAX_REC_BYTES + 3 + GRANULE_MAX - 1) / GRANULE_MAX) * GRANULE_MAX;
  localparam int BUCKET_CODE_MAX = BUCKET_MAX / 64;
  localparam int SEALED_MAX = BUCKET_MAX + 32;
  localparam int BKT_LEN_W = $clog2(BUCKET_MAX + 1);
  localparam int BKT_BLK_W = $clog2(BUCKET_MAX / 16 + 4);

  localparam int HASH_BANKS = 8;
  localparam int HASH_IDX_W = HASH_LOG - 3;
  localparam logic [31:0] HASH_MULT = 32'd2654435761;

  // Port field widths, wider than the build needs so that range errors can be driven
  localparam int JOB_CTX_W = 8;
  localparam int JOB_TAG_W = 8;
  localparam int JOB_LEN_W = 16;

  localparam int KEY_W = 256;
  localparam int SALT_W = 96;
  localparam int SEQ_W = 64;
  localparam int BLK_W = 128;

  localparam int GHASH_LANES = 2;
  localparam int HPOW_W = $clog2(GHASH_LANES + 1);

  localparam int ZEROIZE_CYCLES = 16;
  localparam int QUEUE_DEPTH = 8;
  localparam int CPL_DEPTH = 16;

  localparam int AXIL_ADDR_W = 12;
  localparam int AXIL_DATA_W = 32;

  localparam int RAW_RD_LAT = 2;
  localparam int OBUF_RD_LAT = 2;

  // Fixed latencies shared between units, each set by the unit that produces it
  localparam int LZ4C_DRAIN = 15;  // last seal_in beat to lz4c_pack_end_valid
  localparam int AES_LAT = 32;  // request to response, both slots
  localparam int TAG_LAT = 5;  // last hashed block out of the AES core to tag valid
  localparam int VERDICT_LAT = AES_LAT + TAG_LAT + 18;  // last open_in beat to obuf_lz4d_rel_valid

  localparam logic [7:0] RECORD_VERSION = 8'h01;

  // ==========================================================================
  // Codes
  // ==========================================================================

  typedef enum logic [3:0] {
    ERR_OK       = 4'd0,
    ERR_NO_KEY   = 4'd1,
    ERR_LOCKED   = 4'd2,
    ERR_LENGTH   = 4'd3,
    ERR_FRAMING  = 4'd4,
    ERR_HEADER   = 4'd5,
    ERR_AUTH     = 4'd6,
    ERR_FORMAT   = 4'd7,
    ERR_LZ4      = 4'd8,
    ERR_ZEROIZED = 4'd9
  } err_e;

  typedef enum logic [1:0] {
    GRAN_64   = 2'd0,
    GRAN_256  = 2'd1,
    GRAN_1024 = 2'd2,
    GRAN_4096 = 2'd3
  } gran_e;

  typedef enum logic [1:0] {
    CTX_EMPTY   = 2'd0,
    CTX_LOADING = 2'd1,
    CTX_READY   = 2'd2,
    CTX_LOCKED  = 2'd3
  } ctx_state_e;

  typedef enum logic {
    OP_SEAL = 1'b0,
    OP_OPEN = 1'b1
  } op_e;

  typedef enum logic {
    KEY_128 = 1'b0,
    KEY_256 = 1'b1
  } key_size_e;

  typedef enum logic [7:0] {
    FLAG_RAW = 8'h00,
    FLAG_LZ4 = 8'h01
  } body_flag_e;

  // ==========================================================================
  // External transfers
  // ==========================================================================

  typedef struct packed {
    op_e                  op;
    logic [JOB_CTX_W-1:0] ctx;
    logic [JOB_TAG_W-1:0] tag;
    logic [JOB_LEN_W-1:0] len;
    gran_e                gran;
  } job_req_t;

  // Byte 0 of the key and salt sits in bits [7:0]. A 128-bit key uses key[127:0].
  typedef struct packed {
    logic [CTX_W-1:0]  ctx;
    key_size_e         size;
    logic              open_only;
    logic [KEY_W-1:0]  key;
    logic [SALT_W-1:0] salt;
    logic [SEQ_W-1:0]  seq;
  } key_load_t;

  // ==========================================================================
  // Dispatch
  // ==========================================================================

  // A dispatched job with err != ERR_OK drains its packet and ends with that code.
  typedef struct packed {
    logic [CTX_W-1:0]     ctx;
    logic [JOB_TAG_W-1:0] tag;
    logic [REC_LEN_W-1:0] len;
    gran_e                gran;
    logic [SEQ_W-1:0]     seq;
    logic [SALT_W-1:0]    iv;
    err_e                 err;
  } seal_job_t;

  typedef struct packed {
    logic [CTX_W-1:0]     ctx;
    logic [JOB_TAG_W-1:0] tag;
    logic [JOB_LEN_W-1:0] sealed_len;
    logic [SALT_W-1:0]    salt;
    err_e                 err;
  } open_job_t;

  typedef struct packed {
    op_e                  op;
    logic [CTX_W-1:0]     ctx;
    logic [JOB_TAG_W-1:0] tag;
    err_e                 err;
    logic [JOB_LEN_W-1:0] len;
  } cpl_t;

  // ==========================================================================
  // Compressor to packer
  // ==========================================================================

  // match_len is zero on the final sequence of a record, which has last set.
  typedef struct packed {
    logic [REC_LEN_W-1:0] lit_len;
    logic [REC_LEN_W-1:0] match_len;
    logic [15:0]          offset;
    logic                 last;
  } lz4_seq_t;

  // Sent once per record when its input packet has been taken.
  typedef struct packed {
    seal_job_t            job;
    logic                 hist_buf;
    logic                 compressed;
    logic [REC_LEN_W-1:0] lz4_len;
    logic                 has_seqs;
  } seal_rec_t;

  // ==========================================================================
  // Shared cipher blocks
  // ==========================================================================

  // Sideband that rides with every block through the AES core.
  //   pass : data leaves unchanged
  //   mask : dout ^ din of this block is E(K, J0), the record's tag mask
  //   hpow : GHASH power index for this block, 0 when not hashed
  //   last : last hashed block of the record, finishes the tag
  typedef struct packed {
    logic [CTX_W-1:0]  ctx;
    logic              pass;
    logic              mask;
    logic [HPOW_W-1:0] hpow;
    logic              last;
  } blk_side_t;

  typedef struct packed {
    blk_side_t        side;
    logic [BLK_W-1:0] ctr;
    logic [BLK_W-1:0] data;
  } aes_req_t;

  // dout is data ^ E(K, ctr), or data for a pass block; din is the data handed in.
  // A block whose context was zeroized in flight leaves with kill set and zero data.
  typedef struct packed {
    blk_side_t        side;
    logic             kill;
    logic [BLK_W-1:0] dout;
    logic [BLK_W-1:0] din;
  } aes_rsp_t;

  typedef struct packed {
    logic [CTX_W-1:0] ctx;
    key_size_e        size;
    logic [KEY_W-1:0] key;
  } aes_key_t;

  typedef struct packed {
    logic [CTX_W-1:0] ctx;
    logic [BLK_W-1:0] h;
  } ghash_h_t;

  typedef struct packed {
    logic             kill;
    logic [BLK_W-1:0] tag;
  } tag_t;

  // ==========================================================================
  // Open buffer to decompressor
  // ==========================================================================

  typedef struct packed {
    logic [CTX_W-1:0]     ctx;
    logic [JOB_TAG_W-1:0] tag;
    err_e                 err;
    logic                 buf_sel;
    logic [15:0]          inner_len;
    logic [7:0]           flag;
    logic [BKT_LEN_W-1:0] payload_len;
  } open_rel_t;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  function automatic logic [12:0] gran_bytes(gran_e g);
    case (g)
      GRAN_64:   return 13'd64;
      GRAN_256:  return 13'd256;
      GRAN_1024: return 13'd1024;
      default:   return 13'd4096;
    endcase
  endfunction

  function automatic gran_e gran_max(gran_e a, gran_e b);
    return (a > b) ? a : b;
  endfunction

  // Round n up to the granule by masking, no divider
  function automatic logic [BKT_LEN_W-1:0] bucket_of(logic [BKT_LEN_W-1:0] n, gran_e g);
    logic [BKT_LEN_W-1:0] mask;
    mask = BKT_LEN_W'(gran_bytes(g) - 13'd1);
    return (n + mask) & ~mask;
  endfunction

  // inc32 of GCM on a block stored byte 0 in bits [7:0]: bytes 12..15 hold a big-endian count
  function automatic logic [BLK_W-1:0] gcm_inc32(logic [BLK_W-1:0] b, logic [31:0] step);
    logic [31:0] cnt;
    cnt = {b[103:96], b[111:104], b[119:112], b[127:120]} + step;
    return {cnt[7:0], cnt[15:8], cnt[23:16], cnt[31:24], b[95:0]};
  endfunction

  // J0 for a 96-bit IV
  function automatic logic [BLK_W-1:0] gcm_j0(logic [SALT_W-1:0] iv);
    return {8'h01, 8'h00, 8'h00, 8'h00, iv};
  endfunction

  // IV: salt XOR (32 zero bits, then the sequence number big-endian)
  function automatic logic [SALT_W-1:0] gcm_iv(logic [SALT_W-1:0] salt, logic [SEQ_W-1:0] seq);
    logic [SALT_W-1:0] s;
    s = '0;
    for (int i = 0; i < 8; i++) begin
      s[8*(4+i)+:8] = seq[8*(7-i)+:8];
    end
    return salt ^ s;
  endfunction

endpackage
