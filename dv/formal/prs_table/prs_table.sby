[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang ura_pkg.sv ura_ports_pkg.sv ura_prt_counters.sv ura_prt_table.sv ura_prt_regs.sv ura_prt_regs_formal.sv --top ura_prt_regs_formal
prep -top ura_prt_regs_formal

[files]
../../../rtl/common/ura_pkg.sv
../../../rtl/ports/ura_ports_pkg.sv
../../../rtl/ports/ura_prt_counters.sv
../../../rtl/ports/ura_prt_table.sv
../../../rtl/ports/ura_prt_regs.sv
ura_prt_regs_formal.sv
