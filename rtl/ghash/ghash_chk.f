ade_ghash_chk.sv
