`timescale 1ns / 1ps
// Two lanes units back to back through a skewing, reversing channel
module tb_lan;
  import ura_pkg::*;

  localparam int unsigned SIDES = 2;
  localparam int unsigned LANES = URA_NUM_PHY_LANES;
  localparam int unsigned DATA_LANES = URA_NUM_LANES;
  localparam int unsigned BASE_DELAY = 2;
  localparam int unsigned MAX_SKEW = 3;
  localparam int unsigned PIPE_DEPTH = BASE_DELAY + MAX_SKEW + 1;
  localparam int unsigned LINK_UP_LIMIT = 20000;
  localparam logic [17:0] ALL_LANES = '1;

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
  int unsigned ready_phase[SIDES];
  int unsigned skew[SIDES][LANES];
  logic reversed[SIDES];
  logic [URA_LANE_BITS-1:0] pipe_data[SIDES][LANES][PIPE_DEPTH];
  logic pipe_valid[SIDES][LANES][PIPE_DEPTH];
  logic [LANES-1:0] corrupt[SIDES];
  ura_flit_t flip_mask[SIDES];

  // Scoreboard
  ura_flit_t sent_q[SIDES][$];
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
  int unsigned seed;

  // PHY monitor state per transmitting side
  int unsigned mon_phase[SIDES];
  int unsigned mon_index[SIDES];
  logic [7:0] mon_count[SIDES];
  logic [7:0] mon_marker_count[SIDES];
  logic [7:0] mon_check[SIDES][LANES];
  logic mon_count_valid[SIDES];
  logic mon_last_marker[SIDES];
  logic [9:0] mon_interval;
  ura_fec_e mon_fec[SIDES];

  localparam int unsigned MON_IDLE = 0;
  localparam int unsigned MON_CONTROL = 1;
  localparam int unsigned MON_ACTIVE = 2;
  localparam int unsigned MON_FLUSH = 3;

  for (genvar side = 0; side < SIDES; side++) begin : g_side
    ura_lan u_lan (
        .clk(clk),
        .rst_n(rst_n),
        .phy_tx_data(tx_data[side]),
        .phy_tx_ready(tx_ready[side]),
        .phy_rx_data(rx_data[side]),
        .phy_rx_valid(rx_valid[side]),
        .rty_lan_valid_t3(rty_valid[side]),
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

  task automatic fail(string reason);
    $display("FAIL lan %s", reason);
    $fatal(1, reason);
  endtask

  function automatic ura_flit_t random_flit();
    ura_flit_t   flit;
    int unsigned kind;
    kind = $urandom_range(7);
    for (int word = 0; word < URA_FLIT_WORDS; word++) begin
      case (kind)
        // Payload that looks like markers, training and CONFIG words
        0: flit[32*word+:32] = {8'h4D, 5'(word), 3'b000, 8'(cycle), 8'($urandom)};
        1: flit[32*word+:32] = {8'hB5, 5'(word), 3'b100, 8'(cycle), 8'h00};
        2: begin
          flit[32*word+:32] = {8'hC3, 16'($urandom), 8'h00};
          flit[32*word+:8]  = ref_crc8(flit[32*word+8+:24]);
        end
        default: flit[32*word+:32] = $urandom;
      endcase
    end
    return flit;
  endfunction

  // Channel with per-lane skew and optional reversal
  always @(posedge clk) begin
    for (int dir = 0; dir < SIDES; dir++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        pipe_data[dir][lane][0]  <= tx_data[dir][lane] ^ 32'(corrupt[dir][lane] && tx_ready[dir]);
        pipe_valid[dir][lane][0] <= tx_ready[dir] && rst_n;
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

  // PHY ready strobes and retry models
  always @(posedge clk) begin
    cycle <= cycle + 1;
    for (int side = 0; side < SIDES; side++) begin
      tx_ready[side] <= ((cycle + 1 + ready_phase[side]) % rate) == 0;
      if (rst_n && lan_ready[side] && rty_valid[side]) begin
        sent_q[side].push_back(tx_flit[side]);
        mon_q[side].push_back(tx_flit[side]);
        take_cycle_q[side].push_back(cycle);
        tx_flit[side] <= random_flit();
      end
    end
  end

  // Receive scoreboard and event counts
  always @(posedge clk) begin
    if (rst_n) begin
      for (int side = 0; side < SIDES; side++) begin
        if (itg_valid[side] && traffic_check) begin
          if (sent_q[1-side].size() == 0) begin
            fail($sformatf("side %0d received a flit that was never sent", side));
          end
          if (itg_flit[side] != sent_q[1-side][0] && flip_mask[1-side] != '0 &&
              (itg_flit[side] ^ sent_q[1-side][0]) == flip_mask[1-side]) begin
            flip_mask[1-side] = '0;
          end else if (itg_flit[side] != sent_q[1-side][0]) begin
            fail($sformatf("side %0d flit %0d differs from the sent flit", side, received[side]));
          end
          // At full rate a flit leaves r2 two cycles after its last lane word arrives
          if (rate == 1 && phy_cycle_q[1-side].size() != 0) begin
            longint unsigned delay;
            int unsigned skew_max;
            skew_max = 0;
            for (int lane = 0; lane < LANES; lane++) begin
              if (skew[1-side][lane] > skew_max) skew_max = skew[1-side][lane];
            end
            delay = cycle - phy_cycle_q[1-side][0];
            if (delay != 3 + BASE_DELAY + skew_max) begin
              fail($sformatf("side %0d flit took %0d cycles from the far PHY", side, delay));
            end
            checks++;
          end
          void'(phy_cycle_q[1-side].pop_front());
          void'(sent_q[1-side].pop_front());
          received[side]++;
          checks++;
        end
        if (evt[side].trained) trained_count[side]++;
        if (evt[side].down) down_count[side]++;
        if (evt[side].train_timeout) timeout_count[side]++;
        if (rty_peer_valid[side]) begin
          rty_pulses[side]++;
          if (peer_expected[side] != rx_expected[1-side]) begin
            fail($sformatf(
                 "side %0d peer E %0h, expected %0h", side, peer_expected[side], rx_expected[1-side]
                 ));
          end
          checks++;
        end
        if (vc_peer_valid[side]) begin
          vc_pulses[side]++;
          if (peer_depth[side] != own_depth[1-side]) begin
            fail($sformatf("side %0d peer depths differ", side));
          end
          checks++;
        end
        if (evt[side].marker_err != '0) begin
          marker_errors[side]++;
          marker_err_seen[side] |= evt[side].marker_err;
          if (traffic_check && (evt[side].marker_err & ~marker_err_allowed[side]) != '0) begin
            fail($sformatf("side %0d marker error %h", side, evt[side].marker_err));
          end
        end
      end
    end
  end

  // PHY monitor: decodes every transmitted beat from the word formats alone
  always @(posedge clk) begin
    if (rst_n) begin
      for (int side = 0; side < SIDES; side++) begin
        if (link_down[side] && mon_phase[side] != MON_IDLE) begin
          mon_phase[side] = MON_FLUSH;
          mon_count_valid[side] = 1'b0;
          mon_q[side].delete();
          take_cycle_q[side].delete();
        end
        if (tx_ready[side]) begin
          monitor_beat(side);
        end
      end
    end
  end

  task automatic monitor_beat(int side);
    lane_words_t words;
    logic [7:0] tag;
    logic all_marker;
    words = tx_data[side];
    tag = words[0][31:24];
    all_marker = 1'b1;
    for (int lane = 0; lane < LANES; lane++) begin
      if (words[lane][31:24] != 8'h4D) all_marker = 1'b0;
    end

    // The output register may still hold one beat from before DOWN
    if (mon_phase[side] == MON_FLUSH) begin
      if (words == '0) mon_phase[side] = MON_IDLE;
      return;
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
      mon_marker_count[side] = '0;
      for (int lane = 0; lane < LANES; lane++) mon_check[side][lane] = '0;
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
      if (tag != 8'hC3 && words[lane][23:19] != 5'(lane)) begin
        fail($sformatf("side %0d lane %0d carries lane number %0d", side, lane, words[lane][23:19]
             ));
      end
    end
    checks++;
    if (tag == 8'hB5 || tag == 8'h96) begin
      if (mon_count_valid[side] && words[0][15:8] != mon_count[side] + 8'd1) begin
        fail($sformatf("side %0d beat count jumped", side));
      end
      mon_count[side] = words[0][15:8];
      mon_count_valid[side] = 1'b1;
    end else if (tag == 8'hC3) begin
      logic [255:0] record;
      mon_count_valid[side] = 1'b0;
      for (int lane = 0; lane < DATA_LANES; lane++) begin
        record[16*lane+:16] = words[lane][23:8];
      end
      if (words[16][23:8] != '0 || words[17][23:8] != '0) fail("spare CONFIG words not empty");
      if (record[7:0] != rx_expected[side]) fail("CONFIG E differs");
      if (record[8] != mon_fec[side]) fail("CONFIG FEC mode differs");
      if (!record[9]) fail("CONFIG fresh start flag missing");
      if (record[33:16] != ALL_LANES) fail("CONFIG good-lane mask differs");
      if (record[103:48] != own_depth[side]) fail("CONFIG depths differ");
      checks++;
    end else begin
      fail($sformatf("side %0d sent unknown tag %h", side, tag));
    end
  endtask

  task automatic monitor_active(int side, lane_words_t words);
    if (mon_index[side] == 0) begin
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
      mon_last_marker[side] = 1'b1;
      checks++;
    end else begin
      if (mon_q[side].size() == 0) fail($sformatf("side %0d flit beat with no flit taken", side));
      for (int lane = 0; lane < DATA_LANES; lane++) begin
        if (words[lane] != mon_q[side][0][32*lane+:32]) begin
          fail($sformatf(
               "side %0d lane %0d flit word %h differs from %h (beat %0d, %0d queued)",
               side,
               lane,
               words[lane],
               mon_q[side][0][32*lane+:32],
               mon_index[side],
               mon_q[side].size()
               ));
        end
      end
      if (words[16] != '0 || words[17] != '0) fail("spare lanes not zero at a flit beat");
      if (rate == 1) begin
        longint unsigned delay;
        delay = cycle - take_cycle_q[side][0];
        if (!(delay == 2 || (delay == 3 && mon_last_marker[side]))) begin
          fail($sformatf("side %0d flit took %0d cycles to the PHY", side, delay));
        end
      end
      phy_cycle_q[side].push_back(cycle);
      void'(mon_q[side].pop_front());
      void'(take_cycle_q[side].pop_front());
      mon_last_marker[side] = 1'b0;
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
      rx_expected[side] = 8'($urandom);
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
    offset = $urandom_range(40);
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
      if (status[side].rx_good_lanes != ALL_LANES) fail("good lanes after training");
      if (status[side].tx_width != URA_WIDTH_16 || status[side].rx_width != URA_WIDTH_16) begin
        fail("width status");
      end
      if (fec_mode[side] != cfg[side].fec_mode) fail("FEC mode not latched");
      checks += 6;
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
      sent_q[dir].delete();
      phy_cycle_q[dir].delete();
    end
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
    bring_up(1'b1);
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

  initial begin
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n = 1'b0;
    cycle = 0;
    checks = 0;
    traffic_check = 1'b0;
    rate = 1;
    mon_interval = 10'd256;
    for (int side = 0; side < SIDES; side++) begin
      cfg[side] = '0;
      cfg[side].marker_interval = 10'd256;
      cfg[side].train_timeout = 24'd60000;
      cfg[side].width_cap = URA_WIDTH_16;
      cfg[side].spare_mask = 2'b11;
      fatal[side] = 1'b0;
      tx_ready[side] = 1'b0;
      corrupt[side] = '0;
      flip_mask[side] = '0;
      marker_err_seen[side] = '0;
      marker_err_allowed[side] = '0;
      rty_valid[side] = 1'b1;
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
      mon_phase[side] = MON_IDLE;
      mon_count_valid[side] = 1'b0;
      mon_last_marker[side] = 1'b0;
      mon_fec[side] = URA_FEC_NONE;
      for (int lane = 0; lane < LANES; lane++) skew[side][lane] = 0;
    end
    wait_cycles(PIPE_DEPTH + 4);
    rst_n = 1'b1;
    wait_cycles(5);

    // Straight channel, full rate, default marker interval
    link_run(1, 0, 0, 1'b0, 1'b0, 10'd256, 600);

    // Every lane rate with random skew and reversal
    for (int rate_step = 0; rate_step < 4; rate_step++) begin
      link_run(1 << rate_step, 1, 0, 1'($urandom), 1'($urandom), random_interval(), 150);
    end

    // Three cycles of skew on each lane in turn
    for (int lane = 0; lane < LANES; lane++) begin
      link_run(1 << (lane % 4), 2, lane, 1'(lane % 3 == 0), 1'(lane % 2), 10'd8, 40);
    end

    // Reversed both ways at the slowest rate
    link_run(8, 1, 0, 1'b1, 1'b1, 10'd16, 60);

    // Random runs
    for (int run = 0; run < 6; run++) begin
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
    link_run(1, 1, 0, 1'b1, 1'b0, 10'd32, 100);

    $display("PASS lan %0d checks", checks);
    $finish;
  end

  // Run time guard
  initial begin
    #50ms;
    fail("simulation time limit");
  end

endmodule
