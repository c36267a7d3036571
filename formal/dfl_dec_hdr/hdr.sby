# ============================================================================
# hdr.sby : decoder header fields and code lengths
# ============================================================================

# The decode control and the code-length stage, with the builders' timing
# that formal/dfl_dec_build proves, and the window, loop results, input
# stage and token stage free but for a beat of 1 to 8 bytes, a window of at
# most 128 bits and a packet that stays taken until the next job. Nothing is
# abstracted. The checker module is not read, because the proof takes
# immediate assertions only.
#
# The prove task is k-induction of depth 2 and holds for every depth. The
# cover task reaches stored LEN and NLEN behind 7 padding bits (step 4), a
# stored beat of 8 bytes past the window (step 5), the fill of a fixed block
# (step 21), a loop restart after a repeat symbol (step 24) and a code-length
# build that takes its bound of 29 cycles (step 34).

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 35

[engines]
smtbmc bitwuzla

[script]
prove: read_slang -G HEADER=1 -F rtl/dfl/base/base.f rtl/dfl/dec/ade_dfl_dec_pkg.sv rtl/dfl/dec/ade_dfl_dec_lens.sv rtl/dfl/dec/ade_dfl_dec_seq.sv rtl/dfl/dec/ade_dfl_dec_build_track.sv rtl/dfl/dec/ade_dfl_dec_seq_track.sv ade_dfl_dec_seq_fv.sv --top ade_dfl_dec_seq_fv
cover: read_slang -G REACH=1 -F rtl/dfl/base/base.f rtl/dfl/dec/ade_dfl_dec_pkg.sv rtl/dfl/dec/ade_dfl_dec_lens.sv rtl/dfl/dec/ade_dfl_dec_seq.sv rtl/dfl/dec/ade_dfl_dec_build_track.sv rtl/dfl/dec/ade_dfl_dec_seq_track.sv ade_dfl_dec_seq_fv.sv --top ade_dfl_dec_seq_fv
prep -top ade_dfl_dec_seq_fv

[files]
rtl/dfl/base ../../rtl/dfl/base
rtl/dfl/dec ../../rtl/dfl/dec
ade_dfl_dec_seq_fv.sv
