// ============================================================================
// top_chk.f : memory-encryption controller top-level checkers
// ============================================================================

ade_mec_top_chk.sv
