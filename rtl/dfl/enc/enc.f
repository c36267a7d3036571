// ============================================================================
// enc.f : DEFLATE enc unit
// ============================================================================

ade_dfl_enc.sv
