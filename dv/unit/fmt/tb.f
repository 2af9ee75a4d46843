-f rtl/common/common.f
-f rtl/fmt/fmt.f
dv/sva/ura_fmt_checker.sv
dv/unit/fmt/tb_fmt.sv
