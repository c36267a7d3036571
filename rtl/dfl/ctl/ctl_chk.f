// ============================================================================
// ctl_chk.f : DEFLATE ctl unit checkers
// ============================================================================

