# ============================================================================
# pack.sby : packer progress bound at MAX_REC_BYTES 1024
# ============================================================================

# Bounded proof from reset, 33 cycles deep, which reaches the first staging
# reads of the shortest records. The compressor is free within its timing
# rules. The bound across records is checked in simulation only.

[tasks]
bmc

[options]
bmc: mode bmc
bmc: depth 33

[engines]
bmc: abc bmc3

[script]
read_slang -D ADE_NUM_CTX=4 -D ADE_MAX_REC_BYTES=1024 -D ADE_HASH_LOG=10 ade_pkg.sv fakeregfile_64x64.sv fakeregfile_32x46.sv ade_ram_1r1w.sv ade_fifo.sv ade_pack_pkg.sv ade_pack_seqbuf.sv ade_pack_form.sv ade_pack_sched.sv ade_pack_issue.sv ade_pack_out.sv ade_pack.sv ade_pack_formal.sv --top ade_pack_formal
prep -top ade_pack_formal

[files]
../../rtl/common/ade_pkg.sv
../../rtl/common/macros/fakeregfile_64x64.sv
../../rtl/common/macros/fakeregfile_32x46.sv
../../rtl/common/ade_ram_1r1w.sv
../../rtl/common/ade_fifo.sv
../../rtl/pack/ade_pack_pkg.sv
../../rtl/pack/ade_pack_seqbuf.sv
../../rtl/pack/ade_pack_form.sv
../../rtl/pack/ade_pack_sched.sv
../../rtl/pack/ade_pack_issue.sv
../../rtl/pack/ade_pack_out.sv
../../rtl/pack/ade_pack.sv
ade_pack_formal.sv
