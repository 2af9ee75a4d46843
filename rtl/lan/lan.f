rtl/lan/ura_lan_pkg.sv
rtl/lan/ura_lan_map.sv
rtl/lan/ura_lan_rx_lane.sv
rtl/lan/ura_lan_health.sv
rtl/lan/ura_lan_rx.sv
rtl/lan/ura_lan_tx.sv
rtl/lan/ura_lan_ctrl.sv
rtl/lan/ura_lan.sv
