// Link state machine and CONFIG exchange
//
// We move DOWN, TRAIN, DESKEW, CONFIG, ACTIVE on this side's own receiver
// progress together with what the peer reports in its lane words, so both
// sides leave each state without a further handshake. CONFIG ends once we
// hold the peer record and the peer either says it holds ours or has
// already sent its first marker.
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
    input logic rx_ctl_aligned,
    input logic rx_ctl_peer_aligned,
    input logic rx_ctl_cfg_valid,
    input ura_lan_cfg_rec_t rx_ctl_cfg_rec,
    input logic rx_ctl_framing,
    input logic rx_ctl_link_lost,
    input ura_lan_mask_t rx_ctl_good_lanes,

    input logic [URA_SEQ_BITS-1:0] rty_lan_rx_expected,
    input ura_depths_t vc_lan_own_depth,

    output ura_link_state_e ctl_state,
    output logic ctl_rx_framing_enable,
    output ura_lan_cfg_rec_t ctl_tx_cfg_rec,
    output ura_fec_e ctl_fec_mode,

    output logic [URA_SEQ_BITS-1:0] lan_rty_peer_expected,
    output logic lan_rty_peer_valid,
    output ura_depths_t lan_vc_peer_depth,
    output logic lan_vc_peer_valid,

    output logic ctl_evt_trained,
    output logic ctl_evt_down,
    output logic ctl_evt_train_timeout
);

  ura_link_state_e state_q;
  ura_link_state_e state_next;
  logic up_req_q;
  logic up_start;
  logic fresh_q;
  ura_fec_e fec_mode_q;
  logic have_peer_q;
  /* verilator lint_off UNUSEDSIGNAL */  // the peer lane mask is for repair, not built yet
  ura_lan_cfg_rec_t peer_rec_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [URA_LAN_TIMER_BITS-1:0] timer_q;
  logic training;
  logic timeout;
  logic fec_mismatch;
  logic config_done;
  logic go_down;
  logic rty_peer_valid_q;
  logic vc_peer_valid_q;
  logic evt_trained_q;
  logic evt_down_q;
  logic evt_timeout_q;

  // Link up starts on a rising request so a failed attempt does not retry forever
  assign up_start = csr_all_cfg.link_up_req && !up_req_q && !csr_all_cfg.link_down_req;

  assign training = (state_q == URA_LINK_TRAIN) || (state_q == URA_LINK_DESKEW) ||
      (state_q == URA_LINK_CONFIG);
  assign timeout = training && (csr_all_cfg.train_timeout != '0) &&
      (timer_q >= csr_all_cfg.train_timeout);
  assign fec_mismatch = (state_q == URA_LINK_CONFIG) && have_peer_q &&
      (peer_rec_q.fec_mode != fec_mode_q);
  assign config_done = have_peer_q && (peer_rec_q.peer_seen || rx_ctl_framing);
  assign go_down = csr_all_cfg.link_down_req || prt_lan_fatal || timeout || fec_mismatch ||
      ((state_q == URA_LINK_ACTIVE) && rx_ctl_link_lost);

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
        URA_LINK_TRAIN: begin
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
          state_next = URA_LINK_ACTIVE;
        end
        default: begin
          state_next = URA_LINK_DOWN;
        end
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q  <= URA_LINK_DOWN;
      up_req_q <= 1'b0;
    end else begin
      state_q  <= state_next;
      up_req_q <= csr_all_cfg.link_up_req;
    end
  end

  // Fresh start, FEC mode and training timer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_q <= 1'b0;
      fec_mode_q <= URA_FEC_NONE;
      timer_q <= '0;
    end else begin
      if (state_q == URA_LINK_DOWN && up_start) begin
        fresh_q <= 1'b1;
        fec_mode_q <= csr_all_cfg.fec_mode;
      end else if (state_q == URA_LINK_CONFIG && state_next == URA_LINK_ACTIVE) begin
        fresh_q <= 1'b0;
      end

      if (!training) begin
        timer_q <= '0;
      end else if (!timeout) begin
        timer_q <= timer_q + 1'b1;
      end
    end
  end

  // Peer record
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      have_peer_q <= 1'b0;
    end else if (state_q == URA_LINK_DOWN) begin
      have_peer_q <= 1'b0;
    end else if (state_q == URA_LINK_CONFIG && rx_ctl_cfg_valid) begin
      have_peer_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peer_rec_q <= '0;
    end else if (state_q == URA_LINK_CONFIG && rx_ctl_cfg_valid) begin
      peer_rec_q <= rx_ctl_cfg_rec;
    end
  end

  // Own record
  always_comb begin
    ctl_tx_cfg_rec = '0;
    ctl_tx_cfg_rec.expected = rty_lan_rx_expected;
    ctl_tx_cfg_rec.fec_mode = fec_mode_q;
    ctl_tx_cfg_rec.fresh = fresh_q;
    ctl_tx_cfg_rec.peer_seen = have_peer_q;
    ctl_tx_cfg_rec.good_lanes = rx_ctl_good_lanes;
    ctl_tx_cfg_rec.depth = vc_lan_own_depth;
  end

  // Pulses at the end of CONFIG and events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rty_peer_valid_q <= 1'b0;
      vc_peer_valid_q <= 1'b0;
      evt_trained_q <= 1'b0;
      evt_down_q <= 1'b0;
      evt_timeout_q <= 1'b0;
    end else begin
      rty_peer_valid_q <= (state_q == URA_LINK_CONFIG) && (state_next == URA_LINK_ACTIVE);
      vc_peer_valid_q <= (state_q == URA_LINK_CONFIG) && (state_next == URA_LINK_ACTIVE) &&
          (fresh_q || peer_rec_q.fresh);
      evt_trained_q <= (state_q == URA_LINK_CONFIG) && (state_next == URA_LINK_ACTIVE);
      evt_down_q <= (state_q != URA_LINK_DOWN) && (state_next == URA_LINK_DOWN);
      evt_timeout_q <= (state_q != URA_LINK_DOWN) && timeout;
    end
  end

  assign ctl_state = state_q;
  assign ctl_rx_framing_enable = (state_q == URA_LINK_ACTIVE) ||
      ((state_q == URA_LINK_CONFIG) && have_peer_q);
  assign ctl_fec_mode = fec_mode_q;
  assign lan_rty_peer_expected = peer_rec_q.expected;
  assign lan_rty_peer_valid = rty_peer_valid_q;
  assign lan_vc_peer_depth = peer_rec_q.depth;
  assign lan_vc_peer_valid = vc_peer_valid_q;
  assign ctl_evt_trained = evt_trained_q;
  assign ctl_evt_down = evt_down_q;
  assign ctl_evt_train_timeout = evt_timeout_q;

endmodule
