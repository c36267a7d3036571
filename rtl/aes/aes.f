ade_aes_round.sv
ade_aes_rkey.sv
ade_aes_keyexp.sv
ade_aes_hcalc.sv
ade_aes.sv
