// ============================================================================
// tree_chk.f : memory-encryption tree unit checkers
// ============================================================================

ade_mec_tree_chk.sv
