// ============================================================================
// ctl_chk.f : memory-encryption control unit checkers
// ============================================================================

ade_mec_ctl_chk.sv
ade_mec_ctl_init_chk.sv
