// ============================================================================
// ade_dfl_match_pkg.sv : matcher slot types and ring sizes
// ============================================================================

package ade_dfl_match_pkg;

  import ade_dfl_pkg::*;

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int RING_WORD_W = DEF_WINDOW_LOG - 3;
  localparam int RING_BANK_W = DEF_WINDOW_LOG - 5;
  localparam int LEFT_W = 5;
  localparam int ENTRY_W = LEN_W + 32;

  // ==========================================================================
  // Pipeline slots
  // ==========================================================================

  // Every step moves one slot down the pipeline. A window holds 8 bytes of a
  // block, an abort ends a job after a framing fault, and an empty slot is
  // the single empty block of a zero-length job.
  typedef enum logic [1:0] {
    SLOT_NONE   = 2'd0,
    SLOT_WINDOW = 2'd1,
    SLOT_ABORT  = 2'd2,
    SLOT_EMPTY  = 2'd3
  } slot_kind_e;

  // left is the block's bytes from the window start, saturated at 16.
  // blk_bytes is the block length and counts only on the block's last window.
  typedef struct packed {
    logic                   job_first;
    logic                   blk_first;
    logic                   blk_last;
    logic                   blk_final;
    logic [BLK_LEN_W-1:0]   blk_bytes;
    logic [LEN_W-1:0]       pos;
    logic [BLK_WORD_W-1:0]  word;
    logic [RING_WORD_W-1:0] ring;
    logic [LEFT_W-1:0]      left;
  } slot_t;

endpackage
