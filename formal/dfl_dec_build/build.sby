# ============================================================================
# build.sby : decoder table build cycles
# ============================================================================

# The litlen and dist tasks take one table builder alone, with its control
# free within its rules. A fill starts only after the codes pass and with no
# fill running, and no length is loaded or written and no codes pass started
# during a fill. The control task takes the decode control and the
# code-length stage, with the builders' timing that the other two tasks
# prove, and the window, loop results, input stage and token stage free but
# for a beat of 1 to 8 bytes, a window of at most 128 bits and a packet that
# stays taken until the next job. Nothing is abstracted. The checker modules
# are not read, because the proofs take immediate assertions only.
#
# Every task is k-induction of depth 2 and holds for every depth.

[tasks]
litlen
dist
control

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
litlen: read_slang -F rtl/dfl/base/base.f rtl/dfl/dec/ade_dfl_dec_pkg.sv rtl/dfl/dec/ade_dfl_dec_build.sv rtl/dfl/dec/ade_dfl_dec_build_track.sv ade_dfl_dec_build_fv.sv --top ade_dfl_dec_build_fv
dist: read_slang -G SYMS=32 -G PRIM_BITS=8 -G SEC_W=5 -F rtl/dfl/base/base.f rtl/dfl/dec/ade_dfl_dec_pkg.sv rtl/dfl/dec/ade_dfl_dec_build.sv rtl/dfl/dec/ade_dfl_dec_build_track.sv ade_dfl_dec_build_fv.sv --top ade_dfl_dec_build_fv
control: read_slang -G BUILD=1 -F rtl/dfl/base/base.f rtl/dfl/dec/ade_dfl_dec_pkg.sv rtl/dfl/dec/ade_dfl_dec_lens.sv rtl/dfl/dec/ade_dfl_dec_seq.sv rtl/dfl/dec/ade_dfl_dec_build_track.sv rtl/dfl/dec/ade_dfl_dec_seq_track.sv ade_dfl_dec_seq_fv.sv --top ade_dfl_dec_seq_fv
litlen: prep -top ade_dfl_dec_build_fv
dist: prep -top ade_dfl_dec_build_fv
control: prep -top ade_dfl_dec_seq_fv

[files]
rtl/dfl/base ../../rtl/dfl/base
rtl/dfl/dec ../../rtl/dfl/dec
ade_dfl_dec_build_fv.sv
../dfl_dec_hdr/ade_dfl_dec_seq_fv.sv
