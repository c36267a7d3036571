// ============================================================================
// build_mec_min.f : memory-encryption controller minimum build
// ============================================================================

+define+ADE_MEC_MAX_LINES_LOG=12
+define+ADE_MEC_REQ_DEPTH=8
+define+ADE_MEC_META_ENTRIES=16
+define+ADE_MEC_WALKS=2
