// ============================================================================
// build_min.f : smallest build parameters
// ============================================================================

+define+ADE_NUM_CTX=4
+define+ADE_MAX_REC_BYTES=1024
+define+ADE_HASH_LOG=10
