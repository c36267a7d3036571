# ============================================================================
# copy.sby : copy engine output limit and history reads
# ============================================================================

# The copy engine alone, at the minimum build but for a 64-byte window
# (INF_WINDOW_LOG 6, eight history words), so that a short run wraps the
# history. Tokens are free within the decoder's rules: every job is START,
# literals and matches, then END, literal runs of 1 to 8 bytes and matches
# of 3 to 258. Distances (16 bits), job_out_max (24 bits) and the output
# ready are free. Nothing is abstracted. The checker module is not read,
# because the proof takes immediate assertions only.
#
# The limit holds each packet's bytes to the job_out_max of the START that
# opened it, taken as that START leaves the token queue. A history read is
# a bank read of a chunk with bytes, or a lane reading the recent-byte ring.
# Each must start at or after the job's first byte, find every byte it uses
# already written and not yet overwritten, and address exactly those bytes.
#
# The stop to the decoder must be high only while the failing job's END has
# not been taken from the decoder, so that it never ends a later job.
#
# The prove task is k-induction of depth 1 and holds for every depth. The
# helper assertions tie the bookkeeping to the token queue, the chunk, lane
# and beat stages and the output queue. The cover task reaches a ring read
# at a distance below 8 (step 6), a bank read and a packet that ends exactly
# at job_out_max (step 9), a bank read after the history has wrapped
# (step 15), and a stop held off behind a queued END (step 4).

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 24

[engines]
smtbmc bitwuzla

[script]
prove: read_slang -D ADE_DFL_HASH_LOG=10 -D ADE_DFL_BLOCK_LOG=12 -D ADE_DFL_DEF_WINDOW_LOG=12 -D ADE_DFL_INF_WINDOW_LOG=6 -F rtl/common/common.f -F rtl/dfl/base/base.f -F rtl/dfl/copy/copy.f rtl/dfl/copy/ade_dfl_copy_track.sv ade_dfl_copy_fv.sv --top ade_dfl_copy_fv
cover: read_slang -G REACH=1 -D ADE_DFL_HASH_LOG=10 -D ADE_DFL_BLOCK_LOG=12 -D ADE_DFL_DEF_WINDOW_LOG=12 -D ADE_DFL_INF_WINDOW_LOG=6 -F rtl/common/common.f -F rtl/dfl/base/base.f -F rtl/dfl/copy/copy.f rtl/dfl/copy/ade_dfl_copy_track.sv ade_dfl_copy_fv.sv --top ade_dfl_copy_fv
prep -top ade_dfl_copy_fv

[files]
rtl/common ../../rtl/common
rtl/dfl/base ../../rtl/dfl/base
rtl/dfl/copy ../../rtl/dfl/copy
ade_dfl_copy_fv.sv
