// ============================================================================
// tree.f : memory-encryption tree unit
// ============================================================================

ade_mec_tree_pkg.sv
ade_mec_tree_tags.sv
ade_mec_tree_pipe.sv
ade_mec_tree_walk.sv
ade_mec_tree_park.sv
ade_mec_tree_wb.sv
ade_mec_tree_init.sv
ade_mec_tree.sv
