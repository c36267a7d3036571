// ============================================================================
// copy.f : DEFLATE copy unit
// ============================================================================

ade_dfl_copy_lane.sv
ade_dfl_copy_out.sv
ade_dfl_copy.sv
