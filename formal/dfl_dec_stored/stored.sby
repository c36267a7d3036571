# ============================================================================
# stored.sby : decoder stored-block copy
# ============================================================================

# The decode control and the code-length stage, as in formal/dfl_dec_hdr,
# with the stored-block properties. Nothing is abstracted. The checker module
# is not read, because the proof takes immediate assertions only.
#
# The prove task is k-induction of depth 2 and holds for every depth.

[tasks]
prove

[options]
prove: mode prove
prove: depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -G STORED=1 -F rtl/dfl/base/base.f rtl/dfl/dec/ade_dfl_dec_pkg.sv rtl/dfl/dec/ade_dfl_dec_lens.sv rtl/dfl/dec/ade_dfl_dec_seq.sv rtl/dfl/dec/ade_dfl_dec_build_track.sv rtl/dfl/dec/ade_dfl_dec_seq_track.sv ade_dfl_dec_seq_fv.sv --top ade_dfl_dec_seq_fv
prep -top ade_dfl_dec_seq_fv

[files]
rtl/dfl/base ../../rtl/dfl/base
rtl/dfl/dec ../../rtl/dfl/dec
../dfl_dec_hdr/ade_dfl_dec_seq_fv.sv
