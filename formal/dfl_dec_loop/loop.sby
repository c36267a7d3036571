# ============================================================================
# loop.sby : decoder symbol loop steps
# ============================================================================

# The symbol loop with its window and tables, at the default build. The
# decode control, the input stage, the token stage and the builders are free
# within their rules. The control consumes only held bits, only while the
# loop is idle, and starts the loop only when it is idle. A beat holds 1 to 8
# bytes, and none follows the end of the usable input. The tables have no
# reset, so the entry read by a step is assumed to keep the builders' write
# rules, which formal/dfl_dec_build proves of every written entry. Nothing is
# abstracted. The checker module is not read, because the proof takes
# immediate assertions only.
#
# The prove task is k-induction of depth 2 and holds for every depth. The
# cover task reaches a beat taken while the loop waits for bits (step 2) and
# a step out of a secondary table (step 3).

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 4

[engines]
smtbmc bitwuzla

[script]
prove: read_slang -F rtl/dfl/base/base.f rtl/dfl/dec/ade_dfl_dec_pkg.sv rtl/dfl/dec/ade_dfl_dec_loop.sv ade_dfl_dec_loop_fv.sv --top ade_dfl_dec_loop_fv
cover: read_slang -G REACH=1 -F rtl/dfl/base/base.f rtl/dfl/dec/ade_dfl_dec_pkg.sv rtl/dfl/dec/ade_dfl_dec_loop.sv ade_dfl_dec_loop_fv.sv --top ade_dfl_dec_loop_fv
prep -top ade_dfl_dec_loop_fv

[files]
rtl/dfl/base ../../rtl/dfl/base
rtl/dfl/dec ../../rtl/dfl/dec
ade_dfl_dec_loop_fv.sv
