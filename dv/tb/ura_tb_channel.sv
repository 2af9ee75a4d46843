// Lane channel of one direction: rate strobe, per-lane skew and fault hooks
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

  typedef struct {
    logic [URA_LANE_BITS-1:0] word;
    longint unsigned due;
    longint unsigned beat;
  } lane_word_t;

  // Settings, changed by the test between phases
  int rate_divider = 1;
  int skew[URA_NUM_PHY_LANES];
  bit reversed = 0;
  logic [URA_NUM_PHY_LANES-1:0] stuck_mask = '0;
  logic [URA_LANE_BITS-1:0] stuck_word[URA_NUM_PHY_LANES];
  int unsigned error_per_million = 0;
  int burst_length = 0;
  int burst_lane = 0;

  // State
  lane_word_t lane_queue[URA_NUM_PHY_LANES][$];
  longint unsigned last_due[URA_NUM_PHY_LANES];
  longint unsigned tx_beats = 0;
  longint unsigned bits_flipped = 0;
  int phase = 0;
  int burst_left = 0;

  // Latency probe: cycle at which the last data lane delivered a beat
  bit record_arrival = 0;
  longint unsigned arrival[longint unsigned];
  int arrival_lanes[longint unsigned];

  initial begin
    for (int l = 0; l < URA_NUM_PHY_LANES; l++) begin
      skew[l] = 0;
      stuck_word[l] = '0;
      last_due[l] = 0;
    end
    tx_ready = 1'b0;
    rx_valid = '0;
    rx_data  = '0;
  end

  function automatic logic [URA_LANE_BITS-1:0] damage(int lane, logic [URA_LANE_BITS-1:0] word);
    logic [URA_LANE_BITS-1:0] result;
    result = word;
    if (stuck_mask[lane]) result = stuck_word[lane];
    if (error_per_million != 0 && ($urandom % 1000000) < error_per_million) begin
      result[$urandom%URA_LANE_BITS] ^= 1'b1;
      bits_flipped++;
    end
    if (burst_left > 0 && lane == burst_lane) begin
      result = ~result;
      bits_flipped += longint'(URA_LANE_BITS);
    end
    return result;
  endfunction

  // Start a burst of inverted words on one lane
  function automatic void start_burst(int lane, int beats);
    burst_lane = lane;
    burst_left = beats;
  endfunction

  function automatic void randomize_skew();
    for (int l = 0; l < URA_NUM_PHY_LANES; l++) skew[l] = $urandom_range(0, 3);
  endfunction

  function automatic void clear_skew();
    for (int l = 0; l < URA_NUM_PHY_LANES; l++) skew[l] = 0;
  endfunction

  function automatic longint unsigned arrival_of(longint unsigned beat);
    if (arrival.exists(beat)) return arrival[beat];
    return 0;
  endfunction

  always @(posedge clk) begin
    int rx_lane;
    longint unsigned due;
    lane_word_t entry;

    // Words taken this cycle
    if (tx_ready) begin
      for (int l = 0; l < URA_NUM_PHY_LANES; l++) begin
        rx_lane = reversed ? URA_NUM_PHY_LANES - 1 - l : l;
        due = cycle + longint'(skew[rx_lane]);
        if (due <= last_due[rx_lane] && tx_beats != 0) due = last_due[rx_lane] + 1;
        last_due[rx_lane] = due;
        entry.word = damage(l, tx_data[l]);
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

    // Rate strobe
    phase = (phase + 1) % rate_divider;
    tx_ready <= (phase == 0);
  end

endmodule
