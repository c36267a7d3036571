// ============================================================================
// ctl.f : memory-encryption controller control unit
// ============================================================================

ade_mec_ctl_aes.sv
ade_mec_ctl_gfmul.sv
ade_mec_ctl_init.sv
ade_mec_ctl_keys.sv
ade_mec_ctl_errs.sv
ade_mec_ctl_regs.sv
ade_mec_ctl.sv
