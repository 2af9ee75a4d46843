// Transmit lanes: flit register, striping, markers and control words
//
// We pick each beat of the PHY output register from the link state and load it
// only on phy_tx_ready. In ACTIVE the first beat is a marker, then come
// marker_interval flit beats and another marker, and so on. The flit register
// is refilled from retry whenever it is empty or hands its flit to the output
// register in the same cycle, so an idle link never waits for retry.
module ura_lan_tx
  import ura_pkg::*;
  import ura_lan_pkg::*;
(
    input logic clk,
    input logic rst_n,

    output logic [URA_NUM_PHY_LANES-1:0][URA_LANE_BITS-1:0] phy_tx_data,
    input logic phy_tx_ready,

    input logic rty_lan_valid_t3,
    input ura_flit_t itg_lan_flit_t3,
    output logic lan_rty_ready_t3,

    input ura_link_state_e ctl_tx_state,
    input logic rx_tx_locked,
    input logic rx_tx_aligned,
    input ura_lan_cfg_rec_t ctl_tx_cfg_rec,
    input logic [URA_LAN_INTERVAL_BITS-1:0] csr_tx_marker_interval,

    output logic tx_flit_valid_t4,
    output logic tx_marker_load,
    output logic [URA_LAN_INTERVAL_BITS-1:0] tx_beat_index
);

  ura_flit_t flit_q;
  logic flit_valid_q;
  logic active;
  logic flit_load;
  logic flit_take;
  logic marker_due;
  ura_lan_word_t [URA_NUM_LANES-1:0] flit_words;

  ura_lan_word_t [URA_NUM_PHY_LANES-1:0] out_q;
  ura_lan_word_t [URA_NUM_PHY_LANES-1:0] out_next;
  ura_lan_count_t beat_count_q;
  ura_lan_count_t marker_count_q;
  logic [URA_LAN_INTERVAL_BITS-1:0] beat_index_q;
  ura_lan_check_t [URA_NUM_PHY_LANES-1:0] check_q;
  ura_lan_index_t tx_lane_logical[URA_NUM_PHY_LANES];

  assign active = (ctl_tx_state == URA_LINK_ACTIVE);
  assign marker_due = (beat_index_q == '0);

  // Flit register
  assign flit_load = phy_tx_ready && active && !marker_due;
  assign lan_rty_ready_t3 = active && (!flit_valid_q || flit_load);
  assign flit_take = lan_rty_ready_t3 && rty_lan_valid_t3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flit_valid_q <= 1'b0;
    end else if (!active) begin
      flit_valid_q <= 1'b0;
    end else if (lan_rty_ready_t3) begin
      flit_valid_q <= rty_lan_valid_t3;
    end
  end

  always_ff @(posedge clk) begin
    if (flit_take) begin
      flit_q <= itg_lan_flit_t3;
    end
  end

  // Transmit lane map. Logical lane 16 and up means a spare with no flit data.
  always_comb begin
    for (int lane = 0; lane < URA_NUM_PHY_LANES; lane++) begin
      tx_lane_logical[lane] = ura_lan_index_t'(lane);
    end
  end

  // Striping at 16 lanes, word j on logical lane j
  assign flit_words = flit_q;

  // Next beat
  always_comb begin
    for (int lane = 0; lane < URA_NUM_PHY_LANES; lane++) begin
      out_next[lane] = '0;
      case (ctl_tx_state)
        URA_LINK_TRAIN: begin
          out_next[lane] = ura_lan_ctl_word(URA_LAN_TAG_TRAIN, ura_lan_index_t'(lane), rx_tx_locked,
                                            beat_count_q);
        end
        URA_LINK_DESKEW: begin
          out_next[lane] = ura_lan_ctl_word(URA_LAN_TAG_DESKEW, ura_lan_index_t'(lane),
                                            rx_tx_aligned, beat_count_q);
        end
        URA_LINK_CONFIG: begin
          if (tx_lane_logical[lane] < ura_lan_index_t'(URA_NUM_LANES)) begin
            out_next[lane] = ura_lan_cfg_word(
                ctl_tx_cfg_rec[tx_lane_logical[lane]*URA_LAN_CFG_LANE_BITS+:URA_LAN_CFG_LANE_BITS]);
          end else begin
            out_next[lane] = ura_lan_cfg_word('0);
          end
        end
        URA_LINK_ACTIVE: begin
          if (marker_due) begin
            out_next[lane] = {
              URA_LAN_TAG_MARKER, ura_lan_index_t'(lane), 3'b000, marker_count_q, check_q[lane]
            };
          end else if (flit_valid_q && (tx_lane_logical[lane] < ura_lan_index_t'(URA_NUM_LANES)))
          begin
            out_next[lane] = flit_words[tx_lane_logical[lane][3:0]];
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
    end else if (!active) begin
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
  assign tx_marker_load = phy_tx_ready && active && marker_due;
  assign tx_beat_index = beat_index_q;

endmodule
