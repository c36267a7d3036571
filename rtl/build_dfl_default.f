// ============================================================================
// build_dfl_default.f : DEFLATE engine default build parameters
// ============================================================================

+define+ADE_DFL_HASH_LOG=13
+define+ADE_DFL_BLOCK_LOG=14
+define+ADE_DFL_DEF_WINDOW_LOG=15
+define+ADE_DFL_INF_WINDOW_LOG=15
