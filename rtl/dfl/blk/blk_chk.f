// ============================================================================
// blk_chk.f : DEFLATE blk unit checkers
// ============================================================================

ade_dfl_blk_chk.sv
