[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
! python3 apply.py M25 mutants.tsv ura_prs.sv ura_prs_m25.sv --rename ura_prs_m25
read_slang ura_pkg.sv ura_prs_pkg.sv ura_prs_fifo.sv ura_prs_shift.sv ura_prs_window.sv ura_prs_field.sv ura_prs.sv ura_prs_m25.sv ura_prs_m25_miter.sv --top ura_prs_m25_miter
prep -top ura_prs_m25_miter
memory_map
opt -full

[files]
../../../rtl/common/ura_pkg.sv
../../../rtl/prs/ura_prs_pkg.sv
../../../rtl/prs/ura_prs_fifo.sv
../../../rtl/prs/ura_prs_shift.sv
../../../rtl/prs/ura_prs_window.sv
../../../rtl/prs/ura_prs_field.sv
../../../rtl/prs/ura_prs.sv
../../mutants/apply.py
../../mutants/mutants.tsv
ura_prs_m25_miter.sv
