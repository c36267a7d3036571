// ============================================================================
// ade_cov_bind_dfl.sv : coverage hooks in the DEFLATE top level
// ============================================================================

bind ade_dfl_top ade_cov_dump u_cov_dump ();
bind ade_dfl_top ade_dfl_cover u_cover (.*);

bind ade_dfl_match_emit ade_dfl_match_cover u_cover (.*);
bind ade_dfl_match_parse ade_dfl_alias_cover u_cover (.*);
bind ade_dfl_copy ade_dfl_copy_cover u_cover (.*);
