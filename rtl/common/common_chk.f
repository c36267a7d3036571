ade_common_chk.sv
