rtl/common/ura_pkg.sv
-f rtl/prs/prs.f
dv/sva/ura_prs_checker.sv
dv/unit/prs/tb_prs.sv
