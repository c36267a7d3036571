// ============================================================================
// ctl_chk.f : DEFLATE ctl unit checkers
// ============================================================================

ade_dfl_ctl_chk.sv
