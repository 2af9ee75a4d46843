rtl/vc/ura_vc_pkg.sv
rtl/vc/ura_vc_flop_queue.sv
rtl/vc/ura_vc_ram_queue.sv
rtl/vc/ura_vc_sched.sv
rtl/vc/ura_vc.sv
