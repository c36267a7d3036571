// ============================================================================
// host_chk.f : host port checkers
// ============================================================================

ade_mec_host_chk.sv
