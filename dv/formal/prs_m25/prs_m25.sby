[tasks]
invariant
miter

[options]
invariant: mode prove
invariant: depth 1
miter: mode bmc
miter: depth 4

[engines]
invariant: smtbmc yices
miter: smtbmc bitwuzla

[script]
! python3 apply.py M25 mutants.tsv ura_prs.sv ura_prs_m25.sv --rename ura_prs_m25
invariant: read_slang ura_pkg.sv ura_prs_pkg.sv ura_prs_fifo.sv ura_prs_shift.sv ura_prs_window.sv ura_prs_field.sv ura_prs.sv ura_prs_m25_miter.sv --top ura_prs_m25_miter -G MITER=0
miter: read_slang ura_pkg.sv ura_prs_pkg.sv ura_prs_fifo.sv ura_prs_shift.sv ura_prs_window.sv ura_prs_field.sv ura_prs.sv ura_prs_m25.sv ura_prs_m25_miter.sv --top ura_prs_m25_miter
prep -top ura_prs_m25_miter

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
