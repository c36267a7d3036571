// ============================================================================
// base.f : DEFLATE engine package and shared pieces
// ============================================================================

ade_dfl_pkg.sv
ade_dfl_crc.sv
