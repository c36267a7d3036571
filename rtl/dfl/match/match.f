// ============================================================================
// match.f : DEFLATE match unit
// ============================================================================

ade_dfl_match_pkg.sv
ade_dfl_match_in.sv
ade_dfl_match_hash.sv
ade_dfl_match_table.sv
ade_dfl_match_hist.sv
ade_dfl_match_parse.sv
ade_dfl_match_emit.sv
ade_dfl_match.sv
