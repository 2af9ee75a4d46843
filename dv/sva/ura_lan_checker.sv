// Assertions for the lanes unit
module ura_lan_checker
  import ura_pkg::*;
  import ura_lan_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input ura_link_state_e ctl_state,
    input ura_csr_cfg_t csr_all_cfg,
    input logic phy_tx_ready,
    input logic [URA_NUM_PHY_LANES-1:0][URA_LANE_BITS-1:0] phy_tx_data,
    input logic rty_lan_valid_t3,
    input logic rty_lan_idle_t3,
    input logic lan_rty_ready_t3,
    input logic tx_flit_valid_t4,
    input logic tx_flit_idle_t4,
    input logic tx_hold_valid_t4,
    input logic tx_marker_load,
    input logic [URA_LAN_INTERVAL_BITS-1:0] tx_beat_index,
    input ura_lan_mask_t tx_lanes_in_use,
    input logic ctl_restart,
    input ura_lan_mask_t rx_fifo_overflow,
    input logic rx_marker_beat_r2,
    input logic rx_ctl_framing,
    input logic [URA_LAN_INTERVAL_BITS-1:0] rx_beat_index_r1,
    input logic lan_itg_valid_r2,
    input logic lan_all_down,
    input logic lan_all_active,
    input logic lan_rty_peer_valid,
    input logic lan_vc_peer_valid,
    input logic ctl_go_down,
    input logic ctl_training,
    input logic ctl_locking,
    input logic ctl_timeout,
    input logic ctl_fec_mismatch,
    input logic ctl_fec_change,
    input logic prt_lan_fatal,
    input logic rx_ctl_too_few,
    input logic rx_ctl_peer_down,
    input logic rx_ctl_link_lost,
    input logic rx_ctl_aligned,
    input ura_lan_mask_t rx_ctl_good_lanes,
    input ura_lan_mask_t rx_ctl_locked_lanes,
    input logic rx_remapping,
    input ura_lan_mask_t rx_map_in_use,
    input ura_lan_mask_t rx_map_in_use_next,
    input ura_lan_mask_t rx_use_lanes,
    input ura_lan_mask_t rx_use_next,
    input logic rx_read_fire,
    input ura_lan_mask_t rx_read_lanes,
    input logic [URA_NUM_PHY_LANES-1:0][URA_LANE_BITS-1:0] rx_head_word,
    input ura_lan_mask_t rx_head_config,
    input logic rx_cfg_accept,
    input ura_lan_word_t rx_cfg_word,
    input logic rx_ctl_peer_aligned
);

  ura_link_state_e state_prev_q;
  logic active;
  logic flit_load;
  logic [URA_NUM_PHY_LANES-1:0] marker_lanes;
  logic [URA_NUM_PHY_LANES-1:0] idle_lanes;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_prev_q <= URA_LINK_DOWN;
    end else begin
      state_prev_q <= ctl_state;
    end
  end

  function automatic logic legal_step(ura_link_state_e from, ura_link_state_e to);
    case (from)
      URA_LINK_DOWN:     return to inside {URA_LINK_DOWN, URA_LINK_TRAIN};
      URA_LINK_TRAIN:    return to inside {URA_LINK_TRAIN, URA_LINK_DESKEW, URA_LINK_DOWN};
      URA_LINK_DESKEW:   return to inside {URA_LINK_DESKEW, URA_LINK_CONFIG, URA_LINK_DOWN};
      URA_LINK_CONFIG:   return to inside {URA_LINK_CONFIG, URA_LINK_ACTIVE, URA_LINK_DOWN};
      URA_LINK_ACTIVE:   return to inside {URA_LINK_ACTIVE, URA_LINK_RECOVERY, URA_LINK_DOWN};
      URA_LINK_RECOVERY: return to inside {URA_LINK_RECOVERY, URA_LINK_DESKEW, URA_LINK_DOWN};
      default:           return 1'b0;
    endcase
  endfunction

  assign active = (ctl_state == URA_LINK_ACTIVE);
  assign flit_load = phy_tx_ready && active && (tx_beat_index != '0);

  always_comb begin
    for (int lane = 0; lane < URA_NUM_PHY_LANES; lane++) begin
      marker_lanes[lane] = (phy_tx_data[lane][31:24] == URA_LAN_TAG_MARKER) &&
          (phy_tx_data[lane][23:19] == ura_lan_index_t'(lane)) && (phy_tx_data[lane][18:16] == '0);
      idle_lanes[lane] = (phy_tx_data[lane] == '0);
    end
  end

  // Link state
  a_state_legal :
  assert property (@(posedge clk) disable iff (!rst_n) legal_step(state_prev_q, ctl_state));

  a_state_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      (lan_all_down == ((ctl_state == URA_LINK_DOWN) || ctl_restart)) &&
      (lan_all_active == active));

  a_restart_in_config :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctl_restart |-> (ctl_state == URA_LINK_CONFIG) && !$past(
      ctl_restart
  ));

  a_recovery_keeps_link :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ctl_state == URA_LINK_RECOVERY) |-> !lan_all_down && !lan_all_active);

  a_peer_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      (lan_rty_peer_valid || lan_vc_peer_valid) |-> active && (state_prev_q == URA_LINK_CONFIG));

  // Flit register handshake. Retry relies on the flit it offers with the
  // peer E being taken, since it carries the first block after a recovery.
  a_ready_peer_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) lan_rty_peer_valid |-> lan_rty_ready_t3);

  a_ready_active :
  assert property (@(posedge clk) disable iff (!rst_n) lan_rty_ready_t3 |-> active);

  a_ready_valid :
  assert property (@(posedge clk) disable iff (!rst_n) lan_rty_ready_t3 |-> rty_lan_valid_t3);

  a_ready_free :
  assert property (@(posedge clk) disable iff (!rst_n) lan_rty_ready_t3 == (active && !tx_hold_valid_t4));

  // Flits are kept into RECOVERY until sent, and cleared a cycle after any other state
  a_flit_kept_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_flit_valid_t4 |-> (state_prev_q == URA_LINK_ACTIVE) ||
      (state_prev_q == URA_LINK_RECOVERY));

  // Only an idle NULL may be dropped or overwritten, so every other flit
  // taken is in the flit or hold register a cycle later
  a_real_flit_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      lan_rty_ready_t3 && rty_lan_valid_t3 && !rty_lan_idle_t3 |=>
      (tx_flit_valid_t4 && !tx_flit_idle_t4) || tx_hold_valid_t4);

  a_idle_flit_only :
  assert property (@(posedge clk) disable iff (!rst_n) tx_flit_idle_t4 |-> tx_flit_valid_t4);

  a_hold_behind_flit :
  assert property (@(posedge clk) disable iff (!rst_n) tx_hold_valid_t4 |-> tx_flit_valid_t4);

  a_flit_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      active && tx_flit_valid_t4 && !flit_load |=> tx_flit_valid_t4 || !active);

  a_flit_ready_at_beat :
  assert property (@(posedge clk) disable iff (!rst_n) flit_load |-> tx_flit_valid_t4);

  // Marker beat positions
  a_tx_index_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      active |-> tx_beat_index <= csr_all_cfg.marker_interval);

  a_tx_marker_word :
  assert property (@(posedge clk) disable iff (!rst_n) tx_marker_load |=> &marker_lanes);

  a_tx_marker_period :
  assert property (@(posedge clk) disable iff (!rst_n)
      phy_tx_ready && active && (tx_beat_index == csr_all_cfg.marker_interval) |=>
      (tx_beat_index == '0));

  a_tx_unused_zero :
  assert property (@(posedge clk) disable iff (!rst_n) flit_load |=> &(idle_lanes | $past(
      tx_lanes_in_use
  )));

  a_tx_width_lanes :
  assert property (@(posedge clk) disable iff (!rst_n) active |-> $countones(
      tx_lanes_in_use
  ) inside {4, 8, 16});

  a_rx_marker_framed :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_marker_beat_r2 |-> rx_ctl_framing && !lan_itg_valid_r2);

  a_rx_index_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_ctl_framing |-> rx_beat_index_r1 <= csr_all_cfg.marker_interval);

  a_rx_flit_framed :
  assert property (@(posedge clk) disable iff (!rst_n) lan_itg_valid_r2 |-> $past(rx_ctl_framing));

  // Deskew FIFOs
  a_fifo_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) rx_fifo_overflow == '0);

  // Lane set in DESKEW: it never grows, and every lane of it was locked in
  // the cycle before
  logic deskew_held;

  assign deskew_held = (ctl_state == URA_LINK_DESKEW) && (state_prev_q == URA_LINK_DESKEW);

  a_deskew_set_shrinks :
  assert property (@(posedge clk) disable iff (!rst_n)
      deskew_held |-> (rx_ctl_good_lanes & ~$past(rx_ctl_good_lanes)) == '0);

  a_deskew_set_locked :
  assert property (@(posedge clk) disable iff (!rst_n)
      deskew_held |-> (rx_ctl_good_lanes & ~$past(rx_ctl_locked_lanes)) == '0);

  // Once the DESKEW rebuild is over, and in CONFIG, the use mask holds the
  // good set and the lane map the use mask and width
  a_map_current :
  assert property (@(posedge clk) disable iff (!rst_n)
      (deskew_held && !rx_remapping) || (ctl_state == URA_LINK_CONFIG) |->
      (rx_map_in_use == rx_map_in_use_next) && (rx_use_lanes[15:0] == rx_use_next[15:0]));

  c_deskew_lane_dropped :
  cover property (@(posedge clk) disable iff (!rst_n)
      deskew_held && !rx_ctl_aligned && (rx_ctl_good_lanes != $past(rx_ctl_good_lanes)));

  // Aligned beats as read, with the lanes whose CONFIG word follows
  logic beat_read_q;
  logic [URA_NUM_PHY_LANES-1:0][URA_LANE_BITS-1:0] beat_words_q;
  ura_lan_mask_t beat_read_lanes_q;
  ura_lan_mask_t beat_follow_q;
  ura_lan_mask_t beat_first_read;
  ura_lan_word_t beat_pick;
  ura_lan_mask_t beat_peer_aligned;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_read_q <= 1'b0;
    end else begin
      beat_read_q <= rx_read_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (rx_read_fire) begin
      beat_words_q <= rx_head_word;
      beat_read_lanes_q <= rx_read_lanes;
      beat_follow_q <= rx_head_config & rx_read_lanes;
    end
  end

  assign beat_first_read = beat_read_lanes_q & (~beat_read_lanes_q + 1'b1);

  always_comb begin
    beat_pick = '0;
    for (int lane = URA_NUM_PHY_LANES - 1; lane >= 0; lane--) begin
      if (beat_follow_q[lane]) begin
        beat_pick = beat_words_q[lane];
      end
    end
  end

  for (genvar lane = 0; lane < URA_NUM_PHY_LANES; lane++) begin : g_beat_lane
    /* verilator lint_off UNUSEDSIGNAL */  // only tag and flag are read
    ura_lan_ctl_word_t word;
    /* verilator lint_on UNUSEDSIGNAL */
    assign word = beat_words_q[lane];
    assign beat_peer_aligned[lane] = beat_follow_q[lane] || (beat_read_lanes_q[lane] &&
        ura_lan_crc_ok(beat_words_q[lane]) && (word.tag == URA_LAN_TAG_DESKEW) && word.flag);
  end

  // A CONFIG part comes from the lowest read lane whose word follows, and the
  // peer's aligned bit from such a word or an aligned deskew word
  a_config_part_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_cfg_accept |-> beat_read_q && (beat_follow_q != '0) && (rx_cfg_word == beat_pick));

  a_peer_aligned_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_ctl_peer_aligned |-> beat_read_q && (beat_peer_aligned != '0));

  c_config_part_past_lowest :
  cover property (@(posedge clk) disable iff (!rst_n)
      rx_cfg_accept && ((beat_first_read & beat_follow_q) == '0));

  // Causes of DOWN, each on its own
  logic down_step;

  assign down_step = (ctl_state != URA_LINK_DOWN) && ctl_go_down;

  c_down_request :
  cover property (@(posedge clk) disable iff (!rst_n) down_step && csr_all_cfg.link_down_req);

  c_down_protocol_error :
  cover property (@(posedge clk) disable iff (!rst_n) down_step && prt_lan_fatal);

  c_down_train_timeout :
  cover property (@(posedge clk) disable iff (!rst_n) down_step && ctl_timeout);

  c_down_fec_mismatch :
  cover property (@(posedge clk) disable iff (!rst_n) down_step && ctl_fec_mismatch);

  c_down_fec_change :
  cover property (@(posedge clk) disable iff (!rst_n) down_step && ctl_fec_change);

  c_down_too_few_lanes :
  cover property (@(posedge clk) disable iff (!rst_n) down_step && ctl_locking && rx_ctl_too_few);

  c_down_peer_notice :
  cover property (@(posedge clk) disable iff (!rst_n)
      down_step && ctl_training && rx_ctl_peer_down);

  c_down_link_lost :
  cover property (@(posedge clk) disable iff (!rst_n) down_step && active && rx_ctl_link_lost);

  // Repairs that keep 16 lanes on one or both spares
  c_repair_one_spare :
  cover property (@(posedge clk) disable iff (!rst_n)
      active && $countones(tx_lanes_in_use) == 16 && $countones(tx_lanes_in_use[17:16]) == 1);

  c_repair_two_spares :
  cover property (@(posedge clk) disable iff (!rst_n)
      active && $countones(tx_lanes_in_use) == 16 && tx_lanes_in_use[17:16] == 2'b11);

endmodule

bind ura_lan ura_lan_checker u_ura_lan_checker (
    .clk(clk),
    .rst_n(rst_n),
    .ctl_state(ctl_state),
    .csr_all_cfg(csr_all_cfg),
    .phy_tx_ready(phy_tx_ready),
    .phy_tx_data(phy_tx_data),
    .rty_lan_valid_t3(rty_lan_valid_t3),
    .rty_lan_idle_t3(rty_lan_idle_t3),
    .lan_rty_ready_t3(lan_rty_ready_t3),
    .tx_flit_valid_t4(tx_flit_valid_t4),
    .tx_flit_idle_t4(tx_flit_idle_t4),
    .tx_hold_valid_t4(tx_hold_valid_t4),
    .tx_marker_load(tx_marker_load),
    .tx_beat_index(tx_beat_index),
    .tx_lanes_in_use(tx_lanes_in_use),
    .ctl_restart(ctl_restart),
    .rx_fifo_overflow(rx_fifo_overflow),
    .rx_marker_beat_r2(rx_marker_beat_r2),
    .rx_ctl_framing(rx_ctl_framing),
    .rx_beat_index_r1(rx_beat_index_r1),
    .lan_itg_valid_r2(lan_itg_valid_r2),
    .lan_all_down(lan_all_down),
    .lan_all_active(lan_all_active),
    .lan_rty_peer_valid(lan_rty_peer_valid),
    .lan_vc_peer_valid(lan_vc_peer_valid),
    .ctl_go_down(u_ctrl.go_down),
    .ctl_training(u_ctrl.training),
    .ctl_locking(u_ctrl.locking),
    .ctl_timeout(u_ctrl.timeout),
    .ctl_fec_mismatch(u_ctrl.fec_mismatch),
    .ctl_fec_change(u_ctrl.fec_change),
    .prt_lan_fatal(prt_lan_fatal),
    .rx_ctl_too_few(rx_ctl_too_few),
    .rx_ctl_peer_down(rx_ctl_peer_down),
    .rx_ctl_link_lost(rx_ctl_link_lost),
    .rx_ctl_aligned(rx_ctl_aligned),
    .rx_ctl_good_lanes(rx_ctl_good_lanes),
    .rx_ctl_locked_lanes(rx_ctl_locked_lanes),
    .rx_remapping(u_rx.remapping),
    .rx_map_in_use(u_rx.u_map.in_use_q),
    .rx_map_in_use_next(u_rx.u_map.in_use_next),
    .rx_use_lanes(u_rx.use_lanes_q),
    .rx_use_next(u_rx.use_next),
    .rx_read_fire(u_rx.read_fire),
    .rx_read_lanes(u_rx.read_lanes),
    .rx_head_word(u_rx.head_word),
    .rx_head_config(u_rx.head_config),
    .rx_cfg_accept(u_rx.cfg_accept),
    .rx_cfg_word(u_rx.cfg_word),
    .rx_ctl_peer_aligned(rx_ctl_peer_aligned)
);

// Lock watch of one receive lane. We follow the beat count from the word that
// locked the lane and the CONFIG part order from the register stage, keep our
// own counts of words that are not live and of set ticks with no word, and
// the lane must unlock exactly when one of them reaches its limit.
module ura_lan_rx_lane_checker
  import ura_pkg::*;
  import ura_lan_pkg::*;
#(
    parameter int unsigned LANE = 0
) (
    input logic clk,
    input logic rst_n,
    input ura_lan_word_t lane_word_r1,
    input logic lane_valid_r1,
    input logic lane_config_r1,
    input logic word_live,
    input logic lock_clear,
    input logic watch_enable,
    input logic watch_tick,
    input logic notice_enable,
    input logic locked,
    input logic fifo_clear,
    input logic fifo_write_enable,
    input logic fifo_pop,
    input logic head_valid,
    input ura_lan_word_t head_word,
    input logic head_config
);

  /* verilator lint_off UNUSEDSIGNAL */  // the CRC is checked on the whole word
  ura_lan_ctl_word_t word;
  ura_lan_cfg_word_t config_word;
  /* verilator lint_on UNUSEDSIGNAL */
  ura_lan_index_t lane_q;
  ura_lan_count_t expect_q;
  logic word_good;
  logic config_good;
  logic config_follows;
  logic train_live;
  logic live;
  logic notice_word;
  logic notice_prev_q;
  ura_lan_count_t notice_count_q;
  logic bad;
  logic [7:0] bad_q;
  logic [7:0] quiet_q;

  assign word = lane_word_r1;
  assign config_word = lane_word_r1;
  assign word_good = ura_lan_crc_ok(lane_word_r1);
  assign config_good = word_good && (config_word.tag == URA_LAN_TAG_CONFIG);

  // CONFIG part order, on every valid word of the lane. A lock clear does not
  // restart it. We take a lock clear one cycle late for the repeat checks
  // below, as it first applies to the word in the input register.
  logic clear_q;
  logic after_config_q;
  logic [URA_LAN_PART_BITS-1:0] last_part_q;
  logic [URA_LAN_PART_BITS-1:0] damaged_q;
  logic [URA_LAN_PART_BITS-1:0] part_due;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_q <= 1'b0;
    end else begin
      clear_q <= lock_clear;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      after_config_q <= 1'b0;
      last_part_q <= '0;
      damaged_q <= '0;
    end else if (lane_valid_r1 && !word_good) begin
      damaged_q <= damaged_q + 1'b1;
    end else if (lane_valid_r1) begin
      after_config_q <= config_good;
      last_part_q <= config_word.part;
      damaged_q <= '0;
    end
  end

  // Every damaged word since the last good one stands for one part, and part
  // 0 may start a record until the first CONFIG word after another good word
  assign part_due = after_config_q ? last_part_q + damaged_q + 1'b1 : damaged_q;
  assign config_follows = config_good && ((config_word.part == part_due) ||
      (!after_config_q && (config_word.part == '0)));

  assign train_live = word_good && ((word.tag == URA_LAN_TAG_TRAIN) ||
      (word.tag == URA_LAN_TAG_DESKEW)) && (word.lane == lane_q) && (word.count == expect_q);
  assign live = lane_valid_r1 && (config_follows || train_live);
  assign notice_word = (word.tag == URA_LAN_TAG_NOTICE) && word_good &&
      ((word.lane == ura_lan_index_t'(LANE)) ||
      (word.lane == ura_lan_index_t'(URA_NUM_PHY_LANES - 1 - LANE)));
  assign bad = lane_valid_r1 && !live &&
      !(notice_word && notice_prev_q && (word.count == notice_count_q + 1'b1));

  // Expected lane number and count, from the word that locked the lane on
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_q   <= '0;
      expect_q <= '0;
    end else if (!locked && lane_valid_r1) begin
      lane_q   <= word.lane;
      expect_q <= word.count + 1'b1;
    end else if (locked && watch_enable && lane_valid_r1) begin
      expect_q <= expect_q + 1'b1;
    end
  end

  // A running notice, which is neither live nor bad
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      notice_prev_q  <= 1'b0;
      notice_count_q <= '0;
    end else if (!notice_enable) begin
      notice_prev_q  <= 1'b0;
      notice_count_q <= '0;
    end else if (lane_valid_r1) begin
      notice_prev_q  <= notice_word;
      notice_count_q <= word.count;
    end
  end

  // The last word that was not live was a CONFIG word out of order
  logic stale_config_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bad_q   <= '0;
      quiet_q <= '0;
      stale_config_q <= 1'b0;
    end else begin
      if (!locked || !watch_enable || live) begin
        bad_q <= '0;
      end else if (bad && (bad_q != '1)) begin
        bad_q <= bad_q + 1'b1;
      end
      if (!locked || !watch_enable || lane_valid_r1) begin
        quiet_q <= '0;
      end else if (watch_tick && (quiet_q != '1)) begin
        quiet_q <= quiet_q + 1'b1;
      end
      if (bad) begin
        stale_config_q <= config_good;
      end
    end
  end

  logic watch_due;

  assign watch_due = (bad_q >= 8'(URA_LAN_BAD_LIMIT)) || (quiet_q >= 8'(URA_LAN_QUIET_LIMIT));

  a_watch_unlocks :
  assert property (@(posedge clk) disable iff (!rst_n) locked && watch_enable && watch_due |=> !locked);

  a_watch_keeps_live_lane :
  assert property (@(posedge clk) disable iff (!rst_n)
      locked && watch_enable && !lock_clear && !watch_due |=> locked);

  c_watch_unlock_bad :
  cover property (@(posedge clk) disable iff (!rst_n)
      locked && watch_enable && (bad_q >= 8'(URA_LAN_BAD_LIMIT)));

  c_watch_unlock_quiet :
  cover property (@(posedge clk) disable iff (!rst_n)
      locked && watch_enable && (quiet_q >= 8'(URA_LAN_QUIET_LIMIT)));

  c_watch_unlock_config :
  cover property (@(posedge clk) disable iff (!rst_n)
      locked && watch_enable && (bad_q >= 8'(URA_LAN_BAD_LIMIT)) && stale_config_q);

  // The follow bit of every word against our part order
  a_config_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_valid_r1 |-> (lane_config_r1 == config_follows));

  c_config_follows_damage :
  cover property (@(posedge clk) disable iff (!rst_n)
      lane_valid_r1 && config_follows && after_config_q && (damaged_q != '0));

  // A CONFIG word that repeats the word before it on the lane is never live
  logic prev_valid_q;
  ura_lan_word_t prev_word_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_valid_q <= 1'b0;
      prev_word_q  <= '0;
    end else if (clear_q) begin
      prev_valid_q <= 1'b0;
    end else if (lane_valid_r1) begin
      prev_valid_q <= 1'b1;
      prev_word_q  <= lane_word_r1;
    end
  end

  a_config_repeat_dead :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_valid_r1 && config_good && prev_valid_q && (lane_word_r1 == prev_word_q) |->
      !lane_config_r1 && !word_live);

  // Deskew FIFO copy holding our own follow bit with each word. A word
  // written into an empty FIFO can leave in the same cycle.
  localparam int unsigned CopyDepth = 2 * URA_LAN_FIFO_DEPTH;
  localparam int unsigned CopyBits = $clog2(CopyDepth);

  ura_lan_word_t copy_word_q[CopyDepth];
  logic copy_follow_q[CopyDepth];
  logic [CopyBits-1:0] copy_first_q;
  logic [CopyBits-1:0] copy_next_q;
  logic [CopyBits:0] copy_count_q;
  logic copy_write;
  logic copy_valid;
  ura_lan_word_t copy_word;
  logic copy_follow;
  logic copy_pop;

  assign copy_write = fifo_write_enable && lane_valid_r1;
  assign copy_valid = (copy_count_q != '0) || copy_write;
  assign copy_word = (copy_count_q != '0) ? copy_word_q[copy_first_q] : lane_word_r1;
  assign copy_follow = (copy_count_q != '0) ? copy_follow_q[copy_first_q] : config_follows;
  assign copy_pop = fifo_pop && copy_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_first_q <= '0;
      copy_next_q  <= '0;
      copy_count_q <= '0;
    end else if (fifo_clear) begin
      copy_first_q <= '0;
      copy_next_q  <= '0;
      copy_count_q <= '0;
    end else begin
      if (copy_write && !(copy_pop && (copy_count_q == '0))) begin
        copy_next_q <= copy_next_q + 1'b1;
      end
      if (copy_pop && (copy_count_q != '0)) begin
        copy_first_q <= copy_first_q + 1'b1;
      end
      copy_count_q <= copy_count_q + (CopyBits + 1)'(copy_write) - (CopyBits + 1)'(copy_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (copy_write) begin
      copy_word_q[copy_next_q] <= lane_word_r1;
      copy_follow_q[copy_next_q] <= config_follows;
    end
  end

  a_head_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
      (head_valid == copy_valid) &&
      (!head_valid || ((head_word == copy_word) && (head_config == copy_follow))));

  // The same for a repeat at the FIFO head, from the words popped before it
  logic popped_valid_q;
  ura_lan_word_t popped_word_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      popped_valid_q <= 1'b0;
      popped_word_q  <= '0;
    end else if (fifo_clear || clear_q) begin
      popped_valid_q <= 1'b0;
    end else if (fifo_pop && head_valid) begin
      popped_valid_q <= 1'b1;
      popped_word_q  <= head_word;
    end
  end

  a_head_repeat_dead :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_valid && popped_valid_q && (head_word == popped_word_q) |-> !head_config);

endmodule

bind ura_lan_rx_lane ura_lan_rx_lane_checker #(
    .LANE(LANE)
) u_ura_lan_rx_lane_checker (
    .clk(clk),
    .rst_n(rst_n),
    .lane_word_r1(lane_word_q),
    .lane_valid_r1(lane_valid_q),
    .lane_config_r1(lane_config_q),
    .word_live(word_live),
    .lock_clear(lock_clear),
    .watch_enable(watch_enable),
    .watch_tick(watch_tick),
    .notice_enable(notice_enable),
    .locked(locked_q),
    .fifo_clear(fifo_clear),
    .fifo_write_enable(fifo_write_enable),
    .fifo_pop(fifo_pop),
    .head_valid(head_valid),
    .head_word(head_word),
    .head_config(head_config)
);
