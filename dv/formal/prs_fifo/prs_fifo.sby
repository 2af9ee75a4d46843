[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang ura_pkg.sv ura_prs_pkg.sv ura_prs_fifo.sv ura_prs_fifo_formal.sv --top ura_prs_fifo_formal
prep -top ura_prs_fifo_formal
memory_map
opt -full

[files]
../../../rtl/common/ura_pkg.sv
../../../rtl/prs/ura_prs_pkg.sv
../../../rtl/prs/ura_prs_fifo.sv
ura_prs_fifo_formal.sv
