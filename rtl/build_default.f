// ============================================================================
// build_default.f : default build parameters
// ============================================================================

+define+ADE_NUM_CTX=64
+define+ADE_MAX_REC_BYTES=16384
+define+ADE_HASH_LOG=12
