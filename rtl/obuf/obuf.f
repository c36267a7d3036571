ade_obuf_in.sv
ade_obuf_wr.sv
ade_obuf_gate.sv
ade_obuf_ram.sv
ade_obuf.sv
