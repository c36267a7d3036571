// ============================================================================
// top.f : memory-encryption controller top level
// ============================================================================

ade_mec_top.sv
