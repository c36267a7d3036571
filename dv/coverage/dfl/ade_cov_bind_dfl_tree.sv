// ============================================================================
// ade_cov_bind_dfl_tree.sv : coverage hooks in the tree builder
// ============================================================================

bind ade_dfl_tree_seq ade_dfl_tree_cover #(.SIZE_W(SIZE_W)) u_cover (
    .choose(state_q == S_CHOOSE),
    .*
);

// The builder phases are a type local to the builder, so they are passed as bits
bind ade_dfl_tree_build ade_dfl_build_cover #(.NUM_W(NUM_W)) u_cover (
    .phase_q(3'(phase_q)),
    .*
);
