# ============================================================================
# job_conservation.sby : job conservation in the DEFLATE control unit
# ============================================================================

# The proof runs at the minimum build with the package's queue depths (eight
# queued jobs and four started jobs per direction, 16 completions). Each unit
# of a direction may report a job it was given at any time after its start,
# and every other input is free. The prove task is k-induction of depth 4 and
# holds for every depth. Nothing is abstracted. The checker module is not
# read, because the proof takes immediate assertions only.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 24
vcd_sim on

[engines]
smtbmc bitwuzla

[script]
read_slang -D ADE_DFL_HASH_LOG=10 -D ADE_DFL_BLOCK_LOG=12 -D ADE_DFL_DEF_WINDOW_LOG=12 -D ADE_DFL_INF_WINDOW_LOG=12 -F rtl/common/common.f -F rtl/dfl/base/base.f -F rtl/dfl/ctl/ctl.f ade_dfl_ctl_fv_dir.sv ade_dfl_ctl_fv.sv --top ade_dfl_ctl_fv
prep -top ade_dfl_ctl_fv

[files]
rtl/common ../../rtl/common
rtl/dfl/base ../../rtl/dfl/base
rtl/dfl/ctl ../../rtl/dfl/ctl
ade_dfl_ctl_fv_dir.sv
ade_dfl_ctl_fv.sv
