[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 64

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -D ADE_NUM_CTX=4 -D ADE_MAX_REC_BYTES=1024 -D ADE_HASH_LOG=10 ade_pkg.sv ade_obuf_gate.sv ade_obuf_gate_fv.sv --top ade_obuf_gate_fv
prep -top ade_obuf_gate_fv

[files]
../../rtl/common/ade_pkg.sv
../../rtl/obuf/ade_obuf_gate.sv
ade_obuf_gate_fv.sv
