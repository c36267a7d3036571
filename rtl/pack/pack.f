ade_pack_pkg.sv
ade_pack_seqbuf.sv
ade_pack_form.sv
ade_pack_sched.sv
ade_pack_issue.sv
ade_pack_out.sv
ade_pack.sv
