// ============================================================================
// xts_chk.f : memory-encryption XTS unit checkers
// ============================================================================

ade_mec_xts_stage_chk.sv
ade_mec_xts_chk.sv
