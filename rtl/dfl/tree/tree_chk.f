// ============================================================================
// tree_chk.f : DEFLATE tree unit checkers
// ============================================================================

ade_dfl_tree_chk.sv
