// ============================================================================
// common_chk.f : assertions for the shared wrappers
// ============================================================================

ade_common_chk.sv
