// ============================================================================
// tree.f : DEFLATE tree unit
// ============================================================================

ade_dfl_tree_pkg.sv
ade_dfl_tree_build.sv
ade_dfl_tree_rle.sv
ade_dfl_tree_clen.sv
ade_dfl_tree_seq.sv
ade_dfl_tree_scan.sv
ade_dfl_tree_walk.sv
ade_dfl_tree_write.sv
ade_dfl_tree.sv
