// ============================================================================
// common_chk.f : assertions for the shared wrappers
// ============================================================================

ade_common_chk.sv
ade_latch_chk.sv
ade_axil_port_chk.sv
ade_cplq_chk.sv
