ade_lz4d_chk.sv
