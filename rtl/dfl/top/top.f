// ============================================================================
// top.f : DEFLATE engine top level
// ============================================================================

ade_dfl_top.sv
