// ============================================================================
// lint_slang.f : slang lint options and waivers
// ============================================================================

-Wextra
-Werror
--error-limit=50
// The wrappers cast to a parameter width, which is a no-op for some values.
-Wno-useless-cast
