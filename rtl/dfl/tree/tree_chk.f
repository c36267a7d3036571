// ============================================================================
// tree_chk.f : DEFLATE tree unit checkers
// ============================================================================

ade_dfl_tree_build_chk.sv
ade_dfl_tree_rle_chk.sv
ade_dfl_tree_chk.sv
