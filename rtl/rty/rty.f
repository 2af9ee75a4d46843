rtl/rty/ura_rty.sv
