// Lane training, deskew, striping and link state
module ura_lan
  import ura_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // PHY transmit
    output logic [URA_NUM_PHY_LANES-1:0][URA_LANE_BITS-1:0] phy_tx_data,
    input logic phy_tx_ready,
    // PHY receive
    input logic [URA_NUM_PHY_LANES-1:0][URA_LANE_BITS-1:0] phy_rx_data,
    input logic [URA_NUM_PHY_LANES-1:0] phy_rx_valid,
    // Transmit flits
    input logic rty_lan_valid_t3,
    input ura_flit_t itg_lan_flit_t3,
    output logic lan_rty_ready_t3,
    // Receive flits
    output logic lan_itg_valid_r2,
    output ura_flit_t lan_itg_flit_r2,
    // Link state exchange
    input logic [URA_SEQ_BITS-1:0] rty_lan_rx_expected,
    output logic [URA_SEQ_BITS-1:0] lan_rty_peer_expected,
    output logic lan_rty_peer_valid,
    input logic rty_lan_peer_ok,
    input ura_depths_t vc_lan_own_depth,
    output ura_depths_t lan_vc_peer_depth,
    output logic lan_vc_peer_valid,
    // Control and status
    input ura_csr_cfg_t csr_all_cfg,
    input logic prt_lan_fatal,
    output logic lan_all_down,
    output logic lan_all_active,
    output ura_fec_e lan_all_fec_mode,
    output ura_lan_status_t lan_csr_status,
    output ura_lan_evt_t lan_csr_evt
);


endmodule
