ade_obuf_chk.sv
