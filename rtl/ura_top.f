-f rtl/common/common.f
-f rtl/ports/ports.f
-f rtl/vc/vc.f
-f rtl/fmt/fmt.f
-f rtl/prs/prs.f
-f rtl/itg/itg.f
-f rtl/rty/rty.f
-f rtl/lan/lan.f
rtl/ura_top.sv
