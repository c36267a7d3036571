// ============================================================================
// ade_cov_bind_dfl_unit.sv : coverage writers in the DEFLATE unit benches
// ============================================================================

bind tb_dfl_tree ade_cov_dump u_cov_dump ();
bind tb_dfl_dec ade_cov_dump u_cov_dump ();
