// Receive lanes: lock, deskew, framing and destripe
//
// Each physical lane locks on training words and then feeds its own deskew
// FIFO. In DESKEW we pick a beat count a few beats ahead of the reference lane
// and let every lane drop words until its head carries that count, after which
// one aligned beat is read across all good lanes whenever each has a word. From
// the first marker after CONFIG, found by a majority of marker tags, we count
// aligned beats, so marker beats are known by position and flit beats are
// never searched for patterns. At 8 or 4 lanes we gather two or four beats
// into one flit before handing it on.
module ura_lan_rx
  import ura_pkg::*;
  import ura_lan_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [URA_NUM_PHY_LANES-1:0][URA_LANE_BITS-1:0] phy_rx_data,
    input logic [URA_NUM_PHY_LANES-1:0] phy_rx_valid,
    input logic phy_tx_ready,

    input ura_link_state_e ctl_rx_state,
    input logic ctl_rx_relock,
    input logic ctl_rx_framing_enable,
    input logic [URA_LAN_INTERVAL_BITS-1:0] csr_rx_marker_interval,
    input logic [7:0] csr_rx_marker_err_limit,
    input logic [URA_NUM_SPARES-1:0] csr_rx_spare_mask,
    input ura_width_e csr_rx_width_cap,

    output logic rx_ctl_locked,
    output logic rx_ctl_peer_locked,
    output logic rx_ctl_too_few,
    output logic rx_ctl_aligned,
    output logic rx_ctl_peer_aligned,
    output logic rx_ctl_cfg_valid,
    output ura_lan_cfg_rec_t rx_ctl_cfg_rec,
    output logic rx_ctl_framing,
    output logic rx_ctl_link_lost,
    output logic rx_ctl_lane_failed,
    output logic rx_ctl_peer_recovery,
    output logic rx_ctl_peer_down,
    output ura_lan_mask_t rx_ctl_use_lanes,
    output ura_width_e rx_ctl_width,
    output ura_lan_mask_t rx_ctl_good_lanes,
    output ura_lan_mask_t rx_ctl_locked_lanes,
    output logic rx_ctl_reversed,
    output ura_lan_mask_t rx_csr_marker_err,
    output logic [URA_FLIT_WORDS-1:0][URA_PHY_LANE_IDX_BITS-1:0] rx_csr_word_lane,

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
  ura_lan_mask_t head_config;
  logic [URA_NUM_PHY_LANES-1:0][URA_LAN_FIFO_COUNT_BITS-1:0] fifo_count;
  ura_lan_mask_t fifo_pop;
  ura_lan_mask_t fifo_write_enable;
  logic locking;
  logic deskewing;
  logic watching;
  logic watch_tick;
  logic lock_clear;
  logic fifo_clear;
  ura_lan_mask_t notice_seen;
  logic [URA_LAN_NOTICE_BITS-1:0] notice_length;
  ura_lan_index_t notice_lanes;
  logic peer_down_q;

  // Lock state
  ura_lan_mask_t locked_any;
  logic ever_locked_q;
  ura_lan_index_t straight_count;
  ura_lan_index_t reversed_count;
  logic orient_reversed;
  ura_lan_mask_t lock_mask;
  ura_lan_mask_t lock_mask_q;
  ura_lan_mask_t first_lane;
  logic set_beat;
  logic [URA_LAN_FEW_BITS-1:0] few_beats_q;
  logic [URA_LAN_FEW_BITS-1:0] few_sent_q;
  logic [URA_LAN_FEW_BITS-1:0] few_limit;
  logic few_waited;
  logic locked_q;
  logic too_few_q;
  logic reversed_q;
  ura_lan_mask_t good_lanes_q;
  ura_lan_mask_t set_lanes;
  logic lane_dropped;
  logic [URA_LAN_REMAP_BITS-1:0] remap_q;
  logic remapping;
  ura_lan_mask_t read_lanes;
  ura_lan_mask_t use_next;
  ura_lan_mask_t use_lanes_q;
  ura_lan_index_t use_count;
  ura_width_e width_q;
  ura_lan_mask_t peer_lock_word;
  logic peer_locked_q;

  // Lane map
  ura_lan_index_t map_physical[URA_NUM_LANES];
  /* verilator lint_off UNUSEDSIGNAL */  // the logical lane of each physical lane is not needed here
  logic [URA_NUM_PHY_LANES-1:0][3:0] map_logical;
  /* verilator lint_on UNUSEDSIGNAL */
  ura_lan_mask_t map_in_use;
  ura_lan_mask_t rx_in_use;
  ura_lan_index_t rx_lane_physical[URA_NUM_LANES];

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
  logic align_flush;
  logic read_fire;

  // Framing and flit assembly
  ura_lan_mask_t head_marker_tag;
  ura_lan_index_t marker_tag_lanes;
  ura_lan_index_t read_lane_count;
  logic first_marker;
  logic framing_q;
  logic [URA_LAN_INTERVAL_BITS-1:0] beat_index_q;
  logic [URA_LAN_INTERVAL_BITS-1:0] beat_index_next;
  logic beat_marker;
  logic beat_flit;
  logic [URA_LAN_SUB_BITS-1:0] sub_q;
  logic sub_last;
  logic [URA_NUM_LANES-1:0] word_write;
  ura_lan_index_t word_lane[URA_NUM_LANES];
  logic [URA_FLIT_WORDS-1:0][URA_PHY_LANE_IDX_BITS-1:0] word_lane_q;
  ura_lan_word_t [URA_NUM_PHY_LANES-1:0] beat_q;
  ura_lan_mask_t beat_lanes_q;
  ura_lan_mask_t beat_config_q;
  ura_lan_word_t [URA_NUM_LANES-1:0] flit_words_q;
  logic beat_valid_q;
  logic beat_marker_q;
  logic beat_flit_q;
  logic flit_valid_q;

  // CONFIG assembly
  ura_lan_mask_t beat_config;
  ura_lan_mask_t beat_aligned;
  ura_lan_mask_t config_first;
  ura_lan_word_t config_pick;
  /* verilator lint_off UNUSEDSIGNAL */  // only part and data are read
  ura_lan_cfg_word_t cfg_word;
  /* verilator lint_on UNUSEDSIGNAL */
  logic cfg_word_ok;
  logic cfg_accept;
  logic cfg_run_q;
  logic [URA_LAN_PART_BITS-1:0] cfg_expect_q;
  logic [URA_LAN_CFG_PARTS-1:0][URA_LAN_CFG_PART_BITS-1:0] cfg_parts_q;
  logic cfg_valid_q;

  // Lane health
  ura_lan_mask_t starving;
  ura_lan_mask_t failed;
  logic lost_lock;
  logic peer_recovery;
  logic link_lost;

  // Lane controls
  assign notice_length = URA_LAN_NOTICE_BITS'(csr_rx_marker_interval) +
      URA_LAN_NOTICE_BITS'(URA_LAN_NOTICE_WORDS);
  assign locking = (ctl_rx_state == URA_LINK_TRAIN) || (ctl_rx_state == URA_LINK_RECOVERY);
  assign deskewing = (ctl_rx_state == URA_LINK_DESKEW);
  assign watching = locking || deskewing;
  assign lock_clear = (ctl_rx_state == URA_LINK_DOWN) || ctl_rx_relock;
  assign fifo_clear = (ctl_rx_state == URA_LINK_DOWN) || locking || align_flush ||
      (aligning && remapping);
  assign read_lanes = good_lanes_q & ~failed;
  assign fifo_write_enable = (ctl_rx_state == URA_LINK_DESKEW) ||
      (ctl_rx_state == URA_LINK_CONFIG) || (ctl_rx_state == URA_LINK_ACTIVE) ? read_lanes : '0;

  for (genvar lane = 0; lane < URA_NUM_PHY_LANES; lane++) begin : g_lane
    ura_lan_rx_lane #(
        .LANE(lane)
    ) u_rx_lane (
        .clk(clk),
        .rst_n(rst_n),
        .phy_rx_data(phy_rx_data[lane]),
        .phy_rx_valid(phy_rx_valid[lane]),
        .lock_clear(lock_clear),
        .lock_enable(locking),
        .watch_enable(watching),
        .watch_tick(watch_tick),
        .notice_enable(ctl_rx_state != URA_LINK_DOWN),
        .notice_length(notice_length),
        .fifo_clear(fifo_clear),
        .fifo_write_enable(fifo_write_enable[lane]),
        .fifo_pop(fifo_pop[lane]),
        .lane_word_r1(lane_word_r1[lane]),
        .lane_valid_r1(lane_valid_r1[lane]),
        .locked_straight(locked_straight[lane]),
        .locked_reversed(locked_reversed[lane]),
        .notice_seen(notice_seen[lane]),
        .head_valid(head_valid[lane]),
        .head_word(head_word[lane]),
        .head_deskew(head_deskew[lane]),
        .head_config(head_config[lane]),
        .fifo_count(fifo_count[lane]),
        .fifo_overflow(rx_fifo_overflow[lane])
    );
  end

  // Orientation and lock. The orientation with more locked lanes wins, and we
  // call the receiver locked once that set of lanes has stayed the same for
  // long enough that lanes trailing by the skew have joined it.
  always_comb begin
    straight_count = '0;
    reversed_count = '0;
    for (int lane = 0; lane < URA_NUM_PHY_LANES; lane++) begin
      straight_count = straight_count + ura_lan_index_t'(locked_straight[lane]);
      reversed_count = reversed_count + ura_lan_index_t'(locked_reversed[lane]);
    end
  end

  assign orient_reversed = (reversed_count > straight_count);
  assign lock_mask = (orient_reversed ? locked_reversed : locked_straight) & ~failed;
  assign locked_any = locked_straight | locked_reversed;

  // Lock watch tick, any locked lane delivering a word
  assign watch_tick = (lane_valid_r1 & locked_any) != '0;

  // A peer that is still ACTIVE sends flits for up to a marker period after
  // our training words reach it, and their payload can lock lanes, with the
  // locked bit set. We therefore take a lane set, or give up on one of fewer
  // than 4 lanes, only after it has held for a marker interval plus a margin,
  // by which time the peer's own training words have locked the rest. That
  // marker period runs in the beats we send and the peer's drain in its own,
  // so the set must hold for the count in both. Lanes of one beat can arrive
  // in different cycles, so the peer's beats are the words of the lowest lane
  // of the set.
  assign first_lane = lock_mask & (~lock_mask + 1'b1);
  assign set_beat = (lane_valid_r1 & first_lane) != '0;
  assign few_limit = URA_LAN_FEW_BITS'(csr_rx_marker_interval) +
      URA_LAN_FEW_BITS'(URA_LAN_FEW_MARGIN);
  assign few_waited = (few_beats_q >= few_limit) && (few_sent_q >= few_limit);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_mask_q <= '0;
      few_beats_q <= '0;
      few_sent_q <= '0;
      locked_q <= 1'b0;
      too_few_q <= 1'b0;
      reversed_q <= 1'b0;
      good_lanes_q <= '0;
    end else if (lock_clear) begin
      lock_mask_q <= '0;
      few_beats_q <= '0;
      few_sent_q <= '0;
      locked_q <= 1'b0;
      too_few_q <= 1'b0;
      reversed_q <= 1'b0;
      good_lanes_q <= '0;
    end else if (locking) begin
      lock_mask_q <= lock_mask;
      if (lock_mask != lock_mask_q || lock_mask == '0) begin
        few_beats_q <= '0;
        few_sent_q  <= '0;
      end else begin
        if ((few_beats_q < few_limit) && set_beat) begin
          few_beats_q <= few_beats_q + 1'b1;
        end
        if ((few_sent_q < few_limit) && phy_tx_ready) begin
          few_sent_q <= few_sent_q + 1'b1;
        end
      end
      locked_q <= few_waited && (use_count >= ura_lan_index_t'(URA_LAN_MIN_LANES));
      too_few_q <= few_waited && (use_count < ura_lan_index_t'(URA_LAN_MIN_LANES));
      reversed_q <= orient_reversed;
      good_lanes_q <= lock_mask;
    end else if (deskewing) begin
      good_lanes_q <= good_lanes_q & set_lanes;
      too_few_q <= !remapping && (use_count < ura_lan_index_t'(URA_LAN_MIN_LANES));
    end
  end

  // A lane that unlocks in DESKEW leaves the set for good. We rebuild the use
  // mask, width and map, which take URA_LAN_REMAP_CYCLES to settle, on every
  // entry to DESKEW as well, because a lane that unlocks in the last cycles of
  // TRAIN leaves the set after the registers have loaded for the last time. Before
  // alignment the FIFOs stay flushed until then, so alignment starts again on
  // the new set. Once aligned the other lanes stay aligned and reads go on,
  // and only logical lane 0, which carries the peer's aligned bit and CONFIG
  // record, moves to a live lane.
  assign set_lanes = reversed_q ? locked_reversed : locked_straight;
  assign lane_dropped = deskewing && ((good_lanes_q & ~set_lanes) != '0);
  assign remapping = deskewing && (lane_dropped || (remap_q != '0));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      remap_q <= '0;
    end else if (!deskewing) begin
      remap_q <= URA_LAN_REMAP_BITS'(URA_LAN_REMAP_CYCLES);
    end else if (lane_dropped) begin
      remap_q <= URA_LAN_REMAP_BITS'(URA_LAN_REMAP_CYCLES);
    end else if (remap_q != '0) begin
      remap_q <= remap_q - 1'b1;
    end
  end

  // Lanes the peer may use, in its transmit numbering, and our receive width
  always_comb begin
    for (int lane = 0; lane < URA_NUM_PHY_LANES; lane++) begin
      use_next[lane] = reversed_q ? good_lanes_q[LastLane-ura_lan_index_t'(lane)] :
          good_lanes_q[lane];
    end
    use_next[URA_NUM_PHY_LANES-1:URA_NUM_LANES] =
        use_next[URA_NUM_PHY_LANES-1:URA_NUM_LANES] & csr_rx_spare_mask;
  end

  always_comb begin
    use_count = '0;
    for (int lane = 0; lane < URA_NUM_PHY_LANES; lane++) begin
      use_count = use_count + ura_lan_index_t'(use_lanes_q[lane]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      use_lanes_q <= '0;
      width_q <= URA_WIDTH_16;
    end else if (locking || remapping) begin
      use_lanes_q <= use_next;
      width_q <= ura_lan_pick_width(use_count, csr_rx_width_cap);
    end
  end

  ura_lan_map u_map (
      .clk(clk),
      .rst_n(rst_n),
      .map_load(locking || remapping),
      .map_use_lanes(use_lanes_q),
      .map_width(width_q),
      .map_physical(map_physical),
      .map_logical(map_logical),
      .map_in_use(map_in_use)
  );

  // Receive lane map
  always_comb begin
    for (int lane = 0; lane < URA_NUM_LANES; lane++) begin
      rx_lane_physical[lane] = reversed_q ? LastLane - map_physical[lane] : map_physical[lane];
    end
    for (int lane = 0; lane < URA_NUM_PHY_LANES; lane++) begin
      rx_in_use[lane] = reversed_q ? map_in_use[LastLane-ura_lan_index_t'(lane)] : map_in_use[lane];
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
      peer_locked_q <= locking && |(peer_lock_word & good_lanes_q);
    end
  end

  // Link-down notice from the peer on at least three lanes. While locking we
  // take it only once a lane has locked, because until the peer follows us
  // into RECOVERY it may still send flit payload. Lanes unlock again when the
  // notice words start, so we remember that one has locked since the last
  // lock clear.
  always_comb begin
    notice_lanes = '0;
    for (int lane = 0; lane < URA_NUM_PHY_LANES; lane++) begin
      notice_lanes = notice_lanes + ura_lan_index_t'(notice_seen[lane]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ever_locked_q <= 1'b0;
    end else if (lock_clear) begin
      ever_locked_q <= 1'b0;
    end else if (locked_any != '0) begin
      ever_locked_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peer_down_q <= 1'b0;
    end else begin
      peer_down_q <= (notice_lanes >= ura_lan_index_t'(URA_LAN_LOST_LANES)) &&
          (!locking || ever_locked_q);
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

  assign all_hold = &(head_hold | ~read_lanes);
  assign all_valid = &(head_valid | ~read_lanes);
  assign overfill = |(head_overfill & read_lanes);
  assign read_fire = (aligned_q || (aligning && seek_q && !remapping && all_hold)) && all_valid;
  // A bit error in a target word leaves its lane without a hold, and the others
  // overfill. We then flush every FIFO and pick a new target, because popping
  // one word a cycle cannot drain a FIFO that is written every cycle.
  assign align_flush = aligning && seek_q && !read_fire && overfill;

  always_comb begin
    fifo_pop = '0;
    if (read_fire) begin
      fifo_pop = read_lanes;
    end else if (aligning && !seek_q) begin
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
    end else if (ctl_rx_state == URA_LINK_DOWN || locking) begin
      seek_q <= 1'b0;
      target_q <= '0;
      aligned_q <= 1'b0;
    end else if (aligning) begin
      if (remapping) begin
        seek_q <= 1'b0;
      end else if (!seek_q) begin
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

  // Beat framing from the first marker. More than half of the good lanes
  // must carry the marker tag, so one bit error cannot hide the first marker.
  always_comb begin
    marker_tag_lanes = '0;
    read_lane_count  = '0;
    for (int lane = 0; lane < URA_NUM_PHY_LANES; lane++) begin
      marker_tag_lanes = marker_tag_lanes + ura_lan_index_t'(head_marker_tag[lane] &&
                                                             read_lanes[lane]);
      read_lane_count = read_lane_count + ura_lan_index_t'(read_lanes[lane]);
    end
  end

  assign first_marker = ({1'b0, marker_tag_lanes} << 1) > {1'b0, read_lane_count};
  assign beat_index_next = (beat_index_q >= csr_rx_marker_interval) ? '0 : beat_index_q + 1'b1;
  assign beat_marker = framing_q ? (beat_index_q == '0) : first_marker;
  assign beat_flit = framing_q && (beat_index_q != '0);
  assign sub_last = (sub_q == ura_lan_last_sub(width_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      framing_q <= 1'b0;
      beat_index_q <= '0;
      sub_q <= '0;
    end else if (!ctl_rx_framing_enable) begin
      framing_q <= 1'b0;
      beat_index_q <= '0;
      sub_q <= '0;
    end else if (read_fire && (framing_q || first_marker)) begin
      framing_q <= 1'b1;
      beat_index_q <= beat_index_next;
      if (beat_flit) begin
        sub_q <= sub_last ? '0 : sub_q + 1'b1;
      end
    end
  end

  // Destripe. Flit word j comes from logical lane j mod W in beat j div W.
  always_comb begin
    for (int word = 0; word < URA_NUM_LANES; word++) begin
      case (width_q)
        URA_WIDTH_8: begin
          word_lane[word]  = rx_lane_physical[word%8];
          word_write[word] = (2'(word / 8) == sub_q);
        end
        URA_WIDTH_4: begin
          word_lane[word]  = rx_lane_physical[word%4];
          word_write[word] = (2'(word / 4) == sub_q);
        end
        default: begin
          word_lane[word]  = rx_lane_physical[word];
          word_write[word] = 1'b1;
        end
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_q  <= 1'b0;
      beat_lanes_q  <= '0;
      beat_marker_q <= 1'b0;
      beat_flit_q   <= 1'b0;
      flit_valid_q  <= 1'b0;
    end else begin
      beat_valid_q  <= read_fire;
      beat_lanes_q  <= read_lanes;
      beat_marker_q <= read_fire && ctl_rx_framing_enable && beat_marker;
      beat_flit_q   <= read_fire && ctl_rx_framing_enable && beat_flit;
      flit_valid_q  <= read_fire && ctl_rx_framing_enable && beat_flit && sub_last;
    end
  end

  always_ff @(posedge clk) begin
    if (read_fire) begin
      beat_q <= head_word;
      beat_config_q <= head_config;
    end
    for (int word = 0; word < URA_NUM_LANES; word++) begin
      if (read_fire && word_write[word]) begin
        flit_words_q[word] <= head_word[word_lane[word]];
      end
    end
  end

  // Physical receive lane of each flit word, for the per-lane counters. The
  // map only changes while the lanes train.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_lane_q <= '0;
    end else if (!locking) begin
      for (int word = 0; word < URA_NUM_LANES; word++) begin
        word_lane_q[word] <= URA_PHY_LANE_IDX_BITS'(word_lane[word]);
      end
    end
  end

  assign rx_csr_word_lane = word_lane_q;
  assign lan_itg_valid_r2 = flit_valid_q;
  assign lan_itg_flit_r2  = flit_words_q;

  // Peer progress and CONFIG record parts. Every lane carries the same word,
  // so we take the aligned bit from any read lane and each CONFIG part from
  // the lowest read lane whose CONFIG word follows the one before it on that
  // lane, and a lane that dies or sticks after alignment cannot hold up
  // CONFIG.
  for (genvar lane = 0; lane < URA_NUM_PHY_LANES; lane++) begin : g_beat_check
    /* verilator lint_off UNUSEDSIGNAL */  // only tag and flag are read
    ura_lan_ctl_word_t word;
    /* verilator lint_on UNUSEDSIGNAL */
    logic word_ok;
    assign word = beat_q[lane];
    assign word_ok = beat_lanes_q[lane] && ura_lan_crc_ok(beat_q[lane]);
    assign beat_config[lane] = beat_lanes_q[lane] && beat_config_q[lane];
    assign beat_aligned[lane] = beat_config[lane] ||
        (word_ok && (word.tag == URA_LAN_TAG_DESKEW) && word.flag);
  end

  assign config_first = beat_config & (~beat_config + 1'b1);

  always_comb begin
    config_pick = '0;
    for (int lane = 0; lane < URA_NUM_PHY_LANES; lane++) begin
      config_pick = config_pick | (beat_q[lane] & {URA_LANE_BITS{config_first[lane]}});
    end
  end

  assign cfg_word = config_pick;
  assign cfg_word_ok = (beat_config != '0);
  assign rx_ctl_peer_aligned = beat_valid_q && (beat_aligned != '0);

  assign cfg_accept = beat_valid_q && !beat_marker_q && !beat_flit_q && cfg_word_ok &&
      ((cfg_word.part == '0) || (cfg_run_q && (cfg_word.part == cfg_expect_q)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_run_q <= 1'b0;
      cfg_expect_q <= '0;
      cfg_valid_q <= 1'b0;
    end else begin
      cfg_valid_q <= cfg_accept && (cfg_word.part == '1);
      if (beat_valid_q) begin
        cfg_run_q <= cfg_accept && (cfg_word.part != '1);
        cfg_expect_q <= cfg_word.part + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cfg_accept) begin
      cfg_parts_q[cfg_word.part] <= cfg_word.data;
    end
  end

  assign rx_ctl_cfg_valid = cfg_valid_q;
  assign rx_ctl_cfg_rec   = cfg_parts_q;

  // Lane health. A lane whose deskew FIFO runs dry while another lane
  // overfills has lost lock.
  always_comb begin
    for (int lane = 0; lane < URA_NUM_PHY_LANES; lane++) begin
      starving[lane] = aligned_q && read_lanes[lane] && !head_valid[lane] && overfill;
    end
  end

  ura_lan_health u_health (
      .clk(clk),
      .rst_n(rst_n),
      .health_clear(ctl_rx_state == URA_LINK_DOWN),
      .health_relock(lock_clear || lane_dropped),
      .framing(framing_q),
      .beat_marker(beat_marker_q),
      .beat_flit(beat_flit_q),
      .beat_words(beat_q),
      .reversed(reversed_q),
      .read_lanes(read_lanes),
      .starving(starving),
      .csr_marker_err_limit(csr_rx_marker_err_limit),
      .health_failed(failed),
      .health_lost_lock(lost_lock),
      .health_peer_recovery(peer_recovery),
      .health_link_lost(link_lost),
      .health_marker_err(rx_csr_marker_err)
  );

  // Outputs
  assign rx_ctl_locked = locked_q;
  assign rx_ctl_peer_locked = peer_locked_q;
  assign rx_ctl_too_few = too_few_q;
  // DESKEW must not end in the middle of a rebuild of the lane map
  assign rx_ctl_aligned = aligned_q && !remapping;
  assign rx_ctl_framing = framing_q;
  assign rx_ctl_link_lost = link_lost;
  assign rx_ctl_lane_failed = |(failed & rx_in_use) || lost_lock;
  assign rx_ctl_peer_recovery = peer_recovery;
  assign rx_ctl_peer_down = peer_down_q;
  assign rx_ctl_use_lanes = use_lanes_q;
  assign rx_ctl_width = width_q;
  assign rx_ctl_good_lanes = read_lanes;
  assign rx_ctl_locked_lanes = locked_straight | locked_reversed;
  assign rx_ctl_reversed = reversed_q;
  assign rx_marker_beat_r2 = beat_marker_q && beat_valid_q;
  assign rx_beat_index_r1 = beat_index_q;

endmodule
