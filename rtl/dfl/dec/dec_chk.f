// ============================================================================
// dec_chk.f : DEFLATE dec unit checkers
// ============================================================================

ade_dfl_dec_budget.sv
ade_dfl_dec_build_track.sv
ade_dfl_dec_seq_track.sv
ade_dfl_dec_build_chk.sv
ade_dfl_dec_loop_chk.sv
ade_dfl_dec_seq_chk.sv
ade_dfl_dec_chk.sv
