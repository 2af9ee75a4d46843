+define+URA_SRAM_MACROS
-f syn/sram_models.f
-f rtl/common/common.f
-f rtl/rty/rty.f
dv/sva/ura_rty_checker.sv
dv/unit/rty/tb_rty.sv
