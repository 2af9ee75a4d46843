rtl/vc/ura_vc.sv
