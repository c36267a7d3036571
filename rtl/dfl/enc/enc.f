// ============================================================================
// enc.f : DEFLATE enc unit
// ============================================================================

ade_dfl_enc_pkg.sv
ade_dfl_enc_gen.sv
ade_dfl_enc_sym.sv
ade_dfl_enc_pack.sv
ade_dfl_enc.sv
