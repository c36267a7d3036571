// ============================================================================
// copy.f : DEFLATE copy unit
// ============================================================================

ade_dfl_copy.sv
