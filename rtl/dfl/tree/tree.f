// ============================================================================
// tree.f : DEFLATE tree unit
// ============================================================================

ade_dfl_tree.sv
