rtl/common/ura_pkg.sv
-f rtl/lan/lan.f
dv/sva/ura_lan_checker.sv
dv/unit/lan/tb_lan.sv
