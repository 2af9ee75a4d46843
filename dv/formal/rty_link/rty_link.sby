[tasks]
prove
progress
reach

[options]
prove: mode prove
prove: depth 4
progress: mode prove
progress: depth 22
reach: mode cover
reach: depth 20

[engines]
smtbmc yices

[script]
prove: read_slang ura_pkg.sv ura_ram_1p.sv ura_rty.sv rty_link_formal.sv --top rty_link_formal
reach: read_slang ura_pkg.sv ura_ram_1p.sv ura_rty.sv rty_link_formal.sv --top rty_link_formal -G COVER=1
progress: read_slang ura_pkg.sv ura_ram_1p.sv ura_rty.sv rty_link_formal.sv --top rty_link_formal -G PROGRESS=1 -G ACK_TIMEOUT=6 -G NAK_TIMEOUT=3 -G DELIVERY_BOUND=20 -G TAKE_BOUND=20
prep -top rty_link_formal
memory_map
opt -full
splitcells
opt_clean
opt -full

[files]
../../../rtl/common/ura_pkg.sv
../../../rtl/common/ura_ram_1p.sv
../../../rtl/rty/ura_rty.sv
rty_link_formal.sv
