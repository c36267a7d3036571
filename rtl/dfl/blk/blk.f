// ============================================================================
// blk.f : DEFLATE blk unit
// ============================================================================

ade_dfl_blk_count.sv
ade_dfl_blk.sv
