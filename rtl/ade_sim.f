// ============================================================================
// ade_sim.f : design with macro models and checkers
// ============================================================================

-F ade_cte.f
-F common/macros/macros.f
-F common/common_chk.f
-F ctl/ctl_chk.f
-F lz4c/lz4c_chk.f
-F pack/pack_chk.f
-F aes/aes_chk.f
-F ghash/ghash_chk.f
-F obuf/obuf_chk.f
-F lz4d/lz4d_chk.f
