// ============================================================================
// build_mec_default.f : memory-encryption controller default build
// ============================================================================

+define+ADE_MEC_MAX_LINES_LOG=27
+define+ADE_MEC_REQ_DEPTH=32
+define+ADE_MEC_META_ENTRIES=64
+define+ADE_MEC_WALKS=4
