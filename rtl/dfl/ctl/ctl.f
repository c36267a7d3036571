// ============================================================================
// ctl.f : DEFLATE ctl unit
// ============================================================================

ade_dfl_ctl_regs.sv
ade_dfl_ctl.sv
