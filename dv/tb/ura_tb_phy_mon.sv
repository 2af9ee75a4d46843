// PHY monitor of one direction: marker framing and flit reassembly at the transmitter
`timescale 1ps / 1ps
module ura_tb_phy_mon
  import ura_pkg::*;
  import ura_tb_pkg::*;
#(
    parameter int DIR = 0
) (
    input logic                                            clk,
    input logic [URA_NUM_PHY_LANES-1:0][URA_LANE_BITS-1:0] tx_data,
    input logic                                            tx_ready
);

  typedef enum int {
    MON_OFF,
    MON_HUNT,
    MON_LOCKED
  } mon_state_e;

  // Settings. Flit word j goes on physical lane lane_of[j mod width] in beat
  // j div width. A new map is taken at the next marker lock, because the
  // transmitter changes its map only through a recovery.
  int marker_interval = DEFAULT_MARKER_INTERVAL;
  int width = URA_NUM_LANES;
  int lane_of[URA_NUM_LANES];
  int next_width = URA_NUM_LANES;
  int next_lane_of[URA_NUM_LANES];

  mon_state_e state = MON_OFF;
  longint unsigned beats = 0;
  int period_beat = 0;
  int flit_beat = 0;
  longint unsigned flit_first_beat = 0;
  longint unsigned flit_first_cycle = 0;
  longint unsigned markers = 0;
  logic [7:0] marker_count;
  logic [7:0] lane_xor[URA_NUM_PHY_LANES];
  ura_flit_t flit;

  // Recoveries seen on the lanes: the transmitter left the flit framing.
  // Only tests that cause a recovery allow it.
  bit exits_allowed = 0;
  longint unsigned locks = 0;
  longint unsigned exits = 0;
  longint unsigned cut_flits = 0;
  longint unsigned exit_cycle = 0;
  longint unsigned lock_cycle = 0;
  int replay_seq_at_exit = -1;
  int width_at_exit = 0;

  // Cycles of the latest marker beats, oldest first
  localparam int MARKER_HISTORY = 8;
  longint unsigned marker_cycles[$];

  // Flit words that look like lane protocol words, by kind and lane
  longint unsigned lookalikes[LOOKALIKE_KINDS][URA_NUM_PHY_LANES];

  initial begin
    for (int k = 0; k < LOOKALIKE_KINDS; k++) begin
      for (int l = 0; l < URA_NUM_PHY_LANES; l++) lookalikes[k][l] = 0;
    end
    for (int k = 0; k < URA_NUM_LANES; k++) begin
      lane_of[k] = k;
      next_lane_of[k] = k;
    end
  end

  // A marker must name its own lane; the other kinds need a good CRC-8
  function automatic void count_lookalike(int lane, logic [URA_LANE_BITS-1:0] word);
    if (is_marker(lane, word)) lookalikes[LOOK_MARKER][lane]++;
    if (word[7:0] == lane_crc8(word)) begin
      case (word[31:24])
        TRAINING_TAG: lookalikes[LOOK_TRAINING][lane]++;
        DESKEW_TAG: lookalikes[LOOK_DESKEW][lane]++;
        CONFIG_TAG: lookalikes[LOOK_CONFIG][lane]++;
        default: ;
      endcase
    end
  endfunction

  // Lanes whose flit word lies wholly in the payload: at 16 lanes, lanes 1 to
  // 12 with FEC on and 1 to 14 with FEC off. Lane 0 always carries the header.
  function automatic bit lookalikes_everywhere(int payload_bytes);
    for (int k = 0; k < LOOKALIKE_KINDS; k++) begin
      for (int l = 1; 4 * l + 3 <= URA_HDR_BYTES + payload_bytes - 1 && l < width; l++) begin
        if (lookalikes[k][lane_of[l]] == 0) return 0;
      end
    end
    return 1;
  endfunction

  function automatic void note_marker();
    marker_cycles.push_back(cycle);
    if (marker_cycles.size() > MARKER_HISTORY) void'(marker_cycles.pop_front());
  endfunction

  // Whether the PHY took a marker beat in a cycle from first to before last:
  // 1 or 0, and -1 once the history no longer reaches back that far
  function automatic int marker_between(longint unsigned first, longint unsigned last);
    foreach (marker_cycles[i]) begin
      if (marker_cycles[i] >= first && marker_cycles[i] < last) return 1;
    end
    if (marker_cycles.size() == MARKER_HISTORY && marker_cycles[0] > first) return -1;
    return 0;
  endfunction

  function automatic void start();
    state = MON_HUNT;
  endfunction

  function automatic void stop();
    state = MON_OFF;
  endfunction

  function automatic bit locked();
    return state == MON_LOCKED;
  endfunction

  function automatic void set_map(int new_width, int new_lane_of[URA_NUM_LANES]);
    next_width = new_width;
    next_lane_of = new_lane_of;
  endfunction

  function automatic bit lane_in_use(int lane);
    return map_uses_lane(lane, width, lane_of);
  endfunction

  function automatic string map_text();
    string text;
    text = $sformatf("width %0d lanes", width);
    for (int k = 0; k < width; k++) text = {text, $sformatf(" %0d", lane_of[k])};
    return text;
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

  function automatic bit all_zero();
    for (int l = 0; l < URA_NUM_PHY_LANES; l++) begin
      if (tx_data[l] != '0) return 0;
    end
    return 1;
  endfunction

  function automatic logic [7:0] word_xor(logic [URA_LANE_BITS-1:0] word);
    return word[31:24] ^ word[23:16] ^ word[15:8] ^ word[7:0];
  endfunction

  function automatic string where();
    return $sformatf("direction %s->%s beat %0d", side_name(DIR), side_name(1 - DIR), beats);
  endfunction

  // The transmitter left the framing: a flit in progress is lost and
  // replayed after the recovery, so it is not checked
  function automatic void leave_framing();
    state = MON_HUNT;
    exits++;
    exit_cycle = cycle;
    width_at_exit = width;
    replay_seq_at_exit = flit_check[DIR].last_replay_seq;
    if (flit_beat != 0) cut_flits++;
    if (!exits_allowed) begin
      tb_fail($sformatf("%s: the transmitter left the flit framing (%s)", where(), map_text()));
    end
    $display("monitor %s->%s: framing left at cycle %0d (%s), %0d flits checked", side_name(DIR),
             side_name(1 - DIR), cycle, map_text(), flit_check[DIR].flits);
  endfunction

  always @(posedge clk) begin
    if (tx_ready) begin
      case (state)
        MON_HUNT: begin
          if (all_markers()) begin
            state = MON_LOCKED;
            period_beat = 0;
            flit_beat = 0;
            markers++;
            locks++;
            lock_cycle = cycle;
            note_marker();
            marker_count = tx_data[0][15:8];
            for (int l = 0; l < URA_NUM_PHY_LANES; l++) lane_xor[l] = 8'h00;
            width   = next_width;
            lane_of = next_lane_of;
            if (locks > 1) begin
              $display("monitor %s->%s: locked at cycle %0d, %s", side_name(DIR), side_name(1 - DIR
                       ), cycle, map_text());
            end
          end
        end
        MON_LOCKED: begin
          if (period_beat == marker_interval) begin
            // Marker beat, unless the transmitter has gone to training or DOWN
            if (!all_markers() && (protocol_beat(tx_data) || all_zero())) begin
              leave_framing();
            end else begin
              for (int l = 0; l < URA_NUM_PHY_LANES; l++) begin
                if (!is_marker(l, tx_data[l]) || tx_data[l][7:0] != lane_xor[l]) begin
                  tb_fail($sformatf(
                          "%s: lane %0d expected marker 4D with lane %0d and check %02x, seen %08x",
                          where(),
                          l,
                          l,
                          lane_xor[l],
                          tx_data[l]
                          ));
                end
                lane_xor[l] = 8'h00;
              end
              marker_count++;
              for (int l = 0; l < URA_NUM_PHY_LANES; l++) begin
                if (tx_data[l][15:8] != marker_count) begin
                  tb_fail($sformatf(
                          "%s: lane %0d marker count expected %0d seen %0d",
                          where(),
                          l,
                          marker_count,
                          tx_data[l][15:8]
                          ));
                end
              end
              if (flit_beat != 0) tb_fail($sformatf("%s: marker inside a flit", where()));
              period_beat = 0;
              markers++;
              note_marker();
            end
          end else if (protocol_beat(tx_data)) begin
            leave_framing();
          end else begin
            // Flit beat; spares not in use carry zero
            for (int l = 0; l < URA_NUM_PHY_LANES; l++) begin
              lane_xor[l] ^= word_xor(tx_data[l]);
              if (l >= URA_NUM_LANES && !lane_in_use(l) && tx_data[l] != '0) begin
                tb_fail($sformatf(
                        "%s: spare lane %0d not in use carries %08x (%s)",
                        where(),
                        l,
                        tx_data[l],
                        map_text()
                        ));
              end
            end
            if (flit_beat == 0) begin
              flit_first_beat  = beats;
              flit_first_cycle = cycle;
            end
            flit = map_beat(flit, tx_data, flit_beat, width, lane_of);
            for (int k = 0; k < width; k++) count_lookalike(lane_of[k], tx_data[lane_of[k]]);
            flit_beat++;
            if (flit_beat * width == URA_FLIT_WORDS) begin
              flit_beat = 0;
              flit_check[DIR].check_flit(flit, flit_first_beat, flit_first_cycle);
            end
            period_beat++;
          end
        end
        default: ;
      endcase
      beats++;
    end
  end

endmodule
