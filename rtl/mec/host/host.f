// ============================================================================
// host.f : memory-encryption controller host port
// ============================================================================

ade_mec_host_events.sv
ade_mec_host.sv
