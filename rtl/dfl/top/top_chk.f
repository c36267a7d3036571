// ============================================================================
// top_chk.f : DEFLATE engine top level checkers
// ============================================================================

ade_dfl_top_chk.sv
