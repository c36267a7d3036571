// ============================================================================
// ctl.f : DEFLATE ctl unit
// ============================================================================

ade_dfl_ctl.sv
