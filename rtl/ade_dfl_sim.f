// ============================================================================
// ade_dfl_sim.f : DEFLATE engine with macro models and checkers
// ============================================================================

-F ade_dfl.f
-F common/macros/macros.f
-F common/common_chk.f
-F dfl/ctl/ctl_chk.f
-F dfl/match/match_chk.f
-F dfl/blk/blk_chk.f
-F dfl/tree/tree_chk.f
-F dfl/enc/enc_chk.f
-F dfl/dec/dec_chk.f
-F dfl/copy/copy_chk.f
-F dfl/top/top_chk.f
