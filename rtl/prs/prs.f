rtl/prs/ura_prs_pkg.sv
rtl/prs/ura_prs_fifo.sv
rtl/prs/ura_prs_shift.sv
rtl/prs/ura_prs_window.sv
rtl/prs/ura_prs_field.sv
rtl/prs/ura_prs.sv
