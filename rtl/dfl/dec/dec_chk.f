// ============================================================================
// dec_chk.f : DEFLATE dec unit checkers
// ============================================================================

ade_dfl_dec_budget.sv
ade_dfl_dec_chk.sv
