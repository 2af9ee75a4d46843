rtl/common/ura_pkg.sv
rtl/common/ura_fifo.sv
rtl/common/ura_ram_1p.sv
rtl/common/ura_ram_2p.sv
