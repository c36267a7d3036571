// ============================================================================
// copy_chk.f : DEFLATE copy unit checkers
// ============================================================================

