// ============================================================================
// ade_cov_bind_dfl_dec.sv : coverage hooks in the decoder
// ============================================================================

bind ade_dfl_dec_loop ade_dfl_loop_cover #(.RAW_W(SYM_BITS_MAX)) u_cover (
    .state_q   (3'(state_q)),
    .entry_kind(3'(entry.kind)),
    .res_kind  (3'(res_kind)),
    .*
);
