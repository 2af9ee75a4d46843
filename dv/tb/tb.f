+incdir+dv/tb
dv/tb/ura_tb_pkg.sv
dv/tb/ura_tb_channel.sv
dv/tb/ura_tb_axi_host.sv
dv/tb/ura_tb_axi_mem.sv
dv/tb/ura_tb_stream_src.sv
dv/tb/ura_tb_stream_sink.sv
dv/tb/ura_tb_msg.sv
dv/tb/ura_tb_fw.sv
dv/tb/ura_tb_phy_mon.sv
dv/tb/tb_top.sv
dv/sva/ura_fifo_checker.sv
dv/tb/ura_tb_cover.sv
dv/sva/ura_fmt_checker.sv
dv/sva/ura_itg_checker.sv
dv/sva/ura_lan_checker.sv
dv/sva/ura_ports_checker.sv
dv/sva/ura_prs_checker.sv
dv/sva/ura_rty_checker.sv
dv/sva/ura_strm_checker.sv
dv/sva/ura_vc_checker.sv
dv/sva/ura_vc_ram_queue_checker.sv
dv/sva/ura_strm_ring_checker.sv
dv/sva/ura_prt_skid_checker.sv
dv/sva/ura_prt_track_checker.sv
dv/tb/zlib_dpi.c
-LDFLAGS -lz
