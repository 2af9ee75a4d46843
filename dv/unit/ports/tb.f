-f rtl/common/common.f
-f rtl/ports/ports.f
dv/sva/ura_fifo_checker.sv
dv/sva/ura_ports_checker.sv
dv/sva/ura_strm_checker.sv
dv/sva/ura_strm_ring_checker.sv
dv/sva/ura_prt_skid_checker.sv
dv/sva/ura_prt_track_checker.sv
dv/unit/ports/tb_ports.sv
