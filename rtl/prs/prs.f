rtl/prs/ura_prs.sv
