[tasks]
credit
service

[options]
credit: mode prove
credit: depth 2
service: mode prove
service: depth 4

[engines]
smtbmc bitwuzla

[script]
credit: read_slang ura_pkg.sv ura_fifo.sv ura_ram_2p.sv ura_vc_pkg.sv ura_vc_flop_queue.sv ura_vc_ram_queue.sv ura_vc_sched.sv ura_vc.sv vc_credit_formal.sv --top vc_credit_formal
service: read_slang ura_pkg.sv ura_fifo.sv ura_ram_2p.sv ura_vc_pkg.sv ura_vc_flop_queue.sv ura_vc_ram_queue.sv ura_vc_sched.sv ura_vc.sv vc_credit_formal.sv --top vc_credit_formal -G GROUP=1
prep -top vc_credit_formal
memory_map
opt -full
splitcells
opt_clean
opt -full

[files]
../../../rtl/common/ura_pkg.sv
../../../rtl/common/ura_fifo.sv
../../../rtl/common/ura_ram_2p.sv
../../../rtl/vc/ura_vc_pkg.sv
../../../rtl/vc/ura_vc_flop_queue.sv
../../../rtl/vc/ura_vc_ram_queue.sv
../../../rtl/vc/ura_vc_sched.sv
../../../rtl/vc/ura_vc.sv
vc_credit_formal.sv
