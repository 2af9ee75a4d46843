rtl/ports/ura_ports_pkg.sv
rtl/ports/ura_prt_skid.sv
rtl/ports/ura_prt_track.sv
rtl/ports/ura_prt_sub_read.sv
rtl/ports/ura_prt_mgr_read.sv
rtl/ports/ura_prt_sub_write.sv
rtl/ports/ura_prt_mgr_write.sv
rtl/ports/ura_prt_counters.sv
rtl/ports/ura_prt_table.sv
rtl/ports/ura_prt_regs.sv
rtl/ports/ura_prt_msg.sv
rtl/ports/ura_prt_strm_pkg.sv
rtl/ports/ura_prt_strm_compact.sv
rtl/ports/ura_prt_strm_ring.sv
rtl/ports/ura_prt_strm_chunk.sv
rtl/ports/ura_prt_strm_in.sv
rtl/ports/ura_prt_strm_out.sv
rtl/ports/ura_ports.sv
