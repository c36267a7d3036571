ade_ctl_chk.sv
