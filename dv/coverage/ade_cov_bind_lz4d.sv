// ============================================================================
// ade_cov_bind_lz4d.sv : coverage hook in the decompressor bench
// ============================================================================

bind tb_lz4d ade_cov_dump u_cov_dump ();
