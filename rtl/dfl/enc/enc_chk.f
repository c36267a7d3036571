// ============================================================================
// enc_chk.f : DEFLATE enc unit checkers
// ============================================================================

