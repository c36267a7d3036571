# ============================================================================
# read_gate.sby : decompressor reads of released buffers
# ============================================================================

# The proof runs at the minimum build (MAX_REC_BYTES 1024). The prove task
# is k-induction of depth 4 and holds for every depth. Nothing is abstracted,
# the output history included, and the open buffer side is free. The status
# task is bounded at depth 18 and checks the first beat of failed and raw
# records, with its covers reached by status_cover.

[tasks]
prove gate
cover gate
status latency
status_cover latency

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 16
status: mode bmc
status: depth 18
status_cover: mode cover
status_cover: depth 16
vcd_sim on

[engines]
smtbmc bitwuzla

[script]
gate: read_slang -D ADE_NUM_CTX=4 -D ADE_MAX_REC_BYTES=1024 -D ADE_HASH_LOG=10 -F rtl/common/common.f -F rtl/common/macros/macros.f -F rtl/lz4d/lz4d.f ade_lz4d_fv.sv --top ade_lz4d_fv
latency: read_slang -D ADE_NUM_CTX=4 -D ADE_MAX_REC_BYTES=1024 -D ADE_HASH_LOG=10 -D ADE_FV_STATUS -F rtl/common/common.f -F rtl/common/macros/macros.f -F rtl/lz4d/lz4d.f ade_lz4d_fv.sv --top ade_lz4d_fv
prep -top ade_lz4d_fv

[files]
rtl/common ../../rtl/common
rtl/lz4d ../../rtl/lz4d
ade_lz4d_fv.sv
