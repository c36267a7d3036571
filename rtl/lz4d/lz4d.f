ade_lz4d_pkg.sv
ade_lz4d_parse.sv
ade_lz4d_segq.sv
ade_lz4d_fetch.sv
ade_lz4d_copy.sv
ade_lz4d_out.sv
ade_lz4d.sv
