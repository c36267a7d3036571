// ============================================================================
// match_chk.f : DEFLATE match unit checkers
// ============================================================================

ade_dfl_match_chk.sv
