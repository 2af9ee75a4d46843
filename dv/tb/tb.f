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
dv/tb/zlib_dpi.c
-LDFLAGS -lz
