// ============================================================================
// mac.f : memory-encryption MAC unit
// ============================================================================

ade_mec_mac_lane.sv
ade_mec_mac.sv
