ade_lz4c_seal_in.sv
ade_lz4c_hist.sv
ade_lz4c_hash.sv
ade_lz4c_table.sv
ade_lz4c_parse.sv
ade_lz4c_emit.sv
ade_lz4c_litq.sv
ade_lz4c.sv
