// ============================================================================
// match_chk.f : DEFLATE match unit checkers
// ============================================================================

