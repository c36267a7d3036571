// ============================================================================
// mem.f : memory-encryption controller memory port
// ============================================================================

ade_mec_mem.sv
