// ============================================================================
// req_chk.f : memory-encryption request unit checkers
// ============================================================================

ade_mec_req_chk.sv
