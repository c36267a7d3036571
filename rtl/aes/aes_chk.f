ade_aes_chk.sv
