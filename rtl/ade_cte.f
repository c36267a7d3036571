// ============================================================================
// ade_cte.f : synthesizable design
// ============================================================================

-F common/common.f
-F ctl/ctl.f
-F lz4c/lz4c.f
-F pack/pack.f
-F aes/aes.f
-F ghash/ghash.f
-F obuf/obuf.f
-F lz4d/lz4d.f
-F top/top.f
