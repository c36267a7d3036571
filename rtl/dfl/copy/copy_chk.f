// ============================================================================
// copy_chk.f : DEFLATE copy unit checkers
// ============================================================================

ade_dfl_copy_track.sv
ade_dfl_copy_chk.sv
