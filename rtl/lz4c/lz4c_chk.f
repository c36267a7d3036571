ade_lz4c_chk.sv
