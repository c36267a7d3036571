# ============================================================================
# release_gate.sby : release gate of the open buffer
# ============================================================================

# The gate alone, at the minimum build. The prove task is k-induction of depth
# 3 and holds for every depth. The cover task shows that a passing release is
# reached, which takes 59 steps.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 64
vcd_sim on

[engines]
prove: smtbmc yices
cover: smtbmc bitwuzla

[script]
read_slang -D ADE_NUM_CTX=4 -D ADE_MAX_REC_BYTES=1024 -D ADE_HASH_LOG=10 ade_pkg.sv ade_obuf_gate.sv ade_obuf_gate_fv.sv --top ade_obuf_gate_fv
prep -top ade_obuf_gate_fv

[files]
../../rtl/common/ade_pkg.sv
../../rtl/obuf/ade_obuf_gate.sv
ade_obuf_gate_fv.sv
