// ============================================================================
// common.f : shared package and wrappers
// ============================================================================

ade_pkg.sv
ade_rst_sync.sv
ade_skid.sv
ade_axil_port.sv
ade_cplq.sv
ade_ram_1r1w.sv
ade_fifo.sv
ade_slot_clear.sv
ade_aes_sbox.sv
ade_aes_mix.sv
ade_ghash_mul.sv
