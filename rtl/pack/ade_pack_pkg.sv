// ============================================================================
// ade_pack_pkg.sv : packer types and schedule constants
// ============================================================================

package ade_pack_pkg;

  import ade_pkg::*;

  // ==========================================================================
  // Sizes
  // ==========================================================================

  // End of compression to the J0 request, before rounding up to a seal slot.
  // Five is the floor set by the request pipeline, and it is enough because
  // the last sequence of a record is on offer when its compression ends.
  localparam int OUT_OFFSET = 5;

  // Decision to AES request: raw read, staging read, block formation
  localparam int REQ_LAT = 4;

  localparam int STAGE_DEPTH = MAX_REC_BYTES / 16;
  localparam int STAGE_AW = $clog2(STAGE_DEPTH);
  localparam int WORD_W = BKT_BLK_W;

  // Sequences are held locally so that two can be formed per cycle while a
  // long literal run of the previous record still occupies the former.
  localparam int SEQ_BANK_DEPTH = MAX_REC_BYTES / 32 + 16;

  localparam int EXT_W = $clog2(MAX_REC_BYTES / 255 + 2);
  localparam int TAIL_W = EXT_W + 1;
  localparam int REC_SLOTS = 4;
  localparam int REC_ID_W = 2;
  localparam int WAIT_W = $clog2(OUT_OFFSET + 1);
  localparam int FREE_W = 16;

  // Every block between a decision and its output FIFO write holds a
  // reserved entry, so the FIFO covers one block per seal slot of that span.
  localparam int OUT_SPAN = REQ_LAT + AES_LAT + TAG_LAT;
  localparam int OUT_DEPTH = 2 ** $clog2(OUT_SPAN / 2 + 4);
  localparam int OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int DESC_DEPTH = 2 ** $clog2(OUT_SPAN / 2 + 4);

  // ==========================================================================
  // Sequence former
  // ==========================================================================

  // A sequence with its LZ4 byte counts. lit_ext and match_ext count the
  // length-extension bytes including the final remainder byte.
  typedef struct packed {
    logic [REC_LEN_W-1:0] lit_len;
    logic [15:0]          offset;
    logic                 last;
    logic [7:0]           token;
    logic [EXT_W-1:0]     lit_ext;
    logic [7:0]           lit_rem;
    logic [EXT_W-1:0]     match_ext;
    logic [7:0]           match_rem;
    logic [TAIL_W-1:0]    tail_len;
    logic                 pairable;
    logic [4:0]           pair_bytes;
  } seq_dec_t;

  typedef struct packed {
    logic                buf_sel;
    logic [REC_ID_W-1:0] rec;
  } form_rec_t;

  // ==========================================================================
  // Record table
  // ==========================================================================

  typedef struct packed {
    seal_job_t            job;
    logic                 hist_buf;
    logic                 has_seqs;
    logic                 stage_buf;
    logic                 ended;
    logic                 compressed;
    logic [REC_LEN_W-1:0] lz4_len;
    logic                 killed;
  } rec_t;

  // ==========================================================================
  // Schedule items
  // ==========================================================================

  typedef enum logic [2:0] {
    ITEM_J0   = 3'd0,
    ITEM_HDR  = 3'd1,
    ITEM_BODY = 3'd2,
    ITEM_LEN  = 3'd3,
    ITEM_MARK = 3'd4
  } item_kind_e;

  typedef struct packed {
    item_kind_e           kind;
    logic [CTX_W-1:0]     ctx;
    logic [SALT_W-1:0]    iv;
    logic [BLK_W-1:0]     data;
    logic [WORD_W-1:0]    word;
    logic                 src_raw;
    logic                 src_stage;
    logic                 hist_buf;
    logic                 stage_buf;
    logic [4:0]           nbytes;
    logic [REC_LEN_W-1:0] len;
    logic                 compressed;
    logic [HPOW_W-1:0]    hpow;
    logic [REC_ID_W-1:0]  rec;
  } item_t;

  // Record as seen by the output writer
  typedef struct packed {
    logic [CTX_W-1:0]     ctx;
    logic [JOB_TAG_W-1:0] tag;
    err_e                 err;
    logic [JOB_LEN_W-1:0] sealed_len;
  } desc_t;

  typedef enum logic [1:0] {
    OUT_DATA = 2'd0,
    OUT_TAG  = 2'd1,
    OUT_ERR  = 2'd2
  } out_kind_e;

  typedef struct packed {
    out_kind_e        kind;
    cpl_t             cpl;
    logic [BLK_W-1:0] data;
  } out_entry_t;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  // Seal_in beats of a packet of n bytes, at least one
  function automatic logic [REC_LEN_W-1:0] beats_of(logic [REC_LEN_W-1:0] n);
    logic [REC_LEN_W:0] sum;
    sum = {1'b0, n} + (REC_LEN_W + 1)'(7);
    return (n == '0) ? REC_LEN_W'(1) : REC_LEN_W'(sum >> 3);
  endfunction

  // Length-extension bytes of an LZ4 count field, with its last byte. The
  // quotient by 255 uses (x + (x >> 8) + 1) >> 8, exact below 65,535.
  function automatic logic [EXT_W+7:0] ext_of(logic [REC_LEN_W-1:0] n);
    logic [REC_LEN_W-1:0] x;
    logic [REC_LEN_W+1:0] quot;
    logic [          7:0] rem;
    if (n < REC_LEN_W'(15)) begin
      return '0;
    end
    x    = n - REC_LEN_W'(15);
    quot = ({2'b00, x} + (REC_LEN_W + 2)'(x >> 8) + (REC_LEN_W + 2)'(1)) >> 8;
    rem  = x[7:0] + quot[7:0];
    return {EXT_W'(quot + (REC_LEN_W + 2)'(1)), rem};
  endfunction

  function automatic seq_dec_t seq_decode(lz4_seq_t seq);
    seq_dec_t                 dec;
    logic     [    EXT_W+7:0] lit_field;
    logic     [    EXT_W+7:0] match_field;
    logic     [REC_LEN_W-1:0] match_extra;
    logic     [REC_LEN_W+1:0] total;
    logic     [          3:0] lit_nib;
    logic     [          3:0] match_nib;

    match_extra = seq.last ? '0 : seq.match_len - REC_LEN_W'(4);
    lit_field = ext_of(seq.lit_len);
    match_field = ext_of(match_extra);
    lit_nib = (seq.lit_len >= REC_LEN_W'(15)) ? 4'hF : seq.lit_len[3:0];
    match_nib = (match_extra >= REC_LEN_W'(15)) ? 4'hF : match_extra[3:0];

    dec.lit_len = seq.lit_len;
    dec.offset = seq.offset;
    dec.last = seq.last;
    dec.token = {lit_nib, match_nib};
    dec.lit_ext = lit_field[EXT_W+7:8];
    dec.lit_rem = lit_field[7:0];
    dec.match_ext = seq.last ? '0 : match_field[EXT_W+7:8];
    dec.match_rem = match_field[7:0];
    dec.tail_len = seq.last ? '0 : TAIL_W'(dec.match_ext) + TAIL_W'(2);

    total = (REC_LEN_W + 2)'(1) + (REC_LEN_W + 2)'(seq.lit_len) + (REC_LEN_W + 2)'(dec.tail_len);
    dec.pairable = (dec.lit_ext == '0) && (total <= (REC_LEN_W + 2)'(16));
    dec.pair_bytes = total[4:0];
    return dec;
  endfunction

endpackage
