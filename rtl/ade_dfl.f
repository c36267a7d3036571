// ============================================================================
// ade_dfl.f : synthesizable DEFLATE engine
// ============================================================================

-F common/common.f
-F dfl/base/base.f
-F dfl/ctl/ctl.f
-F dfl/match/match.f
-F dfl/blk/blk.f
-F dfl/tree/tree.f
-F dfl/enc/enc.f
-F dfl/dec/dec.f
-F dfl/copy/copy.f
-F dfl/top/top.f
