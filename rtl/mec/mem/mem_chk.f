// ============================================================================
// mem_chk.f : memory port checkers
// ============================================================================

ade_mec_mem_chk.sv
