rtl/lan/ura_lan.sv
