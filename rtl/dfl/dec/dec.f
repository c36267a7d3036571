// ============================================================================
// dec.f : DEFLATE dec unit
// ============================================================================

ade_dfl_dec_pkg.sv
ade_dfl_dec_in.sv
ade_dfl_dec_loop.sv
ade_dfl_dec_build.sv
ade_dfl_dec_tok.sv
ade_dfl_dec_lens.sv
ade_dfl_dec_seq.sv
ade_dfl_dec.sv
