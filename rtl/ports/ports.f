rtl/ports/ura_ports.sv
