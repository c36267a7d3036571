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
# happen (a record of two beats). Two back-to-back records of 128 bytes need
# about 90 steps, and a run of 31 steps had not finished after 8 minutes.
#
# full: records of 128 bytes at granule 64, beats back to back, any
# sequences. Bounded at 43 steps, which ends on the first staging read of
# the first record.
#
# reach and reach_full: a staging read is covered in the last step of each
# bounded run, with fixed records and sequences, so the read assertion is not
# vacuous there. Only that last step is searched.

[tasks]
bmc
full
reach
reach_full

[options]
bmc: mode bmc
bmc: depth 29
full: mode bmc
full: depth 43
reach: mode cover
reach: depth 29
reach: skip 28
reach_full: mode cover
reach_full: depth 43
reach_full: skip 42

[engines]
bmc: abc bmc3
full: abc bmc3
reach: btor btormc
reach_full: btor btormc

[script]
bmc: read_slang -D ADE_NUM_CTX=4 -D ADE_MAX_REC_BYTES=128 -D ADE_HASH_LOG=10 -F rtl/common/common.f -F rtl/common/macros/macros.f -F rtl/pack/pack.f ade_pack_formal.sv --top ade_pack_formal
full: read_slang -D ADE_NUM_CTX=4 -D ADE_MAX_REC_BYTES=128 -D ADE_HASH_LOG=10 -F rtl/common/common.f -F rtl/common/macros/macros.f -F rtl/pack/pack.f ade_pack_formal.sv --top ade_pack_formal -G FULL_SIZE=1
reach: read_slang -D ADE_NUM_CTX=4 -D ADE_MAX_REC_BYTES=128 -D ADE_HASH_LOG=10 -F rtl/common/common.f -F rtl/common/macros/macros.f -F rtl/pack/pack.f ade_pack_formal.sv --top ade_pack_formal -G REACH=1
reach_full: read_slang -D ADE_NUM_CTX=4 -D ADE_MAX_REC_BYTES=128 -D ADE_HASH_LOG=10 -F rtl/common/common.f -F rtl/common/macros/macros.f -F rtl/pack/pack.f ade_pack_formal.sv --top ade_pack_formal -G FULL_SIZE=1 -G REACH=1
prep -top ade_pack_formal

[files]
rtl/common ../../rtl/common
rtl/pack ../../rtl/pack
ade_pack_formal.sv
