// ============================================================================
// copy_chk.f : DEFLATE copy unit checkers
// ============================================================================

ade_dfl_copy_chk.sv
