+define+URA_SRAM_MACROS
-f syn/sram_models.f
-f rtl/common/common.f
-f rtl/vc/vc.f
dv/sva/ura_fifo_checker.sv
dv/sva/ura_vc_checker.sv
dv/sva/ura_vc_ram_queue_checker.sv
dv/unit/vc/tb_vc.sv
