// Bring-ups with a lane stuck at a CONFIG word or one CONFIG word damaged, included in tb_top

localparam int CFG_ROUNDS = 7;
localparam int CFG_MARKER_INTERVAL = 32;
localparam int CFG_TRAIN_TIMEOUT = 20_000;
localparam logic [4:0] CFG_TAG = 5'b11000;

// Cycles for a word to reach the receiver: the channel's own cycle, up to 3
// of skew and the input register, with margin
localparam longint unsigned CFG_SETTLE = 8;

// Stuck beats the receiver must meet while it is still in CONFIG
localparam int CFG_STUCK_BEATS = 2;

// Marker periods to wait for a lane out of use to be marked failed
localparam int CFG_HEALTH_PERIODS = 4;

localparam int CFG_PARTS = 8;

// Settings of one round. lane and part are per direction (the transmitting
// side), with lane -1 for a clean direction.
typedef struct {
  int lanes;
  logic [1:0] spares;
  int rate[SIDES];
  int ready[SIDES];
  int lane[SIDES];
  int part[SIDES];
  bit damage;
  int flip;
  bit reversed;
  bit pick;
  int early_dir;
  int early_count;
  int early_lanes[2];
  bit early_dead;
} cfg_round_t;

cfg_round_t cfg_rounds[CFG_ROUNDS];

// First CONFIG beat and first marker beat after it, as each transmitter sent them
bit cfg_watch = 0;
longint unsigned cfg_begin_at[SIDES];
longint unsigned cfg_end_at[SIDES];

// Stimulus of each direction: when it was set, the word, the cycles of the
// first stuck beats and the record's own word of the stuck part
bit cfg_pick = 0;
int cfg_pick_dir;
int cfg_lane[SIDES] = '{-1, -1};
int cfg_part[SIDES];
bit cfg_damage[SIDES];
int cfg_flip[SIDES];
longint unsigned cfg_armed_at[SIDES];
logic [URA_LANE_BITS-1:0] cfg_word[SIDES];
longint unsigned cfg_stuck_beats[SIDES][$];
logic [URA_LANE_BITS-1:0] cfg_record_word[SIDES];
int cfg_words_before[SIDES];

function automatic bit cfg_good(logic [URA_LANE_BITS-1:0] word);
  return word[31:27] == CFG_TAG && word[7:0] == lane_crc8(word);
endfunction

function automatic logic [URA_LANE_BITS-1:0] cfg_part_word(int part, logic [15:0] data);
  logic [URA_LANE_BITS-1:0] word;
  word = {CFG_TAG, 3'(part), data, 8'h00};
  word[7:0] = lane_crc8(word);
  return word;
endfunction

function automatic void cfg_watch_tx(int side,
                                     logic [URA_NUM_PHY_LANES-1:0][URA_LANE_BITS-1:0] words);
  int configs;
  bit markers;
  configs = 0;
  markers = 1;
  for (int l = 0; l < URA_NUM_PHY_LANES; l++) begin
    if (cfg_good(words[l])) configs++;
    if (words[l][31:24] != MARKER_TAG || int'(words[l][23:19]) != l) markers = 0;
  end
  if (configs >= URA_NUM_LANES && cfg_begin_at[side] == 0) cfg_begin_at[side] = cycle;
  if (markers && cfg_begin_at[side] != 0 && cfg_end_at[side] == 0) cfg_end_at[side] = cycle;
endfunction

// The receiving side is in CONFIG once its own transmitter sends CONFIG words.
// The word of the stuck part is taken as it goes by in the first record pass,
// and the lane repeats it from the beat after the first CONFIG beat that has
// both the word and the receiver in CONFIG. Part 7 is all reserved bits, so
// its word is known before it is sent.
function automatic void cfg_stimulus(int dir,
                                     logic [URA_NUM_PHY_LANES-1:0][URA_LANE_BITS-1:0] words);
  int lane;
  logic [URA_LANE_BITS-1:0] word;
  lane = cfg_lane[dir];
  if (lane < 0) return;
  word = words[lane];

  // After the stuck word is set
  if (cfg_armed_at[dir] != 0) begin
    if (cfg_damage[dir]) return;
    if (cfg_stuck_beats[dir].size() < 4) cfg_stuck_beats[dir].push_back(cycle);
    if (cfg_record_word[dir] == '0 && cfg_good(word) && int'(word[26:24]) == cfg_part[dir]) begin
      cfg_record_word[dir] = word;
    end
    return;
  end

  if (cfg_good(word)) begin
    cfg_words_before[dir]++;
    if (cfg_word[dir] == '0 && int'(word[26:24]) == cfg_part[dir]) begin
      cfg_word[dir] = word;
      cfg_record_word[dir] = word;
    end
  end
  if (cfg_begin_at[1-dir] == 0) return;

  // One bit of the next CONFIG word with the part
  if (cfg_damage[dir]) begin
    if (dir == 0) begin
      channel_ab.aim_word(lane, 32'hFF00_0000, {CFG_TAG, 3'(cfg_part[dir]), 24'h0}, 0,
                          cfg_flip[dir]);
    end else begin
      channel_ba.aim_word(lane, 32'hFF00_0000, {CFG_TAG, 3'(cfg_part[dir]), 24'h0}, 0,
                          cfg_flip[dir]);
    end
    cfg_armed_at[dir] = cycle;
    return;
  end

  if (!cfg_good(word) || cfg_word[dir] == '0) return;
  if (dir == 0) channel_ab.fail_lane(lane, 0, cfg_word[dir], 0);
  else channel_ba.fail_lane(lane, 0, cfg_word[dir], 0);
  cfg_armed_at[dir] = cycle;
endfunction

// At reduced rates one side can reach CONFIG a whole record pass after the
// other, and it may then hold the record before a stuck word reaches it. We
// keep the stuck lane of the direction toward the side that sends CONFIG
// words first, so the word is stuck in the first pass, and the seeded one
// when both start in the same beat.
function automatic void cfg_choose();
  int receiver;
  if (!cfg_pick || (cfg_begin_at[0] == 0 && cfg_begin_at[1] == 0)) return;
  if (cfg_begin_at[0] != 0 && cfg_begin_at[1] != 0) receiver = 1 - cfg_pick_dir;
  else receiver = (cfg_begin_at[0] != 0) ? 0 : 1;
  cfg_lane[receiver] = -1;
  cfg_pick = 0;
endfunction

always @(posedge clk) begin
  if (cfg_watch) begin
    if (phy_tx_ready_a) cfg_watch_tx(0, phy_tx_data_a);
    if (phy_tx_ready_b) cfg_watch_tx(1, phy_tx_data_b);
    cfg_choose();
    if (phy_tx_ready_a) cfg_stimulus(0, phy_tx_data_a);
    if (phy_tx_ready_b) cfg_stimulus(1, phy_tx_data_b);
  end
end

function automatic void cfg_disarm();
  cfg_pick = 0;
  cfg_lane = '{-1, -1};
  channel_ab.word_aim_lane = -1;
  channel_ba.word_aim_lane = -1;
endfunction

// Round details, all drawn before the first bring-up so that a round run
// alone with +ROUND=n gets the same ones
function automatic void cfg_draw_rounds();
  for (int round = 0; round < CFG_ROUNDS; round++) begin
    cfg_round_t r;
    int dir;
    dir = int'($urandom_range(0, 1));
    r.lanes = URA_NUM_LANES;
    r.spares = 2'b11;
    r.rate = '{1, 1};
    r.ready = '{100, 100};
    r.lane = '{-1, -1};
    r.part = '{0, 0};
    r.damage = 0;
    r.flip = 0;
    r.reversed = 0;
    r.pick = 0;
    r.early_dir = dir;
    r.early_count = 0;
    r.early_lanes = '{0, 0};
    r.early_dead = 0;
    case (round)
      // Lowest read lane at part 0, reduced rates with ready thinned. The
      // direction is picked as the link comes up (see cfg_choose).
      0: begin
        r.pick = 1;
        r.lane = '{0, 0};
        r.part = '{0, 0};
        r.rate = '{2 << int'($urandom_range(0, 1)), 2 << int'($urandom_range(0, 1))};
        r.ready = '{int'($urandom_range(50, 90)), int'($urandom_range(50, 90))};
      end

      // Lowest read lane at part 7, 8 lanes asked for
      1: begin
        r.lane[dir] = 0;
        r.part[dir] = 7;
        r.lanes = 8;
      end

      // A middle lane at a middle part, no spare enabled
      2: begin
        r.lane[dir] = int'($urandom_range(1, 14));
        r.part[dir] = int'($urandom_range(1, 6));
        r.spares = 2'b00;
      end

      // A spare in use, with one or two data lanes failed before the link-up
      3: begin
        r.early_count = int'($urandom_range(1, 2));
        r.early_lanes[0] = int'($urandom_range(0, 15));
        do begin
          r.early_lanes[1] = int'($urandom_range(0, 15));
        end while (r.early_lanes[1] == r.early_lanes[0]);
        r.early_dead = 1'($urandom_range(0, 1));
        r.lane[dir] = (r.early_count == 2 && $urandom_range(0, 1) == 1) ? 17 : 16;
        r.part[dir] = int'($urandom_range(0, 7));
      end

      // Both directions, the lowest read lane one way and a middle lane the other
      4: begin
        r.lane[dir] = 0;
        r.lane[1-dir] = int'($urandom_range(1, 15));
        r.part[dir] = int'($urandom_range(0, 7));
        r.part[1-dir] = (r.part[dir] + int'($urandom_range(1, 7))) % 8;
      end

      // One flipped bit in a CONFIG word of the lowest read lane
      5: begin
        r.lane[dir] = 0;
        r.part[dir] = int'($urandom_range(0, 7));
        r.damage = 1;
        r.flip = int'($urandom_range(0, URA_LANE_BITS - 1));
      end

      // Reversed lanes, where the lowest read lane carries spare 17, which is
      // out of use at 16 lanes and is only dropped from the good lanes
      default: begin
        r.reversed = 1;
        r.lane[dir] = URA_NUM_PHY_LANES - 1;
        r.part[dir] = int'($urandom_range(0, 7));
      end
    endcase
    cfg_rounds[round] = r;
  end
endfunction

function automatic string cfg_label(int round);
  cfg_round_t r;
  string text, kind;
  r = cfg_rounds[round];
  text = $sformatf("round %0d:", round);
  for (int dir = 0; dir < SIDES; dir++) begin
    if (r.lane[dir] < 0) continue;
    if (r.pick) begin
      text = {text, $sformatf(" lane %0d stuck at part %0d toward the side first in CONFIG,",
                              r.lane[dir], r.part[dir])};
      break;
    end
    text = {text, $sformatf(" %s->%s lane %0d %s part %0d,", side_name(dir), side_name(1 - dir),
                            r.lane[dir], r.damage ? $sformatf("bit %0d flipped in", r.flip) :
                            "stuck at", r.part[dir])};
  end
  if (r.early_count > 0) begin
    text = {text, $sformatf(" lanes %0d", r.early_lanes[0])};
    if (r.early_count > 1) text = {text, $sformatf(" and %0d", r.early_lanes[1])};
    kind = r.early_dead ? "silent" : "stuck at zero";
    text = {text, $sformatf(" %s from the start,", kind)};
  end
  if (r.reversed) text = {text, " lanes reversed,"};
  text = {text, $sformatf(" %0d lanes asked, SPARE_MASK %0d", r.lanes, r.spares)};
  if (r.rate[0] == 1 && r.rate[1] == 1) text = {text, ", full rate"};
  else text = {text, $sformatf(", a beat every %0d and %0d cycles", r.rate[0], r.rate[1])};
  if (r.ready[0] < 100 || r.ready[1] < 100) begin
    text = {text, $sformatf(" with ready at %0d%% and %0d%%", r.ready[0], r.ready[1])};
  end
  return text;
endfunction

// The stuck word or the damaged word went out on the intended lane and part
// while the receiving side was in CONFIG, and early enough to reach it there
function automatic void cfg_check_stimulus(string label, int dir);
  int lane, rx, beats, limit;
  logic [URA_LANE_BITS-1:0] word;
  bit stuck;
  longint unsigned failed;
  lane = cfg_lane[dir];
  rx = 1 - dir;
  if (cfg_armed_at[dir] == 0) begin
    tb_fail($sformatf("stimulus: %s: no CONFIG word with part %0d left side %s on lane %0d while side %s was in CONFIG (CONFIG words from cycle %0d and %0d)",
                      label, cfg_part[dir], side_name(dir), lane, side_name(rx), cfg_begin_at[0],
                      cfg_begin_at[1]));
  end
  if (cfg_end_at[rx] == 0) begin
    tb_fail($sformatf("stimulus: %s: side %s sent no marker beat after its CONFIG words", label,
                      side_name(rx)));
  end

  if (cfg_damage[dir]) begin
    int hits;
    longint unsigned at;
    hits = (dir == 0) ? channel_ab.word_aim_hits : channel_ba.word_aim_hits;
    word = (dir == 0) ? channel_ab.word_aim_seen : channel_ba.word_aim_seen;
    at = (dir == 0) ? channel_ab.word_aim_cycle : channel_ba.word_aim_cycle;
    if (hits != 1 || !cfg_good(word) || int'(word[26:24]) != cfg_part[dir] ||
        at < cfg_begin_at[rx] || at + CFG_SETTLE > cfg_end_at[rx]) begin
      tb_fail($sformatf("stimulus: %s: %0d words damaged, the last %08x at cycle %0d, expected one CONFIG word with part %0d between cycles %0d and %0d",
                        label, hits, word, at, cfg_part[dir], cfg_begin_at[rx],
                        cfg_end_at[rx] - CFG_SETTLE));
    end
    $display("%s: %s->%s CONFIG word %08x damaged at cycle %0d, side %s in CONFIG from cycle %0d to %0d",
             label, side_name(dir), side_name(rx), word, at, side_name(rx), cfg_begin_at[rx],
             cfg_end_at[rx]);
    return;
  end

  stuck = (dir == 0) ? channel_ab.stuck_mask[lane] : channel_ba.stuck_mask[lane];
  word = (dir == 0) ? channel_ab.stuck_word[lane] : channel_ba.stuck_word[lane];
  failed = (dir == 0) ? channel_ab.failed_at[lane] : channel_ba.failed_at[lane];
  if (!stuck || failed <= cfg_armed_at[dir] || word != cfg_word[dir] || !cfg_good(word) ||
      int'(word[26:24]) != cfg_part[dir]) begin
    tb_fail($sformatf("stimulus: %s: lane %0d stuck %0d at %08x from cycle %0d, expected the CONFIG word %08x with part %0d after cycle %0d",
                      label, lane, stuck, word, failed, cfg_word[dir], cfg_part[dir],
                      cfg_armed_at[dir]));
  end
  // Real parts 0 to 7 in a row, or 0 to 6 and then a stuck 7, make a whole record
  limit = (cfg_part[dir] == CFG_PARTS - 1) ? CFG_PARTS - 2 : CFG_PARTS - 1;
  if (cfg_words_before[dir] > limit) begin
    tb_fail($sformatf("stimulus: %s: lane %0d stuck at part %0d after %0d good CONFIG words, so it carried a whole record pass",
                      label, lane, cfg_part[dir], cfg_words_before[dir]));
  end
  if (cfg_record_word[dir] != word) begin
    tb_fail($sformatf("stimulus: %s: side %s sent %08x as CONFIG part %0d, the lane is stuck at %08x",
                      label, side_name(dir), cfg_record_word[dir], cfg_part[dir], word));
  end
  beats = 0;
  foreach (cfg_stuck_beats[dir][i]) begin
    if (cfg_stuck_beats[dir][i] + CFG_SETTLE <= cfg_end_at[rx]) beats++;
  end
  if (beats < CFG_STUCK_BEATS) begin
    tb_fail($sformatf("stimulus: %s: only %0d stuck beats sent by cycle %0d, %0d cycles before side %s left CONFIG",
                      label, beats, cfg_end_at[rx] - CFG_SETTLE, CFG_SETTLE, side_name(rx)));
  end
  $display("%s: %s->%s lane %0d stuck at %08x from cycle %0d after %0d good CONFIG words, side %s in CONFIG from cycle %0d to %0d",
           label, side_name(dir), side_name(rx), lane, word, failed, cfg_words_before[dir],
           side_name(rx), cfg_begin_at[rx], cfg_end_at[rx]);
endfunction

// Both transmitters leave the flit framing after the first ACTIVE and lock
// again, polled for DOWN all along
task automatic cfg_wait_recovery(string label, longint unsigned exits[SIDES],
                                 longint unsigned locks[SIDES]);
  ura_link_state_e states[SIDES];
  longint unsigned start;
  start = cycle;
  recoveries_expected++;
  while (!(monitor_ab.exits > exits[0] && monitor_ab.locks > locks[0] + 1 &&
           monitor_ba.exits > exits[1] && monitor_ba.locks > locks[1] + 1)) begin
    fork
      firmware_a.link_state(states[0]);
      firmware_b.link_state(states[1]);
    join
    for (int side = 0; side < SIDES; side++) begin
      if (states[side] == URA_LINK_DOWN) begin
        tb_fail($sformatf("%s: side %s reads LINK_STATUS.STATE DOWN at cycle %0d", label,
                          side_name(side), cycle));
      end
    end
    if (cycle - start > longint'(RECOVERY_TIMEOUT)) begin
      tb_fail($sformatf(
              "%s: no recovery within %0d cycles of ACTIVE (left framing A->B %0d B->A %0d, locked A->B %0d B->A %0d, states %0d %0d)",
              label, RECOVERY_TIMEOUT, monitor_ab.exits - exits[0], monitor_ba.exits - exits[1],
              monitor_ab.locks - locks[0], monitor_ba.locks - locks[1], states[0], states[1]));
    end
    repeat (4) @(posedge clk);
  end
  $display("%s: recovered %0d cycles after ACTIVE, A->B %s, B->A %s", label, cycle - start,
           monitor_ab.map_text(), monitor_ba.map_text());
  fork
    firmware_a.wait_state(URA_LINK_ACTIVE, BRINGUP_TIMEOUT);
    firmware_b.wait_state(URA_LINK_ACTIVE, BRINGUP_TIMEOUT);
  join
endtask

// One bring-up. A stuck lane stays in the lane maps of the first ACTIVE, since
// it locked and aligned, so the monitors take the maps without it only at their
// next lock, after the recovery.
task automatic cfg_round(int round);
  cfg_round_t r;
  string label;
  longint unsigned start, exits[SIDES], locks[SIDES];
  int early[$], width, lane_of[URA_NUM_LANES], slowest;
  bit recover;
  r = cfg_rounds[round];
  label = cfg_label(round);
  start = cycle;
  $display("cycle %0d: %s", cycle, label);

  channel_ab.rate_divider = r.rate[0];
  channel_ba.rate_divider = r.rate[1];
  channel_ab.ready_percent = r.ready[0];
  channel_ba.ready_percent = r.ready[1];
  set_reversed(r.reversed, r.reversed);
  if (r.early_count > 0) begin
    for (int i = 0; i < r.early_count; i++) early.push_back(r.early_lanes[i]);
    fail_lanes(r.early_dir, early, r.early_dead, 32'h0);
  end

  // Only a stuck lane in use starts a recovery
  recover = 0;
  for (int dir = 0; dir < SIDES; dir++) begin
    if (r.lane[dir] < 0 || r.damage) continue;
    lane_map_of(dir_failed(dir), r.spares, r.lanes, width, lane_of);
    if (map_uses_lane(r.lane[dir], width, lane_of)) recover = 1;
  end
  monitor_ab.exits_allowed = recover;
  monitor_ba.exits_allowed = recover;

  // Stimulus and watch
  cfg_pick = r.pick;
  cfg_pick_dir = r.early_dir;
  for (int dir = 0; dir < SIDES; dir++) begin
    cfg_lane[dir] = r.lane[dir];
    cfg_part[dir] = r.part[dir];
    cfg_damage[dir] = r.damage;
    cfg_flip[dir] = r.flip;
    cfg_armed_at[dir] = 0;
    cfg_word[dir] = (r.part[dir] == CFG_PARTS - 1) ? cfg_part_word(CFG_PARTS - 1, 16'h0) : '0;
    cfg_record_word[dir] = '0;
    cfg_words_before[dir] = 0;
    cfg_stuck_beats[dir].delete();
    cfg_begin_at[dir] = 0;
    cfg_end_at[dir] = 0;
  end
  cfg_watch = 1;
  exits = '{monitor_ab.exits, monitor_ba.exits};
  locks = '{monitor_ab.locks, monitor_ba.locks};

  // Bring-up, with the flit checks from the first marker on. The counters are
  // cleared first, because the recovery can come before a clear after ACTIVE.
  clear_counters();
  lanes_start_up(r.lanes, r.spares, URA_FEC_SSC3);
  irq_fail_label = label;
  for (int d = 0; d < SIDES; d++) begin
    flit_check[d].restart();
    flit_check[d].fec_mode = URA_FEC_SSC3;
    flit_check[d].credit_interval = credit_interval_setting;
  end
  channel_ab.fec_on = 1;
  channel_ba.fec_on = 1;
  monitor_ab.start();
  monitor_ba.start();
  fork
    wait_active_no_down(label, BRINGUP_TIMEOUT);
    begin
      while (!(monitor_ab.locks > locks[0] && monitor_ba.locks > locks[1])) begin
        if (cycle - start > longint'(BRINGUP_TIMEOUT)) begin
          tb_fail($sformatf("%s: no marker beat on the lanes within %0d cycles (A->B %0d, B->A %0d)",
                            label, BRINGUP_TIMEOUT, monitor_ab.locked(), monitor_ba.locked()));
        end
        @(posedge clk);
      end
      update_maps();
    end
  join
  $display("%s: ACTIVE at cycle %0d, CONFIG words sent by A from cycle %0d to %0d, by B from %0d to %0d",
           label, cycle, cfg_begin_at[0], cfg_end_at[0], cfg_begin_at[1], cfg_end_at[1]);
  for (int dir = 0; dir < SIDES; dir++) begin
    if (cfg_lane[dir] >= 0) cfg_check_stimulus(label, dir);
  end
  cfg_disarm();

  // A stuck lane fails at the marker checks, and the link retrains around it
  // when the lane is in use
  if (recover) begin
    cfg_wait_recovery(label, exits, locks);
  end else if (!r.damage) begin
    slowest = (r.rate[0] > r.rate[1]) ? r.rate[0] : r.rate[1];
    repeat (CFG_HEALTH_PERIODS * (CFG_MARKER_INTERVAL + 1) * slowest) @(posedge clk);
  end
  check_lanes_status(label);

  // Traffic on the final lanes
  queue_all_traffic(0, 2);
  queue_all_traffic(1, 2);
  drain(DRAIN_TIMEOUT);
  check_no_train_timeout(label);
  check_nothing_lost(label);
  irq_fail_label = "";
  $display("%s: passed in %0d cycles", label, cycle - start);
endtask

task automatic test_config_stuck_variants();
  int only;
  bit first;
  only = test_knob("ROUND", -1);
  cfg_draw_rounds();
  errors_expected = 1;
  set_marker_interval(CFG_MARKER_INTERVAL);
  write_both(REG_TRAIN_TIMEOUT, 32'(CFG_TRAIN_TIMEOUT));
  write_both(REG_IRQ_ENABLE, IRQ_DOWN_BITS);
  set_backpressure(10, 10, 5);
  set_write_backpressure(10, 10, 5);
  set_stream_backpressure(10, 10);
  set_message_backpressure(10, 10);
  first = 1;
  for (int round = 0; round < CFG_ROUNDS; round++) begin
    if (only >= 0 && round != only) continue;
    if (!first) lanes_take_down();
    first = 0;
    cfg_round(round);
  end
  cfg_watch = 0;
endtask

// Test selection for this group
function automatic bit config_has(string name);
  return name inside {"config_stuck_variants"};
endfunction

function automatic void config_setup(string name);
  custom_link_up = 1;
  watchdog_limit = 100_000;
  monitor_ab.exits_allowed = 1;
  monitor_ba.exits_allowed = 1;
endfunction

`URA_TEST_THEN(config_stuck_variants, check_recoveries)
