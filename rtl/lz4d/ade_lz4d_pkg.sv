// ============================================================================
// ade_lz4d_pkg.sv : decompressor segment and beat types
// ============================================================================

package ade_lz4d_pkg;

  import ade_pkg::*;

  // ==========================================================================
  // Segments
  // ==========================================================================

  localparam int LIT_BYTES = 16;
  localparam int POS_W = REC_LEN_W + 1;
  localparam int ACC_W = REC_LEN_W + 1;

  // Matches with a larger offset read their source ahead from the history
  localparam int NEAR_MAX = 16;

  // Release to the first open_out beat of a failed record and of a passing
  // raw record. The raw path is the first read, its return, the parser push,
  // the plan stage and the assembly stage.
  localparam int STATUS_LAT = OBUF_RD_LAT + 5;

  typedef enum logic [1:0] {
    SEG_LIT   = 2'd0,
    SEG_MATCH = 2'd1,
    SEG_END   = 2'd2
  } seg_kind_e;

  // A literal segment carries its bytes (byte 0 in [7:0]); a match carries its
  // offset. The end segment closes the record with err.
  typedef struct packed {
    seg_kind_e              kind;
    logic [REC_LEN_W-1:0]   len;
    logic [15:0]            offset;
    err_e                   err;
    logic [8*LIT_BYTES-1:0] data;
  } seg_t;

  // Source range of a far match
  typedef struct packed {
    logic [REC_LEN_W-1:0] src;
    logic [REC_LEN_W-1:0] len;
  } fetch_t;

  // ==========================================================================
  // Output beats
  // ==========================================================================

  typedef struct packed {
    logic [63:0] data;
    logic [7:0]  keep;
    logic        last;
    logic        user;
  } beat_t;

  // Lane sources of the copy engine
  typedef enum logic [2:0] {
    LANE_ZERO = 3'd0,
    LANE_ACC  = 3'd1,
    LANE_LIT  = 3'd2,
    LANE_PREV = 3'd3,
    LANE_CUR  = 3'd4
  } lane_src_e;

endpackage
