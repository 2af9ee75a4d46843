`timescale 1ns / 1ps
// Two lanes units back to back through a skewing, reversing and faulty channel
module tb_lan;
  import ura_pkg::*;

  localparam int unsigned SIDES = 2;
  localparam int unsigned LANES = URA_NUM_PHY_LANES;
  localparam int unsigned DATA_LANES = URA_NUM_LANES;
  localparam int unsigned BASE_DELAY = 2;
  localparam int unsigned MAX_SKEW = 3;
  localparam int unsigned PIPE_DEPTH = BASE_DELAY + MAX_SKEW + 1;
  localparam int unsigned LINK_UP_LIMIT = 20000;
  localparam int unsigned RECOVERY_LIMIT = 60000;
  localparam logic [17:0] ALL_LANES = '1;
  localparam logic [17:0] DATA_MASK = 18'h0FFFF;
  // One word in 3125 with a single bad bit is a bit error rate of 1e-5
  localparam int unsigned BER_WORD_ODDS = 3125;

  typedef logic [LANES-1:0][URA_LANE_BITS-1:0] lane_words_t;

  logic clk;
  logic rst_n;

  // DUT connections, one set per side
  lane_words_t tx_data[SIDES];
  logic tx_ready[SIDES];
  lane_words_t rx_data[SIDES];
  logic [LANES-1:0] rx_valid[SIDES];
  logic rty_valid[SIDES];
  ura_flit_t tx_flit[SIDES];
  logic lan_ready[SIDES];
  logic itg_valid[SIDES];
  ura_flit_t itg_flit[SIDES];
  logic [URA_SEQ_BITS-1:0] rx_expected[SIDES];
  logic [URA_SEQ_BITS-1:0] peer_expected[SIDES];
  logic rty_peer_valid[SIDES];
  ura_depths_t own_depth[SIDES];
  ura_depths_t peer_depth[SIDES];
  logic vc_peer_valid[SIDES];
  ura_csr_cfg_t cfg[SIDES];
  logic fatal[SIDES];
  logic link_down[SIDES];
  logic link_active[SIDES];
  ura_fec_e fec_mode[SIDES];
  ura_lan_status_t status[SIDES];
  ura_lan_evt_t evt[SIDES];

  // Channel settings, direction d runs from side d to the other side
  int unsigned rate;
  logic ready_random;
  int unsigned ready_phase[SIDES];
  int unsigned skew[SIDES][LANES];
  logic reversed[SIDES];
  logic [URA_LANE_BITS-1:0] pipe_data[SIDES][LANES][PIPE_DEPTH];
  logic pipe_valid[SIDES][LANES][PIPE_DEPTH];
  logic [LANES-1:0] corrupt[SIDES];
  ura_flit_t flip_mask[SIDES];

  // Lane faults per direction, by transmit physical lane
  logic [LANES-1:0] stuck[SIDES];
  logic [LANES-1:0] silent[SIDES];
  logic [URA_LANE_BITS-1:0] stuck_word[SIDES][LANES];
  logic [LANES-1:0] noisy[SIDES];
  int unsigned noise_odds[SIDES];
  logic [LANES-1:0] faulted[SIDES];
  // Training words still to be sent with a bad CRC-8, per transmit lane
  int unsigned train_damage[SIDES][LANES];

  // One bit error aimed at the next word of a kind on one lane of a direction
  localparam int unsigned TRAP_NONE = 0;
  localparam int unsigned TRAP_TRAIN = 1;
  localparam int unsigned TRAP_TRAIN_LOCKED = 2;
  localparam int unsigned TRAP_DESKEW = 3;
  localparam int unsigned TRAP_DESKEW_ALIGNED = 4;
  localparam int unsigned TRAP_CONFIG = 5;
  localparam int unsigned TRAP_MARKER = 6;
  int unsigned trap_kind[SIDES];
  int unsigned trap_part[SIDES];
  int unsigned trap_lane[SIDES];
  int unsigned trap_skip[SIDES];
  logic trap_hit[SIDES];
  // The trapped lane freezes at the word instead, sending it from then on
  logic trap_stick[SIDES];

  // One receive lane per receiving side watched for a frozen or damaged word:
  // how often the word reached the lane register, whether the lane was
  // locked then and when it unlocked, how many of the two words after the
  // first one were CONFIG words that follow, and how many records were taken
  // in CONFIG once the word had come twice in a row
  int watch_lane[SIDES];
  logic [31:0] watch_word[SIDES];
  logic [31:0] watch_prev[SIDES];
  logic watch_prev_valid[SIDES];
  int unsigned watch_hits[SIDES];
  logic watch_hit_locked[SIDES];
  ura_link_state_e watch_hit_state[SIDES];
  logic watch_locked[SIDES];
  int unsigned watch_unlock_hits[SIDES];
  ura_link_state_e watch_unlock_state[SIDES];
  int unsigned watch_after[SIDES];
  int unsigned watch_read[SIDES];
  logic watch_repeat[SIDES];
  int unsigned watch_records[SIDES];

  // Retry models: flit n of a side is hist[side][n], and a receiver accepts
  // only the flit its own E points at, so every flit arrives in order once.
  ura_flit_t hist[SIDES][$];
  int unsigned next_send[SIDES];
  int unsigned rx_abs[SIDES];
  logic [7:0] e_offset[SIDES];
  logic lenient;
  int unsigned up_offset_max;
  logic noisy_data;
  int unsigned flit_mode;

  // Idle mode: records come now and then, and between them the retry model
  // offers idle NULLs, which lanes may drop or overwrite. They carry one
  // fixed word on every lane and are not numbered.
  logic idle_mode;
  int unsigned record_percent;
  int unsigned records_pending[SIDES];
  logic rty_idle[SIDES];
  logic mon_idle[SIDES];
  logic take_lone_q[SIDES][$];
  int unsigned take_markers_q[SIDES][$];
  int unsigned lone_flits[SIDES];
  int unsigned idle_beats[SIDES];
  longint unsigned lone_worst[SIDES];
  int unsigned dropped[SIDES];
  int unsigned noisy_flits[SIDES];
  logic restart_seen[SIDES];
  int unsigned restarts;
  int unsigned narrow_beats[3];

  // Scoreboard
  ura_flit_t mon_q[SIDES][$];
  longint unsigned take_cycle_q[SIDES][$];
  longint unsigned phy_cycle_q[SIDES][$];
  longint unsigned cycle;
  int unsigned checks;
  logic traffic_check;
  logic [LANES-1:0] marker_err_seen[SIDES];
  logic [LANES-1:0] marker_err_allowed[SIDES];
  int unsigned received[SIDES];
  int unsigned markers_seen[SIDES];
  int unsigned trained_count[SIDES];
  int unsigned down_count[SIDES];
  int unsigned timeout_count[SIDES];
  int unsigned rty_pulses[SIDES];
  int unsigned vc_pulses[SIDES];
  int unsigned marker_errors[SIDES];
  int unsigned recovery_count[SIDES];
  int unsigned seed;

  // PHY monitor state per transmitting side
  int unsigned mon_phase[SIDES];
  int unsigned mon_index[SIDES];
  logic [7:0] mon_count[SIDES];
  logic [7:0] mon_marker_count[SIDES];
  logic [7:0] mon_check[SIDES][LANES];
  logic mon_count_valid[SIDES];
  logic [9:0] mon_interval;
  ura_fec_e mon_fec[SIDES];
  int unsigned mon_fresh[SIDES];
  logic [15:0] mon_parts[SIDES][8];
  int unsigned mon_next_part[SIDES];
  logic [127:0] mon_rec[SIDES];
  int unsigned mon_records[SIDES];
  // The last records sent, and the first one of the current CONFIG
  logic [127:0] sent_records[SIDES][$];
  logic [127:0] first_record[SIDES];
  int unsigned config_passes[SIDES];
  // E the transmitter was given when it loaded the beat now on its lanes, and
  // the E of the record being received. With a slow or random phy_tx_ready the
  // last record part can leave after the side is ACTIVE and has taken flits.
  logic [7:0] mon_loaded_e[SIDES];
  logic [7:0] mon_record_e[SIDES];
  int unsigned mon_sub[SIDES];
  int unsigned mon_width[SIDES];
  int unsigned mon_lane_logical[SIDES][LANES];
  int unsigned mon_since_marker[SIDES];
  int unsigned notice_beats[SIDES];

  // Expected lane use per receiving side
  logic [1:0] spare_enable[SIDES];

  localparam int unsigned MON_IDLE = 0;
  localparam int unsigned MON_CONTROL = 1;
  localparam int unsigned MON_ACTIVE = 2;
  localparam int unsigned MON_FLUSH = 3;
  localparam int unsigned MON_RECOVER = 4;
  localparam int unsigned FRESH_CLEAR = 0;
  localparam int unsigned FRESH_SET = 1;
  localparam int unsigned FRESH_ANY = 2;

  for (genvar side = 0; side < SIDES; side++) begin : g_side
    ura_lan u_lan (
        .clk(clk),
        .rst_n(rst_n),
        .phy_tx_data(tx_data[side]),
        .phy_tx_ready(tx_ready[side]),
        .phy_rx_data(rx_data[side]),
        .phy_rx_valid(rx_valid[side]),
        .rty_lan_valid_t3(rty_valid[side]),
        .rty_lan_idle_t3(rty_idle[side]),
        .itg_lan_flit_t3(tx_flit[side]),
        .lan_rty_ready_t3(lan_ready[side]),
        .lan_itg_valid_r2(itg_valid[side]),
        .lan_itg_flit_r2(itg_flit[side]),
        .rty_lan_rx_expected(rx_expected[side]),
        .lan_rty_peer_expected(peer_expected[side]),
        .lan_rty_peer_valid(rty_peer_valid[side]),
        .rty_lan_peer_ok(1'b1),
        .vc_lan_own_depth(own_depth[side]),
        .lan_vc_peer_depth(peer_depth[side]),
        .lan_vc_peer_valid(vc_peer_valid[side]),
        .csr_all_cfg(cfg[side]),
        .prt_lan_fatal(fatal[side]),
        .lan_all_down(link_down[side]),
        .lan_all_active(link_active[side]),
        .lan_all_fec_mode(fec_mode[side]),
        .lan_csr_status(status[side]),
        .lan_csr_evt(evt[side])
    );
  end

  // Receiver internals read by the CONFIG checks: the lane register stage with
  // its follow bit, the aligned beats and the record
  lane_words_t probe_word[SIDES];
  logic [LANES-1:0] probe_valid[SIDES];
  logic [LANES-1:0] probe_follow[SIDES];
  logic probe_beat_valid[SIDES];
  lane_words_t probe_beat[SIDES];
  logic [LANES-1:0] probe_beat_lanes[SIDES];
  logic probe_record_valid[SIDES];
  logic [127:0] probe_record[SIDES];

  for (genvar side = 0; side < SIDES; side++) begin : g_probe
    assign probe_word[side] = g_side[side].u_lan.u_rx.lane_word_r1;
    assign probe_valid[side] = g_side[side].u_lan.u_rx.lane_valid_r1;
    assign probe_beat_valid[side] = g_side[side].u_lan.u_rx.beat_valid_q;
    assign probe_beat[side] = g_side[side].u_lan.u_rx.beat_q;
    assign probe_beat_lanes[side] = g_side[side].u_lan.u_rx.beat_lanes_q;
    assign probe_record_valid[side] = g_side[side].u_lan.u_rx.rx_ctl_cfg_valid;
    assign probe_record[side] = g_side[side].u_lan.u_rx.rx_ctl_cfg_rec;
    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      assign probe_follow[side][lane] = g_side[side].u_lan.u_rx.g_lane[lane].u_rx_lane.lane_config_q;
    end
  end

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Reference CRC-8 as a polynomial remainder of body * x^8
  function automatic logic [7:0] ref_crc8(logic [23:0] body);
    logic [31:0] rem;
    rem = {body, 8'h00};
    for (int bit_index = 31; bit_index >= 8; bit_index--) begin
      if (rem[bit_index]) begin
        rem[bit_index-:9] = rem[bit_index-:9] ^ 9'h107;
      end
    end
    return rem[7:0];
  endfunction

  string step_name = "reset";

  task automatic fail(string reason);
    $display("FAIL lan %s (%s, cycle %0d)", reason, step_name, cycle);
    $fatal(1, reason);
  endtask

  // Training word of a lane as the reference format gives it
  function automatic logic [31:0] training_word(int unsigned lane, logic locked, logic [7:0] count);
    logic [23:0] body;
    body = {8'hB5, 5'(lane), locked, 2'b00, count};
    return {body, ref_crc8(body)};
  endfunction

  // Link-down notice word of a lane as the reference format gives it
  function automatic logic [31:0] notice_word(int unsigned lane, logic [7:0] count);
    logic [23:0] body;
    body = {8'h2B, 5'(lane), 3'b000, count};
    return {body, ref_crc8(body)};
  endfunction

  function automatic ura_flit_t random_flit(int unsigned index);
    ura_flit_t   flit;
    int unsigned kind;
    if (flit_mode == 2) begin
      // Flit n holds, for the lane each word travels on at 16 lanes, training
      // words on lanes 0 to 3 and notice words on the rest, all with beat
      // count n, so back-to-back flits form runs on every lane
      for (int word = 0; word < URA_FLIT_WORDS; word++) begin
        flit[32*word+:32] = (word < 4) ? training_word(word, 1'b0, 8'(index)) :
            notice_word(word, 8'(index));
      end
      return flit;
    end
    if (flit_mode == 3) begin
      // Training words with the locked bit on lanes 1 to 3, beat count n in
      // flit n, and random words elsewhere
      for (int word = 0; word < URA_FLIT_WORDS; word++) begin
        flit[32*word+:32] = (word >= 1 && word <= 3) ? training_word(word, 1'b1, 8'(index)) :
            $urandom;
      end
      return flit;
    end
    kind = (flit_mode == 1) ? 8 : $urandom_range(7);
    for (int word = 0; word < URA_FLIT_WORDS; word++) begin
      case (kind)
        // Payload that looks like markers, training and CONFIG words
        0: flit[32*word+:32] = {8'h4D, 5'(word), 3'b000, 8'(cycle), 8'($urandom)};
        1: flit[32*word+:32] = {8'hB5, 5'(word), 3'b100, 8'(cycle), 8'h00};
        2: begin
          flit[32*word+:32] = {8'hC3, 16'($urandom), 8'h00};
          flit[32*word+:8]  = ref_crc8(flit[32*word+8+:24]);
        end
        // Valid training words for the lane each word travels on at 16 lanes
        8: flit[32*word+:32] = training_word(word, 1'($urandom), 8'($urandom));
        default: flit[32*word+:32] = $urandom;
      endcase
    end
    return flit;
  endfunction

  function automatic logic [31:0] idle_word(int side);
    return {16'hE1D1, 16'(side)};
  endfunction

  function automatic logic is_idle_flit(int side, ura_flit_t flit, int unsigned words);
    for (int word = 0; word < words; word++) begin
      if (flit[32*word+:32] != idle_word(side)) return 1'b0;
    end
    return 1'b1;
  endfunction

  // First beat of an idle NULL: every lane in use carries the idle word
  function automatic logic is_idle_beat(int side, lane_words_t words);
    for (int lane = 0; lane < LANES; lane++) begin
      if (mon_lane_logical[side][lane] < mon_width[side] && words[lane] != idle_word(side)) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic ura_flit_t flit_at(int side, int unsigned index);
    while (hist[side].size() <= index) hist[side].push_back(random_flit(hist[side].size()));
    return hist[side][index];
  endfunction

  function automatic logic trap_match(int dir, logic [31:0] word);
    case (trap_kind[dir])
      TRAP_TRAIN: return word[31:24] == 8'hB5 && !word[18];
      TRAP_TRAIN_LOCKED: return word[31:24] == 8'hB5 && word[18];
      TRAP_DESKEW: return word[31:24] == 8'h96 && !word[18];
      TRAP_DESKEW_ALIGNED: return word[31:24] == 8'h96 && word[18];
      TRAP_CONFIG: return word[31:27] == 5'b11000 && word[26:24] == 3'(trap_part[dir]);
      TRAP_MARKER: return word[31:24] == 8'h4D && word[15:8] == 8'h00;
      default: return 1'b0;
    endcase
  endfunction

  function automatic logic [31:0] channel_word(int dir, int lane);
    logic [31:0] word;
    word = tx_data[dir][lane] ^ 32'(corrupt[dir][lane] && tx_ready[dir]);
    if (tx_ready[dir] && lane == trap_lane[dir] && trap_match(dir, word)) begin
      if (trap_skip[dir] != 0) begin
        trap_skip[dir]--;
      end else begin
        if (trap_stick[dir]) begin
          stuck_word[dir][lane] = word;
          stuck[dir][lane] = 1'b1;
        end else begin
          // The first marker is hit in its tag, the other words anywhere
          word[(trap_kind[dir]==TRAP_MARKER)?24+$urandom_range(7) : $urandom_range(31)] ^= 1'b1;
        end
        watch_start(1 - dir, reversed[dir] ? LANES - 1 - lane : lane, word);
        trap_kind[dir] = TRAP_NONE;
        trap_hit[dir]  = 1'b1;
      end
    end
    if (tx_ready[dir] && train_damage[dir][lane] != 0 && word[31:24] == 8'hB5) begin
      word[0] ^= 1'b1;
      train_damage[dir][lane]--;
    end
    if (stuck[dir][lane]) word = stuck_word[dir][lane];
    if (noisy[dir][lane] && tx_ready[dir] && ($urandom % noise_odds[dir]) == 0) begin
      word[$urandom%32] ^= 1'b1;
    end
    return word;
  endfunction

  function automatic void watch_start(int side, int unsigned lane, logic [31:0] word);
    watch_lane[side] = int'(lane);
    watch_word[side] = word;
    watch_prev_valid[side] = 1'b0;
    watch_hits[side] = 0;
    watch_hit_locked[side] = 1'b0;
    watch_locked[side] = 1'b1;
    watch_unlock_hits[side] = 0;
    watch_after[side] = 0;
    watch_read[side] = 0;
    watch_repeat[side] = 1'b0;
    watch_records[side] = 0;
  endfunction

  function automatic logic config_good(logic [31:0] word);
    return word[31:27] == 5'b11000 && ref_crc8(word[31:8]) == word[7:0];
  endfunction

  // Watched receive lane, from the lane register stage
  always @(posedge clk) begin
    for (int side = 0; side < SIDES; side++) begin
      int lane;
      logic [31:0] word;
      lane = watch_lane[side];
      if (rst_n && lane >= 0) begin
        if (watch_locked[side] && !status[side].rx_locked_lanes[lane]) begin
          watch_locked[side] = 1'b0;
          watch_unlock_hits[side] = watch_hits[side];
          watch_unlock_state[side] = status[side].state;
        end
        if (probe_valid[side][lane]) begin
          word = probe_word[side][lane];
          if (watch_after[side] != 0) begin
            watch_after[side]--;
            if (config_good(word) && probe_follow[side][lane]) watch_read[side]++;
          end
          if (word == watch_word[side]) begin
            if (watch_hits[side] == 0) begin
              watch_hit_locked[side] = status[side].rx_locked_lanes[lane];
              watch_hit_state[side] = status[side].state;
              watch_after[side] = 2;
            end
            if (watch_prev_valid[side] && watch_prev[side] == word) watch_repeat[side] = 1'b1;
            watch_hits[side]++;
          end
          watch_prev[side] = word;
          watch_prev_valid[side] = 1'b1;
        end
        if (watch_repeat[side] && probe_record_valid[side] &&
            status[side].state == URA_LINK_CONFIG) begin
          watch_records[side]++;
        end
      end
    end
  end

  // Channel with per-lane skew, optional reversal and lane faults
  always @(posedge clk) begin
    for (int dir = 0; dir < SIDES; dir++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        pipe_data[dir][lane][0]  <= channel_word(dir, lane);
        pipe_valid[dir][lane][0] <= tx_ready[dir] && rst_n && !silent[dir][lane];
        for (int stage = 1; stage < PIPE_DEPTH; stage++) begin
          pipe_data[dir][lane][stage]  <= pipe_data[dir][lane][stage-1];
          pipe_valid[dir][lane][stage] <= pipe_valid[dir][lane][stage-1];
        end
      end
    end
  end

  always_comb begin
    for (int dir = 0; dir < SIDES; dir++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        int unsigned source;
        source = reversed[dir] ? LANES - 1 - lane : lane;
        rx_data[1-dir][lane] = pipe_data[dir][source][BASE_DELAY+skew[dir][source]];
        rx_valid[1-dir][lane] = pipe_valid[dir][source][BASE_DELAY+skew[dir][source]];
      end
    end
  end

  // A received flit is accepted when it is the one the receiver's E points at.
  // Anything else fails, unless a recovery may have cut flits short, in which
  // case it is dropped and comes again in the replay.
  task automatic receive_flit(int side);
    int src;
    ura_flit_t expected;
    ura_flit_t diff;
    src = 1 - side;
    if (is_idle_flit(src, itg_flit[side], URA_FLIT_WORDS)) return;
    expected = flit_at(src, rx_abs[side]);
    diff = itg_flit[side] ^ expected;
    if (diff != '0) begin
      if (flip_mask[src] != '0 && diff == flip_mask[src]) begin
        flip_mask[src] = '0;
      end else if (noisy_data && $countones(diff) <= 8) begin
        noisy_flits[side]++;
      end else if (lenient) begin
        dropped[side]++;
        return;
      end else begin
        fail($sformatf("side %0d flit %0d differs from the sent flit", side, rx_abs[side]));
      end
    end
    // At full rate a flit leaves r2 two cycles after its last lane word arrives
    if (rate == 1 && !ready_random && !lenient && phy_cycle_q[src].size() != 0) begin
      longint unsigned delay;
      int unsigned skew_max;
      skew_max = 0;
      for (int lane = 0; lane < LANES; lane++) begin
        if (skew[src][lane] > skew_max) skew_max = skew[src][lane];
      end
      delay = cycle - phy_cycle_q[src][0];
      if (delay != 3 + BASE_DELAY + skew_max) begin
        fail($sformatf("side %0d flit took %0d cycles from the far PHY", side, delay));
      end
      checks++;
    end
    if (phy_cycle_q[src].size() != 0) void'(phy_cycle_q[src].pop_front());
    rx_abs[side]++;
    received[side]++;
    checks++;
  endtask

  // PHY ready strobes, retry models, receive scoreboard and event counts
  always @(posedge clk) begin
    cycle <= cycle + 1;
    for (int side = 0; side < SIDES; side++) begin
      tx_ready[side] <= ready_random ?
          ($urandom_range(rate - 1) == 0) : ((cycle + 1 + ready_phase[side]) % rate) == 0;
    end
    if (rst_n) begin
      for (int side = 0; side < SIDES; side++) begin
        if (itg_valid[side] && traffic_check) receive_flit(side);
        if (evt[side].trained) trained_count[side]++;
        if (evt[side].down) down_count[side]++;
        if (evt[side].train_timeout) timeout_count[side]++;
        if (evt[side].recovery) recovery_count[side]++;
        if (link_down[side] && status[side].state == URA_LINK_CONFIG) begin
          restart_seen[side] = 1'b1;
          restarts++;
        end
        if (evt[side].marker_err != '0) begin
          marker_errors[side]++;
          marker_err_seen[side] |= evt[side].marker_err;
          if (traffic_check && (evt[side].marker_err & ~marker_err_allowed[side]) != '0) begin
            fail($sformatf("side %0d marker error %h", side, evt[side].marker_err));
          end
        end
      end
      for (int side = 0; side < SIDES; side++) begin
        int unsigned send_before;
        send_before = next_send[side];
        if (lan_ready[side] && rty_valid[side] && !rty_idle[side]) begin
          take_lone_q[side].push_back(mon_q[side].size() == 0);
          take_markers_q[side].push_back(markers_seen[side]);
          mon_q[side].push_back(tx_flit[side]);
          take_cycle_q[side].push_back(cycle);
          next_send[side]++;
          if (records_pending[side] != 0) records_pending[side]--;
        end
        if (rty_peer_valid[side]) begin
          rty_pulses[side]++;
          if (!(restart_seen[0] || restart_seen[1]) && peer_expected[side] != rx_expected[1-side])
          begin
            fail($sformatf(
                 "side %0d peer E %0h, expected %0h", side, peer_expected[side], rx_expected[1-side]
                 ));
          end
          // Replay from the peer's E. The flit taken in this cycle still
          // comes from the old pointer, as in the retry unit.
          if (rx_abs[1-side] != send_before) next_send[side] = rx_abs[1-side];
          checks++;
        end
        if (vc_peer_valid[side]) begin
          vc_pulses[side]++;
          if (peer_depth[side] != own_depth[1-side]) begin
            fail($sformatf("side %0d peer depths differ", side));
          end
          checks++;
        end
        // DOWN clears the retry state of a side
        if (link_down[side]) begin
          hist[side].delete();
          next_send[side] = 0;
          rx_abs[side] = 0;
          phy_cycle_q[side].delete();
          records_pending[side] = 0;
        end
      end
      for (int side = 0; side < SIDES; side++) begin
        if (idle_mode && link_active[side] && $urandom_range(99) < record_percent) begin
          records_pending[side]++;
        end
        if (idle_mode && records_pending[side] == 0) begin
          rty_idle[side] <= 1'b1;
          tx_flit[side]  <= {URA_FLIT_WORDS{idle_word(side)}};
        end else begin
          rty_idle[side] <= 1'b0;
          tx_flit[side]  <= flit_at(side, next_send[side]);
        end
        rx_expected[side] <= 8'(rx_abs[side]) + e_offset[side];
      end
    end
  end

  // PHY monitor: decodes every transmitted beat from the word formats alone
  always @(posedge clk) begin
    if (rst_n) begin
      for (int side = 0; side < SIDES; side++) begin
        if (status[side].state == URA_LINK_DOWN && mon_phase[side] != MON_IDLE) begin
          mon_phase[side] = MON_FLUSH;
          mon_count_valid[side] = 1'b0;
          mon_q[side].delete();
          take_cycle_q[side].delete();
          take_lone_q[side].delete();
          take_markers_q[side].delete();
        end
        if (status[side].state == URA_LINK_RECOVERY && mon_phase[side] == MON_ACTIVE) begin
          mon_phase[side] = MON_RECOVER;
          mon_count_valid[side] = 1'b0;
          mon_q[side].delete();
          take_cycle_q[side].delete();
          take_lone_q[side].delete();
          take_markers_q[side].delete();
        end
        if (tx_ready[side]) begin
          monitor_beat(side);
          mon_loaded_e[side] = rx_expected[side];
        end
      end
    end
  end

  // Records taken by each receiver. Every record taken in CONFIG must be one
  // of the last the peer sent. We also count the aligned beats that carry a
  // CONFIG word until the first record is taken, and note the part of the
  // first and whether deskew words came just before it.
  int unsigned record_beats[SIDES];
  int unsigned record_first_part[SIDES];
  logic record_after_deskew[SIDES];
  logic beat_deskew[SIDES];
  logic record_taken[SIDES];
  int unsigned record_taken_beats[SIDES];
  logic [127:0] record_taken_value[SIDES];
  logic first_pass_check;

  always @(posedge clk) begin
    for (int side = 0; side < SIDES; side++) begin
      if (!rst_n || status[side].state inside {URA_LINK_DOWN, URA_LINK_TRAIN, URA_LINK_RECOVERY})
      begin
        record_beats[side] = 0;
        record_taken[side] = 1'b0;
        beat_deskew[side] = 1'b0;
      end else begin
        if (probe_record_valid[side] && status[side].state == URA_LINK_CONFIG) begin
          if (!record_sent(1 - side, probe_record[side])) begin
            fail($sformatf("side %0d took CONFIG record %h, not one its peer sent", side,
                           probe_record[side]));
          end
          if (!record_taken[side]) begin
            record_taken[side] = 1'b1;
            record_taken_beats[side] = record_beats[side];
            record_taken_value[side] = probe_record[side];
          end
          checks++;
        end
        if (probe_beat_valid[side]) begin
          int first;
          first = -1;
          for (int lane = LANES - 1; lane >= 0; lane--) begin
            if (probe_beat_lanes[side][lane] && config_good(probe_beat[side][lane])) first = lane;
          end
          if (first >= 0) begin
            if (record_beats[side] == 0) begin
              record_first_part[side] = int'(probe_beat[side][first][26:24]);
              record_after_deskew[side] = beat_deskew[side];
            end
            record_beats[side]++;
          end
          beat_deskew[side] = 1'b0;
          for (int lane = 0; lane < LANES; lane++) begin
            if (probe_beat_lanes[side][lane] && probe_beat[side][lane][31:24] == 8'h96 &&
                ref_crc8(probe_beat[side][lane][31:8]) == probe_beat[side][lane][7:0]) begin
              beat_deskew[side] = 1'b1;
            end
          end
        end
      end
    end
  end

  function automatic logic record_sent(int side, logic [127:0] record);
    foreach (sent_records[side][index]) begin
      if (sent_records[side][index] == record) return 1'b1;
    end
    return 1'b0;
  endfunction

  // On a clean link each receiver takes the peer's first record, which
  // starts with part 0 right after its deskew words, from the first eight
  // beats of CONFIG words
  task automatic check_first_pass();
    for (int side = 0; side < SIDES; side++) begin
      if (!record_taken[side]) fail($sformatf("side %0d took no CONFIG record", side));
      if (!record_after_deskew[side] || record_first_part[side] != 0) begin
        fail($sformatf("side %0d read CONFIG part %0d first, after deskew words %0b", side,
                       record_first_part[side], record_after_deskew[side]));
      end
      if (record_taken_beats[side] != 8) begin
        fail($sformatf("side %0d took its first CONFIG record after %0d CONFIG beats, not 8", side,
                       record_taken_beats[side]));
      end
      if (record_taken_value[side] != first_record[1-side]) begin
        fail($sformatf("side %0d first CONFIG record %h, the peer's first was %h", side,
                       record_taken_value[side], first_record[1-side]));
      end
      checks += 3;
    end
  endtask

  // Lane map of one direction from the lane-use mask its receiver sent
  task automatic monitor_map(int side);
    logic [127:0] record;
    int unsigned rank;
    record = mon_rec[1-side];
    case (record[12:11])
      2'd1: mon_width[side] = 8;
      2'd2: mon_width[side] = 4;
      default: mon_width[side] = 16;
    endcase
    rank = 0;
    for (int lane = 0; lane < LANES; lane++) begin
      mon_lane_logical[side][lane] = LANES;
      if (record[16+lane] && rank < mon_width[side]) begin
        mon_lane_logical[side][lane] = rank;
        rank++;
      end
    end
    if (rank != mon_width[side]) fail($sformatf("side %0d lane-use mask too small", side));
  endtask

  // Receive lanes the receiving side may offer, in transmit lane numbers
  function automatic logic [LANES-1:0] expected_use(int rx_side);
    return ~faulted[1-rx_side] & {spare_enable[rx_side], 16'hFFFF};
  endfunction

  function automatic int unsigned expected_width(int rx_side);
    int unsigned count;
    int unsigned width;
    count = $countones(expected_use(rx_side));
    width = (count >= 16) ? 16 : (count >= 8) ? 8 : 4;
    if (cfg[rx_side].width_cap == URA_WIDTH_8 && width > 8) width = 8;
    if (cfg[rx_side].width_cap == URA_WIDTH_4) width = 4;
    return width;
  endfunction

  task automatic check_record(int side);
    logic [127:0] record;
    int unsigned width;
    record = mon_rec[side];
    width  = (record[12:11] == 2'd1) ? 8 : (record[12:11] == 2'd2) ? 4 : 16;
    if (!restart_seen[side] && record[7:0] != mon_record_e[side]) fail("CONFIG E differs");
    if (record[8] != mon_fec[side]) fail("CONFIG FEC mode differs");
    if (mon_fresh[side] == FRESH_SET && !record[9]) fail("CONFIG fresh start flag missing");
    if (mon_fresh[side] == FRESH_CLEAR && record[9]) fail("CONFIG fresh start flag set");
    if (record[33:16] != expected_use(side)) begin
      fail($sformatf(
           "side %0d CONFIG lane-use mask %h, expected %h", side, record[33:16], expected_use(side)
           ));
    end
    if (width != expected_width(side)) begin
      fail($sformatf("side %0d CONFIG width %0d, expected %0d", side, width, expected_width(side)));
    end
    if (record[103:48] != own_depth[side]) fail("CONFIG depths differ");
    checks++;
  endtask

  task automatic monitor_beat(int side);
    lane_words_t words;
    logic [7:0] tag;
    logic all_marker;
    logic all_training;
    logic all_notice;
    words = tx_data[side];
    tag = words[0][31:24];
    all_marker = 1'b1;
    all_training = 1'b1;

    // Link-down notice, only after a DOWN the peer cannot see for itself
    all_notice = 1'b1;
    for (int lane = 0; lane < LANES; lane++) begin
      if (words[lane][31:24] != 8'h2B) all_notice = 1'b0;
    end
    if (all_notice && mon_phase[side] != MON_ACTIVE) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (words[lane][31:16] != {8'h2B, 5'(lane), 3'b000} || words[lane][15:8] != words[0][15:8] ||
            ref_crc8(
                words[lane][31:8]
            ) != words[lane][7:0]) begin
          fail($sformatf("side %0d lane %0d bad notice word %h", side, lane, words[lane]));
        end
      end
      // The output register may still show the last notice beat in TRAIN
      if (!(status[side].state inside {URA_LINK_DOWN, URA_LINK_TRAIN})) begin
        fail($sformatf("side %0d notice in state %0d", side, status[side].state));
      end
      notice_beats[side]++;
      mon_count_valid[side] = 1'b0;
      if (mon_phase[side] != MON_IDLE) mon_phase[side] = MON_FLUSH;
      checks++;
      return;
    end
    for (int lane = 0; lane < LANES; lane++) begin
      if (words[lane][31:24] != 8'h4D) all_marker = 1'b0;
      if (words[lane][31:24] != 8'hB5) all_training = 1'b0;
    end

    // The output register may still hold one beat from before DOWN or RECOVERY
    if (mon_phase[side] == MON_FLUSH || mon_phase[side] == MON_RECOVER) begin
      if (words == '0) begin
        mon_phase[side] = MON_IDLE;
        return;
      end
      if (!all_training) return;
      mon_phase[side] = MON_CONTROL;
    end

    if (mon_phase[side] == MON_ACTIVE) begin
      monitor_active(side, words);
      return;
    end

    if (words == '0) begin
      mon_count_valid[side] = 1'b0;
      return;
    end

    if (mon_phase[side] == MON_CONTROL && all_marker) begin
      mon_phase[side] = MON_ACTIVE;
      mon_index[side] = 0;
      mon_sub[side] = 0;
      mon_marker_count[side] = '0;
      for (int lane = 0; lane < LANES; lane++) mon_check[side][lane] = '0;
      monitor_map(side);
      monitor_active(side, words);
      return;
    end

    // Training, deskew and CONFIG words
    mon_phase[side] = MON_CONTROL;
    for (int lane = 0; lane < LANES; lane++) begin
      if (words[lane][31:24] != tag) begin
        fail($sformatf(
             "side %0d lane %0d tag %h in a beat of %h", side, lane, words[lane][31:24], tag));
      end
      if (ref_crc8(words[lane][31:8]) != words[lane][7:0]) begin
        fail($sformatf("side %0d lane %0d bad CRC-8 in %h", side, lane, words[lane]));
      end
      if (tag[7:3] != 5'b11000 && words[lane][23:19] != 5'(lane)) begin
        fail($sformatf("side %0d lane %0d carries lane number %0d", side, lane, words[lane][23:19]
             ));
      end
      if (tag[7:3] == 5'b11000 && words[lane] != words[0]) begin
        fail($sformatf("side %0d CONFIG words differ between lanes", side));
      end
    end
    checks++;
    if (tag == 8'hB5 || tag == 8'h96) begin
      if (mon_count_valid[side] && words[0][15:8] != mon_count[side] + 8'd1) begin
        fail($sformatf("side %0d beat count jumped", side));
      end
      mon_count[side] = words[0][15:8];
      mon_count_valid[side] = 1'b1;
      config_passes[side] = 0;
    end else if (tag[7:3] == 5'b11000) begin
      int unsigned part;
      part = int'(tag[2:0]);
      mon_count_valid[side] = 1'b0;
      if (part != 0 && part != mon_next_part[side]) fail("CONFIG part out of order");
      mon_parts[side][part] = words[0][23:8];
      mon_next_part[side]   = (part + 1) % 8;
      if (part == 0) mon_record_e[side] = mon_loaded_e[side];
      if (part == 7) begin
        for (int index = 0; index < 8; index++) begin
          mon_rec[side][16*index+:16] = mon_parts[side][index];
        end
        mon_records[side]++;
        if (config_passes[side] == 0) first_record[side] = mon_rec[side];
        config_passes[side]++;
        sent_records[side].push_back(mon_rec[side]);
        if (sent_records[side].size() > 4) void'(sent_records[side].pop_front());
        check_record(side);
      end
    end else begin
      fail($sformatf("side %0d sent unknown tag %h", side, tag));
    end
  endtask

  task automatic monitor_active(int side, lane_words_t words);
    if (mon_index[side] == 0) begin
      if (mon_sub[side] != 0) fail($sformatf("side %0d marker inside a flit", side));
      for (int lane = 0; lane < LANES; lane++) begin
        if (words[lane] != {8'h4D, 5'(lane), 3'b000, mon_marker_count[side], mon_check[side][lane]})
        begin
          fail($sformatf(
               "side %0d lane %0d marker %h at marker beat %0d",
               side,
               lane,
               words[lane],
               mon_marker_count[side]
               ));
        end
        mon_check[side][lane] = '0;
      end
      mon_marker_count[side]++;
      markers_seen[side]++;
      mon_since_marker[side] = 0;
      checks++;
    end else if (mon_sub[side] == 0 && is_idle_beat(side, words)) begin
      // An idle NULL that was not overwritten
      mon_idle[side] = 1'b1;
      idle_beats[side]++;
      mon_since_marker[side]++;
      mon_sub[side] = (mon_width[side] == DATA_LANES) ? 0 : 1;
      if (mon_sub[side] == 0) mon_idle[side] = 1'b0;
      checks++;
    end else if (mon_idle[side]) begin
      mon_since_marker[side]++;
      if ((mon_sub[side] + 1) * mon_width[side] == DATA_LANES) begin
        mon_sub[side]  = 0;
        mon_idle[side] = 1'b0;
      end else begin
        mon_sub[side]++;
      end
    end else begin
      int unsigned width;
      width = mon_width[side];
      if (mon_q[side].size() == 0) fail($sformatf("side %0d flit beat with no flit taken", side));
      // A record that found no other flit ahead leaves in the first beat
      // after the flit register takes it and is sent in the next, plus one
      // beat for a marker on the way
      if (idle_mode && mon_sub[side] == 0 && take_lone_q[side][0]) begin
        longint unsigned delay;
        longint unsigned bound;
        delay = cycle - take_cycle_q[side][0];
        bound = 2 * rate + ((markers_seen[side] != take_markers_q[side][0]) ? rate : 0);
        if (delay > lone_worst[side]) lone_worst[side] = delay;
        if (delay > bound) begin
          fail($sformatf("side %0d lone flit took %0d cycles to the PHY, bound %0d", side, delay,
                         bound));
        end
        lone_flits[side]++;
        checks++;
      end
      for (int lane = 0; lane < LANES; lane++) begin
        logic [31:0] expected;
        int unsigned logical;
        logical  = mon_lane_logical[side][lane];
        expected = (logical < width) ? mon_q[side][0][32*(mon_sub[side]*width+logical)+:32] : '0;
        if (words[lane] != expected) begin
          fail($sformatf(
               "side %0d lane %0d word %h differs from %h (beat %0d.%0d, %0d queued)",
               side,
               lane,
               words[lane],
               expected,
               mon_index[side],
               mon_sub[side],
               mon_q[side].size()
               ));
        end
      end
      // Two cycles from the ready handshake to the PHY, three for the two
      // flits that a marker beat holds back
      if (rate == 1 && !ready_random && width == 16) begin
        longint unsigned delay;
        delay = cycle - take_cycle_q[side][0];
        if (!(delay == 2 || (delay == 3 && mon_since_marker[side] < 2))) begin
          fail($sformatf("side %0d flit took %0d cycles to the PHY", side, delay));
        end
      end
      mon_since_marker[side]++;
      narrow_beats[(width==16)?0 : (width==8)?1 : 2]++;
      if (mon_sub[side] * width + width == DATA_LANES) begin
        phy_cycle_q[side].push_back(cycle);
        void'(mon_q[side].pop_front());
        void'(take_cycle_q[side].pop_front());
        void'(take_lone_q[side].pop_front());
        void'(take_markers_q[side].pop_front());
        mon_sub[side] = 0;
      end else begin
        mon_sub[side]++;
      end
      checks++;
    end
    for (int lane = 0; lane < LANES; lane++) begin
      if (mon_index[side] != 0) begin
        mon_check[side][lane] ^= words[lane][31:24] ^ words[lane][23:16] ^ words[lane][15:8] ^
            words[lane][7:0];
      end
    end
    mon_index[side] = (mon_index[side] >= mon_interval) ? 0 : mon_index[side] + 1;
  endtask

  // Test steps
  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic set_channel(int unsigned new_rate, int unsigned skew_mode, int unsigned hot_lane,
                             logic reverse_ab, logic reverse_ba);
    rate = new_rate;
    for (int side = 0; side < SIDES; side++) begin
      ready_phase[side] = $urandom_range(new_rate - 1);
      for (int lane = 0; lane < LANES; lane++) begin
        case (skew_mode)
          0: skew[side][lane] = 0;
          1: skew[side][lane] = $urandom_range(MAX_SKEW);
          3: skew[side][lane] = lane % (MAX_SKEW + 1);
          default: skew[side][lane] = (lane == hot_lane) ? MAX_SKEW : 0;
        endcase
      end
    end
    reversed[0] = reverse_ab;
    reversed[1] = reverse_ba;
  endtask

  task automatic setup_sides(logic [9:0] interval, ura_fec_e fec_a, ura_fec_e fec_b);
    mon_interval = interval;
    for (int side = 0; side < SIDES; side++) begin
      cfg[side].marker_interval = interval;
      cfg[side].fec_mode = (side == 0) ? fec_a : fec_b;
      mon_fec[side] = cfg[side].fec_mode;
      mon_fresh[side] = FRESH_SET;
      e_offset[side] = 8'($urandom);
      rx_expected[side] = e_offset[side];
      restart_seen[side] = 1'b0;
      stuck[side] = '0;
      silent[side] = '0;
      noisy[side] = '0;
      faulted[side] = '0;
      for (int lane = 0; lane < LANES; lane++) train_damage[side][lane] = 0;
      trap_stick[side] = 1'b0;
      watch_lane[side] = -1;
      spare_enable[side] = cfg[side].spare_mask;
      for (int chan = 0; chan < URA_NUM_CHAN; chan++) own_depth[side][chan] = 8'($urandom);
    end
  endtask

  task automatic pulse_link_up(int side);
    cfg[side].link_up_req <= 1'b1;
    @(posedge clk);
    cfg[side].link_up_req <= 1'b0;
  endtask

  task automatic bring_up(logic expect_active);
    int unsigned offset;
    int unsigned waited;
    int unsigned trained_before[SIDES];
    int unsigned rty_before[SIDES];
    int unsigned vc_before[SIDES];
    for (int side = 0; side < SIDES; side++) begin
      trained_before[side] = trained_count[side];
      rty_before[side] = rty_pulses[side];
      vc_before[side] = vc_pulses[side];
    end
    offset = $urandom_range(up_offset_max);
    traffic_check = 1'b1;
    fork
      pulse_link_up(0);
      begin
        wait_cycles(offset);
        pulse_link_up(1);
      end
    join
    waited = 0;
    while (!(link_active[0] && link_active[1]) && waited < LINK_UP_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    if (!expect_active) return;
    if (!(link_active[0] && link_active[1])) begin
      fail($sformatf(
           "link not ACTIVE after %0d cycles (rate %0d, states %0d %0d)",
           waited,
           rate,
           status[0].state,
           status[1].state
           ));
    end
    wait_cycles(4);
    for (int side = 0; side < SIDES; side++) begin
      if (trained_count[side] != trained_before[side] + 1) fail("trained event count");
      if (rty_pulses[side] != rty_before[side] + 1) fail("peer E pulse count");
      if (vc_pulses[side] != vc_before[side] + 1) fail("peer depth pulse count");
      if (status[side].rx_reversed != reversed[1-side]) begin
        fail($sformatf(
             "side %0d reversal %0b, channel %0b", side, status[side].rx_reversed, reversed[1-side]
             ));
      end
      if (fec_mode[side] != cfg[side].fec_mode) fail("FEC mode not latched");
      checks += 4;
    end
    check_lanes();
    if (first_pass_check) check_first_pass();
  endtask

  function automatic int unsigned width_lanes(ura_width_e width);
    return (width == URA_WIDTH_8) ? 8 : (width == URA_WIDTH_4) ? 4 : 16;
  endfunction

  // Lane health and widths against the faults put on the channel
  task automatic check_lanes();
    for (int side = 0; side < SIDES; side++) begin
      logic [LANES-1:0] healthy;
      for (int lane = 0; lane < LANES; lane++) begin
        healthy[lane] = !faulted[1-side][reversed[1-side]?LANES-1-lane : lane];
      end
      if (status[side].rx_good_lanes != healthy) begin
        fail($sformatf(
             "side %0d good lanes %h, expected %h", side, status[side].rx_good_lanes, healthy));
      end
      if (width_lanes(status[side].rx_width) != expected_width(side)) begin
        fail($sformatf(
             "side %0d receive width %0d, expected %0d",
             side,
             width_lanes(
                 status[side].rx_width
             ),
             expected_width(
                 side
             )
             ));
      end
      if (width_lanes(status[side].tx_width) != expected_width(1 - side)) begin
        fail($sformatf(
             "side %0d transmit width %0d, expected %0d",
             side,
             width_lanes(
                 status[side].tx_width
             ),
             expected_width(
                 1 - side
             )
             ));
      end
      // Flit word w travels on logical lane w mod W, the (w mod W)-th lane of
      // the lane-use mask this side last sent in CONFIG
      for (int word = 0; word < DATA_LANES; word++) begin
        int unsigned tx_lane;
        int unsigned rx_lane;
        int unsigned width;
        int unsigned rank;
        width = (mon_rec[side][12:11] == 2'd1) ? 8 : (mon_rec[side][12:11] == 2'd2) ? 4 : 16;
        tx_lane = LANES;
        rank = 0;
        for (int lane = 0; lane < LANES; lane++) begin
          if (mon_rec[side][16+lane]) begin
            if (rank == word % width) tx_lane = lane;
            rank++;
          end
        end
        rx_lane = reversed[1-side] ? LANES - 1 - tx_lane : tx_lane;
        if (status[side].rx_word_lane[word] != 5'(rx_lane)) begin
          fail($sformatf(
               "side %0d word %0d on receive lane %0d, expected %0d",
               side,
               word,
               status[side].rx_word_lane[word],
               rx_lane
               ));
        end
      end
      checks += 4;
    end
  endtask

  task automatic carry_traffic(int unsigned flits);
    int unsigned start  [SIDES];
    int unsigned waited;
    for (int side = 0; side < SIDES; side++) start[side] = received[side];
    waited = 0;
    while ((received[0] < start[0] + flits || received[1] < start[1] + flits) &&
           waited < flits * rate * 4 + 4000) begin
      @(posedge clk);
      waited++;
    end
    if (received[0] < start[0] + flits || received[1] < start[1] + flits) begin
      fail($sformatf(
           "traffic stalled at %0d and %0d flits", received[0] - start[0], received[1] - start[1]));
    end
  endtask

  // Link down by request on one side in mid-traffic, the other side follows on markers
  task automatic tear_down(int side, logic use_fatal);
    int unsigned waited;
    int unsigned down_before;
    down_before   = down_count[1-side];
    traffic_check = 1'b0;
    if (use_fatal) begin
      fatal[side] <= 1'b1;
    end else begin
      cfg[side].link_down_req <= 1'b1;
    end
    wait_cycles(2);
    fatal[side] <= 1'b0;
    if (!link_down[side]) fail("requested side not DOWN");
    waited = 0;
    while (!link_down[1-side] && waited < 3 * (mon_interval + 2) * rate + 100) begin
      @(posedge clk);
      waited++;
    end
    if (!link_down[1-side]) fail("peer did not follow to DOWN");
    cfg[side].link_down_req <= 1'b0;
    wait_cycles(PIPE_DEPTH + 4);
    if (down_count[1-side] != down_before + 1) fail("peer down event");
    for (int dir = 0; dir < SIDES; dir++) begin
      phy_cycle_q[dir].delete();
      stuck[dir]   = '0;
      noisy[dir]   = '0;
      faulted[dir] = '0;
    end
    lenient = 1'b0;
    noisy_data = 1'b0;
    checks += 3;
  endtask

  // Bad bits in one beat must cost exactly those lanes one marker error each and
  // leave the link up. On data lanes the flit of that beat arrives with the same
  // bits flipped, unless the beat was a marker.
  task automatic lane_errors(int dir, logic [LANES-1:0] tx_lanes);
    logic [LANES-1:0] rx_lanes;
    rx_lanes = '0;
    flip_mask[dir] = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (tx_lanes[lane]) begin
        rx_lanes[reversed[dir]?LANES-1-lane : lane] = 1'b1;
        if (lane < DATA_LANES) flip_mask[dir][32*lane] = 1'b1;
      end
    end
    marker_err_allowed[1-dir] = rx_lanes;
    marker_err_seen[1-dir] = '0;
    corrupt[dir] <= tx_lanes;
    do @(posedge clk); while (!tx_ready[dir]);
    corrupt[dir] <= '0;
    wait_cycles(3 * (mon_interval + 2) * rate + 20);
    if (marker_err_seen[1-dir] != rx_lanes) begin
      fail($sformatf(
           "marker errors %h after bad bits on receive lanes %h", marker_err_seen[1-dir], rx_lanes
           ));
    end
    if (!link_active[1-dir]) fail("bit errors took the link down");
    marker_err_allowed[1-dir] = '0;
    flip_mask[dir] = '0;
    checks += 2;
  endtask

  function automatic logic [LANES-1:0] pick_lanes(int unsigned first, int unsigned count,
                                                  int unsigned span);
    logic [LANES-1:0] lanes;
    lanes = '0;
    while ($countones(lanes) < count) lanes[first+$urandom_range(span-1)] = 1'b1;
    return lanes;
  endfunction

  task automatic link_run(int unsigned new_rate, int unsigned skew_mode, int unsigned hot_lane,
                          logic reverse_ab, logic reverse_ba, logic [9:0] interval,
                          int unsigned flits);
    set_channel(new_rate, skew_mode, hot_lane, reverse_ab, reverse_ba);
    setup_sides(interval, ura_fec_e'($urandom_range(1)), URA_FEC_NONE);
    cfg[1].fec_mode = cfg[0].fec_mode;
    mon_fec[1] = cfg[0].fec_mode;
    wait_cycles(PIPE_DEPTH + 2);
    first_pass_check = 1'b1;
    bring_up(1'b1);
    first_pass_check = 1'b0;
    carry_traffic(flits);
    if (markers_seen[0] == 0 || markers_seen[1] == 0) fail("no markers seen");
    if (interval <= 64) begin
      lane_errors($urandom_range(1), pick_lanes(DATA_LANES, 1, URA_NUM_SPARES));
      carry_traffic(10);
      lane_errors($urandom_range(1), pick_lanes(0, 3, DATA_LANES));
      carry_traffic(10);
    end
    tear_down($urandom_range(1), ($urandom_range(3) == 0));
  endtask

  // Transmit lanes of a direction that its receiver has put in use
  function automatic logic [LANES-1:0] in_use_lanes(int dir);
    logic [LANES-1:0] use_lanes;
    logic [LANES-1:0] lanes;
    int unsigned count;
    use_lanes = expected_use(1 - dir);
    lanes = '0;
    count = 0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (use_lanes[lane] && count < expected_width(1 - dir)) begin
        lanes[lane] = 1'b1;
        count++;
      end
    end
    return lanes;
  endfunction

  function automatic int unsigned pick_from(logic [LANES-1:0] lanes);
    int unsigned lane;
    do lane = $urandom_range(LANES - 1); while (!lanes[lane]);
    return lane;
  endfunction

  // A stuck lane repeats one word, a dead lane delivers zero and a silent
  // lane delivers nothing at all
  task automatic break_lane(int dir, int unsigned lane);
    case ($urandom_range(
        2
    ))
      0: stuck_word[dir][lane] = '0;
      1: stuck_word[dir][lane] = $urandom | 32'h1;
      default: silent[dir][lane] = 1'b1;
    endcase
    stuck[dir][lane]   = !silent[dir][lane];
    faulted[dir][lane] = 1'b1;
  endtask

  task automatic allow_marker_errors(logic allow);
    for (int side = 0; side < SIDES; side++) marker_err_allowed[side] = allow ? '1 : '0;
  endtask

  // Both sides go through RECOVERY and come back ACTIVE without going DOWN
  task automatic await_recovery(int unsigned recovery_before[SIDES],
                                int unsigned down_before[SIDES]);
    int unsigned waited;
    waited = 0;
    while (!(recovery_count[0] > recovery_before[0] && recovery_count[1] > recovery_before[1] &&
             link_active[0] && link_active[1]) && waited < RECOVERY_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    if (!(link_active[0] && link_active[1])) begin
      fail($sformatf(
           "link not ACTIVE %0d cycles after a recovery started (states %0d %0d)",
           waited,
           status[0].state,
           status[1].state
           ));
    end
    for (int side = 0; side < SIDES; side++) begin
      if (recovery_count[side] == recovery_before[side]) fail("recovery event missing");
      if (down_count[side] != down_before[side]) fail("recovery went through DOWN");
    end
    wait_cycles(4);
    checks += 3;
  endtask

  task automatic snapshot(output int unsigned recovery_before[SIDES],
                          output int unsigned down_before[SIDES]);
    for (int side = 0; side < SIDES; side++) begin
      recovery_before[side] = recovery_count[side];
      down_before[side] = down_count[side];
    end
  endtask

  // Lanes of one direction fail at a random point of the traffic. A lane in
  // use forces a recovery, and so does any lane that goes silent, because the
  // others lose their alignment waiting for it. Any other lane out of use is
  // only dropped from the good set.
  task automatic lane_failure(int dir, logic [LANES-1:0] lanes, int unsigned flits);
    int unsigned recovery_before[SIDES];
    int unsigned down_before[SIDES];
    logic [LANES-1:0] used;
    used = in_use_lanes(dir);
    snapshot(recovery_before, down_before);
    wait_cycles($urandom_range(2 * (mon_interval + 1) * rate));
    for (int lane = 0; lane < LANES; lane++) begin
      if (lanes[lane]) break_lane(dir, lane);
    end
    if ((lanes & (used | silent[dir])) != '0) begin
      await_recovery(recovery_before, down_before);
    end else begin
      wait_cycles(4 * (mon_interval + 2) * rate + 100);
      if (recovery_count[0] != recovery_before[0] || recovery_count[1] != recovery_before[1]) begin
        fail("a lane out of use caused a recovery");
      end
      if (!(link_active[0] && link_active[1])) fail("a lane out of use took the link down");
    end
    check_lanes();
    carry_traffic(flits);
  endtask

  // Wait for both sides to reach DOWN
  task automatic await_down(int unsigned limit);
    int unsigned waited;
    waited = 0;
    while (!(link_down[0] && link_down[1]) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (!(link_down[0] && link_down[1])) fail("link did not go DOWN");
    wait_cycles(PIPE_DEPTH + 4);
    for (int dir = 0; dir < SIDES; dir++) begin
      stuck[dir]   = '0;
      noisy[dir]   = '0;
      faulted[dir] = '0;
    end
    lenient = 1'b0;
    checks++;
  endtask

  task automatic start_recovery_run(int unsigned new_rate, logic reverse_ab, logic reverse_ba,
                                    logic [9:0] interval, logic [1:0] spares_a,
                                    logic [1:0] spares_b);
    set_channel(new_rate, 1, 0, reverse_ab, reverse_ba);
    cfg[0].spare_mask = spares_a;
    cfg[1].spare_mask = spares_b;
    setup_sides(interval, ura_fec_e'($urandom_range(1)), URA_FEC_NONE);
    cfg[1].fec_mode = cfg[0].fec_mode;
    mon_fec[1] = cfg[0].fec_mode;
    wait_cycles(PIPE_DEPTH + 2);
    bring_up(1'b1);
    lenient = 1'b1;
    allow_marker_errors(1'b1);
    for (int side = 0; side < SIDES; side++) mon_fresh[side] = FRESH_CLEAR;
    carry_traffic(30);
  endtask

  task automatic end_recovery_run();
    allow_marker_errors(1'b0);
    tear_down($urandom_range(1), 1'b0);
    for (int side = 0; side < SIDES; side++) cfg[side].spare_mask = 2'b11;
  endtask

  // Failed lanes in use are repaired onto the enabled spares, and one more
  // failure drops the direction to 8 lanes
  task automatic repair_run(int unsigned new_rate, logic reverse_ab, logic reverse_ba,
                            logic [1:0] spares);
    int dir;
    dir = $urandom_range(1);
    start_recovery_run(new_rate, reverse_ab, reverse_ba, 10'd32, (dir == 0) ? 2'b11 : spares,
                       (dir == 1) ? 2'b11 : spares);
    while (expected_width(
        1 - dir
    ) == 16) begin
      lane_failure(dir, 18'(1) << pick_from(in_use_lanes(dir)), 40);
    end
    if (expected_width(1 - dir) != 8) fail("repair run did not reach 8 lanes");
    end_recovery_run();
  endtask

  // With no spare enabled every failure in use costs width: 8 lanes, then 4, then DOWN
  task automatic degrade_run(int unsigned new_rate, logic reverse_ab, logic reverse_ba);
    int dir;
    logic [LANES-1:0] unused;
    dir = $urandom_range(1);
    for (int side = 0; side < SIDES; side++) cfg[side].train_timeout = 24'd20000;
    start_recovery_run(new_rate, reverse_ab, reverse_ba, 10'd16, (dir == 0) ? 2'b11 : 2'b00,
                       (dir == 1) ? 2'b11 : 2'b00);

    // One failure in use, 8 lanes
    lane_failure(dir, 18'(1) << pick_from(in_use_lanes(dir)), 40);
    if (expected_width(1 - dir) != 8) fail("degrade run did not reach 8 lanes");

    // Data lanes out of use fail two at a time until only 8 are left
    unused = DATA_MASK & ~faulted[dir] & ~in_use_lanes(dir);
    while (unused != '0) begin
      logic [LANES-1:0] lanes;
      lanes = '0;
      lanes[pick_from(unused)] = 1'b1;
      unused &= ~lanes;
      if (unused != '0) begin
        lanes[pick_from(unused)] = 1'b1;
        unused &= ~lanes;
      end
      lane_failure(dir, lanes, 20);
    end

    // One more in use, 4 lanes
    lane_failure(dir, 18'(1) << pick_from(in_use_lanes(dir)), 40);
    if (expected_width(1 - dir) != 4) fail("degrade run did not reach 4 lanes");

    // Out of use lanes go quietly, then the last failure leaves 3 lanes and DOWN
    unused = DATA_MASK & ~faulted[dir] & ~in_use_lanes(dir);
    while (unused != '0) begin
      logic [LANES-1:0] lanes;
      lanes = '0;
      lanes[pick_from(unused)] = 1'b1;
      unused &= ~lanes;
      lane_failure(dir, lanes, 20);
    end
    break_lane(dir, pick_from(in_use_lanes(dir)));
    await_peer_down(3 * (mon_interval + 2) * rate + 24'd20000);
    await_down(1000);
    allow_marker_errors(1'b0);
    for (int side = 0; side < SIDES; side++) begin
      cfg[side].spare_mask = 2'b11;
      cfg[side].train_timeout = 24'd60000;
    end
  endtask

  // Lanes of one direction stick at zero all at once. While one or two good
  // lanes still carry markers, the receiver must take the rest as failed
  // lanes: RECOVERY, fewer than 4 lanes, DOWN with a notice. With every lane
  // stuck at zero it cannot tell a peer that went DOWN, and goes DOWN at once.
  task automatic stuck_zero_run(int unsigned new_rate, int unsigned keep);
    int dir;
    int unsigned recovery_before[SIDES];
    int unsigned down_before[SIDES];
    logic [LANES-1:0] lanes;
    dir = $urandom_range(1);
    start_recovery_run(new_rate, 1'($urandom), 1'($urandom), random_interval(), 2'b11, 2'b11);
    snapshot(recovery_before, down_before);
    lanes = ALL_LANES;
    for (int k = 0; k < keep; k++) lanes[pick_from(lanes)] = 1'b0;
    wait_cycles($urandom_range(2 * (mon_interval + 1) * rate));
    for (int lane = 0; lane < LANES; lane++) begin
      if (lanes[lane]) begin
        stuck_word[dir][lane] = '0;
        stuck[dir][lane] = 1'b1;
        faulted[dir][lane] = 1'b1;
      end
    end
    await_peer_down(4 * (mon_interval + 2) * rate + 24'd20000);
    if (keep != 0 && recovery_count[1-dir] == recovery_before[1-dir]) begin
      fail($sformatf("%0d lanes stuck at zero beside %0d good markers taken for a peer DOWN",
                     LANES - keep, keep));
    end
    if (keep == 0 && recovery_count[1-dir] != recovery_before[1-dir]) begin
      fail("every lane stuck at zero went through RECOVERY instead of DOWN");
    end
    await_down(1000);
    allow_marker_errors(1'b0);
    checks += 2;
  endtask

  // One side goes DOWN on its own, and the peer must follow within the bound
  // of the link-down notice (training peer) or of one marker period (ACTIVE
  // peer), never through its training timeout
  task automatic await_peer_down(int unsigned limit);
    int unsigned waited;
    int first;
    int unsigned bound;
    int unsigned timeouts_before[SIDES];
    ura_link_state_e peer_state;
    for (int side = 0; side < SIDES; side++) timeouts_before[side] = timeout_count[side];
    waited = 0;
    while (!link_down[0] && !link_down[1] && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (!link_down[0] && !link_down[1]) fail("neither side went DOWN");
    first = link_down[0] ? 0 : 1;
    peer_state = status[1-first].state;
    if (peer_state == URA_LINK_ACTIVE) begin
      bound = (mon_interval + 2) * rate + PIPE_DEPTH + 8;
    end else begin
      bound = (mon_interval + ura_lan_pkg::URA_LAN_NOTICE_WORDS + 2) * rate + PIPE_DEPTH + 8;
    end
    waited = 0;
    while (!link_down[1-first] && waited < bound) begin
      @(posedge clk);
      waited++;
    end
    if (!link_down[1-first]) begin
      fail($sformatf(
           "side %0d in state %0d not DOWN %0d cycles after its peer", 1 - first, peer_state, bound
           ));
    end
    for (int side = 0; side < SIDES; side++) begin
      if (timeout_count[side] != timeouts_before[side]) fail("DOWN through the training timeout");
    end
    if (notice_beats[first] == 0 && peer_state != URA_LINK_ACTIVE) fail("no link-down notice sent");
    checks += 3;
  endtask

  // Throttled or random phy_tx_ready: the flit and hold registers must lose,
  // repeat or reorder nothing, which the in-order receive check shows
  task automatic random_ready_run(int unsigned nominal_rate, int unsigned flits);
    ready_random = 1'b1;
    link_run(nominal_rate, 1, 0, 1'($urandom), 1'($urandom), random_interval(), flits);
    ready_random = 1'b0;
  endtask

  // One bit error in one training, deskew or CONFIG word, or in the first
  // marker, must cost time but never take the link DOWN. With follow_check a
  // damaged CONFIG word must cost only itself: the lane stays in the set and
  // the two CONFIG words after it on the lane follow.
  task automatic bring_up_error(int unsigned kind, int unsigned part, logic follow_check = 1'b0);
    int dir;
    int unsigned recovery_before[SIDES];
    int unsigned down_before[SIDES];
    dir = $urandom_range(1);
    set_channel(
        (kind == TRAP_TRAIN_LOCKED || kind == TRAP_DESKEW_ALIGNED) ? 1 : 1 << $urandom_range(3), 1,
        0, 1'($urandom), 1'($urandom));
    setup_sides(random_interval(), ura_fec_e'($urandom_range(1)), URA_FEC_NONE);
    cfg[1].fec_mode = cfg[0].fec_mode;
    mon_fec[1] = cfg[0].fec_mode;
    trap_kind[dir] = kind;
    trap_part[dir] = part;
    trap_lane[dir] = (kind == TRAP_CONFIG) ? 0 : $urandom_range(LANES - 1);
    case (kind)
      TRAP_TRAIN: trap_skip[dir] = $urandom_range(6);
      TRAP_DESKEW: trap_skip[dir] = $urandom_range(3);
      default: trap_skip[dir] = 0;
    endcase
    trap_hit[dir] = 1'b0;
    allow_marker_errors(1'b1);
    snapshot(recovery_before, down_before);
    wait_cycles(PIPE_DEPTH + 2);
    bring_up(1'b1);
    // The first marker may still be in the output register
    for (int waited = 0; waited < 4 * rate && !trap_hit[dir]; waited++) @(posedge clk);
    if (!trap_hit[dir]) fail($sformatf("bit error of kind %0d never placed", kind));
    if (follow_check) begin
      if (watch_hits[1-dir] == 0 || !watch_hit_locked[1-dir] || watch_after[1-dir] != 0) begin
        fail($sformatf("damaged CONFIG part %0d not seen on a locked lane with two words after it",
                       part));
      end
      if (watch_read[1-dir] != 2) begin
        fail($sformatf(
             "receive lane %0d read %0d of the 2 CONFIG words after its damaged part %0d (state %0d)",
             watch_lane[1-dir], watch_read[1-dir], part, watch_hit_state[1-dir]));
      end
      checks += 2;
    end
    for (int side = 0; side < SIDES; side++) begin
      if (down_count[side] != down_before[side]) fail("a bit error in training went DOWN");
      if (recovery_count[side] != recovery_before[side]) fail("a bit error in training recovered");
    end
    carry_traffic(20);
    allow_marker_errors(1'b0);
    tear_down($urandom_range(1), 1'b0);
    checks += 3;
  endtask

  // Bring-ups with random bit errors at 1e-5 on every lane both ways
  task automatic noisy_bring_up();
    int unsigned down_before[SIDES];
    int unsigned recovery_before[SIDES];
    set_channel(1 << $urandom_range(3), 1, 0, 1'($urandom), 1'($urandom));
    setup_sides(random_interval(), ura_fec_e'($urandom_range(1)), URA_FEC_NONE);
    cfg[1].fec_mode = cfg[0].fec_mode;
    mon_fec[1] = cfg[0].fec_mode;
    for (int side = 0; side < SIDES; side++) begin
      noise_odds[side] = BER_WORD_ODDS;
      noisy[side] = '1;
    end
    noisy_data = 1'b1;
    allow_marker_errors(1'b1);
    snapshot(recovery_before, down_before);
    wait_cycles(PIPE_DEPTH + 2);
    bring_up(1'b1);
    carry_traffic(20);
    for (int side = 0; side < SIDES; side++) begin
      if (down_count[side] != down_before[side]) fail("noisy bring-up went DOWN");
      noisy[side] = '0;
    end
    wait_cycles(4 * (mon_interval + 2) * rate + 20);
    allow_marker_errors(1'b0);
    tear_down($urandom_range(1), 1'b0);
    checks++;
  endtask

  // Firmware asks one side for a recovery, and the peer follows on the training words
  task automatic firmware_recovery(int side);
    int unsigned recovery_before[SIDES];
    int unsigned down_before[SIDES];
    int unsigned vc_before[SIDES];
    int unsigned rty_before[SIDES];
    snapshot(recovery_before, down_before);
    for (int index = 0; index < SIDES; index++) begin
      vc_before[index]  = vc_pulses[index];
      rty_before[index] = rty_pulses[index];
    end
    wait_cycles($urandom_range(2 * (mon_interval + 1) * rate));
    pulse_link_up(side);
    await_recovery(recovery_before, down_before);
    for (int index = 0; index < SIDES; index++) begin
      if (rty_pulses[index] == rty_before[index]) fail("no peer E after recovery");
      if (vc_pulses[index] != vc_before[index]) fail("peer depths sent after recovery");
    end
    check_lanes();
    carry_traffic(60);
    checks += 2;
  endtask

  // One side goes DOWN and straight back up. From ACTIVE the peer sees zero
  // words or fresh training words at a marker beat and goes DOWN until
  // firmware brings it up. When the peer is already in RECOVERY, it finds the
  // fresh-start flag in CONFIG instead and restarts there without stopping.
  task automatic quick_restart(int side, logic during_recovery);
    int unsigned waited;
    int unsigned vc_before[SIDES];
    int unsigned down_before;
    int unsigned restarts_before;
    logic peer_went_down;
    for (int index = 0; index < SIDES; index++) vc_before[index] = vc_pulses[index];
    down_before = down_count[1-side];
    restarts_before = restarts;
    peer_went_down = 1'b0;
    mon_fresh[side] = FRESH_SET;
    mon_fresh[1-side] = FRESH_ANY;
    wait_cycles($urandom_range(2 * (mon_interval + 1) * rate));
    if (during_recovery) begin
      pulse_link_up(1 - side);
      wait_cycles($urandom_range(8));
    end
    cfg[side].link_down_req <= 1'b1;
    @(posedge clk);
    cfg[side].link_down_req <= 1'b0;
    cfg[side].link_up_req   <= 1'b1;
    @(posedge clk);
    cfg[side].link_up_req <= 1'b0;
    waited = 0;
    while (!(link_active[0] && link_active[1]) && waited < RECOVERY_LIMIT) begin
      if (status[1-side].state == URA_LINK_DOWN && !cfg[1-side].link_up_req) begin
        peer_went_down = 1'b1;
        pulse_link_up(1 - side);
      end
      @(posedge clk);
      waited++;
    end
    if (!(link_active[0] && link_active[1])) fail("link not back after a quick restart");
    wait_cycles(4);
    if (down_count[1-side] == down_before) fail("peer kept its link state over a restart");
    if (during_recovery && (peer_went_down || restarts == restarts_before)) begin
      fail("recovering peer did not restart from CONFIG");
    end
    if (!during_recovery && !peer_went_down) fail("active peer did not go DOWN on a restart");
    for (int index = 0; index < SIDES; index++) begin
      if (vc_pulses[index] == vc_before[index]) fail("no peer depths after a restart");
      restart_seen[index] = 1'b0;
      mon_fresh[index] = FRESH_CLEAR;
    end
    carry_traffic(60);
    checks += 4;
  endtask

  // Link up with the other FEC mode while ACTIVE goes DOWN first on both sides
  task automatic fec_change();
    int unsigned down_before[SIDES];
    int unsigned vc_before[SIDES];
    int unsigned waited;
    ura_fec_e new_mode;
    new_mode = (cfg[0].fec_mode == URA_FEC_SSC3) ? URA_FEC_NONE : URA_FEC_SSC3;
    for (int side = 0; side < SIDES; side++) begin
      down_before[side] = down_count[side];
      vc_before[side] = vc_pulses[side];
      cfg[side].fec_mode = new_mode;
      mon_fec[side] = new_mode;
      mon_fresh[side] = FRESH_SET;
    end
    fork
      pulse_link_up(0);
      begin
        wait_cycles($urandom_range(40));
        pulse_link_up(1);
      end
    join
    waited = 0;
    while (!(link_active[0] && link_active[1] && down_count[0] != down_before[0] &&
             down_count[1] != down_before[1]) && waited < LINK_UP_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    if (!(link_active[0] && link_active[1])) fail("link not back after a FEC mode change");
    wait_cycles(4);
    for (int side = 0; side < SIDES; side++) mon_fresh[side] = FRESH_CLEAR;
    for (int side = 0; side < SIDES; side++) begin
      if (down_count[side] == down_before[side]) fail("FEC mode change did not go DOWN");
      if (vc_pulses[side] == vc_before[side]) begin
        fail($sformatf(
             "FEC mode change was not a fresh start on side %0d (%0d cycles, down %0d to %0d)",
             side,
             waited,
             down_before[side],
             down_count[side]
             ));
      end
      if (fec_mode[side] != new_mode) fail("new FEC mode not latched");
    end
    carry_traffic(60);
    checks += 3;
  endtask

  // Random bit errors on every lane: marker errors, but no lane marked failed
  task automatic bit_error_run(int unsigned windows);
    int unsigned recovery_before[SIDES];
    int unsigned down_before[SIDES];
    int unsigned errors_before[SIDES];
    set_channel(1, 1, 0, 1'($urandom), 1'($urandom));
    setup_sides(10'd256, URA_FEC_SSC3, URA_FEC_SSC3);
    wait_cycles(PIPE_DEPTH + 2);
    bring_up(1'b1);
    snapshot(recovery_before, down_before);
    for (int side = 0; side < SIDES; side++) begin
      errors_before[side] = marker_errors[side];
      noise_odds[side] = BER_WORD_ODDS;
      noisy[side] = '1;
    end
    noisy_data = 1'b1;
    allow_marker_errors(1'b1);
    wait_cycles(windows * 64 * 257);
    for (int side = 0; side < SIDES; side++) begin
      if (recovery_count[side] != recovery_before[side] || down_count[side] != down_before[side])
      begin
        fail("bit errors caused a recovery");
      end
      if (marker_errors[side] == errors_before[side]) fail("no marker errors at 1e-5");
      if (noisy_flits[1-side] == 0) fail("no damaged flits at 1e-5");
    end
    check_lanes();
    for (int side = 0; side < SIDES; side++) noisy[side] = '0;
    wait_cycles(4 * 257);
    allow_marker_errors(1'b0);
    tear_down($urandom_range(1), 1'b0);
    checks += 2;
  endtask

  // A noisy lane crosses the marker error limit within one window and is replaced
  task automatic noisy_lane_run();
    int dir;
    int unsigned lane;
    int unsigned recovery_before[SIDES];
    int unsigned down_before[SIDES];
    dir = $urandom_range(1);
    start_recovery_run(1 << $urandom_range(2), 1'($urandom), 1'($urandom), 10'd16, 2'b11, 2'b11);
    cfg[1-dir].marker_err_limit = 8'd6;
    lane = pick_from(in_use_lanes(dir));
    snapshot(recovery_before, down_before);
    noise_odds[dir] = 4;
    noisy[dir][lane] = 1'b1;
    faulted[dir][lane] = 1'b1;
    await_recovery(recovery_before, down_before);
    check_lanes();
    carry_traffic(60);
    cfg[1-dir].marker_err_limit = 8'd32;
    noisy[dir] = '0;
    end_recovery_run();
  endtask

  // Payload made of valid training words on every lane never starts a recovery
  task automatic training_payload_run(int unsigned new_rate);
    int unsigned recovery_before[SIDES];
    int unsigned down_before[SIDES];
    set_channel(new_rate, 1, 0, 1'($urandom), 1'($urandom));
    setup_sides(10'd16, URA_FEC_SSC3, URA_FEC_SSC3);
    wait_cycles(PIPE_DEPTH + 2);
    flit_mode = 1;
    bring_up(1'b1);
    snapshot(recovery_before, down_before);
    carry_traffic(400);
    for (int side = 0; side < SIDES; side++) begin
      if (recovery_count[side] != recovery_before[side]) fail("payload started a recovery");
    end
    flit_mode = 0;
    tear_down($urandom_range(1), 1'b0);
    checks++;
  endtask

  // Idle NULLs between lone records at one lane rate: lanes drops or
  // overwrites them, every record arrives in order, and each lone record
  // reaches the PHY within two beats of the flit register taking it
  task automatic idle_run(int unsigned new_rate);
    set_channel(new_rate, 1, 0, 1'($urandom), 1'($urandom));
    setup_sides(random_interval(), URA_FEC_SSC3, URA_FEC_SSC3);
    wait_cycles(PIPE_DEPTH + 2);
    idle_mode = 1'b1;
    record_percent = 2;
    for (int side = 0; side < SIDES; side++) begin
      lone_flits[side] = 0;
      lone_worst[side] = 0;
    end
    bring_up(1'b1);
    carry_traffic(60);
    record_percent = 60;
    carry_traffic(100);
    record_percent = 2;
    carry_traffic(30);
    for (int side = 0; side < SIDES; side++) begin
      if (lone_flits[side] < 20) fail($sformatf("side %0d sent only %0d lone records", side,
                                                lone_flits[side]));
    end
    $display("idle run at rate divider %0d: lone records %0d and %0d, worst %0d and %0d cycles to the PHY, idle NULL flits sent %0d and %0d",
             new_rate, lone_flits[0], lone_flits[1], lone_worst[0], lone_worst[1], idle_beats[0],
             idle_beats[1]);
    idle_mode = 1'b0;
    tear_down($urandom_range(1), 1'b0);
    checks++;
  endtask

  // Payload built from training and notice words reaches a side that has just
  // asked for a recovery, for the whole marker period in which its peer is
  // still ACTIVE. Neither side may go DOWN, and the recovery must complete.
  task automatic notice_payload_run(int unsigned new_rate, int side);
    int unsigned recovery_before[SIDES];
    int unsigned down_before[SIDES];
    set_channel(new_rate, 1, 0, 1'($urandom), 1'($urandom));
    setup_sides(10'd256, URA_FEC_SSC3, URA_FEC_SSC3);
    wait_cycles(PIPE_DEPTH + 2);
    flit_mode = 2;
    bring_up(1'b1);
    lenient = 1'b1;
    allow_marker_errors(1'b1);
    for (int index = 0; index < SIDES; index++) mon_fresh[index] = FRESH_CLEAR;
    carry_traffic(30);
    snapshot(recovery_before, down_before);
    pulse_link_up(side);
    await_recovery(recovery_before, down_before);
    carry_traffic(60);
    for (int index = 0; index < SIDES; index++) begin
      if (down_count[index] != down_before[index]) fail("notice payload took a side DOWN");
    end
    flit_mode = 0;
    allow_marker_errors(1'b0);
    tear_down($urandom_range(1), 1'b0);
    lenient = 1'b0;
    checks++;
  endtask

  localparam int unsigned DIE_TRAIN = 0;
  localparam int unsigned DIE_RECOVERY = 1;
  localparam int unsigned DIE_DESKEW = 2;

  localparam int unsigned KILL_ZERO = 0;
  localparam int unsigned KILL_SILENT = 1;
  localparam int unsigned KILL_CONFIG = 2;

  // CONFIG part a lane killed by KILL_CONFIG sticks at
  int unsigned kill_part;

  // A lane stuck at zero with its valid high, silent with its valid low, or
  // stuck at a good CONFIG word of part kill_part with random data
  task automatic kill_lane(int dir, int unsigned lane, int unsigned mode);
    logic [23:0] body;
    case (mode)
      KILL_SILENT: silent[dir][lane] = 1'b1;
      KILL_CONFIG: begin
        body = {5'b11000, 3'(kill_part), 16'($urandom)};
        stuck_word[dir][lane] = {body, ref_crc8(body)};
        stuck[dir][lane] = 1'b1;
        watch_start(1 - dir, reversed[dir] ? LANES - 1 - lane : lane, stuck_word[dir][lane]);
      end
      default: begin
        stuck_word[dir][lane] = '0;
        stuck[dir][lane] = 1'b1;
      end
    endcase
    faulted[dir][lane] = 1'b1;
  endtask

  function automatic logic receiver_locked(int side);
    return (side == 0) ? g_side[0].u_lan.u_rx.locked_q : g_side[1].u_lan.u_rx.locked_q;
  endfunction

  // Kill a lane a few cycles after the receiver has locked it in the given
  // state, while the receiver still waits for its lane set to hold
  task automatic kill_after_lock(int dir, int unsigned lane, ura_link_state_e state,
                                 int unsigned mode);
    int unsigned rx_lane;
    int unsigned waited;
    rx_lane = reversed[dir] ? LANES - 1 - lane : lane;
    waited  = 0;
    while (!(status[1-dir].state == state && status[1-dir].rx_locked_lanes[rx_lane]) &&
           waited < RECOVERY_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= RECOVERY_LIMIT) fail("lane to kill never locked");
    wait_cycles($urandom_range(20));
    if (receiver_locked(1 - dir)) fail("lock wait over before the lane was killed");
    kill_lane(dir, lane, mode);
  endtask

  // Kill a lane of the direction whose transmitter sends deskew words first,
  // so that no deskew word of it reaches the receiver, which then enters
  // DESKEW with the lane in its set. The lane must leave the set there. A
  // lane stuck at a CONFIG word must unlock on the 8th word that does not
  // follow, which is its 9th word at part 0, because the first one follows
  // the training words.
  task automatic kill_in_deskew(int unsigned lane, int unsigned mode);
    int dir;
    int unsigned rx_lane;
    int unsigned waited;
    waited = 0;
    while (tx_data[0][0][31:24] != 8'h96 && tx_data[1][0][31:24] != 8'h96 &&
           waited < LINK_UP_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= LINK_UP_LIMIT) fail("no deskew words sent");
    dir = (tx_data[0][0][31:24] == 8'h96) ? 0 : 1;
    kill_lane(dir, lane, mode);
    rx_lane = reversed[dir] ? LANES - 1 - lane : lane;
    waited  = 0;
    while (status[1-dir].rx_locked_lanes[rx_lane] && waited < LINK_UP_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    if (status[1-dir].state != URA_LINK_DESKEW) begin
      fail($sformatf("killed lane unlocked in state %0d, not in DESKEW", status[1-dir].state));
    end
    if (mode == KILL_CONFIG) begin
      int unsigned limit;
      limit = ura_lan_pkg::URA_LAN_BAD_LIMIT + ((kill_part == 0) ? 1 : 0);
      wait_cycles(2);
      if (watch_locked[1-dir]) fail("lane stuck at a CONFIG word not seen to unlock");
      if (watch_unlock_hits[1-dir] != limit || watch_unlock_state[1-dir] != URA_LINK_DESKEW) begin
        fail($sformatf("lane stuck at CONFIG part %0d unlocked after %0d of its words in state %0d",
                       kill_part, watch_unlock_hits[1-dir], watch_unlock_state[1-dir]));
      end
      if (status[1-dir].rx_good_lanes[rx_lane]) fail("lane stuck at a CONFIG word still in the set");
      checks += 2;
    end
    checks++;
  endtask

  // A lane dies after it has locked: in the lock wait of TRAIN or of
  // RECOVERY, or in DESKEW before the lanes are aligned. The lane must leave
  // the set and the link must come up on the others, repaired on a spare,
  // with no DOWN and no training timeout.
  task automatic lane_death_run(int unsigned phase, int unsigned mode, int unsigned fixed_rate = 0);
    int unsigned lane;
    int unsigned recovery_before[SIDES];
    int unsigned down_before[SIDES];
    int unsigned timeouts_before[SIDES];
    int unsigned new_rate;
    new_rate = (fixed_rate != 0) ? fixed_rate : (mode == KILL_SILENT) ? 1 << $urandom_range(3) : 1;
    lane = $urandom_range(LANES - 1);
    for (int side = 0; side < SIDES; side++) begin
      cfg[side].spare_mask = 2'b11;
      cfg[side].train_timeout = 24'd20000;
      timeouts_before[side] = timeout_count[side];
    end
    if (phase == DIE_RECOVERY) begin
      int requester;
      int dir;
      requester = $urandom_range(1);
      dir = $urandom_range(1);
      start_recovery_run(new_rate, 1'($urandom), 1'($urandom), 10'd32, 2'b11, 2'b11);
      snapshot(recovery_before, down_before);
      pulse_link_up(requester);
      kill_after_lock(dir, lane, URA_LINK_RECOVERY, mode);
      await_recovery(recovery_before, down_before);
      check_lanes();
      carry_traffic(40);
      allow_marker_errors(1'b0);
    end else begin
      set_channel(new_rate, 1, 0, 1'($urandom), 1'($urandom));
      setup_sides(10'd32, URA_FEC_SSC3, URA_FEC_SSC3);
      snapshot(recovery_before, down_before);
      wait_cycles(PIPE_DEPTH + 2);
      fork
        bring_up(1'b1);
        if (phase == DIE_TRAIN) begin
          kill_after_lock($urandom_range(1), lane, URA_LINK_TRAIN, mode);
        end else begin
          kill_in_deskew(lane, mode);
        end
      join
      for (int side = 0; side < SIDES; side++) begin
        if (down_count[side] != down_before[side]) fail("a lane dying in training went DOWN");
      end
      carry_traffic(40);
    end
    for (int side = 0; side < SIDES; side++) begin
      if (timeout_count[side] != timeouts_before[side]) fail("training timeout");
    end
    tear_down($urandom_range(1), 1'b0);
    for (int side = 0; side < SIDES; side++) cfg[side].train_timeout = 24'd60000;
    checks += 2;
  endtask

  // The lane that carries a receiver's logical lane 0 dies as the receiver
  // enters CONFIG. The CONFIG record must still arrive on the other lanes, the
  // link must come up, and the marker checks must then repair the lane
  // through RECOVERY, with no DOWN and no training timeout. With KILL_CONFIG
  // the lowest read lane instead freezes at the first CONFIG word of the
  // part on it, and records must still be taken, from the other lanes, once
  // it has repeated the word.
  task automatic config_death_run(int unsigned mode, int unsigned part = 0);
    int dir;
    int unsigned lane;
    int unsigned waited;
    logic [LANES-1:0] used;
    int unsigned recovery_before[SIDES];
    int unsigned down_before[SIDES];
    int unsigned timeouts_before[SIDES];
    dir = $urandom_range(1);
    set_channel(1, 1, 0, 1'($urandom), 1'($urandom));
    for (int side = 0; side < SIDES; side++) begin
      cfg[side].spare_mask = 2'b11;
      cfg[side].train_timeout = 24'd20000;
      timeouts_before[side] = timeout_count[side];
    end
    setup_sides(10'd32, URA_FEC_SSC3, URA_FEC_SSC3);
    for (int side = 0; side < SIDES; side++) mon_fresh[side] = FRESH_ANY;
    snapshot(recovery_before, down_before);
    lenient = 1'b1;
    allow_marker_errors(1'b1);
    wait_cycles(PIPE_DEPTH + 2);
    used = in_use_lanes(dir);
    if (mode == KILL_CONFIG) begin
      lane = reversed[dir] ? LANES - 1 : 0;
      trap_kind[dir] = TRAP_CONFIG;
      trap_part[dir] = part;
      trap_lane[dir] = lane;
      trap_skip[dir] = 0;
      trap_stick[dir] = 1'b1;
      trap_hit[dir] = 1'b0;
    end
    fork
      bring_up(1'b0);
      begin
        waited = 0;
        while (status[1-dir].state != URA_LINK_CONFIG && waited < LINK_UP_LIMIT) begin
          @(posedge clk);
          waited++;
        end
        if (mode == KILL_CONFIG) begin
          if (status[1-dir].rx_good_lanes[0] != 1'b1) fail("receive lane 0 not read in CONFIG");
        end else begin
          lane = status[1-dir].rx_word_lane[0];
          if (reversed[dir]) lane = LANES - 1 - lane;
          // The records of this CONFIG offer the lane, so the monitor learns of
          // the fault only once the last of them has left. A silent lane runs
          // dry and asks for a recovery as soon as the receiver is ACTIVE,
          // which can be before its peer is.
          if (mode == KILL_SILENT) begin
            silent[dir][lane] = 1'b1;
          end else begin
            stuck_word[dir][lane] = '0;
            stuck[dir][lane] = 1'b1;
          end
        end
        while (status[1-dir].state == URA_LINK_CONFIG) @(posedge clk);
        wait_cycles(8);
        faulted[dir][lane] = 1'b1;
      end
    join
    if (mode == KILL_CONFIG) begin
      if (!trap_hit[dir] || !watch_repeat[1-dir]) begin
        fail($sformatf("CONFIG part %0d never repeated on receive lane 0", part));
      end
      if (watch_records[1-dir] == 0) begin
        fail($sformatf("no CONFIG record taken with receive lane 0 frozen at part %0d", part));
      end
      checks += 2;
    end
    // On a reversed channel receive lane 0 carries a spare, which is only
    // dropped from the good set
    if (used[lane]) begin
      await_recovery(recovery_before, down_before);
    end else begin
      wait_cycles(4 * (mon_interval + 2) * rate + 100);
      if (!(link_active[0] && link_active[1])) fail("a frozen spare took the link down");
    end
    check_lanes();
    carry_traffic(40);
    for (int side = 0; side < SIDES; side++) begin
      if (timeout_count[side] != timeouts_before[side]) fail("training timeout");
      mon_fresh[side] = FRESH_CLEAR;
    end
    allow_marker_errors(1'b0);
    tear_down($urandom_range(1), 1'b0);
    lenient = 1'b0;
    for (int side = 0; side < SIDES; side++) cfg[side].train_timeout = 24'd60000;
    checks += 2;
  endtask

  // A lane with one bad word in 4 at the slowest rate stays in the set over a
  // recovery, because only 8 bad words in a row unlock a lane
  task automatic noisy_recovery_run();
    int dir;
    int unsigned lane;
    int unsigned recovery_before[SIDES];
    int unsigned down_before[SIDES];
    dir = $urandom_range(1);
    start_recovery_run(8, 1'($urandom), 1'($urandom), 10'd256, 2'b11, 2'b11);
    cfg[1-dir].marker_err_limit = 8'd255;
    lane = pick_from(in_use_lanes(dir));
    noise_odds[dir]  = 4;
    noisy[dir][lane] = 1'b1;
    snapshot(recovery_before, down_before);
    pulse_link_up($urandom_range(1));
    await_recovery(recovery_before, down_before);
    check_lanes();
    noisy[dir] = '0;
    carry_traffic(40);
    cfg[1-dir].marker_err_limit = 8'd32;
    end_recovery_run();
  endtask

  // At a beat every 4 cycles with the lanes spread over 4 cycle phases, one
  // lane locks 40 beats after the others because its first 40 training words
  // are damaged. The lock wait counts beats, so the lane still joins the set.
  // Both sides start together, so neither leaves TRAIN before the set held
  // for the full wait.
  task automatic late_lane_run();
    int dir;
    dir = $urandom_range(1);
    up_offset_max = 0;
    set_channel(4, 3, 0, 1'b0, 1'b0);
    for (int side = 0; side < SIDES; side++) cfg[side].spare_mask = 2'b00;
    setup_sides(10'd64, URA_FEC_SSC3, URA_FEC_SSC3);
    train_damage[dir][3] = 40;
    wait_cycles(PIPE_DEPTH + 2);
    bring_up(1'b1);
    up_offset_max = 40;
    if (train_damage[dir][3] != 0) fail("damaged training words not all sent");
    carry_traffic(40);
    tear_down($urandom_range(1), 1'b0);
    for (int side = 0; side < SIDES; side++) cfg[side].spare_mask = 2'b11;
    checks++;
  endtask

  // Payload with training words and the locked bit on lanes 1 to 3, beat
  // counts one apart from flit to flit, reaches a side that asked for a
  // recovery right after its peer's marker beat, at a beat every 4 cycles
  // with the lanes spread over 4 cycle phases. The lock wait must outlast
  // the peer's flits, so the recovery completes.
  task automatic forged_lock_run(int side);
    int unsigned recovery_before[SIDES];
    int unsigned down_before[SIDES];
    int unsigned markers_before;
    set_channel(4, 3, 0, 1'b0, 1'b0);
    setup_sides(10'(132 + 4 * $urandom_range(30)), URA_FEC_SSC3, URA_FEC_SSC3);
    wait_cycles(PIPE_DEPTH + 2);
    flit_mode = 3;
    bring_up(1'b1);
    lenient = 1'b1;
    allow_marker_errors(1'b1);
    for (int index = 0; index < SIDES; index++) mon_fresh[index] = FRESH_CLEAR;
    carry_traffic(30);
    snapshot(recovery_before, down_before);
    markers_before = markers_seen[1-side];
    while (markers_seen[1-side] == markers_before) @(posedge clk);
    pulse_link_up(side);
    await_recovery(recovery_before, down_before);
    check_lanes();
    carry_traffic(60);
    flit_mode = 0;
    allow_marker_errors(1'b0);
    tear_down($urandom_range(1), 1'b0);
    lenient = 1'b0;
    checks++;
  endtask

  function automatic logic [9:0] random_interval();
    case ($urandom_range(
        5
    ))
      0: return 10'd4;
      1: return 10'd8;
      2: return 10'd16;
      3: return 10'd32;
      4: return 10'd64;
      default: return 10'd256;
    endcase
  endfunction

  localparam int unsigned FROZEN_PARTS[3] = '{0, 3, 7};
  localparam int unsigned DAMAGED_PARTS[3] = '{3, 7, 0};

  initial begin
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n = 1'b0;
    cycle = 0;
    checks = 0;
    restarts = 0;
    for (int width = 0; width < 3; width++) narrow_beats[width] = 0;
    traffic_check = 1'b0;
    lenient = 1'b0;
    up_offset_max = 40;
    noisy_data = 1'b0;
    first_pass_check = 1'b0;
    flit_mode = 0;
    idle_mode = 1'b0;
    record_percent = 0;
    rate = 1;
    ready_random = 1'b0;
    mon_interval = 10'd256;
    for (int side = 0; side < SIDES; side++) begin
      cfg[side] = '0;
      cfg[side].marker_interval = 10'd256;
      cfg[side].train_timeout = 24'd60000;
      cfg[side].width_cap = URA_WIDTH_16;
      cfg[side].spare_mask = 2'b11;
      cfg[side].marker_err_limit = 8'd32;
      fatal[side] = 1'b0;
      tx_ready[side] = 1'b0;
      corrupt[side] = '0;
      flip_mask[side] = '0;
      marker_err_seen[side] = '0;
      marker_err_allowed[side] = '0;
      rty_valid[side] = 1'b1;
      rty_idle[side] = 1'b0;
      mon_idle[side] = 1'b0;
      records_pending[side] = 0;
      idle_beats[side] = 0;
      tx_flit[side] = '0;
      rx_expected[side] = '0;
      own_depth[side] = '0;
      ready_phase[side] = 0;
      reversed[side] = 1'b0;
      received[side] = 0;
      markers_seen[side] = 0;
      trained_count[side] = 0;
      down_count[side] = 0;
      timeout_count[side] = 0;
      rty_pulses[side] = 0;
      vc_pulses[side] = 0;
      marker_errors[side] = 0;
      recovery_count[side] = 0;
      stuck[side] = '0;
      noisy[side] = '0;
      noise_odds[side] = BER_WORD_ODDS;
      faulted[side] = '0;
      spare_enable[side] = 2'b11;
      next_send[side] = 0;
      rx_abs[side] = 0;
      e_offset[side] = '0;
      dropped[side] = 0;
      noisy_flits[side] = 0;
      restart_seen[side] = 1'b0;
      mon_fresh[side] = FRESH_SET;
      mon_next_part[side] = 0;
      mon_records[side] = 0;
      mon_sub[side] = 0;
      mon_width[side] = 16;
      for (int lane = 0; lane < LANES; lane++) mon_lane_logical[side][lane] = lane;
      mon_phase[side] = MON_IDLE;
      mon_count_valid[side] = 1'b0;
      mon_since_marker[side] = 0;
      notice_beats[side] = 0;
      trap_kind[side] = TRAP_NONE;
      trap_part[side] = 0;
      trap_lane[side] = 0;
      trap_skip[side] = 0;
      trap_hit[side] = 1'b0;
      trap_stick[side] = 1'b0;
      watch_lane[side] = -1;
      config_passes[side] = 0;
      mon_fec[side] = URA_FEC_NONE;
      mon_loaded_e[side] = '0;
      mon_record_e[side] = '0;
      for (int lane = 0; lane < LANES; lane++) begin
        skew[side][lane] = 0;
        train_damage[side][lane] = 0;
      end
    end
    wait_cycles(PIPE_DEPTH + 4);
    rst_n = 1'b1;
    wait_cycles(5);

    // Straight channel, full rate, default marker interval
    step_name = "link_run";
    link_run(1, 0, 0, 1'b0, 1'b0, 10'd256, 600);

    // Every lane rate with random skew and reversal
    for (int rate_step = 0; rate_step < 4; rate_step++) begin
      step_name = "link_run";
      link_run(1 << rate_step, 1, 0, 1'($urandom), 1'($urandom), random_interval(), 150);
    end

    // Three cycles of skew on each lane in turn
    for (int lane = 0; lane < LANES; lane++) begin
      step_name = "link_run";
      link_run(1 << (lane % 4), 2, lane, 1'(lane % 3 == 0), 1'(lane % 2), 10'd8, 40);
    end

    // Reversed both ways at the slowest rate
    step_name = "link_run";
    link_run(8, 1, 0, 1'b1, 1'b1, 10'd16, 60);

    // Random phy_tx_ready
    for (int run = 0; run < 4; run++) begin
      step_name = "random_ready_run";
      random_ready_run(2 + $urandom_range(3), $urandom_range(200, 60));
    end

    // Random runs
    for (int run = 0; run < 6; run++) begin
      step_name = "link_run";
      link_run(1 << $urandom_range(3), 1, 0, 1'($urandom), 1'($urandom), random_interval(),
               $urandom_range(200, 20));
    end

    // Training timeout with the peer left DOWN
    begin
      int unsigned timeouts_before;
      int unsigned waited;
      timeouts_before = timeout_count[0];
      set_channel(2, 1, 0, 1'b0, 1'b0);
      setup_sides(10'd16, URA_FEC_SSC3, URA_FEC_SSC3);
      cfg[0].train_timeout = 24'd3000;
      pulse_link_up(0);
      wait_cycles(10);
      if (status[0].state != URA_LINK_TRAIN) fail("side 0 not training");
      waited = 0;
      while (!link_down[0] && waited < 4000) begin
        @(posedge clk);
        waited++;
      end
      wait_cycles(2);
      if (!link_down[0] || timeout_count[0] != timeouts_before + 1) fail("no training timeout");
      if (waited < 2900) fail($sformatf("training timed out early, after %0d cycles", waited));
      if (!link_down[1]) fail("idle side left DOWN");
      cfg[0].train_timeout = 24'd60000;
      checks += 3;
    end

    // FEC mode mismatch in CONFIG takes both sides DOWN
    begin
      int unsigned waited;
      set_channel(1, 1, 0, 1'b0, 1'b1);
      setup_sides(10'd16, URA_FEC_SSC3, URA_FEC_NONE);
      wait_cycles(PIPE_DEPTH + 2);
      fork
        pulse_link_up(0);
        pulse_link_up(1);
      join
      waited = 0;
      while (!(status[0].state == URA_LINK_CONFIG) && waited < 2000) begin
        @(posedge clk);
        waited++;
      end
      if (status[0].state != URA_LINK_CONFIG) fail("FEC mismatch run never reached CONFIG");
      wait_cycles(200);
      if (!link_down[0] || !link_down[1]) fail("FEC mismatch did not go DOWN");
      if (fec_mode[0] != URA_FEC_SSC3 || fec_mode[1] != URA_FEC_NONE) fail("FEC latch");
      checks += 3;
    end

    // Back up once more after the failed attempts
    step_name = "link_run";
    link_run(1, 1, 0, 1'b1, 1'b0, 10'd32, 100);

    // One bit error in each kind of bring-up word, then random errors at 1e-5
    for (int kind = TRAP_TRAIN; kind <= TRAP_MARKER; kind++) begin
      for (
          int repeat_index = 0; repeat_index < ((kind == TRAP_CONFIG) ? 8 : 2); repeat_index++
      ) begin
        step_name = $sformatf("bring_up_error %0d", kind);
        bring_up_error(kind, repeat_index);
      end
    end
    for (int run = 0; run < 50; run++) begin
      step_name = $sformatf("noisy_bring_up %0d", run);
      noisy_bring_up();
    end

    // Spare repair with two spares and with one, straight and reversed
    step_name = "repair_run";
    repair_run(1, 1'b0, 1'b0, 2'b11);
    step_name = "repair_run";
    repair_run(1 << $urandom_range(3), 1'b1, 1'b1, 2'b11);
    step_name = "repair_run";
    repair_run(1 << $urandom_range(3), 1'($urandom), 1'($urandom), $urandom_range(1
               ) ? 2'b01 : 2'b10);

    // No spares: 8 lanes, 4 lanes, DOWN
    step_name = "degrade_run";
    degrade_run(1, 1'b0, 1'b0);
    step_name = "degrade_run";
    degrade_run(1 << $urandom_range(3), 1'($urandom), 1'($urandom));

    // Lanes stuck at zero beside one or two good markers, and every lane at zero
    step_name = "stuck_zero_run";
    stuck_zero_run(1, 1);
    step_name = "stuck_zero_run";
    stuck_zero_run(1 << $urandom_range(3), 2);
    step_name = "stuck_zero_run";
    stuck_zero_run(1 << $urandom_range(3), 0);

    // Recovery asked for by firmware on either side, and a peer that restarts
    step_name = "start_recovery_run";
    start_recovery_run(1 << $urandom_range(3), 1'($urandom), 1'($urandom), random_interval(), 2'b11,
                       2'b11);
    step_name = "firmware_recovery";
    firmware_recovery(0);
    step_name = "firmware_recovery";
    firmware_recovery(1);
    step_name = "quick_restart";
    quick_restart($urandom_range(1), 1'b0);
    step_name = "quick_restart";
    quick_restart($urandom_range(1), 1'b1);
    step_name = "firmware_recovery";
    firmware_recovery($urandom_range(1));
    step_name = "lane_failure";
    lane_failure($urandom_range(1), 18'(1) << $urandom_range(DATA_LANES - 1), 60);
    step_name = "fec_change";
    fec_change();
    step_name = "end_recovery_run";
    end_recovery_run();

    // A lane over the marker error limit, payload of training words, bit errors at 1e-5
    step_name = "noisy_lane_run";
    noisy_lane_run();
    step_name = "training_payload_run";
    training_payload_run(1);
    step_name = "training_payload_run";
    training_payload_run(1 << $urandom_range(3));
    step_name = "bit_error_run";
    bit_error_run(4);

    // Idle NULLs between lone records at every lane rate
    for (int rate_step = 0; rate_step < 4; rate_step++) begin
      step_name = "idle_run";
      idle_run(1 << rate_step);
    end

    // Payload of notice words while the peer is still ACTIVE, both directions
    for (int run = 0; run < 4; run++) begin
      step_name = $sformatf("notice_payload_run %0d", run);
      notice_payload_run((run < 2) ? 1 : (1 << $urandom_range(1, 3)), run % 2);
    end

    // A lane that dies after it locked, stuck at zero and silent, in the lock
    // wait of TRAIN and of RECOVERY and in DESKEW
    for (int phase = DIE_TRAIN; phase <= DIE_DESKEW; phase++) begin
      for (int mode = 0; mode < 2; mode++) begin
        step_name = $sformatf("lane_death_run %0d %0d", phase, mode);
        lane_death_run(phase, mode);
      end
    end

    for (int mode = 0; mode < 2; mode++) begin
      step_name = $sformatf("config_death_run %0d", mode);
      config_death_run(mode);
    end
    step_name = "noisy_recovery_run";
    noisy_recovery_run();

    // Lock wait in beats: a late lane and lock-like payload at a quarter rate with skew
    step_name = "late_lane_run";
    late_lane_run();
    for (int side = 0; side < SIDES; side++) begin
      step_name = $sformatf("forged_lock_run %0d", side);
      forged_lock_run(side);
    end

    // A locked lane stuck at a good CONFIG word in DESKEW, at full rate and at
    // a beat every 4 cycles, at a part other than 0 and at part 0
    for (int run = 0; run < 4; run++) begin
      kill_part = (run < 2) ? $urandom_range(7, 1) : 0;
      step_name = $sformatf("lane_death_run config part %0d", kill_part);
      lane_death_run(DIE_DESKEW, KILL_CONFIG, (run % 2 == 0) ? 1 : 4);
    end

    // The lowest read lane frozen at one CONFIG word while the records pass
    for (int index = 0; index < 3; index++) begin
      step_name = $sformatf("config_death_run config part %0d", FROZEN_PARTS[index]);
      config_death_run(KILL_CONFIG, FROZEN_PARTS[index]);
    end

    // One damaged CONFIG word costs only itself: a middle part, part 7 before
    // the wrap and part 0 at the start of the record
    for (int index = 0; index < 3; index++) begin
      step_name = $sformatf("bring_up_error config follow part %0d", DAMAGED_PARTS[index]);
      bring_up_error(TRAP_CONFIG, DAMAGED_PARTS[index], 1'b1);
    end

    $display(
        "lan: %0d and %0d flits received, %0d and %0d dropped around recoveries, %0d and %0d recoveries, %0d restarts from CONFIG, flit beats at 16, 8, 4 lanes %0d %0d %0d, %0d and %0d damaged flits",
        received[0], received[1], dropped[0], dropped[1], recovery_count[0], recovery_count[1],
        restarts, narrow_beats[0], narrow_beats[1], narrow_beats[2], noisy_flits[0],
        noisy_flits[1]);
    $display("PASS lan %0d checks", checks);
    $finish;
  end

  // Run time guard
  initial begin
    #50ms;
    fail("simulation time limit");
  end

endmodule
