-f rtl/common/common.f
-f rtl/itg/itg.f
dv/sva/ura_itg_checker.sv
dv/unit/itg/tb_itg.sv
dv/unit/itg/itg_crc_dpi.c
-LDFLAGS -lz
