// Transmit lanes: flit register, striping, markers and control words
//
// We pick each beat of the PHY output register from the link state and load it
// only on phy_tx_ready. In ACTIVE a marker beat is followed by marker_interval
// flit beats, and a flit takes one, two or four beats at 16, 8 or 4 lanes. A
// one-flit hold register in front of the flit register lets lan_rty_ready_t3
// come from flops alone, and an idle NULL waiting in the flit register gives
// way to the next flit, so a record never queues behind filler on a slow lane.
// On entry to RECOVERY we finish the flits already taken before the training
// words start.
module ura_lan_tx
  import ura_pkg::*;
  import ura_lan_pkg::*;
(
    input logic clk,
    input logic rst_n,

    output logic [URA_NUM_PHY_LANES-1:0][URA_LANE_BITS-1:0] phy_tx_data,
    input logic phy_tx_ready,

    input logic rty_lan_valid_t3,
    input logic rty_lan_idle_t3,
    input ura_flit_t itg_lan_flit_t3,
    output logic lan_rty_ready_t3,

    input ura_link_state_e ctl_tx_state,
    input logic rx_tx_locked,
    input logic rx_tx_aligned,
    input ura_lan_cfg_rec_t ctl_tx_cfg_rec,
    input logic ctl_tx_notice,
    input ura_lan_mask_t ctl_tx_use_lanes,
    input ura_width_e ctl_tx_width,
    input logic [URA_LAN_INTERVAL_BITS-1:0] csr_tx_marker_interval,

    output logic tx_flit_valid_t4,
    output logic tx_flit_idle_t4,
    output logic tx_hold_valid_t4,
    output logic tx_marker_load,
    output logic [URA_LAN_INTERVAL_BITS-1:0] tx_beat_index,
    output ura_lan_mask_t tx_lanes_in_use
);

  ura_flit_t flit_q;
  logic flit_valid_q;
  logic flit_idle_q;
  ura_flit_t hold_q;
  logic hold_valid_q;
  logic active;
  logic recovering;
  logic drain_q;
  logic sending;
  logic flit_beat;
  logic flit_done;
  logic flit_free;
  logic flit_replace;
  logic flit_open;
  logic flit_take;
  logic take_real;
  logic flit_load;
  logic hold_load;
  logic [URA_LAN_NOTICE_BITS-1:0] notice_left_q;
  logic marker_due;
  logic sub_last;
  logic [URA_LAN_SUB_BITS-1:0] sub_q;
  ura_width_e width_q;
  ura_lan_word_t [URA_NUM_LANES-1:0] flit_words;

  ura_lan_word_t [URA_NUM_PHY_LANES-1:0] out_q;
  ura_lan_word_t [URA_NUM_PHY_LANES-1:0] out_next;
  ura_lan_count_t beat_count_q;
  ura_lan_count_t marker_count_q;
  logic [URA_LAN_INTERVAL_BITS-1:0] beat_index_q;
  ura_lan_check_t [URA_NUM_PHY_LANES-1:0] check_q;
  logic [URA_LAN_PART_BITS-1:0] part_q;
  ura_lan_cfg_rec_t cfg_snap_q;
  logic [URA_LAN_CFG_PART_BITS-1:0] cfg_part_data;
  ura_lan_word_t cfg_word;

  /* verilator lint_off UNUSEDSIGNAL */  // the physical lane of each logical lane is not needed here
  ura_lan_index_t map_physical[URA_NUM_LANES];
  /* verilator lint_on UNUSEDSIGNAL */
  logic [URA_NUM_PHY_LANES-1:0][3:0] map_logical;
  ura_lan_mask_t map_in_use;

  assign active = (ctl_tx_state == URA_LINK_ACTIVE);
  assign recovering = (ctl_tx_state == URA_LINK_RECOVERY);
  assign marker_due = (beat_index_q == '0);

  // Retry counts every flit it hands us as sent, credit blocks included, so
  // a recovery keeps the ACTIVE beat pattern until the flit and hold
  // registers are empty. A DOWN still drops them, since it clears retry too.
  assign sending = active || (recovering && drain_q && (flit_valid_q || hold_valid_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_q <= 1'b0;
    end else begin
      drain_q <= active || (drain_q && recovering);
    end
  end

  // Transmit lane map, loaded from the peer record until ACTIVE
  ura_lan_map u_map (
      .clk(clk),
      .rst_n(rst_n),
      .map_load(!sending),
      .map_use_lanes(ctl_tx_use_lanes),
      .map_width(ctl_tx_width),
      .map_physical(map_physical),
      .map_logical(map_logical),
      .map_in_use(map_in_use)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      width_q <= URA_WIDTH_16;
    end else if (!sending) begin
      width_q <= ctl_tx_width;
    end
  end

  // Flit and hold registers. Ready depends only on the hold register, so
  // phy_tx_ready reaches no further upstream than these load enables. A flit
  // taken while the flit register is busy waits in the hold register, which
  // then goes first.
  assign flit_beat = phy_tx_ready && sending && !marker_due;
  assign sub_last = (sub_q == ura_lan_last_sub(width_q));
  assign flit_done = flit_beat && sub_last;
  assign flit_free = !flit_valid_q || flit_done;
  assign lan_rty_ready_t3 = active && !hold_valid_q;
  assign flit_take = lan_rty_ready_t3 && rty_lan_valid_t3;
  assign take_real = flit_take && !rty_lan_idle_t3;

  // An idle NULL changes nothing in retry, so we may overwrite it as long as
  // none of its beats has gone out. Idle flits never enter the hold register
  // and are dropped when the flit register is busy.
  assign flit_replace = flit_idle_q && (sub_q == '0) && !flit_beat;
  assign flit_open = flit_free || flit_replace;
  assign flit_load = flit_open && (hold_valid_q || flit_take);
  assign hold_load = take_real && !flit_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flit_valid_q <= 1'b0;
      flit_idle_q  <= 1'b0;
      hold_valid_q <= 1'b0;
    end else if (!sending) begin
      flit_valid_q <= 1'b0;
      flit_idle_q  <= 1'b0;
      hold_valid_q <= 1'b0;
    end else begin
      if (flit_free) begin
        flit_valid_q <= hold_valid_q || flit_take;
      end
      if (flit_load) begin
        flit_idle_q <= !hold_valid_q && rty_lan_idle_t3;
      end else if (flit_free) begin
        flit_idle_q <= 1'b0;
      end
      hold_valid_q <= (hold_valid_q || take_real) && !flit_open;
    end
  end

  always_ff @(posedge clk) begin
    if (flit_load) begin
      flit_q <= hold_valid_q ? hold_q : itg_lan_flit_t3;
    end
    if (hold_load) begin
      hold_q <= itg_lan_flit_t3;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sub_q <= '0;
    end else if (!sending) begin
      sub_q <= '0;
    end else if (flit_beat) begin
      sub_q <= sub_last ? '0 : sub_q + 1'b1;
    end
  end

  assign flit_words = flit_q;

  // CONFIG parts. Every lane carries the same word, because the peer learns
  // our lane map only from this record. Parts 1 to 7 come from a copy taken
  // with part 0, so the peer always assembles one consistent record.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      part_q <= '0;
    end else if (ctl_tx_state != URA_LINK_CONFIG) begin
      part_q <= '0;
    end else if (phy_tx_ready) begin
      part_q <= part_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (phy_tx_ready && (part_q == '0)) begin
      cfg_snap_q <= ctl_tx_cfg_rec;
    end
  end

  always_comb begin
    if (part_q == '0) begin
      cfg_part_data = ctl_tx_cfg_rec[URA_LAN_CFG_PART_BITS-1:0];
    end else begin
      cfg_part_data = cfg_snap_q[part_q*URA_LAN_CFG_PART_BITS+:URA_LAN_CFG_PART_BITS];
    end
  end

  assign cfg_word = ura_lan_cfg_word(part_q, cfg_part_data);

  // Link-down notice after a DOWN that the peer cannot see for itself. It runs
  // for longer than a marker interval, because the receiver only believes a
  // run that no flit stream between two markers could hold.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      notice_left_q <= '0;
    end else if (ctl_tx_state != URA_LINK_DOWN) begin
      notice_left_q <= '0;
    end else if (ctl_tx_notice) begin
      notice_left_q <= URA_LAN_NOTICE_BITS'(csr_tx_marker_interval) +
          URA_LAN_NOTICE_BITS'(URA_LAN_NOTICE_BEATS);
    end else if (phy_tx_ready && (notice_left_q != '0)) begin
      notice_left_q <= notice_left_q - 1'b1;
    end
  end

  // Next beat
  always_comb begin
    for (int lane = 0; lane < URA_NUM_PHY_LANES; lane++) begin
      out_next[lane] = '0;
      case (sending ? URA_LINK_ACTIVE : ctl_tx_state)
        URA_LINK_DOWN: begin
          if (notice_left_q != '0) begin
            out_next[lane] = ura_lan_ctl_word(URA_LAN_TAG_NOTICE, ura_lan_index_t'(lane), 1'b0,
                                              1'b0, beat_count_q);
          end
        end
        URA_LINK_TRAIN, URA_LINK_RECOVERY: begin
          out_next[lane] = ura_lan_ctl_word(
            URA_LAN_TAG_TRAIN,
            ura_lan_index_t'(lane),
            rx_tx_locked,
            ctl_tx_cfg_rec.fresh,
            beat_count_q
          );
        end
        URA_LINK_DESKEW: begin
          out_next[lane] = ura_lan_ctl_word(URA_LAN_TAG_DESKEW, ura_lan_index_t'(lane),
                                            rx_tx_aligned, 1'b0, beat_count_q);
        end
        URA_LINK_CONFIG: begin
          out_next[lane] = cfg_word;
        end
        URA_LINK_ACTIVE: begin
          if (marker_due) begin
            out_next[lane] = {
              URA_LAN_TAG_MARKER, ura_lan_index_t'(lane), 3'b000, marker_count_q, check_q[lane]
            };
          end else if (flit_valid_q && map_in_use[lane]) begin
            out_next[lane] = flit_words[ura_lan_word_index(width_q, map_logical[lane], sub_q)];
          end
        end
        default: begin
          out_next[lane] = '0;
        end
      endcase
    end
  end

  // PHY output register and beat counters
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_q <= '0;
      beat_count_q <= '0;
    end else if (phy_tx_ready) begin
      out_q <= out_next;
      beat_count_q <= beat_count_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_index_q <= '0;
      marker_count_q <= '0;
      check_q <= '0;
    end else if (!sending) begin
      beat_index_q <= '0;
      marker_count_q <= '0;
      check_q <= '0;
    end else if (phy_tx_ready) begin
      beat_index_q <= (beat_index_q >= csr_tx_marker_interval) ? '0 : beat_index_q + 1'b1;
      if (marker_due) begin
        marker_count_q <= marker_count_q + 1'b1;
        check_q <= '0;
      end else begin
        for (int lane = 0; lane < URA_NUM_PHY_LANES; lane++) begin
          check_q[lane] <= check_q[lane] ^ ura_lan_byte_xor(out_next[lane]);
        end
      end
    end
  end

  assign phy_tx_data = out_q;
  assign tx_flit_valid_t4 = flit_valid_q;
  assign tx_flit_idle_t4 = flit_idle_q;
  assign tx_hold_valid_t4 = hold_valid_q;
  assign tx_marker_load = phy_tx_ready && sending && marker_due;
  assign tx_beat_index = beat_index_q;
  assign tx_lanes_in_use = map_in_use;

endmodule
