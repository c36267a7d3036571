// ============================================================================
// dec.f : DEFLATE dec unit
// ============================================================================

ade_dfl_dec.sv
