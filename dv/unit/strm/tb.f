rtl/common/ura_pkg.sv
rtl/common/ura_fifo.sv
rtl/ports/ura_prt_strm_pkg.sv
rtl/ports/ura_prt_strm_compact.sv
rtl/ports/ura_prt_strm_ring.sv
rtl/ports/ura_prt_strm_chunk.sv
rtl/ports/ura_prt_strm_in.sv
rtl/ports/ura_prt_skid.sv
rtl/ports/ura_prt_strm_out.sv
dv/sva/ura_fifo_checker.sv
dv/sva/ura_strm_checker.sv
dv/sva/ura_strm_ring_checker.sv
dv/sva/ura_prt_skid_checker.sv
dv/unit/strm/tb_strm.sv
