// Lane failure, repair, degrade and training tests, included in tb_top

// Link settings both sides use, and what the test expects from them
logic [1:0] lane_spares = 2'b11;
int lane_cap = URA_NUM_LANES;
ura_fec_e lane_fec = URA_FEC_SSC3;
int lane_width[SIDES] = '{URA_NUM_LANES, URA_NUM_LANES};
int recoveries_expected = 0;
localparam int RECOVERY_TIMEOUT = 150_000;
localparam int CNT_RECOVERIES = 15;
localparam logic [11:0] REG_LANE_CORR = 12'h080;
localparam logic [11:0] REG_LANE_MARKER_ERR = 12'h0C8;
localparam logic [URA_NUM_PHY_LANES-1:0] ALL_LANES = '1;

// Cycle at which each side's interrupt rose, with IRQ_ENABLE set by the test
longint unsigned irq_rise[SIDES] = '{0, 0};
logic irq_last_a = 1'b0;
logic irq_last_b = 1'b0;

always @(posedge clk) begin
  if (irq_a && !irq_last_a && irq_rise[0] == 0) irq_rise[0] = cycle;
  if (irq_b && !irq_last_b && irq_rise[1] == 0) irq_rise[1] = cycle;
  irq_last_a <= irq_a;
  irq_last_b <= irq_b;
end

// Tests that must keep the link enable LINK_DOWN and TRAIN_TIMEOUT in
// IRQ_ENABLE and fail as the interrupt rises, before the ports of a link gone
// DOWN can fail a transfer
localparam logic [URA_APB_DATA_BITS-1:0] IRQ_DOWN_BITS = 32'h12;
string irq_fail_label = "";

always @(posedge clk) begin
  if (irq_fail_label != "" && ((irq_a && !irq_last_a) || (irq_b && !irq_last_b))) begin
    tb_fail($sformatf("%s: side %s raised IRQ_STATUS.LINK_DOWN or TRAIN_TIMEOUT at cycle %0d, expected the link to stay up%s",
                      irq_fail_label, (irq_a && !irq_last_a) ? "A" : "B", cycle, watch_note()));
  end
end

// Lane map of one direction: the logical lanes take the good lanes in
// ascending order, lanes 0 to 15 and then the enabled spares, and the width
// is the widest of 16, 8 and 4 within the cap that the good lanes can fill.
// Width 0 means fewer than 4 good lanes.
function automatic void lane_map_of(logic [URA_NUM_PHY_LANES-1:0] failed, logic [1:0] spares,
                                    int cap, output int width, output int lane_of[URA_NUM_LANES]);
  /* verilator no_inline_task */
  int usable[$];
  for (int l = 0; l < URA_NUM_PHY_LANES; l++) begin
    if (!failed[l] && (l < URA_NUM_LANES || spares[l-URA_NUM_LANES])) usable.push_back(l);
  end
  if (usable.size() >= 16 && cap >= 16) width = 16;
  else if (usable.size() >= 8 && cap >= 8) width = 8;
  else if (usable.size() >= 4) width = 4;
  else width = 0;
  for (int k = 0; k < URA_NUM_LANES; k++) lane_of[k] = (k < width) ? usable[k] : 0;
endfunction

function automatic int width_code(int width);
  return (width == 16) ? 0 : (width == 8) ? 1 : 2;
endfunction

function automatic logic [URA_NUM_PHY_LANES-1:0] dir_failed(int dir);
  return (dir == 0) ? channel_ab.failed_lanes() : channel_ba.failed_lanes();
endfunction

function automatic bit dir_reversed(int dir);
  return (dir == 0) ? channel_ab.reversed : channel_ba.reversed;
endfunction

// Lanes in use in one direction under the expected map
function automatic void used_lanes(int dir, output int lanes[$]);
  int width;
  int lane_of[URA_NUM_LANES];
  lane_map_of(dir_failed(dir), lane_spares, lane_cap, width, lane_of);
  lanes.delete();
  for (int k = 0; k < width; k++) lanes.push_back(lane_of[k]);
endfunction

// Receive lanes in good health at the far side of a direction
function automatic logic [URA_NUM_PHY_LANES-1:0] expected_good(int dir);
  logic [URA_NUM_PHY_LANES-1:0] failed, good;
  failed = dir_failed(dir);
  for (int l = 0; l < URA_NUM_PHY_LANES; l++) begin
    good[dir_reversed(dir)?URA_NUM_PHY_LANES-1-l : l] = !failed[l];
  end
  return good;
endfunction

function automatic void update_maps();
  int width;
  int lane_of[URA_NUM_LANES];
  for (int dir = 0; dir < SIDES; dir++) begin
    lane_map_of(dir_failed(dir), lane_spares, lane_cap, width, lane_of);
    lane_width[dir] = width;
    if (width == 0) continue;
    if (dir == 0) begin
      channel_ab.set_map(width, lane_of);
      monitor_ab.set_map(width, lane_of);
    end else begin
      channel_ba.set_map(width, lane_of);
      monitor_ba.set_map(width, lane_of);
    end
  end
endfunction

function automatic void fail_lanes(int dir, int lanes[$], bit dead, logic [URA_LANE_BITS-1:0] word);
  string text;
  text = "";
  foreach (lanes[i]) begin
    if (dir == 0) channel_ab.fail_lane(lanes[i], dead, word, 0);
    else channel_ba.fail_lane(lanes[i], dead, word, 0);
    text = {text, $sformatf(" %0d", lanes[i])};
  end
  $display("cycle %0d: %s->%s lanes%s fail (%s)", cycle, side_name(dir), side_name(1 - dir), text,
           dead ? "no valid" : $sformatf("stuck at %08x", word));
  update_maps();
endfunction

// One failure of a random kind on lanes drawn from those in use
function automatic void fail_random_lanes(int dir, int count);
  int in_use[$], chosen[$];
  int kind;
  used_lanes(dir, in_use);
  in_use.shuffle();
  for (int i = 0; i < count && i < in_use.size(); i++) chosen.push_back(in_use[i]);
  kind = int'($urandom_range(0, 2));
  fail_lanes(dir, chosen, kind == 2, (kind == 0) ? 32'h0 : $urandom);
endfunction

function automatic void heal_all();
  channel_ab.heal_lanes();
  channel_ba.heal_lanes();
  update_maps();
endfunction

function automatic void set_reversed(bit ab, bit ba);
  channel_ab.reversed = ab;
  channel_ba.reversed = ba;
endfunction

task automatic set_marker_interval(int interval);
  write_both(REG_MARKER_INTERVAL, 32'(interval));
  channel_ab.marker_interval = interval;
  channel_ba.marker_interval = interval;
  monitor_ab.marker_interval = interval;
  monitor_ba.marker_interval = interval;
endtask

function automatic void top_up_traffic();
  if (host_a.commands.size() < 20) queue_random_reads(0, 40, 31, 32);
  if (host_b.commands.size() < 20) queue_random_reads(1, 40, 31, 32);
endfunction

// IRQ_STATUS before a fresh start: a protocol error must not be wiped out
task automatic clear_irq_status();
  logic [URA_APB_DATA_BITS-1:0] value;
  for (int side = 0; side < SIDES; side++) begin
    fw_read(side, REG_IRQ_STATUS, value);
    if (value[0]) tb_fail($sformatf("side %s raised IRQ_STATUS.PROTOCOL_ERROR", side_name(side)));
    fw_write(side, REG_IRQ_STATUS, 32'h1F);
  end
endtask

// Link state, widths, reversal and good lanes against the expected maps
task automatic check_lanes_status(string label);
  logic [URA_APB_DATA_BITS-1:0] status, good;
  for (int side = 0; side < SIDES; side++) begin
    fw_read(side, REG_LINK_STATUS, status);
    fw_read(side, REG_LANE_GOOD, good);
    $display("%s: side %s LINK_STATUS %03x LANE_GOOD %05x", label, side_name(side), status, good);
    if (status[2:0] != 3'(URA_LINK_ACTIVE)) begin
      tb_fail($sformatf("%s: side %s in state %0d, not ACTIVE", label, side_name(side), status[2:0]));
    end
    if (int'(status[5:4]) != width_code(lane_width[side])) begin
      tb_fail($sformatf(
              "%s: side %s TX_WIDTH %0d, expected %0d for %0d lanes",
              label,
              side_name(
                  side
              ),
              status[5:4],
              width_code(
                  lane_width[side]
              ),
              lane_width[side]
              ));
    end
    if (int'(status[7:6]) != width_code(lane_width[1-side])) begin
      tb_fail($sformatf(
              "%s: side %s RX_WIDTH %0d, expected %0d for %0d lanes",
              label,
              side_name(
                  side
              ),
              status[7:6],
              width_code(
                  lane_width[1-side]
              ),
              lane_width[1-side]
              ));
    end
    if (status[9] != dir_reversed(1 - side)) begin
      tb_fail($sformatf(
              "%s: side %s RX_REVERSED %0d, the channel reverses %0d",
              label,
              side_name(
                  side
              ),
              status[9],
              dir_reversed(
                  1 - side
              )
              ));
    end
    if (good[URA_NUM_PHY_LANES-1:0] != expected_good(1 - side)) begin
      tb_fail($sformatf(
              "%s: side %s LANE_GOOD %05x, expected %05x",
              label,
              side_name(
                  side
              ),
              good[URA_NUM_PHY_LANES-1:0],
              expected_good(
                  1 - side
              )
              ));
    end
  end
endtask

// Polls both sides until ACTIVE; a side read DOWN after it left DOWN fails
task automatic wait_active_no_down(string label, int timeout);
  ura_link_state_e states[SIDES];
  bit left_down[SIDES];
  longint unsigned start;
  start = cycle;
  left_down = '{0, 0};
  forever begin
    fork
      firmware_a.link_state(states[0]);
      firmware_b.link_state(states[1]);
    join
    for (int side = 0; side < SIDES; side++) begin
      if (states[side] != URA_LINK_DOWN) left_down[side] = 1;
      else if (left_down[side]) begin
        tb_fail($sformatf("%s: side %s went back to DOWN during bring-up", label, side_name(side)));
      end
    end
    if (states[0] == URA_LINK_ACTIVE && states[1] == URA_LINK_ACTIVE) break;
    if (cycle - start > longint'(timeout)) begin
      tb_fail($sformatf(
              "%s: states %0d and %0d, not ACTIVE after %0d cycles",
              label,
              states[0],
              states[1],
              timeout
              ));
    end
    repeat (4) @(posedge clk);
  end
endtask

// Fresh link-up request on both sides with the given settings, as firmware
// does it
task automatic lanes_start_up(int lanes, logic [1:0] spares, ura_fec_e fec);
  lane_cap = lanes;
  lane_spares = spares;
  lane_fec = fec;
  recoveries_expected = 0;
  update_maps();
  clear_irq_status();
  fork
    begin
      firmware_a.program_default_table(fec);
      firmware_a.ura_link_up(lanes, spares, fec);
    end
    begin
      firmware_b.program_default_table(fec);
      firmware_b.ura_link_up(lanes, spares, fec);
    end
  join
endtask

// Flit checkers and monitors from a fresh start, before the first marker,
// for a test that brings the link up without wait_active
function automatic void start_checkers(ura_fec_e fec);
  for (int d = 0; d < SIDES; d++) begin
    flit_check[d].restart();
    flit_check[d].fec_mode = fec;
    flit_check[d].credit_interval = credit_interval_setting;
  end
  channel_ab.fec_on = (fec == URA_FEC_SSC3);
  channel_ba.fec_on = (fec == URA_FEC_SSC3);
  monitor_ab.start();
  monitor_ba.start();
endfunction

task automatic lanes_bring_up(int lanes, logic [1:0] spares, ura_fec_e fec);
  lanes_start_up(lanes, spares, fec);
  wait_active_no_down($sformatf("link-up at %0d lanes", lanes), BRINGUP_TIMEOUT);
  check_lanes_status($sformatf("link-up at %0d lanes", lanes));
  wait_active(fec);
endtask

task automatic lanes_take_down();
  check_recoveries();
  link_down_both();
  heal_all();
endtask

// RECOVERIES and IRQ_STATUS after the recoveries the test caused. The
// counter is cleared afterwards, since the common end check wants it zero.
task automatic check_recoveries();
  longint unsigned value;
  logic [URA_APB_DATA_BITS-1:0] irq_status;
  for (int side = 0; side < SIDES; side++) begin
    read_counter(side, CNT_RECOVERIES, value);
    fw_read(side, REG_IRQ_STATUS, irq_status);
    $display("side %s: RECOVERIES %0d, %0d lane events, IRQ_STATUS %02x", side_name(side), value,
             recoveries_expected, irq_status);
    if (value != longint'(recoveries_expected)) begin
      tb_fail($sformatf(
              "side %s counted %0d recoveries for %0d lane failure events",
              side_name(
                  side
              ),
              value,
              recoveries_expected
              ));
    end
    if (irq_status[1]) tb_fail($sformatf("side %s IRQ_STATUS.LINK_DOWN set", side_name(side)));
    if (recoveries_expected > 0 && !irq_status[3]) begin
      tb_fail($sformatf("side %s IRQ_STATUS.RECOVERY clear after a recovery", side_name(side)));
    end
    fw_write(side, 12'(int'(REG_COUNTERS) + 4 * CNT_RECOVERIES), 32'h0);
  end
endtask

// Both transmitters leave the flit framing and lock again on a marker, and
// both sides read ACTIVE with the expected widths unless check_lanes is clear
task automatic wait_recovered(string label, bit keep_traffic, bit check_lanes = 1);
  longint unsigned exits[SIDES], locks[SIDES], start;
  exits = '{monitor_ab.exits, monitor_ba.exits};
  locks = '{monitor_ab.locks, monitor_ba.locks};
  recoveries_expected++;
  start = cycle;
  while (!(monitor_ab.exits > exits[0] && monitor_ab.locks > locks[0] &&
           monitor_ba.exits > exits[1] && monitor_ba.locks > locks[1])) begin
    if (keep_traffic && (cycle % 64) == 0) top_up_traffic();
    if (cycle - start > longint'(RECOVERY_TIMEOUT)) begin
      ura_link_state_e states[SIDES];
      firmware_a.link_state(states[0]);
      firmware_b.link_state(states[1]);
      tb_fail($sformatf(
              "%s: no recovery within %0d cycles (left framing A->B %0d B->A %0d, locked again A->B %0d B->A %0d, states %0d %0d)",
              label,
              RECOVERY_TIMEOUT,
              monitor_ab.exits - exits[0],
              monitor_ba.exits - exits[1],
              monitor_ab.locks - locks[0],
              monitor_ba.locks - locks[1],
              states[0],
              states[1]
              ));
    end
    @(posedge clk);
  end
  $display("%s: recovered in %0d cycles, A->B %s, B->A %s", label, cycle - start,
           monitor_ab.map_text(), monitor_ba.map_text());
  fork
    firmware_a.wait_state(URA_LINK_ACTIVE, BRINGUP_TIMEOUT);
    firmware_b.wait_state(URA_LINK_ACTIVE, BRINGUP_TIMEOUT);
  join
  if (check_lanes) check_lanes_status(label);
endtask

task automatic lane_traffic(int reads);
  queue_random_reads(0, reads, 31, 32);
  queue_random_reads(1, reads, 31, 32);
  drain(DRAIN_TIMEOUT);
endtask

// A lane event under traffic: fail, recover, drain
task automatic fail_under_traffic(int dir, int count, string label);
  set_backpressure(10, 10, 5);
  top_up_traffic();
  repeat ($urandom_range(100, 1500)) @(posedge clk);
  fail_random_lanes(dir, count);
  wait_recovered(label, 1);
  drain(DRAIN_TIMEOUT);
endtask

task automatic test_degrade_16_to_8();
  errors_expected = 1;
  lanes_bring_up(16, 2'b11, URA_FEC_SSC3);
  lane_traffic(40);
  for (int dir = 0; dir < SIDES; dir++) begin
    for (int step = 0; step < 3; step++) begin
      fail_under_traffic(dir, 1, $sformatf("%s->%s failure %0d", side_name(dir), side_name(1 - dir
                         ), step + 1));
    end
    if (lane_width[dir] != 8) tb_fail("three failures with two spares did not leave 8 lanes");
  end
  lane_traffic(100);
endtask

task automatic test_degrade_8_to_4();
  int in_use[$];
  errors_expected = 1;
  lanes_bring_up(16, 2'b00, URA_FEC_SSC3);
  for (int dir = 0; dir < SIDES; dir++) begin
    fail_under_traffic(dir, 1, $sformatf("%s->%s to 8 lanes", side_name(dir), side_name(1 - dir)));
    if (lane_width[dir] != 8) tb_fail("the first failure without spares did not leave 8 lanes");
  end

  // Eight more lanes at once in each direction leave 7 good lanes
  for (int dir = 0; dir < SIDES; dir++) begin
    fail_under_traffic(dir, 8, $sformatf("%s->%s to 4 lanes", side_name(dir), side_name(1 - dir)));
    if (lane_width[dir] != 4) tb_fail("nine failures without spares did not leave 4 lanes");
  end
  lane_traffic(100);
endtask

task automatic test_repair_one_spare();
  logic [1:0] spares;
  errors_expected = 1;
  spares = ($urandom_range(0, 1) == 0) ? 2'b01 : 2'b10;
  lanes_bring_up(16, spares, URA_FEC_SSC3);
  lane_traffic(40);
  for (int dir = 0; dir < SIDES; dir++) begin
    fail_under_traffic(dir, 1, $sformatf("%s->%s repair onto spare mask %b", side_name(dir),
                                         side_name(1 - dir), spares));
    if (lane_width[dir] != 16) tb_fail("one failure with one spare did not keep 16 lanes");
  end
  lane_traffic(100);
endtask

task automatic test_repair_two_spares();
  errors_expected = 1;
  lanes_bring_up(16, 2'b11, URA_FEC_SSC3);
  for (int step = 0; step < 2; step++) begin
    for (int dir = 0; dir < SIDES; dir++) begin
      fail_under_traffic(dir, 1, $sformatf("%s->%s repair %0d", side_name(dir), side_name(1 - dir),
                                           step + 1));
    end
  end
  for (int dir = 0; dir < SIDES; dir++) begin
    if (lane_width[dir] != 16) tb_fail("two failures with two spares did not keep 16 lanes");
  end
  lane_traffic(100);
endtask

task automatic test_fail_no_spare();
  errors_expected = 1;
  lanes_bring_up(16, 2'b00, URA_FEC_SSC3);
  for (int dir = 0; dir < SIDES; dir++) begin
    fail_under_traffic(dir, 1, $sformatf("%s->%s failure without spares", side_name(dir),
                                         side_name(1 - dir)));
    if (lane_width[dir] != 8) tb_fail("a failure without spares did not leave 8 lanes");
  end
  lane_traffic(100);
endtask

task automatic test_reversal();
  bit settings[4][2] = '{'{1, 1}, '{1, 0}, '{0, 1}, '{1, 1}};
  int widths[4] = '{16, 16, 16, 8};
  for (int round = 0; round < 4; round++) begin
    if (round > 0) lanes_take_down();
    set_reversed(settings[round][0], settings[round][1]);
    lanes_bring_up(widths[round], 2'b11, URA_FEC_SSC3);
    set_backpressure(10, 10, 5);
    lane_traffic(150);
  end
endtask

task automatic test_reversal_repair();
  int lanes[$];
  errors_expected = 1;
  set_reversed(1, 1);
  lanes_bring_up(16, 2'b11, URA_FEC_SSC3);
  fail_under_traffic(0, 1, "A->B repair under reversal");

  // Lane 0 arrives on receive lane 17, next to the spares
  lanes = '{0};
  set_backpressure(10, 10, 5);
  top_up_traffic();
  repeat ($urandom_range(100, 1500)) @(posedge clk);
  fail_lanes(1, lanes, 0, $urandom);
  wait_recovered("B->A lane 0 under reversal", 1);
  drain(DRAIN_TIMEOUT);
  fail_under_traffic(0, 1, "A->B second repair under reversal");
  lane_traffic(100);
endtask

// Three cycles on one lane and none on the rest, then the reverse, at
// each width in turn
task automatic test_skew_each_lane();
  int widths[3] = '{16, 8, 4};
  for (int lane = 0; lane < URA_NUM_PHY_LANES; lane++) begin
    for (int late = 0; late < 2; late++) begin
      if (lane > 0 || late > 0) lanes_take_down();
      for (int l = 0; l < URA_NUM_PHY_LANES; l++) begin
        int delay;
        delay = ((l == lane) == (late == 0)) ? 3 : 0;
        channel_ab.skew[l] = delay;
        channel_ba.skew[l] = delay;
      end
      lanes_bring_up(widths[(2*lane+late)%3], 2'b11, URA_FEC_SSC3);
      queue_random_reads(0, 8, 15, 8);
      queue_random_reads(1, 8, 15, 8);
      drain(DRAIN_TIMEOUT);
    end
  end
endtask

// A->B replays a window of 63 flits slowly and a lane fails in the middle.
// Short marker periods and a marker error limit of 1 let the receiver find
// the failure within a few hundred cycles, well inside the replay.
task automatic test_lane_fail_mid_replay();
  int bytes[$], nak_bytes[$];
  int target, attempt;
  bit placed;
  longint unsigned sends_at_lock[256];
  int next_at_lock;
  errors_expected = 1;
  placed = 0;
  for (attempt = 0; attempt < 3 && !placed; attempt++) begin
    if (attempt > 0) lanes_take_down();
    set_marker_interval(8);
    write_both(REG_MARKER_ERR_LIMIT, 32'd1);
    write_both(REG_ACK_TIMEOUT, 32'd60000);
    lanes_bring_up(16, 2'b00, URA_FEC_SSC3);
    channel_ab.rate_divider = 8;

    // Long reads from B fill A->B with R data
    host_a.ar_gap_percent = 85;
    for (int i = 0; i < 40; i++) queue_read(1, make_read(int'(BURST_INCR), 63, 4, i % 8));
    queue_random_reads(0, 20, 3, 8);
    wait_until_sent(0, 20, 200_000);

    // Lose one DATA flit and the first NAK for it, so A fills its window
    // before the repeated NAK starts a long replay
    target = (flit_check[0].next_seq + 2) % 256;
    uncorrectable_symbols(bytes);
    uncorrectable_crc(nak_bytes);
    aim_channel(0, 0, AIM_DATA, target, 0, 1, 1, bytes);
    aim_channel(1, 0, AIM_NAK, target, 0, 1, 1, nak_bytes);
    begin
      longint unsigned starts, start;
      starts = flit_check[0].replay_starts;
      start  = cycle;
      while (!(flit_check[0].replay_starts > starts && flit_check[0].last_replay_seq >= 0 &&
               (flit_check[0].last_replay_seq - target + 256) % 256 >= 2 + attempt * 4)) begin
        if (cycle - start > 200_000) tb_fail("no replay of the lost flit started");
        @(posedge clk);
      end
    end
    aims_off();
    fail_random_lanes(0, 1);
    wait_recovered($sformatf("A->B lane failure in a replay, attempt %0d", attempt + 1), 0);
    next_at_lock = flit_check[0].next_seq;
    for (int s = 0; s < 256; s++) sends_at_lock[s] = flit_check[0].seq_sends[s];
    placed = monitor_ab.replay_seq_at_exit >= 0 &&
        (monitor_ab.replay_seq_at_exit + 1) % 256 != next_at_lock;
    $display("attempt %0d: last DATA flit before the recovery %s (sequence %0d, next new %0d)",
             attempt + 1, monitor_ab.replay_seq_at_exit >= 0 ? "was a replay" : "was new data",
             monitor_ab.replay_seq_at_exit, next_at_lock);
    host_a.ar_gap_percent = 0;
    channel_ab.rate_divider = 1;
    drain(DRAIN_TIMEOUT);
  end
  if (!placed) tb_fail("the lane failure never met a replay in progress in 3 attempts");

  // The replay started again after the recovery, at 8 lanes
  begin
    bit again;
    again = 0;
    for (int s = 0; s < 256; s++) begin
      if (sends_at_lock[s] != 0 && flit_check[0].seq_sends[s] > sends_at_lock[s]) again = 1;
    end
    if (!again) tb_fail("no flit sent before the recovery was replayed after it");
    if (monitor_ab.width != 8) tb_fail($sformatf("A->B at %0d lanes after the failure", monitor_ab.width));
  end
  lane_traffic(60);
endtask

// B asks for a recovery while A streams R data to it. B's receiver drops the
// flits in flight, so A replays once from B's E when CONFIG ends. A stays
// ACTIVE until its next marker beat, so the marker interval is short and
// ACK_TIMEOUT is longer than that wait but shorter than half the recovery. No
// timeout replay may come on top of the one from B's E, neither in the
// REPLAYS counter nor on the lanes. At 0.512 Gb/s the retrain takes over 250
// cycles while a marker period is 36.
localparam int SHORT_ACK_TIMEOUT = 100;
localparam int SHORT_MARKER_INTERVAL = 8;
localparam int RECOVERY_RATE_DIVIDER = 4;

// A setting that a run may override with +NAME=value, to tune a stimulus
function automatic int test_knob(string name, int value);
  int given;
  if (!$value$plusargs({name, "=%d"}, given)) return value;
  $display("%s set to %0d on the command line", name, given);
  return given;
endfunction

task automatic test_recovery_one_replay();
  longint unsigned replays_before[SIDES], timeouts_before[SIDES];
  longint unsigned replays[SIDES], timeouts[SIDES];
  longint unsigned wire_before, wire_starts, start, took;
  int ack_timeout;
  ack_timeout = test_knob("ACK_TIMEOUT", SHORT_ACK_TIMEOUT);
  errors_expected = 1;
  set_marker_interval(test_knob("MARKER_INTERVAL", SHORT_MARKER_INTERVAL));
  lanes_bring_up(16, 2'b11, URA_FEC_SSC3);
  write_both(REG_ACK_TIMEOUT, 32'(ack_timeout));
  set_rate(test_knob("RATE_DIVIDER", RECOVERY_RATE_DIVIDER));
  for (int i = 0; i < 40; i++) queue_read(1, make_read(int'(BURST_INCR), 63, 4, i % 8));
  wait_until_sent(0, 100, 200_000);
  for (int side = 0; side < SIDES; side++) begin
    read_counter(side, CNT_REPLAYS, replays_before[side]);
    read_counter(side, CNT_ACK_TIMEOUTS, timeouts_before[side]);
  end
  wire_before = flit_check[0].replay_starts;
  start = cycle;
  firmware_b.ura_link_up(16, 2'b11, URA_FEC_SSC3);
  wait_recovered("recovery asked for by B under A->B traffic", 0);
  took = cycle - start;
  drain(DRAIN_TIMEOUT);
  set_rate(1);
  wire_starts = flit_check[0].replay_starts - wire_before;
  for (int side = 0; side < SIDES; side++) begin
    read_counter(side, CNT_REPLAYS, replays[side]);
    read_counter(side, CNT_ACK_TIMEOUTS, timeouts[side]);
    replays[side] -= replays_before[side];
    timeouts[side] -= timeouts_before[side];
  end
  $display("recovery took %0d cycles with ACK_TIMEOUT %0d: REPLAYS A %0d B %0d, ACK_TIMEOUTS A %0d B %0d, replays seen A->B %0d",
           took, ack_timeout, replays[0], replays[1], timeouts[0], timeouts[1], wire_starts);
  if (took <= longint'(2 * ack_timeout)) begin
    tb_fail($sformatf("stimulus: the recovery took %0d cycles, not over twice ACK_TIMEOUT %0d",
                      took, ack_timeout));
  end
  if (replays[0] != 1) tb_fail($sformatf("side A counted %0d replays for one recovery", replays[0]));
  if (wire_starts != 1) tb_fail($sformatf("%0d replays on the A->B lanes for one recovery", wire_starts));
  if (replays[1] > 1) tb_fail($sformatf("side B counted %0d replays for one recovery", replays[1]));
  for (int side = 0; side < SIDES; side++) begin
    if (timeouts[side] != 0) begin
      tb_fail($sformatf("side %s counted %0d ACK timeouts across a recovery", side_name(side),
                        timeouts[side]));
    end
  end
  lane_traffic(40);
endtask

// Stream chunks whose payload holds training words on lanes 1 to 3, with the
// locked bit clear or set, and notice words on lanes 4 to 12, with beat
// counts that step by one from chunk to chunk, as a 16-lane link with FEC on
// carries them. Chunk bytes 4l-3 to 4l of a middle chunk travel on lane l.
localparam int NOTICE_CHUNKS = 400;

function automatic void notice_packet(bit locked, int chunks, output logic [7:0] data[$]);
  logic [31:0] word;
  data.delete();
  for (int i = 0; i < URA_PAYLOAD_FEC_BYTES - 2 - 8; i++) data.push_back(8'h00);
  for (int chunk = 1; chunk <= chunks; chunk++) begin
    data.push_back(8'h00);
    for (int lane = 1; lane <= 12; lane++) begin
      word = {(lane < 4) ? TRAINING_TAG : 8'h2B, 5'(lane), 1'((lane < 4) && locked), 2'b00,
              8'(chunk), 8'h00};
      word[7:0] = lane_crc8(word);
      for (int b = 0; b < 4; b++) data.push_back(word[8*b+:8]);
    end
    data.push_back(8'h00);
    data.push_back(8'h00);
  end
endfunction

// Each side in turn asks for a recovery while both stream such packets, so
// the side that left ACTIVE receives them from its peer until the peer
// follows at its next marker beat. Neither side may go DOWN.
task automatic test_notice_lookalike_payload();
  logic [7:0] data[$];
  errors_expected = 1;
  lanes_bring_up(16, 2'b11, URA_FEC_SSC3);
  notice_packet(0, NOTICE_CHUNKS, data);
  for (int round = 0; round < 6; round++) begin
    int side;
    side = round % 2;
    if (round >= 2) set_rate(1 << (round / 2));
    source_a.queue_data_packet(data);
    source_b.queue_data_packet(data);
    repeat ($urandom_range(40, 400)) @(posedge clk);
    if (side == 0) firmware_a.ura_link_up(16, 2'b11, URA_FEC_SSC3);
    else firmware_b.ura_link_up(16, 2'b11, URA_FEC_SSC3);
    wait_recovered($sformatf("recovery of side %s under notice payload", side_name(side)), 0);
    drain(DRAIN_TIMEOUT);
    set_rate(1);
  end

  // The chunks must have put the forged training words where they belong
  for (int lane = 1; lane < 4; lane++) begin
    if (monitor_ab.lookalikes[LOOK_TRAINING][lane] == 0 ||
        monitor_ba.lookalikes[LOOK_TRAINING][lane] == 0) begin
      tb_fail($sformatf("no forged training word reached lane %0d", lane));
    end
  end
endtask

// Host A never takes R beats and memory A never takes ARs, so side A's R and
// AR receive queues fill, and then a B->A lane fails
task automatic test_recovery_full_queues();
  longint unsigned start;
  errors_expected = 1;
  lanes_bring_up(16, 2'b11, URA_FEC_SSC3);
  host_a.r_stall_percent = 100;
  memory_a.ar_stall_percent = 100;
  for (int i = 0; i < 32; i++) queue_read(0, make_read(int'(BURST_INCR), 15, 4, i % 16));
  for (int i = 0; i < 32; i++) queue_read(1, make_read(int'(BURST_INCR), 3, 4, i % 16));
  start = cycle;
  while (!(flit_check[1].sent[URA_CHAN_AR] - flit_check[0].freed[URA_CHAN_AR] == URA_DEPTH_AR &&
           flit_check[1].sent[URA_CHAN_R] - flit_check[0].freed[URA_CHAN_R] == URA_DEPTH_R)) begin
    if (cycle - start > 100_000) begin
      tb_fail($sformatf(
              "side A receive queues not full: R %0d sent %0d freed, AR %0d sent %0d freed",
              flit_check[1].sent[URA_CHAN_R],
              flit_check[0].freed[URA_CHAN_R],
              flit_check[1].sent[URA_CHAN_AR],
              flit_check[0].freed[URA_CHAN_AR]
              ));
    end
    @(posedge clk);
  end
  repeat (500) @(posedge clk);
  $display("side A holds %0d R and %0d AR records", flit_check[1].sent[URA_CHAN_R] -
           flit_check[0].freed[URA_CHAN_R], flit_check[1].sent[URA_CHAN_AR] -
           flit_check[0].freed[URA_CHAN_AR]);
  fail_random_lanes(1, 1);
  wait_recovered("B->A failure with side A queues full", 0);
  repeat (2000) @(posedge clk);
  fail_random_lanes(0, 1);
  wait_recovered("A->B failure with side A queues full", 0);
  host_a.r_stall_percent = 0;
  memory_a.ar_stall_percent = 0;
  drain(DRAIN_TIMEOUT);
  lane_traffic(100);
endtask

// Link-up with FEC off while ACTIVE with FEC on: side A goes DOWN first,
// the CONFIG with the other mode sends side B DOWN as well, and the link
// then comes up with FEC off on both sides
task automatic test_fec_change_active();
  logic [URA_APB_DATA_BITS-1:0] value;
  longint unsigned start;
  ura_link_state_e states[SIDES];
  errors_expected = 1;
  lanes_bring_up(16, 2'b11, URA_FEC_SSC3);
  write_both(REG_TRAIN_TIMEOUT, 32'd40000);
  set_backpressure(10, 10, 20);
  queue_random_reads(0, 200, 15, 32);
  queue_random_reads(1, 200, 15, 32);
  repeat ($urandom_range(300, 1500)) @(posedge clk);
  monitor_ab.stop();
  monitor_ba.stop();
  model.host_link_lost(0);
  model.host_link_lost(1);
  model.make_optional();
  host_a.drop_commands();
  host_b.drop_commands();
  firmware_a.ura_link_up(16, 2'b11, URA_FEC_NONE);

  // A goes DOWN and trains again with FEC off. B, still ACTIVE, meets A's
  // fresh training words at its next marker beat and goes DOWN, where it
  // stays until its firmware brings it up with the old mode. The two then
  // meet in CONFIG with different FEC modes.
  start = cycle;
  firmware_b.wait_state(URA_LINK_DOWN, 4 * (DEFAULT_MARKER_INTERVAL + 1));
  firmware_b.ura_link_up(16, 2'b11, URA_FEC_SSC3);

  // Both sides must reach DOWN together
  forever begin
    fork
      firmware_a.link_state(states[0]);
      firmware_b.link_state(states[1]);
    join
    if (states[0] == URA_LINK_DOWN && states[1] == URA_LINK_DOWN) break;
    if (cycle - start > 200_000) begin
      tb_fail($sformatf(
              "after link-up with FEC off at side A, states %0d and %0d after %0d cycles",
              states[0],
              states[1],
              cycle - start
              ));
    end
    repeat (8) @(posedge clk);
  end
  $display("both sides DOWN %0d cycles after the link-up with a new FEC mode", cycle - start);
  while (!all_idle()) begin
    if (cycle - start > longint'(DRAIN_TIMEOUT)) tb_fail("reads outstanding after the FEC change");
    @(posedge clk);
  end
  for (int side = 0; side < SIDES; side++) begin
    fw_read(side, REG_IRQ_STATUS, value);
    $display("side %s IRQ_STATUS %02x", side_name(side), value);
    if (value[4]) tb_fail($sformatf("side %s reached DOWN by its training timeout", side_name(side)));
  end
  model.flush_wire();
  model.flush_manager();
  model.host_link_back(0);
  model.host_link_back(1);
  set_backpressure(10, 10, 5);
  lanes_bring_up(16, 2'b11, URA_FEC_NONE);
  for (int side = 0; side < SIDES; side++) begin
    fw_read(side, REG_LINK_STATUS, value);
    if (value[8]) tb_fail($sformatf("side %s LINK_STATUS.FEC reads 1", side_name(side)));
  end
  lane_traffic(200);
endtask

// Ready one cycle in 8, 4 and 2, and at random, at each width
task automatic test_tx_ready_throttle();
  int widths[3] = '{16, 8, 4};
  int dividers[4] = '{8, 4, 2, 1};
  for (int w = 0; w < 3; w++) begin
    if (w > 0) lanes_take_down();
    lanes_bring_up(widths[w], 2'b11, URA_FEC_SSC3);
    for (int p = 0; p < 5; p++) begin
      if (p < 4) begin
        channel_ab.rate_divider = dividers[p];
        channel_ba.rate_divider = dividers[(p+1)%4];
        channel_ab.ready_percent = (p == 3) ? int'($urandom_range(20, 80)) : 100;
        channel_ba.ready_percent = (p == 2) ? int'($urandom_range(20, 80)) : 100;
      end else begin
        channel_ab.rate_divider = int'($urandom_range(1, 3));
        channel_ba.rate_divider = 1;
        channel_ab.ready_percent = int'($urandom_range(10, 90));
        channel_ba.ready_percent = int'($urandom_range(10, 90));
      end
      $display("%0d lanes: A->B ready 1 in %0d at %0d%%, B->A ready 1 in %0d at %0d%%", widths[w],
               channel_ab.rate_divider, channel_ab.ready_percent, channel_ba.rate_divider,
               channel_ba.ready_percent);
      set_backpressure(10, 10, 5);
      lane_traffic(40);
    end
    channel_ab.rate_divider = 1;
    channel_ba.rate_divider = 1;
    channel_ab.ready_percent = 100;
    channel_ba.ready_percent = 100;
  end
endtask

task automatic test_bringup_ber();
  errors_expected = 1;
  channel_ab.start_random_errors(1e-5);
  channel_ba.start_random_errors(1e-5);
  for (int round = 0; round < 50; round++) begin
    if (round > 0) lanes_take_down();
    lanes_bring_up(16, 2'b11, URA_FEC_SSC3);
    queue_random_reads(0, 6, 15, 8);
    queue_random_reads(1, 6, 15, 8);
    drain(DRAIN_TIMEOUT);
  end
  $display("50 bring-ups with random errors, %0d and %0d bits flipped", channel_ab.bits_flipped,
           channel_ba.bits_flipped);
endtask

// One bit flipped in one lane protocol word of a bring-up. The kinds are
// learnt from a clean bring-up on a chosen lane: each training and deskew
// word flavour, each distinct CONFIG word, and the first marker.
task automatic test_bringup_bit_errors();
  logic [URA_LANE_BITS-1:0] kinds[$], masks[$];
  string names[$];
  int lane, dir;
  lane = int'($urandom_range(0, URA_NUM_PHY_LANES - 1));
  dir  = int'($urandom_range(0, 1));
  if (dir == 0) channel_ab.start_log(lane);
  else channel_ba.start_log(lane);
  lanes_bring_up(16, 2'b11, URA_FEC_SSC3);
  begin
    logic [URA_LANE_BITS-1:0] seen_words[$];
    seen_words = (dir == 0) ? channel_ab.word_log : channel_ba.word_log;
    foreach (seen_words[i]) begin
      logic [URA_LANE_BITS-1:0] word, mask;
      bit known;
      word = seen_words[i];
      if (word[7:0] != lane_crc8(word)) continue;
      case (word[31:24])
        TRAINING_TAG, DESKEW_TAG: mask = 32'hFF07_0000;
        CONFIG_TAG: mask = 32'hFFFF_FFFF;
        default: continue;
      endcase
      known = 0;
      foreach (kinds[k]) if (masks[k] == mask && (kinds[k] & mask) == (word & mask)) known = 1;
      if (known) continue;
      kinds.push_back(word);
      masks.push_back(mask);
      names.push_back($sformatf("%s word %08x", word[31:24] == CONFIG_TAG ? "CONFIG" :
                                word[31:24] == DESKEW_TAG ? "deskew" : "training", word));
    end
  end
  kinds.push_back({MARKER_TAG, 24'h0});
  masks.push_back(32'hFF00_0000);
  names.push_back("first marker");
  $display("direction %s->%s lane %0d: %0d word kinds to hit", side_name(dir), side_name(1 - dir),
           lane, kinds.size());
  foreach (names[k]) $display("  %s", names[k]);
  if (kinds.size() < 4) tb_fail("fewer than three lane protocol word kinds seen in a bring-up");

  foreach (kinds[k]) begin
    int bit_index, hits;
    lanes_take_down();
    bit_index = int'($urandom_range(0, URA_LANE_BITS - 1));
    if (dir == 0) channel_ab.aim_word(lane, masks[k], kinds[k], 0, bit_index);
    else channel_ba.aim_word(lane, masks[k], kinds[k], 0, bit_index);
    lanes_bring_up(16, 2'b11, URA_FEC_SSC3);
    hits = (dir == 0) ? channel_ab.word_aim_hits : channel_ba.word_aim_hits;
    if (hits != 1) tb_fail($sformatf("the bit error for the %s was not applied", names[k]));
    $display("%s: bit %0d flipped at cycle %0d, link ACTIVE at 16 lanes", names[k], bit_index,
             (dir == 0) ? channel_ab.word_aim_cycle : channel_ba.word_aim_cycle);
    queue_random_reads(0, 6, 15, 8);
    queue_random_reads(1, 6, 15, 8);
    drain(DRAIN_TIMEOUT);
  end
endtask

// LANE_CORR of the receiving side moves only on the receive lane that
// carries the damaged transmit lane, through reversal and a repair
task automatic test_lane_corr_physical();
  logic [URA_APB_DATA_BITS-1:0] value;
  int in_use[$], target;
  errors_expected = 1;
  set_reversed(1, 1);
  lanes_bring_up(16, 2'b11, URA_FEC_SSC3);
  fail_under_traffic(0, 1, "A->B repair before the LANE_CORR check");
  used_lanes(0, in_use);
  for (int round = 0; round < 2; round++) begin
    longint unsigned corrections;
    int rx_lane;
    if (round == 0) begin
      target = -1;
      foreach (in_use[i]) if (in_use[i] >= URA_NUM_LANES) target = in_use[i];
      if (target < 0) tb_fail("no spare in use after the repair");
    end else begin
      in_use.shuffle();
      target = in_use[0];
    end
    rx_lane = URA_NUM_PHY_LANES - 1 - target;
    for (int l = 0; l < URA_NUM_PHY_LANES; l++) begin
      fw_write(1, 12'(int'(REG_LANE_CORR) + 4 * l), 32'h0);
      fw_write(0, 12'(int'(REG_LANE_CORR) + 4 * l), 32'h0);
    end
    channel_ab.corr_flits = 0;
    channel_ab.corr_lane = target;
    lane_traffic(60);
    channel_ab.corr_lane = -1;
    repeat (100) @(posedge clk);
    corrections = channel_ab.corr_flits;
    $display("A->B transmit lane %0d (receive lane %0d): %0d flits with one bit error", target,
             rx_lane, corrections);
    for (int l = 0; l < URA_NUM_PHY_LANES; l++) begin
      fw_read(1, 12'(int'(REG_LANE_CORR) + 4 * l), value);
      if (l == rx_lane && longint'(value) != corrections) begin
        tb_fail($sformatf("side B LANE_CORR[%0d] %0d, expected %0d", l, value, corrections));
      end
      if (l != rx_lane && value != 0) begin
        tb_fail($sformatf(
                "side B LANE_CORR[%0d] %0d, expected 0 (errors on receive lane %0d)",
                l,
                value,
                rx_lane
                ));
      end
      fw_read(0, 12'(int'(REG_LANE_CORR) + 4 * l), value);
      if (value != 0) tb_fail($sformatf("side A LANE_CORR[%0d] %0d on a clean direction", l, value));
    end
    if (corrections < 100) tb_fail($sformatf("only %0d flits damaged", corrections));
  end
endtask

// Lanes of A->B fail until fewer than 4 are good. Both sides go DOWN and
// complete their outstanding reads with SLVERR.
task automatic test_peer_down_below_4();
  int in_use[$], chosen[$];
  longint unsigned first_down, bound, marker_period, start;
  longint unsigned slverr_before[SIDES];
  int outstanding[SIDES];
  errors_expected = 1;
  lanes_bring_up(16, 2'b00, URA_FEC_SSC3);
  fail_under_traffic(0, 1, "A->B to 8 lanes");
  fail_under_traffic(0, 8, "A->B to 4 lanes");

  // Slow memories keep reads outstanding at both hosts
  write_both(REG_IRQ_ENABLE, 32'h2);
  irq_rise = '{0, 0};
  memory_a.max_delay = 3000;
  memory_b.max_delay = 3000;
  queue_random_reads(0, 40, 7, 32);
  queue_random_reads(1, 40, 7, 32);
  repeat (1000) @(posedge clk);
  outstanding = '{model.host_outstanding(0), model.host_outstanding(1)};
  slverr_before = '{model.slverr_reads[0], model.slverr_reads[1]};
  check_recoveries();
  used_lanes(0, in_use);
  chosen = in_use;
  monitor_ab.stop();
  monitor_ba.stop();
  model.host_link_lost(0);
  model.host_link_lost(1);
  model.make_optional();
  host_a.drop_commands();
  host_b.drop_commands();
  start = cycle;
  fail_lanes(0, chosen, 0, $urandom);
  $display("%0d and %0d reads outstanding at hosts A and B", outstanding[0], outstanding[1]);

  while (irq_rise[0] == 0 || irq_rise[1] == 0) begin
    if (cycle - start > longint'(BRINGUP_TIMEOUT)) begin
      ura_link_state_e states[SIDES];
      firmware_a.link_state(states[0]);
      firmware_b.link_state(states[1]);
      tb_fail($sformatf(
              "no DOWN %0d cycles after A->B dropped below 4 lanes: states %0d %0d, LINK_DOWN interrupt at %0d %0d",
              cycle - start,
              states[0],
              states[1],
              irq_rise[0],
              irq_rise[1]
              ));
    end
    @(posedge clk);
  end
  first_down = (irq_rise[0] < irq_rise[1]) ? irq_rise[0] : irq_rise[1];
  marker_period = longint'(DEFAULT_MARKER_INTERVAL + 1);
  bound = 2 * marker_period + 64;
  $display("LINK_DOWN interrupt at A %0d and B %0d cycles after the failure, bound %0d between them",
           irq_rise[0] - start, irq_rise[1] - start, bound);
  if (irq_rise[0] - first_down > bound || irq_rise[1] - first_down > bound) begin
    tb_fail($sformatf(
            "the second side went DOWN %0d cycles after the first, bound %0d (two marker periods)",
            (irq_rise[0] > irq_rise[1]) ? irq_rise[0] - irq_rise[1] : irq_rise[1] - irq_rise[0],
            bound
            ));
  end
  model.okay_deadline[0] = irq_rise[0] + 2;
  model.okay_deadline[1] = irq_rise[1] + 2;
  fork
    firmware_a.wait_state(URA_LINK_DOWN, 1000);
    firmware_b.wait_state(URA_LINK_DOWN, 1000);
  join
  while (!all_idle()) begin
    if (cycle - start > longint'(DRAIN_TIMEOUT)) begin
      tb_fail($sformatf(
              "reads outstanding at host A %0d, host B %0d after DOWN",
              model.host_outstanding(
                  0
              ),
              model.host_outstanding(
                  1
              )
              ));
    end
    @(posedge clk);
  end
  for (int side = 0; side < SIDES; side++) begin
    if (outstanding[side] > 0 && model.slverr_reads[side] == slverr_before[side]) begin
      tb_fail($sformatf(
              "host %s had %0d reads outstanding at DOWN and saw no SLVERR",
              side_name(
                  side
              ),
              outstanding[side]
              ));
    end
  end
  model.okay_deadline = '{'1, '1};
  write_both(REG_IRQ_ENABLE, 32'h0);

  // Counters and interrupt state of the session that ended
  for (int side = 0; side < SIDES; side++) begin
    fw_write(side, 12'(int'(REG_COUNTERS) + 4 * CNT_RECOVERIES), 32'h0);
    fw_write(side, REG_IRQ_STATUS, 32'h1E);
  end
  model.flush_wire();
  model.flush_manager();
  model.host_link_back(0);
  model.host_link_back(1);
  memory_a.max_delay = 5;
  memory_b.max_delay = 5;
  heal_all();
  lanes_bring_up(16, 2'b00, URA_FEC_SSC3);
  lane_traffic(100);
endtask

// A long run with random errors at each width: no lane marked failed
task automatic test_ber_marker_window();
  int widths[3] = '{16, 8, 4};
  logic [URA_APB_DATA_BITS-1:0] value;
  errors_expected = 1;
  for (int w = 0; w < 3; w++) begin
    longint unsigned start, marker_errors;
    if (w > 0) lanes_take_down();
    lanes_bring_up(widths[w], 2'b11, URA_FEC_SSC3);
    channel_ab.start_random_errors(1e-5);
    channel_ba.start_random_errors(1e-5);
    set_backpressure(5, 5, 4);
    start = cycle;
    while (cycle - start < 200_000) begin
      top_up_traffic();
      repeat (64) @(posedge clk);
      if (monitor_ab.exits != 0 || monitor_ba.exits != 0) begin
        tb_fail($sformatf("%0d lanes: the link left ACTIVE under random errors", widths[w]));
      end
    end
    host_a.drop_commands();
    host_b.drop_commands();
    drain(DRAIN_TIMEOUT);
    channel_ab.stop_random_errors();
    channel_ba.stop_random_errors();
    check_lanes_status($sformatf("%0d lanes after 200,000 cycles at 1e-5", widths[w]));
    marker_errors = 0;
    for (int side = 0; side < SIDES; side++) begin
      for (int l = 0; l < URA_NUM_PHY_LANES; l++) begin
        fw_read(side, 12'(int'(REG_LANE_MARKER_ERR) + 4 * l), value);
        marker_errors += longint'(value);
      end
    end
    $display("%0d lanes: %0d marker check failures on both sides, no lane failed", widths[w],
             marker_errors);
    if (marker_errors == 0) tb_fail("random errors caused no marker check failure");
  end
endtask

// Payload that forges lane words -------------------------------------------------

// Beats of one transmitter whose lanes 1 to 12 all carry forged words, by cycle
int forge_watch_dir = -1;
longint unsigned forged_cycles[$];
logic [URA_LANE_BITS-1:0] forged_last_word;

always @(posedge clk) begin
  if (forge_watch_dir == 0 && phy_tx_ready_a && forged_beat(phy_tx_data_a)) begin
    forged_cycles.push_back(cycle);
    forged_last_word = phy_tx_data_a[FORGE_FIRST_WORD+1];
  end
  if (forge_watch_dir == 1 && phy_tx_ready_b && forged_beat(phy_tx_data_b)) begin
    forged_cycles.push_back(cycle);
    forged_last_word = phy_tx_data_b[FORGE_FIRST_WORD+1];
  end
end

// What the forging transmitter sent since the other side left the framing
function automatic string forge_note();
  longint unsigned since;
  int count;
  if (forge_watch_dir < 0) return "";
  since = (forge_watch_dir == 0) ? monitor_ba.exit_cycle : monitor_ab.exit_cycle;
  count = 0;
  foreach (forged_cycles[i]) if (forged_cycles[i] > since) count++;
  if (forged_cycles.size() == 0) return "";
  return $sformatf("; side %s sent %0d forged beats on phy_tx_data lanes 1 to 12 after cycle %0d, the last at cycle %0d with lane 2 %08x",
                   side_name(forge_watch_dir), count, since, forged_cycles[$], forged_last_word);
endfunction

// A recovery that must end ACTIVE on both sides. Both states are polled all
// along, so a side that drops to DOWN fails the test at once.
task automatic recover_without_down(string label, bit check_lanes = 1);
  bit done;
  ura_link_state_e states[SIDES];
  done = 0;
  fork
    begin
      wait_recovered(label, 0, check_lanes);
      done = 1;
    end
    begin
      while (!done) begin
        fork
          firmware_a.link_state(states[0]);
          firmware_b.link_state(states[1]);
        join
        for (int side = 0; side < SIDES; side++) begin
          if (states[side] == URA_LINK_DOWN) begin
            tb_fail({$sformatf("%s: side %s reads LINK_STATUS.STATE DOWN at cycle %0d", label,
                               side_name(side), cycle), forge_note()});
          end
        end

        // Leave the APB port free for a few cycles. A poll that takes it
        // again at once starves the link-up request and the state waits of
        // the other branch, and the test then never ends.
        repeat (4) @(posedge clk);
      end
    end
  join
endtask

localparam int NOTICE_PACKET_BYTES = 60_000;

// One stream packet from side sender whose flits carry notice words, and a
// recovery started by the receiving side while it flows. The sender stays
// ACTIVE until its next marker beat after the receiver's training words
// reach it, so the receiver meets the forged words in every beat of that time.
task automatic notice_round(int sender, int round, int packet_bytes);
  int receiver, training_lane, run, longest, in_window;
  int lanes[$];
  longint unsigned start, window_start, window_end, previous;
  string label;
  receiver = 1 - sender;
  training_lane = (round == 0) ? -1 : 1 + int'($urandom_range(0, 11));
  label = $sformatf("%s->%s forged payload, round %0d", side_name(sender), side_name(receiver),
                    round + 1);
  if (sender == 0) begin
    source_a.sparse = 0;
    source_a.forged = 1;
    source_a.forged_training_lane = training_lane;
  end else begin
    source_b.sparse = 0;
    source_b.forged = 1;
    source_b.forged_training_lane = training_lane;
  end
  forged_cycles.delete();
  forge_watch_dir = sender;
  queue_packets(sender, 1, packet_bytes, packet_bytes);
  start = cycle;
  while (forged_cycles.size() < 32) begin
    if (cycle - start > 20_000) tb_fail($sformatf("%s: the stream never forged a beat", label));
    @(posedge clk);
  end

  // Rounds 1 and 2 start the recovery by request just after a marker beat of
  // the receiver's transmitter, for the longest stretch; round 3 by a dead lane
  fork
    recover_without_down(label);
    begin
      @(posedge clk);
      if (round < 2) begin
        if (receiver == 0) begin
          wait (monitor_ab.period_beat == 1);
          firmware_a.ura_link_up(16, 2'b11, URA_FEC_SSC3);
        end else begin
          wait (monitor_ba.period_beat == 1);
          firmware_b.ura_link_up(16, 2'b11, URA_FEC_SSC3);
        end
      end else begin
        lanes = '{15};
        fail_lanes(sender, lanes, 1, 32'h0);
      end
    end
  join
  forge_watch_dir = -1;

  // Forged beats sent between the receiver's training words and the sender's own
  window_start = (receiver == 0) ? monitor_ab.exit_cycle : monitor_ba.exit_cycle;
  window_end = (sender == 0) ? monitor_ab.exit_cycle : monitor_ba.exit_cycle;
  in_window = 0;
  run = 0;
  longest = 0;
  previous = 0;
  foreach (forged_cycles[i]) begin
    if (forged_cycles[i] <= window_start || forged_cycles[i] >= window_end) continue;
    in_window++;
    run = (previous != 0 && forged_cycles[i] == previous + 1) ? run + 1 : 1;
    if (run > longest) longest = run;
    previous = forged_cycles[i];
  end
  $display("%s: %s, %0d cycles from the receiver's training words to the sender's, %0d forged beats in them, longest run %0d",
           label, (training_lane < 0) ? "notice words only" :
           $sformatf("training words on lane %0d", training_lane), window_end - window_start,
           in_window, longest);
  if (round < 2 && longest < 4) begin
    tb_fail($sformatf("%s: the stimulus forged no run of 4 beats while the receiver recovered",
                      label));
  end
  drain(DRAIN_TIMEOUT);
  $display("%s: done at cycle %0d", label, cycle);
  if (sender == 0) source_a.forged = 0;
  else source_b.forged = 0;
endtask

task automatic test_notice_payload_all_beats();
  int packet_bytes, rounds;
  packet_bytes = test_knob("NOTICE_PACKET_BYTES", NOTICE_PACKET_BYTES);
  rounds = test_knob("NOTICE_ROUNDS", 3);
  errors_expected = 1;
  lanes_bring_up(16, 2'b11, URA_FEC_SSC3);
  set_stream_backpressure(0, 0);
  for (int sender = 0; sender < SIDES; sender++) begin
    for (int round = 0; round < rounds; round++) notice_round(sender, round, packet_bytes);
  end
  source_a.sparse = 1;
  source_b.sparse = 1;
  lane_traffic(40);
endtask

// ACK timer across a recovery --------------------------------------------------

localparam int SINGLE_REPLAY_DIVIDER = 8;
localparam int SINGLE_REPLAY_MARKER_INTERVAL = 8;
localparam int SINGLE_REPLAY_ACK_TIMEOUT = 300;

// A->B R data at 0.256 Gb/s, and an A->B lane dies with DATA flits
// unacknowledged. The ACK timer is held in RECOVERY, so A replays once, from
// the E that B sends in CONFIG, and neither side times out.
task automatic test_recovery_single_replay();
  longint unsigned counts_before[SIDES][COUNTERS], counts_after[SIDES][COUNTERS];
  longint unsigned starts_before[SIDES], naks_before[SIDES], start;
  longint unsigned last_ack_before, first_ack_after, recovery_span, ackless, outside;
  longint unsigned exits_before, locks_before;
  int lanes[$];
  int e_seen, ack_timeout;
  ack_timeout = test_knob("ACK_TIMEOUT", SINGLE_REPLAY_ACK_TIMEOUT);
  errors_expected = 1;
  set_marker_interval(test_knob("MARKER_INTERVAL", SINGLE_REPLAY_MARKER_INTERVAL));
  lanes_bring_up(16, 2'b11, URA_FEC_SSC3);
  write_both(REG_ACK_TIMEOUT, 32'(ack_timeout));
  set_rate(test_knob("RATE_DIVIDER", SINGLE_REPLAY_DIVIDER));
  for (int i = 0; i < 16; i++) begin
    queue_read(1, make_read(int'(BURST_INCR), 63, 4, i % 8));
    queue_read(0, make_read(int'(BURST_INCR), 15, 4, i % 8));
  end
  wait_until_sent(0, 8, 100_000);
  start = cycle;
  while ((flit_check[0].next_seq - flit_check[1].expect_e + 256) % 256 == 0) begin
    if (cycle - start > 20_000) tb_fail("A never had a DATA flit unacknowledged");
    @(posedge clk);
  end
  for (int side = 0; side < SIDES; side++) begin
    for (int i = 0; i < COUNTERS; i++) read_counter(side, i, counts_before[side][i]);
    starts_before[side] = flit_check[side].replay_starts;
    naks_before[side] = flit_check[side].naks;
  end

  // Cycles at which B's E, as the ACK fields of B->A flits give it, moved
  exits_before = monitor_ab.exits;
  locks_before = monitor_ab.locks;
  last_ack_before = cycle;
  first_ack_after = 0;
  lanes = '{int'($urandom_range(0, 15))};
  fork
    begin
      @(posedge clk);
      fail_lanes(0, lanes, 1, 32'h0);
      wait_recovered("A->B lane dies with DATA flits unacknowledged", 0);
    end
    begin
      e_seen = flit_check[1].expect_e;
      while (first_ack_after == 0) begin
        @(posedge clk);
        if (flit_check[1].expect_e != e_seen) begin
          e_seen = flit_check[1].expect_e;
          if (monitor_ab.exits == exits_before) last_ack_before = cycle;
          else if (monitor_ab.locks > locks_before) first_ack_after = cycle;
        end
        if (cycle - last_ack_before > 200_000) tb_fail("no ACK progress after the recovery");
      end
    end
  join
  drain(DRAIN_TIMEOUT);
  for (int side = 0; side < SIDES; side++) begin
    for (int i = 0; i < COUNTERS; i++) read_counter(side, i, counts_after[side][i]);
  end
  set_rate(1);

  // The stimulus only tells the rule apart if the ACK timer would expire
  // across the recovery and does not expire outside it
  recovery_span = monitor_ab.lock_cycle - monitor_ab.exit_cycle;
  ackless = first_ack_after - last_ack_before;
  outside = (ackless > recovery_span) ? ackless - recovery_span : 0;
  $display("A: no ACK progress for %0d cycles, %0d of them with A's transmitter in training (ACK_TIMEOUT %0d)",
           ackless, recovery_span, ack_timeout);
  for (int side = 0; side < SIDES; side++) begin
    $display("side %s: REPLAYS %0d, ACK_TIMEOUTS %0d, NAK_RCVD %0d, NAK_SENT %0d, replay starts on the lanes %0d, NAKs sent on the lanes %0d",
             side_name(side), counts_after[side][CNT_REPLAYS] - counts_before[side][CNT_REPLAYS],
             counts_after[side][CNT_ACK_TIMEOUTS] - counts_before[side][CNT_ACK_TIMEOUTS],
             counts_after[side][CNT_NAK_RCVD] - counts_before[side][CNT_NAK_RCVD],
             counts_after[side][CNT_NAK_SENT] - counts_before[side][CNT_NAK_SENT],
             flit_check[side].replay_starts - starts_before[side],
             flit_check[side].naks - naks_before[side]);
  end
  if (ackless <= longint'(ack_timeout) || outside >= longint'(ack_timeout)) begin
    tb_fail($sformatf("stimulus: %0d cycles without ACK progress, %0d outside training, cannot tell the rule apart with ACK_TIMEOUT %0d",
                      ackless, outside, ack_timeout));
  end

  // Counted and seen on the lanes
  for (int side = 0; side < SIDES; side++) begin
    if (counts_after[side][CNT_ACK_TIMEOUTS] != counts_before[side][CNT_ACK_TIMEOUTS]) begin
      tb_fail($sformatf("side %s counted %0d ACK timeouts across the recovery", side_name(side),
                        counts_after[side][CNT_ACK_TIMEOUTS] - counts_before[side][CNT_ACK_TIMEOUTS]));
    end
  end
  if (counts_after[0][CNT_REPLAYS] - counts_before[0][CNT_REPLAYS] !=
      1 + counts_after[0][CNT_NAK_RCVD] - counts_before[0][CNT_NAK_RCVD]) begin
    tb_fail($sformatf("side A counted %0d replays and %0d NAKs received, one replay for the recovery wanted",
                      counts_after[0][CNT_REPLAYS] - counts_before[0][CNT_REPLAYS],
                      counts_after[0][CNT_NAK_RCVD] - counts_before[0][CNT_NAK_RCVD]));
  end
  if (counts_after[1][CNT_REPLAYS] - counts_before[1][CNT_REPLAYS] >
      1 + counts_after[1][CNT_NAK_RCVD] - counts_before[1][CNT_NAK_RCVD]) begin
    tb_fail($sformatf("side B counted %0d replays and %0d NAKs received, at most one replay for the recovery wanted",
                      counts_after[1][CNT_REPLAYS] - counts_before[1][CNT_REPLAYS],
                      counts_after[1][CNT_NAK_RCVD] - counts_before[1][CNT_NAK_RCVD]));
  end
  if (flit_check[0].replay_starts - starts_before[0] < 1 ||
      flit_check[0].replay_starts - starts_before[0] > 1 + flit_check[1].naks - naks_before[1]) begin
    tb_fail($sformatf("A->B lanes carried %0d replays with %0d NAKs from B, one replay for the recovery wanted",
                      flit_check[0].replay_starts - starts_before[0],
                      flit_check[1].naks - naks_before[1]));
  end
  lane_traffic(40);
endtask

// Payload that forges locked training words ------------------------------------

localparam int LOCK_PACKET_BYTES = 60_000;
localparam int LOCK_ROUND_OFFSETS = 8;
localparam int LOCK_OFFSETS[LOCK_ROUND_OFFSETS] = '{1, 96, 160, 176, 184, 192, 200, 216};

logic [URA_NUM_PHY_LANES-1:0] lock_forge_mask = '0;
int lock_forge_dir = -1;
longint unsigned lock_forged_cycles[$];
int lock_forged_longest = 0;
int lock_forged_count = 0;
bit lock_forge_locked = 1;

// A training word as a peer in RECOVERY sends it once its receiver is locked
// (+FORGE_UNLOCKED leaves the locked bit clear)
function automatic logic [31:0] locked_training_word(int lane, int count);
  logic [31:0] word;
  word = {TRAINING_TAG, 5'(lane), lock_forge_locked, 2'b00, 8'(count), 8'h00};
  word[7:0] = lane_crc8(word);
  return word;
endfunction

// A dense stream packet whose middle chunks put locked training words on the
// lanes of mask at the given width. Only flit words 1 to 12 lie wholly in the
// payload with FEC on, so lanes 0 and 13 to 15 can never be forged at 16
// lanes, and at 8 lanes only lanes 1 to 4 carry payload words in both beats.
// Word j travels on lane j mod width in beat j div width of its flit, and the
// beat count steps by one on every beat of back-to-back flits.
function automatic void lock_packet(int width, logic [URA_NUM_PHY_LANES-1:0] mask, int bytes,
                                    output logic [7:0] data[$]);
  logic [31:0] word;
  int beats_per_flit;
  beats_per_flit = URA_FLIT_WORDS / width;
  data.delete();
  for (int i = 0; i < FORGE_FIRST_BYTES; i++) data.push_back(8'h00);
  for (int chunk = 1; data.size() < bytes; chunk++) begin
    data.push_back(8'h00);
    for (int j = FORGE_FIRST_WORD; j <= FORGE_LAST_WORD; j++) begin
      word = mask[j%width] ? locked_training_word(j % width, chunk * beats_per_flit + j / width) :
          32'h0;
      for (int b = 0; b < 4; b++) data.push_back(word[8*b+:8]);
    end
    data.push_back(8'h00);
    data.push_back(8'h00);
  end
endfunction

function automatic bit lock_forged_beat(logic [URA_NUM_PHY_LANES-1:0][URA_LANE_BITS-1:0] words);
  for (int l = 0; l < URA_NUM_PHY_LANES; l++) begin
    if (!lock_forge_mask[l]) continue;
    if (words[l][31:24] != TRAINING_TAG || int'(words[l][23:19]) != l ||
        words[l][18] != lock_forge_locked ||
        words[l][7:0] != lane_crc8(words[l]))
      return 0;
  end
  return 1;
endfunction

always @(posedge clk) begin
  if (lock_forge_dir == 0 && phy_tx_ready_a && lock_forged_beat(phy_tx_data_a)) begin
    lock_forged_cycles.push_back(cycle);
  end
  if (lock_forge_dir == 1 && phy_tx_ready_b && lock_forged_beat(phy_tx_data_b)) begin
    lock_forged_cycles.push_back(cycle);
  end
end

// Beat kinds on both transmitters, printed when they change (+FORGE_TRACE)
bit lock_trace = 0;
string lock_trace_last[SIDES] = '{"", ""};

function automatic string beat_kind(logic [URA_NUM_PHY_LANES-1:0][URA_LANE_BITS-1:0] words);
  int training, locked, deskew, aligned, configs, markers, zeros;
  training = 0;
  locked = 0;
  deskew = 0;
  aligned = 0;
  configs = 0;
  markers = 0;
  zeros = 0;
  for (int l = 0; l < URA_NUM_PHY_LANES; l++) begin
    if (words[l] == '0) zeros++;
    else if (words[l][31:24] == MARKER_TAG) markers++;
    else if (words[l][7:0] == lane_crc8(words[l])) begin
      if (words[l][31:24] == TRAINING_TAG) begin
        training++;
        if (words[l][18]) locked++;
      end else if (words[l][31:24] == DESKEW_TAG) begin
        deskew++;
        if (words[l][18]) aligned++;
      end else if (words[l][31:27] == 5'b11000) configs++;
    end
  end
  if (zeros == URA_NUM_PHY_LANES) return "zero";
  if (markers == URA_NUM_PHY_LANES) return "";
  if (training >= URA_NUM_LANES) return $sformatf("training on %0d lanes, %0d locked", training, locked);
  if (deskew >= URA_NUM_LANES) return $sformatf("deskew on %0d lanes, %0d aligned", deskew, aligned);
  if (configs >= URA_NUM_LANES) return "CONFIG";
  return "flits";
endfunction

always @(posedge clk) begin
  string kind;
  if (lock_trace && phy_tx_ready_a) begin
    kind = beat_kind(phy_tx_data_a);
    if (kind != "" && kind != lock_trace_last[0]) begin
      $display("cycle %0d: A transmits %s", cycle, kind);
      lock_trace_last[0] = kind;
    end
  end
  if (lock_trace && phy_tx_ready_b) begin
    kind = beat_kind(phy_tx_data_b);
    if (kind != "" && kind != lock_trace_last[1]) begin
      $display("cycle %0d: B transmits %s", cycle, kind);
      lock_trace_last[1] = kind;
    end
  end
end

function automatic string lanes_text(logic [URA_NUM_PHY_LANES-1:0] mask);
  string text;
  int first;
  text  = "";
  first = -1;
  for (int l = 0; l <= URA_NUM_PHY_LANES; l++) begin
    if (l < URA_NUM_PHY_LANES && mask[l]) begin
      if (first < 0) first = l;
    end else if (first >= 0) begin
      text  = {text, (text == "") ? "" : ",", $sformatf("%0d-%0d", first, l - 1)};
      first = -1;
    end
  end
  return text;
endfunction

// Forged beats the sender put on its lanes from the request on, and the
// longest run of them on consecutive beats
task automatic report_forged_run(string label, int sender, longint unsigned from);
  longint unsigned stop, previous;
  int run, longest, count;
  stop = (sender == 0) ? monitor_ab.exit_cycle : monitor_ba.exit_cycle;
  run = 0;
  longest = 0;
  count = 0;
  previous = 0;
  foreach (lock_forged_cycles[i]) begin
    if (lock_forged_cycles[i] < from || lock_forged_cycles[i] >= stop) continue;
    count++;
    run = (previous != 0 && lock_forged_cycles[i] == previous + 1) ? run + 1 : 1;
    if (run > longest) longest = run;
    previous = lock_forged_cycles[i];
  end
  $display("%s: request at cycle %0d, sender left the framing at cycle %0d, %0d forged beats in between, longest run %0d",
           label, from, stop, count, longest);
  lock_forged_longest = longest;
  lock_forged_count = count;
endtask

// One round: the sender streams the forged packet, and the receiver asks for
// a recovery offset beats after a marker beat of its own transmitter, so the
// sender stays ACTIVE for about MARKER_INTERVAL - offset beats
task automatic forged_lock_round(int sender, int width, logic [URA_NUM_PHY_LANES-1:0] mask,
                                 int offset, output int longest);
  logic [7:0] data[$];
  longint unsigned start, request, exits;
  int receiver;
  string label, kind;
  receiver = 1 - sender;
  if (lock_forge_locked) kind = "locked";
  else kind = "unlocked";
  label = $sformatf("%s->%s, %0d lanes, %s training words on lanes %s, request at beat %0d",
                    side_name(sender), side_name(receiver), width, kind, lanes_text(mask), offset);
  lock_packet(width, mask, LOCK_PACKET_BYTES, data);
  lock_forge_mask = mask;
  lock_forged_cycles.delete();
  lock_forge_dir = sender;
  if (sender == 0) source_a.queue_data_packet(data);
  else source_b.queue_data_packet(data);
  start = cycle;
  while (lock_forged_cycles.size() < 32) begin
    if (cycle - start > 20_000) tb_fail($sformatf("%s: the stream never forged a beat", label));
    @(posedge clk);
  end

  request = 0;
  fork
    recover_without_down(label);
    begin
      @(posedge clk);
      exits = (sender == 0) ? monitor_ab.exits : monitor_ba.exits;
      if (receiver == 0) begin
        wait (monitor_ab.period_beat == offset);
        request = cycle;
        firmware_a.ura_link_up(lane_cap, lane_spares, lane_fec);
      end else begin
        wait (monitor_ba.period_beat == offset);
        request = cycle;
        firmware_b.ura_link_up(lane_cap, lane_spares, lane_fec);
      end

      // Report once the sender has left the framing, before the end checks
      if (sender == 0) wait (monitor_ab.exits > exits);
      else wait (monitor_ba.exits > exits);
      report_forged_run(label, sender, request);
    end
  join
  lock_forge_dir = -1;
  longest = lock_forged_longest;
  drain(DRAIN_TIMEOUT);
  $display("%s: done at cycle %0d", label, cycle);
endtask

function automatic logic [URA_NUM_PHY_LANES-1:0] lane_range(int first, int last);
  logic [URA_NUM_PHY_LANES-1:0] mask;
  mask = '0;
  for (int l = first; l <= last; l++) mask[l] = 1'b1;
  return mask;
endfunction

// Forged locked training words on 4, 8 and 12 lanes of a 16-lane link and on
// 4 lanes of an 8-lane link, from either side, with the recovery requested at
// offsets that leave the sender ACTIVE for 30 to 250 beats. Every recovery
// must end ACTIVE on both sides at the full width with every lane good.
// +FORGE_CONFIG=0..3 and +FORGE_OFFSET=beat pick a single case.
task automatic test_forged_lock_recovery();
  int widths[4] = '{16, 16, 16, 8};
  int counts[4] = '{4, 8, 12, 4};
  int only_config, only_offset, longest, best;
  bit brought_up;
  only_config = test_knob("FORGE_CONFIG", -1);
  only_offset = test_knob("FORGE_OFFSET", -1);
  lock_trace = $test$plusargs("FORGE_TRACE");
  lock_forge_locked = !$test$plusargs("FORGE_UNLOCKED");
  errors_expected = 1;
  brought_up = 0;
  set_stream_backpressure(0, 0);
  for (int c = 0; c < 4; c++) begin
    if (only_config >= 0 && c != only_config) continue;
    if (brought_up) lanes_take_down();
    lanes_bring_up(widths[c], 2'b11, URA_FEC_SSC3);
    brought_up = 1;
    best = 0;
    for (int k = 0; k < LOCK_ROUND_OFFSETS; k++) begin
      if (only_offset >= 0 && LOCK_OFFSETS[k] != only_offset) continue;
      forged_lock_round(k % 2, widths[c], lane_range(1, counts[c]), LOCK_OFFSETS[k], longest);
      if (longest > best) best = longest;
    end
    $display("%0d lanes, %0d forged lanes: longest run of forged beats in a recovery %0d",
             widths[c], counts[c], best);
    if (best < 4) begin
      tb_fail($sformatf("stimulus: %0d lanes, %0d forged lanes, no run of 4 forged beats while a receiver recovered",
                        widths[c], counts[c]));
    end
  end
  lane_traffic(40);
endtask

// Parser table during a recovery ---------------------------------------------

// Each side in turn asks for a recovery under reads at 0.512 Gb/s, and both
// sides try parser table writes in every state they pass through until the
// link is back. The link is not DOWN, so every write must get PSLVERR and
// leave the entry as it was, and the reads after it must still parse.
task automatic test_table_write_recovery();
  logic [URA_APB_DATA_BITS-1:0] status;
  int tried[SIDES][8];
  bit done;
  errors_expected = 1;
  for (int side = 0; side < SIDES; side++) for (int s = 0; s < 8; s++) tried[side][s] = 0;
  lanes_bring_up(16, 2'b11, URA_FEC_SSC3);
  set_rate(4);
  set_backpressure(10, 10, 5);
  for (int round = 0; round < 4; round++) begin
    string label;
    label = $sformatf("table writes in a recovery asked for by %s", side_name(round % 2));
    top_up_traffic();
    repeat ($urandom_range(100, 600)) @(posedge clk);
    done = 0;
    fork
      begin
        wait_recovered(label, 1);
        done = 1;
      end
      begin
        if (round % 2 == 0) firmware_a.ura_link_up(16, 2'b11, URA_FEC_SSC3);
        else firmware_b.ura_link_up(16, 2'b11, URA_FEC_SSC3);
        while (!done) begin
          for (int side = 0; side < SIDES && !done; side++) begin
            fw_read(side, REG_LINK_STATUS, status);
            if (status[2:0] == 3'(URA_LINK_DOWN)) begin
              tb_fail($sformatf("%s: side %s reads DOWN", label, side_name(side)));
            end
            if (status[2:0] != 3'(URA_LINK_ACTIVE)) begin
              csr_check_table_locked(side, 2);
              tried[side][status[2:0]]++;
            end
            repeat (4) @(posedge clk);
          end
        end
      end
    join
    drain(DRAIN_TIMEOUT);
  end
  set_rate(1);
  for (int side = 0; side < SIDES; side++) begin
    $display("side %s: refused table writes begun in RECOVERY %0d, DESKEW %0d, CONFIG %0d",
             side_name(side), 2 * tried[side][URA_LINK_RECOVERY], 2 * tried[side][URA_LINK_DESKEW],
             2 * tried[side][URA_LINK_CONFIG]);
    if (tried[side][URA_LINK_RECOVERY] == 0) begin
      tb_fail($sformatf("stimulus: side %s never tried a table write in RECOVERY", side_name(side)));
    end
  end
  lane_traffic(100);
endtask

// AXI requests while the link trains -------------------------------------------

localparam int TRAIN_HOLD_CYCLES = 3000;

// Side A trains alone while host A offers reads and writes, which side A must
// accept and hold. The checkers start before the first marker, so the first
// DATA flits are checked too. Side B comes up later, and every request must
// then complete with OKAY and the right data.
task automatic test_requests_while_training();
  ura_link_state_e state;
  longint unsigned start;
  int reads_taken, writes_taken;
  lane_cap = URA_NUM_LANES;
  lane_spares = 2'b11;
  lane_fec = URA_FEC_SSC3;
  recoveries_expected = 0;
  update_maps();
  clear_irq_status();
  fork
    firmware_a.program_default_table(URA_FEC_SSC3);
    firmware_b.program_default_table(URA_FEC_SSC3);
  join
  start_checkers(URA_FEC_SSC3);

  firmware_a.ura_link_up(16, 2'b11, URA_FEC_SSC3);
  firmware_a.wait_state(URA_LINK_TRAIN, BRINGUP_TIMEOUT);
  queue_random_reads(0, 40, 15, 32);
  queue_random_writes(0, 20, 15, 32, STROBES_MIXED, 4);
  start = cycle;
  repeat (TRAIN_HOLD_CYCLES) @(posedge clk);
  firmware_a.link_state(state);
  reads_taken = model.host_outstanding(0);
  writes_taken = model.host_writes_outstanding(0);
  $display("side A in state %0d after %0d cycles of training: %0d reads and %0d writes accepted and held, %0d completed",
           state, cycle - start, reads_taken, writes_taken, model.reads_done[0]);
  if (state != URA_LINK_TRAIN) tb_fail($sformatf("side A left TRAIN alone, state %0d", state));
  if (reads_taken == 0 || writes_taken == 0) begin
    tb_fail($sformatf("side A accepted %0d reads and %0d writes while training", reads_taken,
                      writes_taken));
  end
  if (model.reads_done[0] != 0) begin
    tb_fail($sformatf("%0d reads completed while the link trained", model.reads_done[0]));
  end

  firmware_b.ura_link_up(16, 2'b11, URA_FEC_SSC3);
  wait_active_no_down("link-up of side B after side A trained alone", BRINGUP_TIMEOUT);
  check_lanes_status("link-up of side B after side A trained alone");
  start = cycle;
  while (!(monitor_ab.locked() && monitor_ba.locked())) begin
    if (cycle - start > 20 * DEFAULT_MARKER_INTERVAL) tb_fail("no marker beat after ACTIVE");
    @(posedge clk);
  end
  drain(DRAIN_TIMEOUT);
  if (model.reads_done[0] != 40) begin
    tb_fail($sformatf("host A completed %0d of the 40 reads offered while training",
                      model.reads_done[0]));
  end
  lane_traffic(40);
endtask

// Lanes that stop or lock late in training ------------------------------------

// From an arm cycle on, the first beat in which each transmitter sends locked
// training words, deskew words, aligned deskew words or CONFIG words on at
// least 16 lanes, the lane use and width of its first whole CONFIG record,
// and the cycle at which each receive lane has taken 4 good training words in
// a row by the lock rule of the lanes notes
bit lock_watch = 0;
longint unsigned tx_locked_at[SIDES];
longint unsigned tx_deskew_at[SIDES];
longint unsigned tx_aligned_at[SIDES];
longint unsigned tx_config_at[SIDES];
longint unsigned rx_lock_at[SIDES][URA_NUM_PHY_LANES];
int rx_run[SIDES][URA_NUM_PHY_LANES];
logic [URA_LANE_BITS-1:0] rx_previous[SIDES][URA_NUM_PHY_LANES];
logic [15:0] tx_parts[SIDES][8];
int tx_part_next[SIDES];
logic [URA_NUM_PHY_LANES-1:0] tx_offered[SIDES];
logic [1:0] tx_offered_width[SIDES];
longint unsigned tx_offered_at[SIDES];

// The first CONFIG record of one side, if its CONFIG words start no earlier
// than a given cycle, must offer exactly the lanes and width expected
int offer_side = -1;
logic [URA_NUM_PHY_LANES-1:0] offer_mask;
int offer_width;
longint unsigned offer_after;
string offer_label;

function automatic void arm_lock_watch();
  offer_side = -1;
  for (int side = 0; side < SIDES; side++) begin
    tx_locked_at[side] = 0;
    tx_deskew_at[side] = 0;
    tx_aligned_at[side] = 0;
    tx_config_at[side] = 0;
    tx_offered_at[side] = 0;
    tx_part_next[side] = -1;
    for (int l = 0; l < URA_NUM_PHY_LANES; l++) begin
      rx_lock_at[side][l] = 0;
      rx_run[side][l] = 0;
    end
  end
  lock_watch = 1;
endfunction

// Lanes of one beat with good CONFIG words, and with good deskew words that
// carry the aligned bit
function automatic int config_lanes(logic [URA_NUM_PHY_LANES-1:0][URA_LANE_BITS-1:0] words);
  int count;
  count = 0;
  for (int l = 0; l < URA_NUM_PHY_LANES; l++) begin
    if (words[l][31:27] == 5'b11000 && words[l][7:0] == lane_crc8(words[l])) count++;
  end
  return count;
endfunction

function automatic int aligned_lanes(logic [URA_NUM_PHY_LANES-1:0][URA_LANE_BITS-1:0] words);
  int count;
  count = 0;
  for (int l = 0; l < URA_NUM_PHY_LANES; l++) begin
    if (words[l][31:24] == DESKEW_TAG && words[l][18] && words[l][7:0] == lane_crc8(words[l])) begin
      count++;
    end
  end
  return count;
endfunction

function automatic void watch_tx(int side,
                                 logic [URA_NUM_PHY_LANES-1:0][URA_LANE_BITS-1:0] words);
  int locked, deskew, configs;
  locked  = 0;
  deskew  = 0;
  configs = 0;
  for (int l = 0; l < URA_NUM_PHY_LANES; l++) begin
    if (words[l] == '0 || words[l][7:0] != lane_crc8(words[l])) continue;
    if (words[l][31:24] == TRAINING_TAG && words[l][18]) locked++;
    if (words[l][31:24] == DESKEW_TAG) deskew++;
    if (words[l][31:27] == 5'b11000) configs++;
  end
  if (locked >= URA_NUM_LANES && tx_locked_at[side] == 0) tx_locked_at[side] = cycle;
  if (deskew >= URA_NUM_LANES && tx_deskew_at[side] == 0) tx_deskew_at[side] = cycle;
  if (aligned_lanes(words) >= URA_NUM_LANES && tx_aligned_at[side] == 0) begin
    tx_aligned_at[side] = cycle;
  end
  if (configs >= URA_NUM_LANES && tx_config_at[side] == 0) tx_config_at[side] = cycle;
  if (configs >= URA_NUM_LANES) watch_config(side, words[0]);
endfunction

// CONFIG parts 0 to 7 in a row on lane 0. Record bits 33:16, in parts 1 and
// 2, are the lanes offered to the peer and bits 12:11 the width.
function automatic void watch_config(int side, logic [URA_LANE_BITS-1:0] word);
  int part;
  part = int'(word[26:24]);
  if (part == 0) tx_part_next[side] = 0;
  if (part != tx_part_next[side]) begin
    tx_part_next[side] = -1;
    return;
  end
  tx_parts[side][part] = word[23:8];
  tx_part_next[side]++;
  if (part != 7 || tx_offered_at[side] != 0) return;
  tx_offered[side] = {tx_parts[side][2][1:0], tx_parts[side][1]};
  tx_offered_width[side] = tx_parts[side][0][12:11];
  tx_offered_at[side] = cycle;
  if (side == offer_side && tx_config_at[side] >= offer_after &&
      (tx_offered[side] != offer_mask || tx_offered_width[side] != 2'(width_code(offer_width)))) begin
    tb_fail($sformatf(
            "%s: side %s sent a CONFIG record at cycle %0d offering lanes %05x at width code %0d, expected lanes %05x at %0d lanes (code %0d)",
            offer_label, side_name(side), cycle, tx_offered[side], tx_offered_width[side],
            offer_mask, offer_width, width_code(offer_width)));
  end
endfunction

// What the transmitters sent since the watch was armed, for a failure line
function automatic string watch_note();
  string text;
  if (!lock_watch) return "";
  text = " (first";
  for (int side = 0; side < SIDES; side++) begin
    text = {text, $sformatf(" %s: locked bit %0d, deskew %0d, CONFIG %0d", side_name(side),
                            tx_locked_at[side], tx_deskew_at[side], tx_config_at[side])};
    if (tx_offered_at[side] != 0) begin
      text = {text, $sformatf(", record %05x at %0d", tx_offered[side], tx_offered_at[side])};
    end
    text = {text, ";"};
  end
  return {text.substr(0, text.len() - 2), ")"};
endfunction

// Lanes a receiver may offer in one direction: the good ones of 0 to 15 and
// the enabled spares
function automatic logic [URA_NUM_PHY_LANES-1:0] usable_mask(int dir);
  logic [URA_NUM_PHY_LANES-1:0] failed, mask;
  failed = dir_failed(dir);
  for (int l = 0; l < URA_NUM_PHY_LANES; l++) begin
    mask[l] = !failed[l] && (l < URA_NUM_LANES || lane_spares[l-URA_NUM_LANES]);
  end
  return mask;
endfunction

function automatic void watch_rx(int side,
                                 logic [URA_NUM_PHY_LANES-1:0][URA_LANE_BITS-1:0] words,
                                 logic [URA_NUM_PHY_LANES-1:0] valid);
  logic [URA_LANE_BITS-1:0] word, previous;
  bit good;
  for (int l = 0; l < URA_NUM_PHY_LANES; l++) begin
    if (!valid[l]) continue;
    word = words[l];
    previous = rx_previous[side][l];
    good = word[31:24] == TRAINING_TAG && word[7:0] == lane_crc8(word) &&
        (int'(word[23:19]) == l || int'(word[23:19]) == URA_NUM_PHY_LANES - 1 - l);
    if (good && rx_run[side][l] > 0 && word[23:19] == previous[23:19] &&
        word[15:8] == 8'(previous[15:8] + 8'd1)) begin
      rx_run[side][l]++;
    end else begin
      rx_run[side][l] = good ? 1 : 0;
    end
    rx_previous[side][l] = word;
    if (rx_run[side][l] >= 4 && rx_lock_at[side][l] == 0) rx_lock_at[side][l] = cycle;
  end
endfunction

always @(posedge clk) begin
  if (lock_watch) begin
    if (phy_tx_ready_a) watch_tx(0, phy_tx_data_a);
    if (phy_tx_ready_b) watch_tx(1, phy_tx_data_b);
    watch_rx(0, phy_rx_data_a, phy_rx_valid_a);
    watch_rx(1, phy_rx_data_b, phy_rx_valid_b);
  end
end

// Transfers that a link which never went DOWN must not lose
function automatic void check_nothing_lost(string label);
  traffic_summary();
  for (int d = 0; d < SIDES; d++) begin
    if (model.slverr_reads[d] != 0 || model.slverr_writes[d] != 0 ||
        model.packets_truncated[d] != 0 || model.packets_dropped[d] != 0 ||
        model.msgs_dropped[d] != 0) begin
      tb_fail($sformatf(
              "%s: %s->%s had %0d SLVERR reads, %0d SLVERR writes, %0d truncated and %0d dropped packets and %0d dropped messages, expected none without a DOWN",
              label, side_name(d), side_name(1 - d), model.slverr_reads[d],
              model.slverr_writes[d], model.packets_truncated[d], model.packets_dropped[d],
              model.msgs_dropped[d]));
    end
  end
endfunction

task automatic check_no_train_timeout(string label);
  logic [URA_APB_DATA_BITS-1:0] irq_status;
  for (int side = 0; side < SIDES; side++) begin
    fw_read(side, REG_IRQ_STATUS, irq_status);
    if (irq_status[4]) begin
      tb_fail($sformatf("%s: side %s IRQ_STATUS.TRAIN_TIMEOUT set (IRQ_STATUS %02x)", label,
                        side_name(side), irq_status));
    end
  end
endtask

localparam int DEATH_MARKER_INTERVAL = 32;
localparam int DEATH_TRAIN_TIMEOUT = 20_000;
localparam int DEATH_POLL_TIMEOUT = 5_000;

// Cycles for a dead lane's words to reach the receiver: the channel's own
// cycle, up to 3 of skew and the input register, with margin
localparam int DEATH_SETTLE = 8;

// The peer asks for a recovery under traffic of every kind both ways, and one
// of our receive lanes in use dies once we have followed it: 12 to 70 cycles
// after the request, with our lanes locked again and the wait on the locked
// set still running, or as the peer sends its first deskew word, so that the
// lane cannot take part in our alignment. The recovery must end without
// DOWN, with the lane out of LANE_GOOD and a spare in its place.
task automatic lane_death_round(int peer, bit silent, bit in_deskew);
  int us, lane;
  int in_use[$], lanes[$];
  longint unsigned request, locked, first, last, died;
  logic [URA_APB_DATA_BITS-1:0] value;
  logic [URA_NUM_PHY_LANES-1:0] expected;
  string label, kind, where;
  us = 1 - peer;
  used_lanes(peer, in_use);
  in_use.shuffle();
  lane = in_use[0];
  if (silent) kind = "silent (valid low)";
  else kind = "stuck at zero (valid high)";
  if (in_deskew) where = "in DESKEW before alignment";
  else where = "in the wait on the locked lanes";
  label = $sformatf("%s->%s lane %0d %s %s", side_name(peer), side_name(us), lane, kind, where);
  expected = ~dir_failed(peer);
  irq_fail_label = label;
  queue_all_traffic(0, 10);
  queue_all_traffic(1, 10);
  repeat ($urandom_range(300, 1200)) @(posedge clk);
  arm_lock_watch();
  request = 0;
  locked = 0;
  died = 0;
  fork
    recover_without_down(label);
    begin
      @(posedge clk);
      if (peer == 0) firmware_a.ura_link_up(16, 2'b11, URA_FEC_SSC3);
      else firmware_b.ura_link_up(16, 2'b11, URA_FEC_SSC3);
      request = cycle;

      if (in_deskew) begin
        while (tx_deskew_at[peer] == 0) begin
          if (cycle - request > DEATH_POLL_TIMEOUT) begin
            tb_fail($sformatf("%s: side %s sent no deskew words within %0d cycles of the request",
                              label, side_name(peer), DEATH_POLL_TIMEOUT));
          end
          @(posedge clk);
        end
      end else begin
        // We follow at our next marker beat and lock again on the peer's training words
        do begin
          fw_read(us, REG_LINK_STATUS, value);
          if (cycle - request > DEATH_POLL_TIMEOUT) begin
            tb_fail($sformatf("%s: side %s not in RECOVERY within %0d cycles of the request",
                              label, side_name(us), DEATH_POLL_TIMEOUT));
          end
        end while (value[2:0] != 3'(URA_LINK_RECOVERY));
        do begin
          fw_read(us, REG_LANE_LOCKED, value);
          if (cycle - request > DEATH_POLL_TIMEOUT) begin
            tb_fail($sformatf("%s: side %s LANE_LOCKED %05x, not %05x within %0d cycles",
                              label, side_name(us), value[URA_NUM_PHY_LANES-1:0], expected,
                              DEATH_POLL_TIMEOUT));
          end
        end while (value[URA_NUM_PHY_LANES-1:0] != expected);
        locked = cycle;
        first = (locked > request + 12) ? locked : request + 12;
        last = (request + 70 < locked + 60) ? request + 70 : locked + 60;
        if (first > last) begin
          tb_fail($sformatf("stimulus: %s: side %s read all lanes locked %0d cycles after the request, past the window of 12 to 70 cycles",
                            label, side_name(us), locked - request));
        end
        first += longint'($urandom_range(0, 32'(last - first)));
        while (cycle < first) @(posedge clk);
      end

      // The lane must die while our side still waits on its lanes
      if (tx_locked_at[us] != 0 && !in_deskew) begin
        tb_fail($sformatf("stimulus: %s: side %s sent its locked bit at cycle %0d, before the lane died",
                          label, side_name(us), tx_locked_at[us]));
      end
      if (tx_config_at[us] != 0) begin
        tb_fail($sformatf("stimulus: %s: side %s sent CONFIG words at cycle %0d, before the lane died",
                          label, side_name(us), tx_config_at[us]));
      end
      lanes = '{lane};
      fail_lanes(peer, lanes, silent, 32'h0);
      died = cycle;
      offer_mask = usable_mask(peer);
      offer_width = lane_width[peer];
      offer_after = died + DEATH_SETTLE;
      offer_label = label;
      offer_side = us;
      if (in_deskew) begin
        $display("%s: request at cycle %0d, side %s sent deskew words at cycle %0d, lane dead from cycle %0d",
                 label, request, side_name(peer), tx_deskew_at[peer], died + 1);
      end else begin
        $display("%s: request at cycle %0d, all lanes of side %s locked by cycle %0d, lane dead from cycle %0d",
                 label, request, side_name(us), locked, died + 1);
      end
    end
  join
  $display("%s: side %s sent its locked bit at cycle %0d, deskew words at %0d, CONFIG words at %0d and a record offering lanes %05x at %0d",
           label, side_name(us), tx_locked_at[us], tx_deskew_at[us], tx_config_at[us],
           tx_offered[us], tx_offered_at[us]);
  if (tx_config_at[us] < died + DEATH_SETTLE) begin
    tb_fail($sformatf("stimulus: %s: side %s sent CONFIG words at cycle %0d, within %0d cycles of the lane death",
                      label, side_name(us), tx_config_at[us], DEATH_SETTLE));
  end

  // In DESKEW the lane must still have been locked as we entered it, so we
  // must be there before 8 of its dead words could arrive
  if (in_deskew && tx_deskew_at[us] > died + DEATH_SETTLE) begin
    tb_fail($sformatf("stimulus: %s: side %s sent its first deskew words at cycle %0d, more than %0d cycles after the lane died",
                      label, side_name(us), tx_deskew_at[us], DEATH_SETTLE));
  end
  offer_side = -1;
  drain(DRAIN_TIMEOUT);
  check_no_train_timeout(label);
  irq_fail_label = "";
endtask

// Four rounds: a stuck lane each way, then a silent one, so both spares end
// up in use in both directions
task automatic lane_death_rounds(bit in_deskew);
  int first_peer;
  lock_trace = $test$plusargs("FORGE_TRACE");
  errors_expected = 1;
  set_marker_interval(DEATH_MARKER_INTERVAL);
  write_both(REG_TRAIN_TIMEOUT, 32'(DEATH_TRAIN_TIMEOUT));
  lanes_bring_up(16, 2'b11, URA_FEC_SSC3);
  write_both(REG_IRQ_ENABLE, IRQ_DOWN_BITS);
  set_backpressure(10, 10, 5);
  set_write_backpressure(10, 10, 5);
  set_stream_backpressure(10, 10);
  set_message_backpressure(10, 10);
  first_peer = int'($urandom_range(0, 1));
  for (int round = 0; round < 4; round++) begin
    lane_death_round(first_peer ^ (round % 2), round >= 2, in_deskew);
  end
  write_both(REG_IRQ_ENABLE, 32'h0);
  if (in_deskew) check_nothing_lost("lane deaths in DESKEW");
  else check_nothing_lost("lane deaths in the lock wait");
endtask

task automatic test_lane_dies_lock_wait();
  lane_death_rounds(0);
endtask

task automatic test_lane_dies_deskew();
  lane_death_rounds(1);
endtask

// Receive lane l is l mod 4 cycles late, within the 3 cycles of skew allowed
function automatic void skew_by_lane();
  for (int l = 0; l < URA_NUM_PHY_LANES; l++) begin
    channel_ab.skew[l] = l % 4;
    channel_ba.skew[l] = l % 4;
  end
endfunction

localparam int LATE_MARKER_INTERVAL = 64;
localparam int SLOW_RATE_DIVIDER = 4;

// A bring-up at a beat every 4 cycles in which the first words training words
// of lane late arrive with a beat count bit flipped in both directions, so
// that lane locks that many beats after the others. Each receiver must wait
// MARKER_INTERVAL + 64 beats after the lane locked before its training words
// show the locked bit, and bring the link up at 16 lanes with the lane good.
task automatic late_lane_bring_up(int late, int words, logic [1:0] spares);
  logic [URA_APB_DATA_BITS-1:0] status, good;
  longint unsigned others, bound;
  longint signed after;
  int hits[SIDES];
  string label, problems;
  label = $sformatf("lane %0d with its first %0d training words damaged, SPARE_MASK %0d", late,
                    words, spares);
  bound = longint'((LATE_MARKER_INTERVAL + 64 - 1) * SLOW_RATE_DIVIDER);
  channel_ab.aim_words(late, 32'hFFF8_0000, {TRAINING_TAG, 5'(late), 19'h0}, 0, 8, words);
  channel_ba.aim_words(late, 32'hFFF8_0000, {TRAINING_TAG, 5'(late), 19'h0}, 0, 8, words);
  arm_lock_watch();
  lanes_start_up(16, spares, URA_FEC_SSC3);
  wait_active_no_down(label, BRINGUP_TIMEOUT);
  hits = '{channel_ab.word_aim_hits, channel_ba.word_aim_hits};

  problems = "";
  for (int side = 0; side < SIDES; side++) begin
    fw_read(side, REG_LINK_STATUS, status);
    fw_read(side, REG_LANE_GOOD, good);
    others = 0;
    for (int l = 0; l < URA_NUM_PHY_LANES; l++) begin
      if (l != late && rx_lock_at[side][l] > others) others = rx_lock_at[side][l];
    end
    after = longint'(tx_locked_at[side]) - longint'(rx_lock_at[side][late]);
    $display("%s: side %s lanes locked by cycle %0d, lane %0d at cycle %0d, locked bit sent at cycle %0d (%0d cycles later), LANE_GOOD %05x, RX_WIDTH code %0d",
             label, side_name(side), others, late, rx_lock_at[side][late], tx_locked_at[side],
             after, good[URA_NUM_PHY_LANES-1:0], status[7:6]);
    if (hits[1-side] != words) begin
      tb_fail($sformatf("stimulus: %s: %0d words damaged toward side %s", label, hits[1-side],
                        side_name(side)));
    end

    // The lane may never lock if its peer stops training before it does.
    // The first side found wrong is reported.
    if (problems != "") continue;
    if (rx_lock_at[side][late] == 0) begin
      problems = $sformatf(
          "side %s sent its locked bit %0d cycles after its other lanes locked and before lane %0d locked",
          side_name(side), longint'(tx_locked_at[side]) - longint'(others), late);
    end else if (after < longint'(bound)) begin
      problems = $sformatf("side %s sent its locked bit %0d cycles after lane %0d locked",
                           side_name(side), after, late);
    end
    if (problems != "") begin
      problems = {problems, $sformatf(
                  ", expected at least %0d (MARKER_INTERVAL + 63 beats)", bound)};
    end
    if (good[URA_NUM_PHY_LANES-1:0] != ALL_LANES || status[7:6] != 2'(width_code(16))) begin
      if (problems == "") problems = $sformatf("side %s", side_name(side));
      else problems = {problems, ", and"};
      problems = {problems, $sformatf(" LANE_GOOD %05x at RX_WIDTH code %0d, expected %05x at 16 lanes",
                                      good[URA_NUM_PHY_LANES-1:0], status[7:6], ALL_LANES)};
    end
  end
  if (problems != "") tb_fail({label, ": ", problems});
  check_lanes_status(label);
  wait_active(URA_FEC_SSC3);
  lane_traffic(40);
endtask

// Lane 3 late by 40 words with no spare, then lane 5 late by 60 with both
// spares, at MARKER_INTERVAL 64 and a beat every 4 cycles
task automatic test_late_lane_reduced_rate();
  lock_trace = $test$plusargs("FORGE_TRACE");
  set_marker_interval(LATE_MARKER_INTERVAL);
  skew_by_lane();
  set_rate(SLOW_RATE_DIVIDER);
  late_lane_bring_up(3, 40, 2'b00);
  lanes_take_down();
  late_lane_bring_up(5, 60, 2'b11);
endtask

localparam int PAYLOAD_TRAINING_CHUNKS = 1200;

// The sender streams chunks with locked training words on lanes 1 to 3 and
// notice words on lanes 4 to 12, and the receiver asks for a recovery just
// after one of its own marker beats, so the sender stays ACTIVE for most of
// a marker period. It forges those words until its window of unacknowledged
// flits is full. Returns the forged beats the sender put on its lanes between
// the request and its own training words, and the beats it stayed ACTIVE.
task automatic payload_training_round(int sender, int round, int interval, logic [7:0] data[$],
                                      output int forged, output int active);
  int receiver;
  longint unsigned start, request, exits;
  string label;
  receiver = 1 - sender;
  label = $sformatf("%s->%s locked training words on lanes 1 to 3 at a beat every %0d cycles, MARKER_INTERVAL %0d, round %0d",
                    side_name(sender), side_name(receiver), SLOW_RATE_DIVIDER, interval,
                    round + 1);
  lock_forged_cycles.delete();
  forged_cycles.delete();
  lock_forge_dir = sender;
  forge_watch_dir = sender;
  irq_fail_label = label;
  if (sender == 0) source_a.queue_data_packet(data);
  else source_b.queue_data_packet(data);
  start = cycle;
  while (lock_forged_cycles.size() < 32) begin
    if (cycle - start > 20_000) tb_fail($sformatf("%s: the stream never forged a beat", label));
    @(posedge clk);
  end

  fork
    recover_without_down(label);
    begin
      @(posedge clk);
      exits = (sender == 0) ? monitor_ab.exits : monitor_ba.exits;
      if (receiver == 0) begin
        wait (monitor_ab.period_beat == 1);
        request = cycle;
        firmware_a.ura_link_up(16, 2'b11, URA_FEC_SSC3);
      end else begin
        wait (monitor_ba.period_beat == 1);
        request = cycle;
        firmware_b.ura_link_up(16, 2'b11, URA_FEC_SSC3);
      end
      if (sender == 0) wait (monitor_ab.exits > exits);
      else wait (monitor_ba.exits > exits);
      report_forged_run(label, sender, request);
    end
  join
  lock_forge_dir = -1;
  forge_watch_dir = -1;
  forged = lock_forged_count;
  if (sender == 0) active = int'(monitor_ab.exit_cycle - request) / SLOW_RATE_DIVIDER;
  else active = int'(monitor_ba.exit_cycle - request) / SLOW_RATE_DIVIDER;
  $display("%s: the sender stayed ACTIVE %0d beats after the request and forged %0d of them",
           label, active, forged);
  drain(DRAIN_TIMEOUT);
  irq_fail_label = "";
endtask

// MARKER_INTERVAL 132 to 252 at a beat every 4 cycles with skewed lanes. Each
// side in turn receives the forged stream and asks for a recovery, and every
// recovery must end ACTIVE without DOWN. A round counts only if the sender
// stayed ACTIVE for at least half a marker period after the request and
// forged at least 32 beats in that time, and each side gets up to three
// rounds to see one.
task automatic test_payload_training_reduced_rate();
  logic [7:0] data[$];
  int interval, forged, active, round;
  bit seen;
  lock_trace = $test$plusargs("FORGE_TRACE");
  interval = test_knob("MARKER_INTERVAL", 4 * int'($urandom_range(33, 63)));
  errors_expected = 1;
  set_marker_interval(interval);
  skew_by_lane();
  set_rate(SLOW_RATE_DIVIDER);
  lanes_bring_up(16, 2'b11, URA_FEC_SSC3);
  write_both(REG_IRQ_ENABLE, IRQ_DOWN_BITS);
  set_stream_backpressure(0, 0);
  notice_packet(1, PAYLOAD_TRAINING_CHUNKS, data);
  lock_forge_locked = 1;
  lock_forge_mask = lane_range(1, 3);
  round = 0;
  for (int sender = 0; sender < SIDES; sender++) begin
    seen = 0;
    for (int attempt = 0; attempt < 3 && !seen; attempt++) begin
      payload_training_round(sender, round, interval, data, forged, active);
      round++;
      seen = active >= interval / 2 && forged >= 32;
    end
    if (!seen) begin
      tb_fail($sformatf("stimulus: side %s never stayed ACTIVE for half a marker period (%0d beats) with 32 forged beats after a request in 3 rounds",
                        side_name(sender), interval / 2));
    end
  end
  write_both(REG_IRQ_ENABLE, 32'h0);
  check_nothing_lost("forged locked training words");
  lane_traffic(40);
endtask

// CONFIG word stuck on one lane -----------------------------------------------

// Once armed for a direction, the block below sticks the transmit lane that
// reaches receive lane stick_rx_lane at the CONFIG word it carries in the
// sender's first pass of CONFIG parts. It does so at the first part from
// stick_want_part on at which the receiver's transmitter sends CONFIG words,
// or with stick_deskew set, at part stick_want_part itself if the receiver's
// transmitter then sends aligned deskew words. The stuck copies that reach
// the receive lane are then counted.
int stick_dir = -1;
int stick_lane;
int stick_rx_lane;
int stick_want_part;
bit stick_deskew;
string stick_missed;
string stick_broken;
int stick_part;
int stick_run;
logic [URA_LANE_BITS-1:0] stick_word;
longint unsigned stick_cycle;
longint unsigned stick_arrival;
longint unsigned stick_sender_config_at;
longint unsigned stick_receiver_config_at;
longint unsigned stick_exits[SIDES];

// A transmitter shows a new state at most one beat and one cycle after the
// change, as the lanes notes give it for the notice words, so a receiver whose
// first CONFIG words leave 3 cycles after a stuck copy arrived was still in
// DESKEW when it arrived
localparam int STICK_STATE_MARGIN = 3;
localparam int STICK_COPIES_MIN = 16;

function automatic void arm_config_stick(int dir, int rx_lane, int part, bit in_deskew);
  stick_rx_lane = rx_lane;
  stick_lane = dir_reversed(dir) ? URA_NUM_PHY_LANES - 1 - rx_lane : rx_lane;
  stick_want_part = part;
  stick_deskew = in_deskew;
  stick_missed = "";
  stick_broken = "";
  stick_part = -1;
  stick_run = 0;
  stick_cycle = 0;
  stick_arrival = 0;
  stick_sender_config_at = 0;
  stick_receiver_config_at = 0;
  stick_exits = '{monitor_ab.exits, monitor_ba.exits};
  stick_dir = dir;
endfunction

function automatic void stick_now(logic [URA_LANE_BITS-1:0] word, int part, string receiver_kind);
  if (stick_dir == 0) channel_ab.fail_lane(stick_lane, 0, word, 0);
  else channel_ba.fail_lane(stick_lane, 0, word, 0);
  stick_word = word;
  stick_part = part;
  stick_cycle = cycle;
  $display("cycle %0d: %s->%s transmit lane %0d (receive lane %0d) sticks at %08x, CONFIG part %0d, from its next beat; side %s transmits %s",
           cycle, side_name(stick_dir), side_name(1 - stick_dir), stick_lane, stick_rx_lane, word,
           part, side_name(1 - stick_dir), receiver_kind);
endfunction

always @(posedge clk) begin
  logic [URA_NUM_PHY_LANES-1:0][URA_LANE_BITS-1:0] sent, back, received;
  logic [URA_NUM_PHY_LANES-1:0] valid;
  logic sent_ready, back_ready;
  logic [URA_LANE_BITS-1:0] word;
  int part;
  if (stick_dir >= 0) begin
    sent = (stick_dir == 0) ? phy_tx_data_a : phy_tx_data_b;
    sent_ready = (stick_dir == 0) ? phy_tx_ready_a : phy_tx_ready_b;
    back = (stick_dir == 0) ? phy_tx_data_b : phy_tx_data_a;
    back_ready = (stick_dir == 0) ? phy_tx_ready_b : phy_tx_ready_a;
    received = (stick_dir == 0) ? phy_rx_data_b : phy_rx_data_a;
    valid = (stick_dir == 0) ? phy_rx_valid_b : phy_rx_valid_a;
    if (back_ready && config_lanes(back) >= URA_NUM_LANES && stick_receiver_config_at == 0) begin
      stick_receiver_config_at = cycle;
    end

    // Sender's first pass of CONFIG parts
    if (sent_ready && stick_cycle == 0 && stick_missed == "" &&
        config_lanes(sent) >= URA_NUM_LANES) begin
      word = sent[stick_lane];
      part = int'(word[26:24]);
      if (stick_sender_config_at == 0) begin
        stick_sender_config_at = cycle;
        if (part != 0) stick_missed = $sformatf("the sender's first CONFIG word was part %0d", part);
      end
      if (stick_missed == "" && stick_deskew) begin
        if (part == stick_want_part) begin
          if (back_ready && aligned_lanes(back) >= URA_NUM_LANES && stick_receiver_config_at == 0) begin
            stick_now(word, part, beat_kind(back));
          end else begin
            stick_missed = $sformatf("at part %0d the receiver transmitted %s, not aligned deskew words",
                                     part, beat_kind(back));
          end
        end
      end else if (stick_missed == "" && part >= stick_want_part && part <= 6 &&
                   stick_receiver_config_at != 0) begin
        stick_now(word, part, beat_kind(back));
      end else if (stick_missed == "" && part >= 6) begin
        stick_missed = $sformatf("the receiver transmitted no CONFIG word up to part %0d of the sender's first pass",
                                 part);
      end
    end

    // Stuck copies on the receive lane
    if (stick_cycle != 0 && valid[stick_rx_lane]) begin
      if (received[stick_rx_lane] == stick_word) begin
        stick_run++;
        if (stick_run == 2) stick_arrival = cycle;
      end else begin
        if (stick_run >= 2 && stick_broken == "") begin
          stick_broken = $sformatf("receive lane %0d delivered %08x in cycle %0d after %0d stuck copies",
                                   stick_rx_lane, received[stick_rx_lane], cycle, stick_run - 1);
        end
        stick_run = 0;
      end
    end
  end
end

// The stimulus as it happened, and a failure if it missed
function automatic void check_config_stick(string label);
  logic [URA_LANE_BITS-1:0] channel_word;
  longint unsigned channel_at;
  int receiver;
  receiver = 1 - stick_dir;
  if (stick_cycle == 0) begin
    tb_fail($sformatf("stimulus: %s: no lane stuck, %s", label,
                      (stick_missed != "") ? stick_missed : "the sender transmitted no CONFIG beat"));
  end
  if (stick_broken != "") tb_fail($sformatf("stimulus: %s: %s", label, stick_broken));
  channel_word = (stick_dir == 0) ? channel_ab.stuck_word[stick_lane] : channel_ba.stuck_word[stick_lane];
  channel_at = (stick_dir == 0) ? channel_ab.failed_at[stick_lane] : channel_ba.failed_at[stick_lane];
  if (channel_at != stick_cycle + 1 || channel_word != stick_word) begin
    tb_fail($sformatf("stimulus: %s: the channel holds %08x from cycle %0d, wanted %08x from cycle %0d",
                      label, channel_word, channel_at, stick_word, stick_cycle + 1));
  end
  if (stick_word[31:27] != 5'b11000 || stick_word[7:0] != lane_crc8(stick_word)) begin
    tb_fail($sformatf("stimulus: %s: the stuck word %08x is not a CONFIG word with a good CRC-8",
                      label, stick_word));
  end
  if (stick_run - 1 < STICK_COPIES_MIN) begin
    tb_fail($sformatf("stimulus: %s: only %0d stuck copies in a row reached receive lane %0d",
                      label, stick_run - 1, stick_rx_lane));
  end
  $display("%s: the stuck word %08x is a CONFIG word (tag %02x, part %0d, record bits %04x, CRC-8 %02x good), from the first pass that side %s began at cycle %0d; side %s's receive lane %0d got %0d stuck copies in a row from cycle %0d",
           label, stick_word, stick_word[31:24], stick_part, stick_word[23:8], stick_word[7:0],
           side_name(stick_dir), stick_sender_config_at, side_name(receiver), stick_rx_lane,
           stick_run - 1, stick_arrival);
  if (stick_deskew) begin
    $display("%s: side %s transmitted aligned deskew words from cycle %0d and still at the stick in cycle %0d, so it had aligned, and its first CONFIG words in cycle %0d, %0d cycles after the first stuck copy was on its receive lane, so it was still in DESKEW then",
             label, side_name(receiver), tx_aligned_at[receiver], stick_cycle,
             stick_receiver_config_at, longint'(stick_receiver_config_at) - longint'(stick_arrival));
    if (stick_receiver_config_at < stick_arrival + longint'(STICK_STATE_MARGIN)) begin
      tb_fail($sformatf("stimulus: %s: side %s transmitted CONFIG words in cycle %0d, fewer than %0d cycles after the first stuck copy arrived in cycle %0d",
                        label, side_name(receiver), stick_receiver_config_at, STICK_STATE_MARGIN,
                        stick_arrival));
    end
  end else begin
    $display("%s: side %s transmitted CONFIG words from cycle %0d, no later than the stick in cycle %0d",
             label, side_name(receiver), stick_receiver_config_at, stick_cycle);
  end
endfunction

// The link is ACTIVE after the stick. A stuck lane still in the receiver's
// set fails its marker checks: in use, it starts a recovery onto a spare,
// and out of use it only leaves LANE_GOOD. A lane that left the set in
// DESKEW was never offered to the peer.
task automatic config_stuck_repair(string label, int recoveries_before);
  int receiver;
  bit in_set, in_use;
  longint unsigned start;
  logic [URA_APB_DATA_BITS-1:0] good, errors;
  string where;
  receiver = 1 - stick_dir;
  start = cycle;
  while (!(monitor_ab.locked() && monitor_ba.locked())) begin
    if (cycle - start > longint'(DEATH_POLL_TIMEOUT)) begin
      tb_fail($sformatf("%s: no marker beat on the lanes within %0d cycles of ACTIVE", label,
                        DEATH_POLL_TIMEOUT));
    end
    @(posedge clk);
  end
  if (monitor_ab.exits != stick_exits[0] + longint'(recoveries_before) ||
      monitor_ba.exits != stick_exits[1] + longint'(recoveries_before)) begin
    tb_fail($sformatf("%s: the transmitters left the framing %0d and %0d times since the stick was armed, %0d expected before the marker checks",
                      label, monitor_ab.exits - stick_exits[0], monitor_ba.exits - stick_exits[1],
                      recoveries_before));
  end
  if (tx_offered_at[receiver] == 0) tb_fail($sformatf("%s: side %s sent no whole CONFIG record",
                                                      label, side_name(receiver)));
  in_set = tx_offered[receiver][stick_lane];
  in_use = (stick_dir == 0) ? monitor_ab.lane_in_use(stick_lane) :
      monitor_ba.lane_in_use(stick_lane);
  if (!in_set) where = "left the set in DESKEW";
  else if (in_use) where = "is in use in ACTIVE";
  else where = "is an unused spare in ACTIVE";
  $display("%s: side %s offered lanes %05x in its first record, so transmit lane %0d %s", label,
           side_name(receiver), tx_offered[receiver], stick_lane, where);
  update_maps();
  if (in_use) begin
    wait_recovered(label, 0);
  end else begin
    start = cycle;
    do begin
      fw_read(receiver, REG_LANE_GOOD, good);
      if (cycle - start > longint'(DEATH_POLL_TIMEOUT)) begin
        tb_fail($sformatf("%s: side %s LANE_GOOD %05x still holds receive lane %0d after %0d cycles",
                          label, side_name(receiver), good[URA_NUM_PHY_LANES-1:0], stick_rx_lane,
                          DEATH_POLL_TIMEOUT));
      end
    end while (good[stick_rx_lane]);
    check_lanes_status(label);
  end
  fw_read(receiver, 12'(int'(REG_LANE_MARKER_ERR) + 4 * stick_rx_lane), errors);
  $display("%s: side %s LANE_MARKER_ERR[%0d] %0d", label, side_name(receiver), stick_rx_lane, errors);
  if (in_set && errors < 2) begin
    tb_fail($sformatf("%s: receive lane %0d left LANE_GOOD after %0d marker check failures, two without a marker expected",
                      label, stick_rx_lane, errors));
  end
endtask

// MARKER_INTERVAL 32, TRAIN_TIMEOUT 20,000 and each direction straight or
// reversed by the seed
task automatic config_stick_setup();
  lock_trace = $test$plusargs("FORGE_TRACE");
  errors_expected = 1;
  set_reversed(1'($urandom_range(0, 1)), 1'($urandom_range(0, 1)));
  $display("A->B %s, B->A %s", channel_ab.reversed ? "reversed" : "straight",
           channel_ba.reversed ? "reversed" : "straight");
  set_marker_interval(DEATH_MARKER_INTERVAL);
  write_both(REG_TRAIN_TIMEOUT, 32'(DEATH_TRAIN_TIMEOUT));
endtask

// A fresh bring-up in which the peer's lane to our receive lane 0 sticks at
// a CONFIG word: at a part from 1 to 6 of the peer's first pass while both
// sides are in CONFIG, or with in_deskew at the peer's first or second CONFIG
// word while we are in DESKEW after our alignment. For the second, seven
// damaged deskew words on one lane toward the peer make its first alignment
// target miss, so the peer aligns after us and starts CONFIG while we wait.
// We can only act on the peer's first CONFIG beat once its word is in on every
// lane, so config_stuck_deskew skews receive lane l by l mod 4 cycles, and the
// stuck copies on lane 0 arrive a few cycles before the words of the late lanes.
task automatic config_stuck_bring_up(int receiver, bit in_deskew);
  int peer, part, lane, delay_lane, hits;
  string label;
  peer = 1 - receiver;
  part = in_deskew ? int'($urandom_range(0, 1)) : int'($urandom_range(1, 6));
  lane = dir_reversed(peer) ? URA_NUM_PHY_LANES - 1 : 0;
  if (in_deskew) begin
    label = $sformatf("%s->%s transmit lane %0d stuck at CONFIG part %0d in DESKEW after alignment",
                      side_name(peer), side_name(receiver), lane, part);
  end else begin
    label = $sformatf("%s->%s transmit lane %0d stuck at CONFIG part %0d or later in CONFIG",
                      side_name(peer), side_name(receiver), lane, part);
  end
  arm_lock_watch();
  arm_config_stick(peer, 0, part, in_deskew);
  if (in_deskew) begin
    delay_lane = int'($urandom_range(1, URA_NUM_LANES - 1));
    if (receiver == 0) begin
      channel_ab.aim_words(delay_lane, 32'hFFF8_0000, {DESKEW_TAG, 5'(delay_lane), 19'h0}, 0, 31, 7);
    end else begin
      channel_ba.aim_words(delay_lane, 32'hFFF8_0000, {DESKEW_TAG, 5'(delay_lane), 19'h0}, 0, 31, 7);
    end
  end
  lanes_start_up(16, 2'b11, URA_FEC_SSC3);
  start_checkers(URA_FEC_SSC3);
  fw_write(receiver, REG_LANE_MARKER_ERR, 32'h0);
  write_both(REG_IRQ_ENABLE, IRQ_DOWN_BITS);
  irq_fail_label = label;

  // A lane that leaves the set in DESKEW changes the map from the first marker
  fork
    wait_active_no_down(label, BRINGUP_TIMEOUT);
    begin
      wait (tx_offered_at[receiver] != 0);
      if (!tx_offered[receiver][lane]) update_maps();
    end
  join
  check_config_stick(label);
  if (in_deskew) begin
    hits = (receiver == 0) ? channel_ab.word_aim_hits : channel_ba.word_aim_hits;
    $display("%s: %0d deskew words of transmit lane %0d toward side %s damaged, side %s first transmitted aligned deskew words in cycle %0d and side %s in cycle %0d (0 for never)",
             label, hits, delay_lane, side_name(peer), side_name(receiver),
             tx_aligned_at[receiver], side_name(peer), tx_aligned_at[peer]);
    if (hits != 7) tb_fail($sformatf("stimulus: %s: %0d deskew words damaged, 7 wanted", label, hits));
  end
  config_stuck_repair(label, 0);
  lane_traffic(30);
  check_no_train_timeout(label);
  irq_fail_label = "";
  write_both(REG_IRQ_ENABLE, 32'h0);
  stick_dir = -1;
endtask

task automatic test_config_stuck_bringup();
  int first;
  config_stick_setup();
  first = int'($urandom_range(0, 1));
  for (int round = 0; round < 2; round++) begin
    if (round > 0) lanes_take_down();
    config_stuck_bring_up(first ^ round, 0);
  end
  check_nothing_lost("CONFIG words stuck in bring-ups");
endtask

task automatic test_config_stuck_deskew();
  int first;
  config_stick_setup();
  first = int'($urandom_range(0, 1));
  for (int round = 0; round < 2; round++) begin
    if (round > 0) lanes_take_down();
    config_stuck_bring_up(first ^ round, 1);
  end
  check_nothing_lost("CONFIG words stuck in DESKEW");
endtask

// The peer asks for a recovery just after one of its own marker beats, with
// traffic of every kind both ways, and its lane to our receive lane 0 sticks
// at a CONFIG word while both sides are in CONFIG
task automatic config_stuck_recovery_round(int peer);
  int receiver, part, lane, reads, writes;
  string label;
  receiver = 1 - peer;
  part = int'($urandom_range(1, 6));
  lane = dir_reversed(peer) ? URA_NUM_PHY_LANES - 1 : 0;
  label = $sformatf("%s->%s transmit lane %0d stuck at CONFIG part %0d or later in a recovery",
                    side_name(peer), side_name(receiver), lane, part);
  irq_fail_label = label;
  fw_write(receiver, REG_LANE_MARKER_ERR, 32'h0);
  queue_all_traffic(0, 10);
  queue_all_traffic(1, 10);
  repeat ($urandom_range(50, 250)) @(posedge clk);
  arm_lock_watch();
  arm_config_stick(peer, 0, part, 0);
  fork
    recover_without_down(label, 0);
    begin
      @(posedge clk);
      if (peer == 0) begin
        wait (monitor_ab.period_beat == 1);
        firmware_a.ura_link_up(16, 2'b11, URA_FEC_SSC3);
      end else begin
        wait (monitor_ba.period_beat == 1);
        firmware_b.ura_link_up(16, 2'b11, URA_FEC_SSC3);
      end
      reads = model.host_outstanding(0) + model.host_outstanding(1);
      writes = model.host_writes_outstanding(0) + model.host_writes_outstanding(1);
      $display("%s: recovery asked for in cycle %0d with %0d reads and %0d writes outstanding",
               label, cycle, reads, writes);
    end
  join
  if (reads + writes == 0) tb_fail($sformatf("stimulus: %s: no AXI transfer outstanding", label));
  check_config_stick(label);
  config_stuck_repair(label, 1);
  drain(DRAIN_TIMEOUT);
  check_no_train_timeout(label);
  irq_fail_label = "";
  stick_dir = -1;
endtask

task automatic test_config_stuck_recovery();
  int first;
  config_stick_setup();
  lanes_bring_up(16, 2'b11, URA_FEC_SSC3);
  write_both(REG_IRQ_ENABLE, IRQ_DOWN_BITS);
  set_backpressure(10, 10, 5);
  set_write_backpressure(10, 10, 5);
  set_stream_backpressure(10, 10);
  set_message_backpressure(10, 10);
  first = int'($urandom_range(0, 1));
  for (int round = 0; round < 2; round++) config_stuck_recovery_round(first ^ round);
  write_both(REG_IRQ_ENABLE, 32'h0);
  check_nothing_lost("CONFIG words stuck in recoveries");
endtask

// Test selection for this group
function automatic bit lanes_has(string name);
  return name inside {"degrade_16_to_8", "degrade_8_to_4", "repair_one_spare",
                      "repair_two_spares", "fail_no_spare", "reversal", "reversal_repair",
                      "skew_each_lane", "lane_fail_mid_replay", "recovery_full_queues",
                      "fec_change_active", "tx_ready_throttle", "bringup_ber",
                      "bringup_bit_errors", "lane_corr_physical", "peer_down_below_4",
                      "ber_marker_window", "notice_payload_all_beats",
                      "recovery_single_replay", "recovery_one_replay",
                      "notice_lookalike_payload", "forged_lock_recovery",
                      "table_write_recovery", "requests_while_training",
                      "lane_dies_lock_wait", "lane_dies_deskew", "late_lane_reduced_rate",
                      "payload_training_reduced_rate", "config_stuck_bringup",
                      "config_stuck_recovery", "config_stuck_deskew"};
endfunction

function automatic void lanes_setup(string name);
  custom_link_up = 1;
  watchdog_limit = 6_000_000;
  if (name == "notice_payload_all_beats") watchdog_limit = 300_000;
  if (name inside {"recovery_single_replay", "recovery_one_replay"}) watchdog_limit = 100_000;
  monitor_ab.exits_allowed = 1;
  monitor_ba.exits_allowed = 1;
  if (name inside {"reversal_repair", "lane_corr_physical"}) set_reversed(1, 1);

  // A lane whose words keep coming every cycle never gets shorter skew, so
  // this must be set before the channels carry their first words
  if (name == "config_stuck_deskew") skew_by_lane();
endfunction

`URA_TEST_THEN(degrade_16_to_8, check_recoveries)
`URA_TEST_THEN(degrade_8_to_4, check_recoveries)
`URA_TEST_THEN(repair_one_spare, check_recoveries)
`URA_TEST_THEN(repair_two_spares, check_recoveries)
`URA_TEST_THEN(fail_no_spare, check_recoveries)
`URA_TEST_THEN(reversal, check_recoveries)
`URA_TEST_THEN(reversal_repair, check_recoveries)
`URA_TEST_THEN(skew_each_lane, check_recoveries)
`URA_TEST_THEN(lane_fail_mid_replay, check_recoveries)
`URA_TEST_THEN(recovery_full_queues, check_recoveries)
`URA_TEST_THEN(recovery_one_replay, check_recoveries)
`URA_TEST_THEN(notice_lookalike_payload, check_recoveries)
`URA_TEST_THEN(fec_change_active, check_recoveries)
`URA_TEST_THEN(tx_ready_throttle, check_recoveries)
`URA_TEST_THEN(bringup_ber, check_recoveries)
`URA_TEST_THEN(bringup_bit_errors, check_recoveries)
`URA_TEST_THEN(lane_corr_physical, check_recoveries)
`URA_TEST_THEN(peer_down_below_4, check_recoveries)
`URA_TEST_THEN(ber_marker_window, check_recoveries)
`URA_TEST_THEN(notice_payload_all_beats, check_recoveries)
`URA_TEST_THEN(recovery_single_replay, check_recoveries)
`URA_TEST_THEN(forged_lock_recovery, check_recoveries)
`URA_TEST_THEN(table_write_recovery, check_recoveries)
`URA_TEST_THEN(requests_while_training, check_recoveries)
`URA_TEST_THEN(lane_dies_lock_wait, check_recoveries)
`URA_TEST_THEN(lane_dies_deskew, check_recoveries)
`URA_TEST_THEN(late_lane_reduced_rate, check_recoveries)
`URA_TEST_THEN(payload_training_reduced_rate, check_recoveries)
`URA_TEST_THEN(config_stuck_bringup, check_recoveries)
`URA_TEST_THEN(config_stuck_recovery, check_recoveries)
`URA_TEST_THEN(config_stuck_deskew, check_recoveries)
