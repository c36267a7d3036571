// ============================================================================
// host.f : memory-encryption controller host port
// ============================================================================

ade_mec_host_evq.sv
ade_mec_host.sv
