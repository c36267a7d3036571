// ============================================================================
// match.f : DEFLATE match unit
// ============================================================================

ade_dfl_match.sv
