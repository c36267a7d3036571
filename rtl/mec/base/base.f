// ============================================================================
// base.f : memory-encryption controller package
// ============================================================================

ade_mec_pkg.sv
