// Receive lanes: lock, deskew, framing, marker check and destripe
//
// Each physical lane locks on training words and then feeds its own deskew
// FIFO. In DESKEW we pick a beat count a few beats ahead of the reference lane
// and let every lane drop words until its head carries that count, after which
// one aligned beat is read across all good lanes whenever each has a word. From
// the first marker after CONFIG we count aligned beats, so marker beats are
// known by position and flit beats are never searched for patterns.
module ura_lan_rx
  import ura_pkg::*;
  import ura_lan_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [URA_NUM_PHY_LANES-1:0][URA_LANE_BITS-1:0] phy_rx_data,
    input logic [URA_NUM_PHY_LANES-1:0] phy_rx_valid,

    input ura_link_state_e ctl_rx_state,
    input logic ctl_rx_framing_enable,
    input logic [URA_LAN_INTERVAL_BITS-1:0] csr_rx_marker_interval,

    output logic rx_ctl_locked,
    output logic rx_ctl_peer_locked,
    output logic rx_ctl_aligned,
    output logic rx_ctl_peer_aligned,
    output logic rx_ctl_cfg_valid,
    output ura_lan_cfg_rec_t rx_ctl_cfg_rec,
    output logic rx_ctl_framing,
    output logic rx_ctl_link_lost,
    output ura_lan_mask_t rx_ctl_good_lanes,
    output ura_lan_mask_t rx_ctl_locked_lanes,
    output logic rx_ctl_reversed,
    output ura_lan_mask_t rx_csr_marker_err,

    output logic lan_itg_valid_r2,
    output ura_flit_t lan_itg_flit_r2,

    output ura_lan_mask_t rx_fifo_overflow,
    output logic rx_marker_beat_r2,
    output logic [URA_LAN_INTERVAL_BITS-1:0] rx_beat_index_r1
);

  localparam ura_lan_index_t LastLane = ura_lan_index_t'(URA_NUM_PHY_LANES - 1);

  // Per-lane signals
  ura_lan_word_t [URA_NUM_PHY_LANES-1:0] lane_word_r1;
  ura_lan_mask_t lane_valid_r1;
  ura_lan_mask_t locked_straight;
  ura_lan_mask_t locked_reversed;
  ura_lan_mask_t head_valid;
  ura_lan_word_t [URA_NUM_PHY_LANES-1:0] head_word;
  ura_lan_mask_t head_deskew;
  logic [URA_NUM_PHY_LANES-1:0][URA_LAN_FIFO_COUNT_BITS-1:0] fifo_count;
  ura_lan_mask_t fifo_pop;
  ura_lan_mask_t fifo_write_enable;
  logic lock_clear;
  logic lock_enable;
  logic fifo_clear;

  // Lock state
  logic straight_locked;
  logic reversed_locked;
  logic locked_q;
  logic [URA_LAN_SETTLE_BITS-1:0] settle_q;
  logic reversed_q;
  ura_lan_mask_t good_lanes_q;
  ura_lan_mask_t peer_lock_word;
  logic peer_locked_q;

  // Alignment
  logic aligning;
  logic seek_q;
  ura_lan_count_t target_q;
  logic aligned_q;
  ura_lan_index_t reference_lane;
  /* verilator lint_off UNUSEDSIGNAL */  // only the count is read
  ura_lan_ctl_word_t reference_word;
  /* verilator lint_on UNUSEDSIGNAL */
  logic reference_deskew;
  ura_lan_mask_t head_hold;
  ura_lan_mask_t head_overfill;
  logic all_hold;
  logic all_valid;
  logic overfill;
  logic read_fire;

  // Framing
  ura_lan_mask_t head_marker_tag;
  logic all_marker_tag;
  logic framing_q;
  logic [URA_LAN_INTERVAL_BITS-1:0] beat_index_q;
  logic [URA_LAN_INTERVAL_BITS-1:0] beat_index_next;
  logic beat_marker;
  logic beat_flit;

  // Receive lane map and aligned beat
  ura_lan_index_t rx_lane_physical[URA_NUM_LANES];
  ura_lan_word_t [URA_NUM_LANES-1:0] destripe_words;
  ura_lan_word_t [URA_NUM_PHY_LANES-1:0] beat_q;
  ura_lan_word_t [URA_NUM_LANES-1:0] flit_words_q;
  logic beat_valid_q;
  logic beat_marker_q;
  logic flit_valid_q;

  // Beat checks
  /* verilator lint_off UNUSEDSIGNAL */  // only tag and flag are read
  ura_lan_ctl_word_t first_word;
  /* verilator lint_on UNUSEDSIGNAL */
  ura_lan_cfg_word_t [URA_NUM_LANES-1:0] cfg_words;
  logic [URA_NUM_LANES-1:0] cfg_word_ok;
  ura_lan_marker_word_t [URA_NUM_PHY_LANES-1:0] marker_words;
  ura_lan_mask_t marker_found;
  ura_lan_mask_t marker_ok;
  ura_lan_mask_t marker_missing_q;
  ura_lan_check_t [URA_NUM_PHY_LANES-1:0] check_q;
  ura_lan_count_t marker_count_q;
  ura_lan_mask_t marker_err_q;
  logic [URA_LAN_INDEX_BITS-1:0] marker_missing_lanes;

  // Lane controls
  assign lock_clear = (ctl_rx_state == URA_LINK_DOWN);
  assign lock_enable = (ctl_rx_state == URA_LINK_TRAIN);
  assign fifo_clear = (ctl_rx_state == URA_LINK_DOWN) || (ctl_rx_state == URA_LINK_TRAIN);
  assign fifo_write_enable = (ctl_rx_state == URA_LINK_DESKEW) ||
      (ctl_rx_state == URA_LINK_CONFIG) || (ctl_rx_state == URA_LINK_ACTIVE) ? good_lanes_q : '0;

  for (genvar lane = 0; lane < URA_NUM_PHY_LANES; lane++) begin : g_lane
    ura_lan_rx_lane #(
        .LANE(lane)
    ) u_rx_lane (
        .clk(clk),
        .rst_n(rst_n),
        .phy_rx_data(phy_rx_data[lane]),
        .phy_rx_valid(phy_rx_valid[lane]),
        .lock_clear(lock_clear),
        .lock_enable(lock_enable),
        .fifo_clear(fifo_clear),
        .fifo_write_enable(fifo_write_enable[lane]),
        .fifo_pop(fifo_pop[lane]),
        .lane_word_r1(lane_word_r1[lane]),
        .lane_valid_r1(lane_valid_r1[lane]),
        .locked_straight(locked_straight[lane]),
        .locked_reversed(locked_reversed[lane]),
        .head_valid(head_valid[lane]),
        .head_word(head_word[lane]),
        .head_deskew(head_deskew[lane]),
        .fifo_count(fifo_count[lane]),
        .fifo_overflow(rx_fifo_overflow[lane])
    );
  end

  // Orientation and good lanes, frozen when TRAIN ends
  assign straight_locked = &locked_straight[URA_NUM_LANES-1:0];
  assign reversed_locked = &locked_reversed[URA_NUM_PHY_LANES-1:URA_NUM_SPARES];

  // We wait a few cycles after the data lanes lock so that the spares, which
  // may lag by the lane skew, make it into the good-lane mask.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_q <= '0;
      locked_q <= 1'b0;
      reversed_q <= 1'b0;
      good_lanes_q <= '0;
    end else if (ctl_rx_state == URA_LINK_DOWN) begin
      settle_q <= '0;
      locked_q <= 1'b0;
      reversed_q <= 1'b0;
      good_lanes_q <= '0;
    end else if (ctl_rx_state == URA_LINK_TRAIN) begin
      if (!(straight_locked || reversed_locked)) begin
        settle_q <= '0;
      end else if (settle_q != '1) begin
        settle_q <= settle_q + 1'b1;
      end
      locked_q <= (settle_q == '1);
      reversed_q <= !straight_locked && reversed_locked;
      good_lanes_q <= straight_locked ? locked_straight : locked_reversed;
    end
  end

  // Peer lock seen on our good lanes
  for (genvar lane = 0; lane < URA_NUM_PHY_LANES; lane++) begin : g_peer_lock
    /* verilator lint_off UNUSEDSIGNAL */  // only tag and flag are read
    ura_lan_ctl_word_t word;
    /* verilator lint_on UNUSEDSIGNAL */
    assign word = lane_word_r1[lane];
    assign peer_lock_word[lane] = lane_valid_r1[lane] && ura_lan_crc_ok(
        lane_word_r1[lane]
    ) && (((word.tag == URA_LAN_TAG_TRAIN) && word.flag) || (word.tag == URA_LAN_TAG_DESKEW));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peer_locked_q <= 1'b0;
    end else begin
      peer_locked_q <= (ctl_rx_state == URA_LINK_TRAIN) && |(peer_lock_word & good_lanes_q);
    end
  end

  // Receive lane map
  always_comb begin
    for (int lane = 0; lane < URA_NUM_LANES; lane++) begin
      rx_lane_physical[lane] = reversed_q ? LastLane - ura_lan_index_t'(lane) :
          ura_lan_index_t'(lane);
    end
  end

  // Lane alignment
  assign aligning = (ctl_rx_state == URA_LINK_DESKEW) && !aligned_q;
  assign reference_lane = rx_lane_physical[0];
  assign reference_word = head_word[reference_lane];
  assign reference_deskew = head_valid[reference_lane] && head_deskew[reference_lane];

  for (genvar lane = 0; lane < URA_NUM_PHY_LANES; lane++) begin : g_hold
    /* verilator lint_off UNUSEDSIGNAL */  // only tag and count are read
    ura_lan_ctl_word_t word;
    /* verilator lint_on UNUSEDSIGNAL */
    assign word = head_word[lane];
    assign head_hold[lane] = head_valid[lane] && head_deskew[lane] && (word.count == target_q);
    assign head_overfill[lane] = (fifo_count[lane] >= URA_LAN_ALIGN_FILL_LIMIT);
    assign head_marker_tag[lane] = (word.tag == URA_LAN_TAG_MARKER);
  end

  assign all_hold  = &(head_hold | ~good_lanes_q);
  assign all_valid = &(head_valid | ~good_lanes_q);
  assign overfill  = |(head_overfill & good_lanes_q);
  assign read_fire = (aligned_q || (aligning && seek_q && all_hold)) && all_valid;

  always_comb begin
    fifo_pop = '0;
    if (read_fire) begin
      fifo_pop = good_lanes_q;
    end else if (aligning && (!seek_q || overfill)) begin
      fifo_pop = head_valid;
    end else if (aligning) begin
      fifo_pop = head_valid & ~head_hold;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seek_q <= 1'b0;
      target_q <= '0;
      aligned_q <= 1'b0;
    end else if (ctl_rx_state == URA_LINK_DOWN || ctl_rx_state == URA_LINK_TRAIN) begin
      seek_q <= 1'b0;
      target_q <= '0;
      aligned_q <= 1'b0;
    end else if (aligning) begin
      if (!seek_q) begin
        if (reference_deskew) begin
          seek_q   <= 1'b1;
          target_q <= reference_word.count + URA_LAN_ALIGN_AHEAD;
        end
      end else if (read_fire) begin
        seek_q <= 1'b0;
        aligned_q <= 1'b1;
      end else if (overfill) begin
        seek_q <= 1'b0;
      end
    end
  end

  // Beat framing from the first marker
  assign all_marker_tag = &(head_marker_tag | ~good_lanes_q);
  assign beat_index_next = (beat_index_q >= csr_rx_marker_interval) ? '0 : beat_index_q + 1'b1;
  assign beat_marker = framing_q ? (beat_index_q == '0) : all_marker_tag;
  assign beat_flit = framing_q && (beat_index_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      framing_q <= 1'b0;
      beat_index_q <= '0;
    end else if (!ctl_rx_framing_enable) begin
      framing_q <= 1'b0;
      beat_index_q <= '0;
    end else if (read_fire && (framing_q || all_marker_tag)) begin
      framing_q <= 1'b1;
      beat_index_q <= beat_index_next;
    end
  end

  // Destripe and aligned beat register
  always_comb begin
    for (int lane = 0; lane < URA_NUM_LANES; lane++) begin
      destripe_words[lane] = head_word[rx_lane_physical[lane]];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_q  <= 1'b0;
      beat_marker_q <= 1'b0;
      flit_valid_q  <= 1'b0;
    end else begin
      beat_valid_q  <= read_fire;
      beat_marker_q <= read_fire && ctl_rx_framing_enable && beat_marker;
      flit_valid_q  <= read_fire && ctl_rx_framing_enable && beat_flit;
    end
  end

  always_ff @(posedge clk) begin
    if (read_fire) begin
      beat_q <= head_word;
      flit_words_q <= destripe_words;
    end
  end

  assign lan_itg_valid_r2 = flit_valid_q;
  assign lan_itg_flit_r2 = flit_words_q;

  // Peer progress and CONFIG record
  assign first_word = flit_words_q[0];
  assign rx_ctl_peer_aligned = beat_valid_q && ura_lan_crc_ok(
      flit_words_q[0]
  ) && (((first_word.tag == URA_LAN_TAG_DESKEW) && first_word.flag) ||
        (first_word.tag == URA_LAN_TAG_CONFIG));

  assign cfg_words = flit_words_q;
  always_comb begin
    for (int lane = 0; lane < URA_NUM_LANES; lane++) begin
      cfg_word_ok[lane] = (cfg_words[lane].tag == URA_LAN_TAG_CONFIG) &&
          ura_lan_crc_ok(flit_words_q[lane]);
      rx_ctl_cfg_rec[lane*URA_LAN_CFG_LANE_BITS+:URA_LAN_CFG_LANE_BITS] = cfg_words[lane].data;
    end
  end
  assign rx_ctl_cfg_valid = beat_valid_q && !beat_marker_q && !flit_valid_q && (&cfg_word_ok);

  // Marker check
  assign marker_words = beat_q;
  always_comb begin
    for (int lane = 0; lane < URA_NUM_PHY_LANES; lane++) begin
      marker_found[lane] = (marker_words[lane].tag == URA_LAN_TAG_MARKER) &&
          (marker_words[lane].lane == (reversed_q ? ura_lan_mirror(ura_lan_index_t'(lane)) :
          ura_lan_index_t'(lane))) && (marker_words[lane].reserved == '0) &&
          (marker_words[lane].count == marker_count_q);
      marker_ok[lane] = marker_found[lane] && (marker_words[lane].check == check_q[lane]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_q <= '0;
      marker_count_q <= '0;
      marker_err_q <= '0;
      marker_missing_q <= '0;
    end else begin
      marker_err_q <= '0;
      marker_missing_q <= '0;
      if (!framing_q) begin
        check_q <= '0;
        marker_count_q <= '0;
      end else if (beat_marker_q) begin
        check_q <= '0;
        marker_count_q <= marker_count_q + 1'b1;
        marker_err_q <= good_lanes_q & ~marker_ok;
        marker_missing_q <= good_lanes_q & ~marker_found;
      end else if (flit_valid_q) begin
        for (int lane = 0; lane < URA_NUM_PHY_LANES; lane++) begin
          check_q[lane] <= check_q[lane] ^ ura_lan_byte_xor(beat_q[lane]);
        end
      end
    end
  end

  // Only a missing marker counts toward losing the link. A check byte
  // mismatch is what a single bit error gives, and at the specified error rate
  // three of those in one marker period are common.
  always_comb begin
    marker_missing_lanes = '0;
    for (int lane = 0; lane < URA_NUM_PHY_LANES; lane++) begin
      marker_missing_lanes = marker_missing_lanes + URA_LAN_INDEX_BITS'(marker_missing_q[lane]);
    end
  end

  // Outputs
  assign rx_ctl_locked = locked_q;
  assign rx_ctl_peer_locked = peer_locked_q;
  assign rx_ctl_aligned = aligned_q;
  assign rx_ctl_framing = framing_q;
  assign rx_ctl_link_lost = (marker_missing_lanes >= URA_LAN_INDEX_BITS'(URA_LAN_LOST_LANES));
  assign rx_ctl_good_lanes = good_lanes_q;
  assign rx_ctl_locked_lanes = locked_straight | locked_reversed;
  assign rx_ctl_reversed = reversed_q;
  assign rx_csr_marker_err = marker_err_q;
  assign rx_marker_beat_r2 = beat_marker_q && beat_valid_q;
  assign rx_beat_index_r1 = beat_index_q;

endmodule
