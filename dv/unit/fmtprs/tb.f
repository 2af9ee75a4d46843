-f rtl/common/common.f
-f rtl/fmt/fmt.f
-f rtl/prs/prs.f
rtl/ports/ura_ports_pkg.sv
rtl/ports/ura_prt_counters.sv
rtl/ports/ura_prt_table.sv
rtl/ports/ura_prt_regs.sv
dv/sva/ura_fmt_checker.sv
dv/sva/ura_prs_checker.sv
+incdir+dv/tb
dv/unit/fmtprs/tb_fmtprs_pkg.sv
dv/unit/fmtprs/tb_fmtprs.sv
