// ============================================================================
// ade_dfl_enc_pkg.sv : DEFLATE encoder operations and bit chunks
// ============================================================================

package ade_dfl_enc_pkg;

  import ade_dfl_pkg::*;

  localparam int CHUNK_W = 128;
  localparam int CHUNK_LEN_W = 8;

  typedef enum logic [2:0] {
    OP_NOP   = 3'd0,
    OP_BITS  = 3'd1,
    OP_HDR   = 3'd2,
    OP_SEQ   = 3'd3,
    OP_EOB   = 3'd4,
    OP_WORD  = 3'd5,
    OP_END   = 3'd6,
    OP_ABORT = 3'd7
  } op_kind_e;

  // One encoder cycle of work. A SEQ op holds up to four literals and at most
  // one match piece. Its literals come from a 16-byte window of the last
  // word read and the words popped with the op, up to two.
  typedef struct packed {
    op_kind_e              kind;
    logic                  set;
    logic                  set_free;
    logic [1:0]            new_words;
    logic [3:0]            lit_index;
    logic [2:0]            lit_count;
    logic                  piece;
    logic [8:0]            piece_len;
    logic [DIST_W-1:0]     distance;
    logic [31:0]           bits;
    logic [5:0]            bits_len;
    logic                  align;
    logic [HDR_ADDR_W-1:0] hdr_addr;
    logic [3:0]            word_bytes;
  } enc_op_t;

  // Bits for the packer, LSB first, optionally after padding to a byte. A
  // flush chunk ends the packet after padding. A fail chunk drops the
  // partial byte and ends the packet with the error beat.
  typedef struct packed {
    logic [CHUNK_W-1:0]     data;
    logic [CHUNK_LEN_W-1:0] len;
    logic                   align;
    logic                   flush;
    logic                   fail;
  } chunk_t;

endpackage
