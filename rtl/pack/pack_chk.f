ade_pack_chk.sv
