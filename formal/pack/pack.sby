# ============================================================================
# pack.sby : packer progress bound at the formal size
# ============================================================================

# Runs at MAX_REC_BYTES 128, the smallest size at which the packer
# elaborates (its length-extension split needs REC_LEN_W of 8 or more).
#
# The bound: staging word w of a record is written no later than cycle
# J0 + 2w + 5, where J0 is the record's J0 decision, at least one cycle after
# its end pulse (one or two when the schedule is idle). With seal_out ready
# the output phase reads word w at J0 + 2w + 6, so the assertion that every
# staging read finds its word written for the same record is the bound.
# The sequence banks never refuse a sequence, so the compressor's queue
# holds no more than the entry on offer, and a literal pop never passes the
# literals on offer.
#
# bmc: any mix of record lengths, granules, errors and input gaps. Bounded at
# 29 steps from reset, which ends on the first cycle a staging read can
# happen (a record of two beats). A run of 31 steps had not finished after 8
# minutes. Induction did not close. In a trial with the former's write
# pointer, leftover count and chunk length and the schedule's word indices
# bounded by helper assertions, the induction step (depth 4) still fails
# from a full sequence bank, which no reachable state has. Closing it needs
# a bound on the formation work held in the banks, which is not written.
#
# full: records of 128 bytes at granule 64, beats back to back, any
# sequences. Bounded at 43 steps, which ends on the first staging read of
# the first record.
#
# pattern: records of 128 bytes at granule 64, beats back to back, no
# errors, and every sequence four literals and a 4-byte match, sent as soon
# as the compressor model allows. Every input is fixed. Each record packs to
# 114 bytes in eight staging words. The second record starts as soon as it
# is admitted (step 35), its J0 decision is at step 67 and its last staging
# read at step 87, so 95 steps cover two back-to-back records of the largest
# size. An assertion checks that this last read happens by step 87, and it
# fails when set to step 86. With the push times left free, the run finished
# 44 steps in under a minute and no further step in the next 6 minutes.
#
# reach and reach_full: a staging read is covered in the last step of each
# bounded run, with fixed records and sequences, so the read assertion is not
# vacuous there. Only that last step is searched. The pattern run has fixed
# inputs, so the assertion on its last read stands in for a cover.

[tasks]
bmc
full
pattern
reach
reach_full

[options]
bmc: mode bmc
bmc: depth 29
full: mode bmc
full: depth 43
pattern: mode bmc
pattern: depth 95
reach: mode cover
reach: depth 29
reach: skip 28
reach_full: mode cover
reach_full: depth 43
reach_full: skip 42

[engines]
bmc: abc bmc3
full: abc bmc3
pattern: abc bmc3
reach: btor btormc
reach_full: btor btormc

[script]
bmc: read_slang -D ADE_NUM_CTX=4 -D ADE_MAX_REC_BYTES=128 -D ADE_HASH_LOG=10 -F rtl/common/common.f -F rtl/common/macros/macros.f -F rtl/pack/pack.f ade_pack_formal.sv --top ade_pack_formal
full: read_slang -D ADE_NUM_CTX=4 -D ADE_MAX_REC_BYTES=128 -D ADE_HASH_LOG=10 -F rtl/common/common.f -F rtl/common/macros/macros.f -F rtl/pack/pack.f ade_pack_formal.sv --top ade_pack_formal -G FULL_SIZE=1
pattern: read_slang -D ADE_NUM_CTX=4 -D ADE_MAX_REC_BYTES=128 -D ADE_HASH_LOG=10 -F rtl/common/common.f -F rtl/common/macros/macros.f -F rtl/pack/pack.f ade_pack_formal.sv --top ade_pack_formal -G PATTERN=1
reach: read_slang -D ADE_NUM_CTX=4 -D ADE_MAX_REC_BYTES=128 -D ADE_HASH_LOG=10 -F rtl/common/common.f -F rtl/common/macros/macros.f -F rtl/pack/pack.f ade_pack_formal.sv --top ade_pack_formal -G REACH=1
reach_full: read_slang -D ADE_NUM_CTX=4 -D ADE_MAX_REC_BYTES=128 -D ADE_HASH_LOG=10 -F rtl/common/common.f -F rtl/common/macros/macros.f -F rtl/pack/pack.f ade_pack_formal.sv --top ade_pack_formal -G FULL_SIZE=1 -G REACH=1
prep -top ade_pack_formal

[files]
rtl/common ../../rtl/common
rtl/pack ../../rtl/pack
ade_pack_formal.sv
