// ============================================================================
// enc_chk.f : DEFLATE enc unit checkers
// ============================================================================

ade_dfl_enc_chk.sv
