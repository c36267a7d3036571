// ============================================================================
// tree_chk.f : DEFLATE tree unit checkers
// ============================================================================

