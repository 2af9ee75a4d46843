rtl/itg/ura_itg.sv
