# ============================================================================
# job_conservation.sby : job conservation in the control unit
# ============================================================================

# The proof runs at the minimum build (NUM_CTX 4) and also checks that a
# zeroized job never leaves with OK. The prove task is k-induction of depth 4
# and holds for every depth. Nothing is abstracted. The checker module is not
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
read_slang -D ADE_NUM_CTX=4 -D ADE_MAX_REC_BYTES=1024 -D ADE_HASH_LOG=10 -F rtl/common/common.f -F rtl/common/macros/macros.f -F rtl/ctl/ctl.f ade_ctl_fv_order.sv ade_ctl_fv.sv --top ade_ctl_fv
prep -top ade_ctl_fv

[files]
rtl/common ../../rtl/common
rtl/ctl ../../rtl/ctl
ade_ctl_fv_order.sv
ade_ctl_fv.sv
