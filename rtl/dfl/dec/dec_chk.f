// ============================================================================
// dec_chk.f : DEFLATE dec unit checkers
// ============================================================================

