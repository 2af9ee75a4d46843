rtl/itg/ura_gf_pkg.sv
rtl/itg/ura_itg_pkg.sv
rtl/itg/ura_itg_gflog.sv
rtl/itg/ura_itg_enc.sv
rtl/itg/ura_itg_rx.sv
rtl/itg/ura_itg.sv
