// Lane channel of one direction: rate strobe, per-lane skew and error injection
`timescale 1ps / 1ps
module ura_tb_channel
  import ura_pkg::*;
  import ura_tb_pkg::*;
(
    input  logic                                            clk,
    input  logic [URA_NUM_PHY_LANES-1:0][URA_LANE_BITS-1:0] tx_data,
    output logic                                            tx_ready,
    output logic [URA_NUM_PHY_LANES-1:0][URA_LANE_BITS-1:0] rx_data,
    output logic [URA_NUM_PHY_LANES-1:0]                    rx_valid
);

  localparam int BEAT_BITS = URA_NUM_PHY_LANES * URA_LANE_BITS;

  typedef struct {
    logic [URA_LANE_BITS-1:0] word;
    longint unsigned due;
    longint unsigned beat;
  } lane_word_t;

  // One flit the channel damaged
  typedef struct {
    longint unsigned cycle;
    int seq;
    int flit_type;
    int symbols;
    bit correctable;
    bit aimed;
  } damage_t;

  // Settings, changed by the test between phases
  int rate_divider = 1;
  int ready_percent = 100;
  int skew[URA_NUM_PHY_LANES];
  bit reversed = 0;
  logic [URA_NUM_PHY_LANES-1:0] stuck_mask = '0;
  logic [URA_LANE_BITS-1:0] stuck_word[URA_NUM_PHY_LANES];
  int burst_length = 0;
  int burst_lane = 0;

  // Lane failures by transmit lane: stuck words and lanes that stop their valid,
  // now or from a chosen cycle on
  logic [URA_NUM_PHY_LANES-1:0] dead_mask = '0;
  longint unsigned fail_cycle[URA_NUM_PHY_LANES];
  bit fail_dead[URA_NUM_PHY_LANES];
  logic [URA_LANE_BITS-1:0] fail_word[URA_NUM_PHY_LANES];
  longint unsigned failed_at[URA_NUM_PHY_LANES];

  // Aimed word error: one bit of the first words on a lane whose masked bits
  // match, after skipping a number of matches. Works in every link state.
  int word_aim_lane = -1;
  logic [URA_LANE_BITS-1:0] word_aim_mask;
  logic [URA_LANE_BITS-1:0] word_aim_value;
  int word_aim_skip = 0;
  int word_aim_bit = 0;
  int word_aim_left = 0;
  int word_aim_hits = 0;
  logic [URA_LANE_BITS-1:0] word_aim_seen;
  longint unsigned word_aim_cycle = 0;

  // Lane protocol words seen on one lane up to the first marker, each change once
  int log_lane = -1;
  logic [URA_LANE_BITS-1:0] word_log[$];
  bit logged[logic [URA_LANE_BITS-1:0]];

  // Correctable damage on one transmit lane: one byte of its word in every
  // flit that uses the lane
  int corr_lane = -1;
  longint unsigned corr_flits = 0;
  bit corr_flit_done = 0;

  // Random bit errors, independent per bit on every lane word
  bit random_errors = 0;
  real bit_error_rate = 1e-5;

  // Aimed errors, in up to AIMS independent slots. A slot inverts its chosen
  // flit bytes in flits whose type bit is set in its type mask and, with a
  // sequence of 0 or above, whose sequence field equals it. The first skip
  // matches pass clean, then one match in every is damaged until count runs out.
  localparam int AIMS = 3;
  bit [3:0] aim_types[AIMS];
  int aim_seq[AIMS];
  int aim_skip[AIMS];
  int aim_every[AIMS];
  int aim_left[AIMS];
  int aim_matches[AIMS];
  int aim_bytes[AIMS][$];

  // Framing, as the transmitter sends it. The lane map of the flit words
  // takes effect at the next marker lock, since a new map is used only after
  // a recovery.
  int marker_interval = DEFAULT_MARKER_INTERVAL;
  int width = URA_NUM_LANES;
  int lane_of[URA_NUM_LANES];
  int next_width = URA_NUM_LANES;
  int next_lane_of[URA_NUM_LANES];
  bit fec_on = 1;
  longint unsigned relocks = 0;

  // State
  lane_word_t lane_queue[URA_NUM_PHY_LANES][$];
  longint unsigned last_due[URA_NUM_PHY_LANES];
  longint unsigned tx_beats = 0;
  longint unsigned bits_flipped = 0;
  longint unsigned error_gap = 0;
  int phase = 0;
  int burst_left = 0;
  bit framed = 0;
  int period_beat = 0;
  int flit_beat = 0;
  int flit_aim = -1;
  ura_flit_t flit_sent;
  ura_flit_t flit_seen;

  // Damage statistics
  longint unsigned damaged_flits = 0;
  longint unsigned damaged_by_type[4];
  longint unsigned correctable_flits = 0;
  longint unsigned uncorrectable_flits = 0;
  longint unsigned correctable_ways = 0;
  longint unsigned single_symbol_ways = 0;
  longint unsigned multi_symbol_ways = 0;
  longint unsigned aimed_flits = 0;
  longint unsigned aimed_by_type[4];
  longint unsigned damaged_marker_beats = 0;
  longint unsigned damaged_spare_words = 0;
  damage_t damage_log[$];

  // Latency probe: cycle at which the last data lane delivered a beat
  bit record_arrival = 0;
  longint unsigned arrival[longint unsigned];
  int arrival_lanes[longint unsigned];

  initial begin
    for (int l = 0; l < URA_NUM_PHY_LANES; l++) begin
      skew[l] = 0;
      stuck_word[l] = '0;
      last_due[l] = 0;
      fail_cycle[l] = 0;
      fail_dead[l] = 0;
      fail_word[l] = '0;
      failed_at[l] = 0;
    end
    for (int k = 0; k < URA_NUM_LANES; k++) begin
      lane_of[k] = k;
      next_lane_of[k] = k;
    end
    for (int t = 0; t < 4; t++) begin
      damaged_by_type[t] = 0;
      aimed_by_type[t]   = 0;
    end
    for (int a = 0; a < AIMS; a++) begin
      aim_types[a] = '0;
      aim_seq[a] = -1;
      aim_skip[a] = 0;
      aim_every[a] = 1;
      aim_left[a] = 0;
      aim_matches[a] = 0;
    end
    tx_ready = 1'b0;
    rx_valid = '0;
    rx_data  = '0;
  end

  // Bits to the next random error, geometric with the set rate
  function automatic longint unsigned error_distance();
    real uniform;
    uniform = (real'($urandom) + 1.0) / 4294967296.0;
    return longint'($floor($ln(uniform) / $ln(1.0 - bit_error_rate)));
  endfunction

  function automatic void start_random_errors(real rate);
    bit_error_rate = rate;
    random_errors = 1;
    error_gap = error_distance();
  endfunction

  function automatic void stop_random_errors();
    random_errors = 0;
  endfunction

  // Start a burst of inverted words on one lane
  function automatic void start_burst(int lane, int beats);
    burst_lane = lane;
    burst_left = beats;
  endfunction

  function automatic void aim(int slot, bit [3:0] types, int seq, int skip, int every, int count,
                              int bytes[$]);
    aim_types[slot] = types;
    aim_seq[slot] = seq;
    aim_skip[slot] = skip;
    aim_every[slot] = every;
    aim_left[slot] = count;
    aim_matches[slot] = 0;
    aim_bytes[slot] = bytes;
  endfunction

  function automatic void aim_off();
    for (int a = 0; a < AIMS; a++) aim_left[a] = 0;
  endfunction

  function automatic void clear_damage();
    damaged_flits = 0;
    for (int t = 0; t < 4; t++) damaged_by_type[t] = 0;
    correctable_flits = 0;
    uncorrectable_flits = 0;
    correctable_ways = 0;
    single_symbol_ways = 0;
    multi_symbol_ways = 0;
    aimed_flits = 0;
    for (int t = 0; t < 4; t++) aimed_by_type[t] = 0;
    damaged_marker_beats = 0;
    damaged_spare_words = 0;
    bits_flipped = 0;
    damage_log.delete();
  endfunction

  function automatic void randomize_skew();
    for (int l = 0; l < URA_NUM_PHY_LANES; l++) skew[l] = $urandom_range(0, 3);
  endfunction

  function automatic void clear_skew();
    for (int l = 0; l < URA_NUM_PHY_LANES; l++) skew[l] = 0;
  endfunction

  // Lane map for the flits after the next marker lock
  function automatic void set_map(int new_width, int new_lane_of[URA_NUM_LANES]);
    next_width = new_width;
    next_lane_of = new_lane_of;
  endfunction

  // A lane fails now, or at a later cycle: a stuck word, or no valid at all
  function automatic void fail_lane(int lane, bit dead, logic [URA_LANE_BITS-1:0] word,
                                    longint unsigned when);
    fail_dead[lane] = dead;
    fail_word[lane] = word;
    fail_cycle[lane] = (when <= cycle) ? cycle + 1 : when;
  endfunction

  function automatic void heal_lanes();
    stuck_mask = '0;
    dead_mask  = '0;
    for (int l = 0; l < URA_NUM_PHY_LANES; l++) begin
      fail_cycle[l] = 0;
      failed_at[l]  = 0;
    end
  endfunction

  // Lanes failed now or due to fail
  function automatic logic [URA_NUM_PHY_LANES-1:0] failed_lanes();
    logic [URA_NUM_PHY_LANES-1:0] lanes;
    lanes = stuck_mask | dead_mask;
    for (int l = 0; l < URA_NUM_PHY_LANES; l++) begin
      if (fail_cycle[l] != 0) lanes[l] = 1'b1;
    end
    return lanes;
  endfunction

  function automatic void aim_word(int lane, logic [URA_LANE_BITS-1:0] mask,
                                   logic [URA_LANE_BITS-1:0] value, int skip, int bit_index);
    aim_words(lane, mask, value, skip, bit_index, 1);
  endfunction

  // The same for the next count matching words in a row
  function automatic void aim_words(int lane, logic [URA_LANE_BITS-1:0] mask,
                                    logic [URA_LANE_BITS-1:0] value, int skip, int bit_index,
                                    int count);
    word_aim_lane  = lane;
    word_aim_mask  = mask;
    word_aim_value = value;
    word_aim_skip  = skip;
    word_aim_bit   = bit_index;
    word_aim_left  = count;
    word_aim_hits  = 0;
  endfunction

  function automatic bit lane_in_use(int lane);
    return map_uses_lane(lane, width, lane_of);
  endfunction

  function automatic void start_log(int lane);
    log_lane = lane;
    word_log.delete();
    logged.delete();
  endfunction

  // Training and deskew words are kept once per tag and bits 18:16, since
  // their low bytes may count; CONFIG words once per value
  function automatic void log_word(logic [URA_LANE_BITS-1:0] word);
    logic [URA_LANE_BITS-1:0] key;
    if (word[7:0] != lane_crc8(word)) return;
    case (word[31:24])
      TRAINING_TAG, DESKEW_TAG: key = word & 32'hFF07_0000;
      CONFIG_TAG: key = word;
      default: return;
    endcase
    if (logged.exists(key) || word_log.size() >= 256) return;
    logged[key] = 1'b1;
    word_log.push_back(word);
  endfunction

  function automatic longint unsigned arrival_of(longint unsigned beat);
    if (arrival.exists(beat)) return arrival[beat];
    return 0;
  endfunction

  function automatic bit is_marker(int lane, logic [URA_LANE_BITS-1:0] word);
    return word[31:24] == MARKER_TAG && int'(word[23:19]) == lane && word[18:16] == 3'b000;
  endfunction

  function automatic bit all_markers();
    for (int l = 0; l < URA_NUM_PHY_LANES; l++) begin
      if (!is_marker(l, tx_data[l])) return 0;
    end
    return 1;
  endfunction

  // A new flit starts on this beat: pick the slot that damages it, or -1
  function automatic int aim_decision();
    ura_flit_hdr_t header;
    int chosen;
    header = tx_data[0][15:0];
    chosen = -1;
    for (int a = 0; a < AIMS; a++) begin
      if (aim_left[a] > 0 && aim_types[a][header.flit_type] &&
          (aim_seq[a] < 0 || int'(header.seq) == aim_seq[a])) begin
        if (aim_skip[a] > 0) begin
          aim_skip[a]--;
        end else begin
          aim_matches[a]++;
          if ((aim_matches[a] - 1) % aim_every[a] == 0 && chosen < 0) begin
            aim_left[a]--;
            chosen = a;
          end
        end
      end
    end
    return chosen;
  endfunction

  // Sort one finished flit by the damage it took
  function automatic void flit_done();
    ura_flit_hdr_t header;
    damage_t record;
    int way_symbols[URA_FEC_WAYS];
    int symbols;
    bit correctable;
    if (flit_sent == flit_seen) return;
    header  = flit_sent[15:0];
    symbols = 0;
    for (int w = 0; w < URA_FEC_WAYS; w++) way_symbols[w] = 0;
    for (int i = 0; i < URA_FLIT_BYTES; i++) begin
      if (flit_sent[8*i+:8] != flit_seen[8*i+:8]) begin
        symbols++;
        way_symbols[i%URA_FEC_WAYS]++;
      end
    end
    correctable = fec_on;
    for (int w = 0; w < URA_FEC_WAYS; w++) begin
      if (way_symbols[w] > 1) correctable = 0;
      if (fec_on && way_symbols[w] == 1) single_symbol_ways++;
      if (fec_on && way_symbols[w] > 1) multi_symbol_ways++;
    end
    damaged_flits++;
    damaged_by_type[header.flit_type]++;
    if (correctable) begin
      correctable_flits++;
      for (int w = 0; w < URA_FEC_WAYS; w++) correctable_ways += longint'(way_symbols[w]);
    end else begin
      uncorrectable_flits++;
    end
    if (flit_aim >= 0) begin
      aimed_flits++;
      aimed_by_type[header.flit_type]++;
    end
    record.cycle = cycle;
    record.seq = int'(header.seq);
    record.flit_type = int'(header.flit_type);
    record.symbols = symbols;
    record.correctable = correctable;
    record.aimed = flit_aim >= 0;
    damage_log.push_back(record);
  endfunction

  always @(posedge clk) begin
    int rx_lane;
    longint unsigned due;
    lane_word_t entry;
    logic [URA_LANE_BITS-1:0] word[URA_NUM_PHY_LANES];
    logic [URA_NUM_PHY_LANES-1:0][URA_LANE_BITS-1:0] seen_words;
    bit marker_beat;
    bit flit_beat_now;
    longint unsigned position;

    // Scheduled lane failures
    for (int l = 0; l < URA_NUM_PHY_LANES; l++) begin
      if (fail_cycle[l] != 0 && cycle >= fail_cycle[l]) begin
        if (fail_dead[l]) dead_mask[l] = 1'b1;
        else begin
          stuck_mask[l] = 1'b1;
          stuck_word[l] = fail_word[l];
        end
        fail_cycle[l] = 0;
        failed_at[l]  = cycle;
      end
    end

    // Words taken this cycle
    if (tx_ready) begin

      // Beat kind from the undamaged words
      marker_beat   = 0;
      flit_beat_now = 0;
      if (!framed) begin
        if (all_markers()) begin
          framed = 1;
          period_beat = 0;
          flit_beat = 0;
          marker_beat = 1;
          width = next_width;
          lane_of = next_lane_of;
          relocks++;
        end
      end else if (period_beat == marker_interval) begin
        marker_beat = 1;
        period_beat = 0;
        if (!all_markers()) framed = 0;
      end else if (protocol_beat(tx_data)) begin
        framed = 0;
      end else begin
        flit_beat_now = 1;
        period_beat++;
        if (flit_beat == 0) begin
          flit_aim  = aim_decision();
          flit_sent = '0;
          flit_seen = '0;
          corr_flit_done = 0;
        end
      end

      // Damage
      for (int l = 0; l < URA_NUM_PHY_LANES; l++) begin
        word[l] = tx_data[l];
        if (stuck_mask[l]) word[l] = stuck_word[l];
        if (burst_left > 0 && l == burst_lane) word[l] = ~word[l];
      end
      if (flit_beat_now && flit_aim >= 0) begin
        foreach (aim_bytes[flit_aim][i]) begin
          int flit_byte_index, flit_word;
          flit_byte_index = aim_bytes[flit_aim][i];
          flit_word = flit_byte_index / 4;
          if (flit_word / width == flit_beat) begin
            word[lane_of[flit_word%width]][8*(flit_byte_index%4)+:8] ^= 8'hFF;
          end
        end
      end
      if (flit_beat_now && corr_lane >= 0 && !corr_flit_done) begin
        for (int k = 0; k < width; k++) begin
          if (lane_of[k] == corr_lane && !corr_flit_done) begin
            int corr_bit;
            corr_bit = int'($urandom_range(0, URA_LANE_BITS - 1));
            word[corr_lane][corr_bit] ^= 1'b1;
            corr_flit_done = 1;
            corr_flits++;
          end
        end
      end
      if (word_aim_lane >= 0 &&
          (tx_data[word_aim_lane] & word_aim_mask) == (word_aim_value & word_aim_mask)) begin
        if (word_aim_skip > 0) begin
          word_aim_skip--;
        end else begin
          word_aim_seen = tx_data[word_aim_lane];
          word[word_aim_lane][word_aim_bit] ^= 1'b1;
          word_aim_hits++;
          word_aim_cycle = cycle;
          word_aim_left--;
          if (word_aim_left <= 0) word_aim_lane = -1;
        end
      end
      if (log_lane >= 0) begin
        if (is_marker(log_lane, tx_data[log_lane])) log_lane = -1;
        else log_word(tx_data[log_lane]);
      end
      if (random_errors) begin
        position = error_gap;
        while (position < longint'(BEAT_BITS)) begin
          word[position/URA_LANE_BITS][position%URA_LANE_BITS] ^= 1'b1;
          position += 1 + error_distance();
        end
        error_gap = position - longint'(BEAT_BITS);
      end
      for (int l = 0; l < URA_NUM_PHY_LANES; l++) begin
        bits_flipped += longint'($countones(word[l] ^ tx_data[l]));
      end

      // Damage bookkeeping by beat kind
      if (marker_beat) begin
        for (int l = 0; l < URA_NUM_PHY_LANES; l++) begin
          if (word[l] != tx_data[l]) begin
            damaged_marker_beats++;
            break;
          end
        end
      end
      if (flit_beat_now) begin
        for (int l = 0; l < URA_NUM_PHY_LANES; l++) begin
          seen_words[l] = word[l];
          if (!lane_in_use(l) && word[l] != tx_data[l]) damaged_spare_words++;
        end
        flit_sent = map_beat(flit_sent, tx_data, flit_beat, width, lane_of);
        flit_seen = map_beat(flit_seen, seen_words, flit_beat, width, lane_of);
        flit_beat++;
        if (flit_beat * width == URA_FLIT_WORDS) begin
          flit_beat = 0;
          flit_done();
        end
      end

      for (int l = 0; l < URA_NUM_PHY_LANES; l++) begin
        rx_lane = reversed ? URA_NUM_PHY_LANES - 1 - l : l;
        if (dead_mask[l]) continue;
        due = cycle + longint'(skew[rx_lane]);
        if (due <= last_due[rx_lane] && tx_beats != 0) due = last_due[rx_lane] + 1;
        last_due[rx_lane] = due;
        entry.word = word[l];
        entry.due = due;
        entry.beat = tx_beats;
        lane_queue[rx_lane].push_back(entry);
      end
      if (burst_left > 0) burst_left--;
      tx_beats++;
    end

    // Delivery
    for (int l = 0; l < URA_NUM_PHY_LANES; l++) begin
      if (lane_queue[l].size() != 0 && lane_queue[l][0].due <= cycle) begin
        entry = lane_queue[l].pop_front();
        rx_data[l]  <= entry.word;
        rx_valid[l] <= 1'b1;
        if (record_arrival && l < URA_NUM_LANES) begin
          if (!arrival_lanes.exists(entry.beat)) arrival_lanes[entry.beat] = 0;
          arrival_lanes[entry.beat]++;
          arrival[entry.beat] = cycle + 1;
        end
      end else begin
        rx_valid[l] <= 1'b0;
      end
    end

    // Rate strobe, optionally thinned at random
    phase = (phase + 1) % rate_divider;
    tx_ready <= (phase == 0) && (ready_percent >= 100 || int'($urandom_range(0, 99)) < ready_percent);
  end

endmodule
