// ============================================================================
// blk.f : DEFLATE blk unit
// ============================================================================

ade_dfl_blk.sv
