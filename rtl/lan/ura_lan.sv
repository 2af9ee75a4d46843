// Lane training, deskew, striping and link state
module ura_lan
  import ura_pkg::*;
  import ura_lan_pkg::*;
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
    input logic rty_lan_idle_t3,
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

  ura_link_state_e ctl_state;
  logic ctl_rx_relock;
  logic ctl_rx_framing_enable;
  ura_lan_cfg_rec_t ctl_tx_cfg_rec;
  ura_lan_mask_t ctl_tx_use_lanes;
  ura_width_e ctl_tx_width;
  ura_fec_e ctl_fec_mode;
  logic ctl_restart;
  logic ctl_tx_notice;
  logic ctl_evt_trained;
  logic ctl_evt_recovery;
  logic ctl_evt_down;
  logic ctl_evt_train_timeout;

  logic rx_ctl_locked;
  logic rx_ctl_peer_locked;
  logic rx_ctl_too_few;
  logic rx_ctl_aligned;
  logic rx_ctl_peer_aligned;
  logic rx_ctl_cfg_valid;
  ura_lan_cfg_rec_t rx_ctl_cfg_rec;
  logic rx_ctl_framing;
  logic rx_ctl_link_lost;
  logic rx_ctl_lane_failed;
  logic rx_ctl_peer_recovery;
  logic rx_ctl_peer_down;
  ura_lan_mask_t rx_ctl_use_lanes;
  ura_width_e rx_ctl_width;
  ura_lan_mask_t rx_ctl_good_lanes;
  ura_lan_mask_t rx_ctl_locked_lanes;
  logic rx_ctl_reversed;
  ura_lan_mask_t rx_csr_marker_err;
  logic [URA_FLIT_WORDS-1:0][URA_PHY_LANE_IDX_BITS-1:0] rx_csr_word_lane;
  /* verilator lint_off UNUSEDSIGNAL */  // observed by the bound checker
  ura_lan_mask_t rx_fifo_overflow;
  logic rx_marker_beat_r2;
  logic [URA_LAN_INTERVAL_BITS-1:0] rx_beat_index_r1;

  logic tx_flit_valid_t4;
  logic tx_flit_idle_t4;
  logic tx_hold_valid_t4;
  logic tx_marker_load;
  logic [URA_LAN_INTERVAL_BITS-1:0] tx_beat_index;
  ura_lan_mask_t tx_lanes_in_use;
  /* verilator lint_on UNUSEDSIGNAL */

  ura_lan_ctrl u_ctrl (
      .clk(clk),
      .rst_n(rst_n),
      .csr_all_cfg(csr_all_cfg),
      .prt_lan_fatal(prt_lan_fatal),
      .rx_ctl_locked(rx_ctl_locked),
      .rx_ctl_peer_locked(rx_ctl_peer_locked),
      .rx_ctl_too_few(rx_ctl_too_few),
      .rx_ctl_aligned(rx_ctl_aligned),
      .rx_ctl_peer_aligned(rx_ctl_peer_aligned),
      .rx_ctl_cfg_valid(rx_ctl_cfg_valid),
      .rx_ctl_cfg_rec(rx_ctl_cfg_rec),
      .rx_ctl_framing(rx_ctl_framing),
      .rx_ctl_link_lost(rx_ctl_link_lost),
      .rx_ctl_lane_failed(rx_ctl_lane_failed),
      .rx_ctl_peer_recovery(rx_ctl_peer_recovery),
      .rx_ctl_peer_down(rx_ctl_peer_down),
      .rx_ctl_use_lanes(rx_ctl_use_lanes),
      .rx_ctl_width(rx_ctl_width),
      .rty_lan_rx_expected(rty_lan_rx_expected),
      .rty_lan_peer_ok(rty_lan_peer_ok),
      .vc_lan_own_depth(vc_lan_own_depth),
      .ctl_state(ctl_state),
      .ctl_rx_relock(ctl_rx_relock),
      .ctl_rx_framing_enable(ctl_rx_framing_enable),
      .ctl_tx_cfg_rec(ctl_tx_cfg_rec),
      .ctl_tx_use_lanes(ctl_tx_use_lanes),
      .ctl_tx_width(ctl_tx_width),
      .ctl_fec_mode(ctl_fec_mode),
      .ctl_restart(ctl_restart),
      .ctl_tx_notice(ctl_tx_notice),
      .lan_rty_peer_expected(lan_rty_peer_expected),
      .lan_rty_peer_valid(lan_rty_peer_valid),
      .lan_vc_peer_depth(lan_vc_peer_depth),
      .lan_vc_peer_valid(lan_vc_peer_valid),
      .ctl_evt_trained(ctl_evt_trained),
      .ctl_evt_recovery(ctl_evt_recovery),
      .ctl_evt_down(ctl_evt_down),
      .ctl_evt_train_timeout(ctl_evt_train_timeout)
  );

  ura_lan_tx u_tx (
      .clk(clk),
      .rst_n(rst_n),
      .phy_tx_data(phy_tx_data),
      .phy_tx_ready(phy_tx_ready),
      .rty_lan_valid_t3(rty_lan_valid_t3),
      .rty_lan_idle_t3(rty_lan_idle_t3),
      .itg_lan_flit_t3(itg_lan_flit_t3),
      .lan_rty_ready_t3(lan_rty_ready_t3),
      .ctl_tx_state(ctl_state),
      .rx_tx_locked(rx_ctl_locked),
      .rx_tx_aligned(rx_ctl_aligned),
      .ctl_tx_cfg_rec(ctl_tx_cfg_rec),
      .ctl_tx_notice(ctl_tx_notice),
      .ctl_tx_use_lanes(ctl_tx_use_lanes),
      .ctl_tx_width(ctl_tx_width),
      .csr_tx_marker_interval(csr_all_cfg.marker_interval),
      .tx_flit_valid_t4(tx_flit_valid_t4),
      .tx_flit_idle_t4(tx_flit_idle_t4),
      .tx_hold_valid_t4(tx_hold_valid_t4),
      .tx_marker_load(tx_marker_load),
      .tx_beat_index(tx_beat_index),
      .tx_lanes_in_use(tx_lanes_in_use)
  );

  ura_lan_rx u_rx (
      .clk(clk),
      .rst_n(rst_n),
      .phy_rx_data(phy_rx_data),
      .phy_rx_valid(phy_rx_valid),
      .phy_tx_ready(phy_tx_ready),
      .ctl_rx_state(ctl_state),
      .ctl_rx_relock(ctl_rx_relock),
      .ctl_rx_framing_enable(ctl_rx_framing_enable),
      .csr_rx_marker_interval(csr_all_cfg.marker_interval),
      .csr_rx_marker_err_limit(csr_all_cfg.marker_err_limit),
      .csr_rx_spare_mask(csr_all_cfg.spare_mask),
      .csr_rx_width_cap(csr_all_cfg.width_cap),
      .rx_ctl_locked(rx_ctl_locked),
      .rx_ctl_peer_locked(rx_ctl_peer_locked),
      .rx_ctl_too_few(rx_ctl_too_few),
      .rx_ctl_aligned(rx_ctl_aligned),
      .rx_ctl_peer_aligned(rx_ctl_peer_aligned),
      .rx_ctl_cfg_valid(rx_ctl_cfg_valid),
      .rx_ctl_cfg_rec(rx_ctl_cfg_rec),
      .rx_ctl_framing(rx_ctl_framing),
      .rx_ctl_link_lost(rx_ctl_link_lost),
      .rx_ctl_lane_failed(rx_ctl_lane_failed),
      .rx_ctl_peer_recovery(rx_ctl_peer_recovery),
      .rx_ctl_peer_down(rx_ctl_peer_down),
      .rx_ctl_use_lanes(rx_ctl_use_lanes),
      .rx_ctl_width(rx_ctl_width),
      .rx_ctl_good_lanes(rx_ctl_good_lanes),
      .rx_ctl_locked_lanes(rx_ctl_locked_lanes),
      .rx_ctl_reversed(rx_ctl_reversed),
      .rx_csr_marker_err(rx_csr_marker_err),
      .rx_csr_word_lane(rx_csr_word_lane),
      .lan_itg_valid_r2(lan_itg_valid_r2),
      .lan_itg_flit_r2(lan_itg_flit_r2),
      .rx_fifo_overflow(rx_fifo_overflow),
      .rx_marker_beat_r2(rx_marker_beat_r2),
      .rx_beat_index_r1(rx_beat_index_r1)
  );

  // Link state and status. A recovering side whose peer restarted holds
  // lan_all_down for one cycle while its state machine stays in CONFIG.
  assign lan_all_down = (ctl_state == URA_LINK_DOWN) || ctl_restart;
  assign lan_all_active = (ctl_state == URA_LINK_ACTIVE);
  assign lan_all_fec_mode = ctl_fec_mode;

  always_comb begin
    lan_csr_status = '0;
    lan_csr_status.state = ctl_state;
    lan_csr_status.tx_width = ctl_tx_width;
    lan_csr_status.rx_width = rx_ctl_width;
    lan_csr_status.fec_mode = ctl_fec_mode;
    lan_csr_status.rx_good_lanes = rx_ctl_good_lanes;
    lan_csr_status.rx_locked_lanes = rx_ctl_locked_lanes;
    lan_csr_status.rx_reversed = rx_ctl_reversed;
    lan_csr_status.rx_word_lane = rx_csr_word_lane;
  end

  always_comb begin
    lan_csr_evt = '0;
    lan_csr_evt.trained = ctl_evt_trained;
    lan_csr_evt.recovery = ctl_evt_recovery;
    lan_csr_evt.down = ctl_evt_down;
    lan_csr_evt.train_timeout = ctl_evt_train_timeout;
    lan_csr_evt.marker_err = rx_csr_marker_err;
  end

endmodule
