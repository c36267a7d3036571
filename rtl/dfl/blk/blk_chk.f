// ============================================================================
// blk_chk.f : DEFLATE blk unit checkers
// ============================================================================

