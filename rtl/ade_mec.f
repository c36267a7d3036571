// ============================================================================
// ade_mec.f : synthesizable memory-encryption controller
// ============================================================================

-F common/common.f
-F mec/base/base.f
-F mec/ctl/ctl.f
-F mec/host/host.f
-F mec/req/req.f
-F mec/xts/xts.f
-F mec/mac/mac.f
-F mec/tree/tree.f
-F mec/mem/mem.f
-F mec/top/top.f
