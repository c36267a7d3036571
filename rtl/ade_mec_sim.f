// ============================================================================
// ade_mec_sim.f : memory-encryption controller with macro models and checkers
// ============================================================================

-F ade_mec.f
-F common/macros/macros.f
-F common/common_chk.f
-F mec/ctl/ctl_chk.f
-F mec/host/host_chk.f
-F mec/req/req_chk.f
-F mec/xts/xts_chk.f
-F mec/mac/mac_chk.f
-F mec/tree/tree_chk.f
-F mec/mem/mem_chk.f
-F mec/top/top_chk.f
