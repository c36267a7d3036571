// ============================================================================
// xts.f : memory-encryption XTS unit
// ============================================================================

ade_mec_xts_isbox.sv
ade_mec_xts_imix.sv
ade_mec_xts_fround.sv
ade_mec_xts_iround.sv
ade_mec_xts_keys.sv
ade_mec_xts_tweaks.sv
ade_mec_xts_fwd.sv
ade_mec_xts_inv.sv
ade_mec_xts.sv
