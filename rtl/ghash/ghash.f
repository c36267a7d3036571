ade_ghash_lanes.sv
ade_ghash_pow.sv
ade_ghash.sv
