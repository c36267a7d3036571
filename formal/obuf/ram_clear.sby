# ============================================================================
# ram_clear.sby : post-reset clear of the open buffer RAM
# ============================================================================

# The RAM alone, in two shapes: 256x32 tiles in two rows (as the default
# build, with fewer rows and columns) and one row of 128x64 tiles that is
# deeper than the buffer (the minimum build). Each task is k-induction of
# depth 3 and holds for every depth.

[tasks]
rows
single

[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
rows: read_slang -G WIDTH=32 -G DEPTH=512 -G TILE_W=32 -G TILE_D=256 -G CLEAR_WORDS=256 fakeram7_256x32.sv fakeram7_128x64.sv ade_obuf_ram.sv ade_obuf_ram_fv.sv --top ade_obuf_ram_fv
single: read_slang -G WIDTH=128 -G DEPTH=64 -G TILE_W=64 -G TILE_D=128 -G CLEAR_WORDS=64 fakeram7_256x32.sv fakeram7_128x64.sv ade_obuf_ram.sv ade_obuf_ram_fv.sv --top ade_obuf_ram_fv
prep -top ade_obuf_ram_fv

[files]
../../rtl/common/macros/fakeram7_256x32.sv
../../rtl/common/macros/fakeram7_128x64.sv
../../rtl/obuf/ade_obuf_ram.sv
ade_obuf_ram_fv.sv
