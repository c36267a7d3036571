// ============================================================================
// ade_cov_bind_top.sv : coverage hooks in the top level
// ============================================================================

bind ade_cte_top ade_cov_dump u_cov_dump ();
bind ade_cte_top ade_cte_cover u_cover (.*);

// The parser states are a type local to the parser, so they are passed as bits
bind ade_lz4d_parse ade_lz4d_cover u_cover (
    .*,
    .state_q(3'(state_q)),
    .state_d(3'(state_d))
);
