// ============================================================================
// tree.f : DEFLATE tree unit
// ============================================================================

ade_dfl_tree_build.sv
ade_dfl_tree_rle.sv
ade_dfl_tree_clen.sv
ade_dfl_tree.sv
