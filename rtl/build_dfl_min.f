// ============================================================================
// build_dfl_min.f : DEFLATE engine smallest build parameters
// ============================================================================

+define+ADE_DFL_HASH_LOG=10
+define+ADE_DFL_BLOCK_LOG=12
+define+ADE_DFL_DEF_WINDOW_LOG=12
+define+ADE_DFL_INF_WINDOW_LOG=12
