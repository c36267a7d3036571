// ============================================================================
// mac_chk.f : memory-encryption MAC unit checkers
// ============================================================================

ade_mec_mac_lane_chk.sv
ade_mec_mac_chk.sv
