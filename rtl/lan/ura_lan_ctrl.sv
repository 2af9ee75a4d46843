// Link state machine and CONFIG exchange
//
// We move DOWN, TRAIN, DESKEW, CONFIG, ACTIVE on this side's own receiver
// progress together with what the peer reports in its lane words, so both
// sides leave each state without a further handshake. RECOVERY retrains the
// lanes like TRAIN but keeps the link state, and the CONFIG that follows it
// either resumes the link or, when the peer has restarted, takes the DOWN
// actions for one cycle and carries on as a fresh start. A DOWN that the peer
// cannot see from its own receiver is announced with notice words.
module ura_lan_ctrl
  import ura_pkg::*;
  import ura_lan_pkg::*;
(
    input logic clk,
    input logic rst_n,

    /* verilator lint_off UNUSEDSIGNAL */  // link requests, FEC mode and timeout only
    input ura_csr_cfg_t csr_all_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic prt_lan_fatal,

    input logic rx_ctl_locked,
    input logic rx_ctl_peer_locked,
    input logic rx_ctl_too_few,
    input logic rx_ctl_aligned,
    input logic rx_ctl_peer_aligned,
    input logic rx_ctl_cfg_valid,
    input ura_lan_cfg_rec_t rx_ctl_cfg_rec,
    input logic rx_ctl_framing,
    input logic rx_ctl_link_lost,
    input logic rx_ctl_lane_failed,
    input logic rx_ctl_peer_recovery,
    input logic rx_ctl_peer_down,
    input ura_lan_mask_t rx_ctl_use_lanes,
    input ura_width_e rx_ctl_width,

    input logic [URA_SEQ_BITS-1:0] rty_lan_rx_expected,
    input logic rty_lan_peer_ok,
    input ura_depths_t vc_lan_own_depth,

    output ura_link_state_e ctl_state,
    output logic ctl_rx_relock,
    output logic ctl_rx_framing_enable,
    output ura_lan_cfg_rec_t ctl_tx_cfg_rec,
    output ura_lan_mask_t ctl_tx_use_lanes,
    output ura_width_e ctl_tx_width,
    output ura_fec_e ctl_fec_mode,
    output logic ctl_restart,
    output logic ctl_tx_notice,

    output logic [URA_SEQ_BITS-1:0] lan_rty_peer_expected,
    output logic lan_rty_peer_valid,
    output ura_depths_t lan_vc_peer_depth,
    output logic lan_vc_peer_valid,

    output logic ctl_evt_trained,
    output logic ctl_evt_recovery,
    output logic ctl_evt_down,
    output logic ctl_evt_train_timeout
);

  ura_link_state_e state_q;
  ura_link_state_e state_next;
  logic up_req_q;
  logic up_rise;
  logic up_start;
  logic fec_change;
  logic restart_pending_q;
  logic fresh_q;
  logic recovering_q;
  ura_fec_e fec_mode_q;
  logic rec_loaded_q;
  logic have_peer_q;
  logic peer_decide;
  logic restart;
  logic restart_q;
  /* verilator lint_off UNUSEDSIGNAL */  // reserved record bits
  ura_lan_cfg_rec_t peer_rec_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [URA_LAN_TIMER_BITS-1:0] timer_q;
  logic training;
  logic locking;
  logic settling;
  logic too_few;
  logic timeout;
  logic fec_mismatch;
  logic config_done;
  logic go_down;
  logic go_recovery;
  logic peer_down;
  logic notice_due;
  logic notice_q;
  logic rty_peer_valid_q;
  logic vc_peer_valid_q;
  logic evt_trained_q;
  logic evt_recovery_q;
  logic evt_down_q;
  logic evt_timeout_q;

  // Link requests. Link up starts on a rising request so a failed attempt does
  // not retry forever. A request with another FEC mode while the link is up
  // goes through DOWN and then starts again.
  assign up_rise = csr_all_cfg.link_up_req && !up_req_q && !csr_all_cfg.link_down_req;
  assign fec_change = up_rise && (state_q != URA_LINK_DOWN) && (csr_all_cfg.fec_mode != fec_mode_q);
  assign up_start = (up_rise || restart_pending_q) && !csr_all_cfg.link_down_req;

  assign locking = (state_q == URA_LINK_TRAIN) || (state_q == URA_LINK_RECOVERY);
  assign training = locking || (state_q == URA_LINK_DESKEW) || (state_q == URA_LINK_CONFIG);
  // The receiver can lose lanes until it is aligned, so fewer than 4 usable
  // lanes ends DESKEW as well as TRAIN and RECOVERY
  assign settling = locking || (state_q == URA_LINK_DESKEW);
  assign too_few = settling && rx_ctl_too_few;
  assign timeout = training && (csr_all_cfg.train_timeout != '0) &&
      (timer_q >= csr_all_cfg.train_timeout);
  assign fec_mismatch = (state_q == URA_LINK_CONFIG) && have_peer_q &&
      (peer_rec_q.fec_mode != fec_mode_q);
  assign config_done = have_peer_q && !restart && (peer_rec_q.peer_seen || rx_ctl_framing);
  // In ACTIVE a peer that went DOWN is found at the marker beats instead,
  // because flit payload could mimic notice words.
  assign peer_down = training && rx_ctl_peer_down;
  assign go_down = csr_all_cfg.link_down_req || prt_lan_fatal || timeout || fec_mismatch ||
      fec_change || too_few || peer_down ||
      ((state_q == URA_LINK_ACTIVE) && rx_ctl_link_lost);
  // Only a DOWN reached while training is announced. From ACTIVE the peer
  // sees our markers stop, a firmware request needs no notice, and a peer
  // restarted at once must not be taken down by one.
  assign notice_due = training && !csr_all_cfg.link_down_req && !fec_change && !prt_lan_fatal &&
      !peer_down && (timeout || fec_mismatch || too_few);
  assign go_recovery = rx_ctl_lane_failed || rx_ctl_peer_recovery || up_rise;

  // Next state
  always_comb begin
    state_next = state_q;
    if (state_q != URA_LINK_DOWN && go_down) begin
      state_next = URA_LINK_DOWN;
    end else begin
      case (state_q)
        URA_LINK_DOWN: begin
          if (up_start) begin
            state_next = URA_LINK_TRAIN;
          end
        end
        URA_LINK_TRAIN, URA_LINK_RECOVERY: begin
          if (rx_ctl_locked && rx_ctl_peer_locked) begin
            state_next = URA_LINK_DESKEW;
          end
        end
        URA_LINK_DESKEW: begin
          if (rx_ctl_aligned && rx_ctl_peer_aligned) begin
            state_next = URA_LINK_CONFIG;
          end
        end
        URA_LINK_CONFIG: begin
          if (config_done) begin
            state_next = URA_LINK_ACTIVE;
          end
        end
        URA_LINK_ACTIVE: begin
          if (go_recovery) begin
            state_next = URA_LINK_RECOVERY;
          end
        end
        default: begin
          state_next = URA_LINK_DOWN;
        end
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= URA_LINK_DOWN;
      up_req_q <= 1'b0;
      restart_pending_q <= 1'b0;
    end else begin
      state_q  <= state_next;
      up_req_q <= csr_all_cfg.link_up_req;
      if (csr_all_cfg.link_down_req || (state_q == URA_LINK_DOWN)) begin
        restart_pending_q <= 1'b0;
      end else if (fec_change) begin
        restart_pending_q <= 1'b1;
      end
    end
  end

  // Fresh start, recovery flag, FEC mode and training timer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_q <= 1'b0;
      recovering_q <= 1'b0;
      fec_mode_q <= URA_FEC_NONE;
      timer_q <= '0;
    end else begin
      if (state_q == URA_LINK_DOWN && up_start) begin
        fresh_q <= 1'b1;
        fec_mode_q <= csr_all_cfg.fec_mode;
      end else if (restart) begin
        fresh_q <= 1'b1;
      end else if (state_q == URA_LINK_CONFIG && state_next == URA_LINK_ACTIVE) begin
        fresh_q <= 1'b0;
      end

      if (state_next == URA_LINK_RECOVERY) begin
        recovering_q <= 1'b1;
      end else if (state_next == URA_LINK_DOWN || state_next == URA_LINK_ACTIVE || restart) begin
        recovering_q <= 1'b0;
      end

      if (!training || (state_q == URA_LINK_ACTIVE && state_next == URA_LINK_RECOVERY)) begin
        timer_q <= '0;
      end else if (!timeout) begin
        timer_q <= timer_q + 1'b1;
      end
    end
  end

  // Peer record. We take the first record, look at it for one cycle with the
  // retry window check, and only then tell the peer we hold it, so the fresh
  // flag and the peer-seen bit change in the same record part.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_loaded_q <= 1'b0;
      have_peer_q  <= 1'b0;
    end else if (state_q != URA_LINK_CONFIG) begin
      rec_loaded_q <= 1'b0;
      have_peer_q  <= 1'b0;
    end else begin
      if (rx_ctl_cfg_valid) begin
        rec_loaded_q <= 1'b1;
      end
      if (rec_loaded_q) begin
        have_peer_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peer_rec_q <= '0;
    end else if (state_q == URA_LINK_CONFIG && rx_ctl_cfg_valid) begin
      peer_rec_q <= rx_ctl_cfg_rec;
    end
  end

  // A recovering side whose peer restarted, or whose peer E lies outside the
  // replay window, clears its link state before it goes on.
  assign peer_decide = (state_q == URA_LINK_CONFIG) && rec_loaded_q && !have_peer_q;
  // The fresh flag is watched until we leave CONFIG, because a peer that
  // restarts after our first look sets it together with its peer-seen bit.
  assign restart = (state_q == URA_LINK_CONFIG) && rec_loaded_q && recovering_q && !fresh_q &&
      (peer_rec_q.fresh || (peer_decide && !rty_lan_peer_ok));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restart_q <= 1'b0;
      notice_q  <= 1'b0;
    end else begin
      restart_q <= restart;
      notice_q  <= notice_due;
    end
  end

  // Own record
  always_comb begin
    ctl_tx_cfg_rec = '0;
    ctl_tx_cfg_rec.expected = rty_lan_rx_expected;
    ctl_tx_cfg_rec.fec_mode = fec_mode_q;
    ctl_tx_cfg_rec.fresh = fresh_q;
    ctl_tx_cfg_rec.peer_seen = have_peer_q;
    ctl_tx_cfg_rec.width = rx_ctl_width;
    ctl_tx_cfg_rec.use_lanes = rx_ctl_use_lanes;
    ctl_tx_cfg_rec.depth = vc_lan_own_depth;
  end

  // Pulses at the end of CONFIG and events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rty_peer_valid_q <= 1'b0;
      vc_peer_valid_q <= 1'b0;
      evt_trained_q <= 1'b0;
      evt_recovery_q <= 1'b0;
      evt_down_q <= 1'b0;
      evt_timeout_q <= 1'b0;
    end else begin
      rty_peer_valid_q <= (state_q == URA_LINK_CONFIG) && (state_next == URA_LINK_ACTIVE);
      vc_peer_valid_q <= (state_q == URA_LINK_CONFIG) && (state_next == URA_LINK_ACTIVE) &&
          (fresh_q || peer_rec_q.fresh);
      evt_trained_q <= (state_q == URA_LINK_CONFIG) && (state_next == URA_LINK_ACTIVE);
      evt_recovery_q <= (state_q == URA_LINK_ACTIVE) && (state_next == URA_LINK_RECOVERY);
      evt_down_q <= ((state_q != URA_LINK_DOWN) && (state_next == URA_LINK_DOWN)) || restart;
      evt_timeout_q <= (state_q != URA_LINK_DOWN) && timeout;
    end
  end

  assign ctl_state = state_q;
  assign ctl_rx_relock = (state_q == URA_LINK_ACTIVE) && (state_next == URA_LINK_RECOVERY);
  assign ctl_rx_framing_enable = (state_q == URA_LINK_ACTIVE) ||
      ((state_q == URA_LINK_CONFIG) && have_peer_q);
  assign ctl_tx_use_lanes = peer_rec_q.use_lanes;
  assign ctl_tx_width = peer_rec_q.width;
  assign ctl_fec_mode = fec_mode_q;
  assign ctl_restart = restart_q;
  assign ctl_tx_notice = notice_q;
  assign lan_rty_peer_expected = peer_rec_q.expected;
  assign lan_rty_peer_valid = rty_peer_valid_q;
  assign lan_vc_peer_depth = peer_rec_q.depth;
  assign lan_vc_peer_valid = vc_peer_valid_q;
  assign ctl_evt_trained = evt_trained_q;
  assign ctl_evt_recovery = evt_recovery_q;
  assign ctl_evt_down = evt_down_q;
  assign ctl_evt_train_timeout = evt_timeout_q;

endmodule
