// Read, retry, FEC, register and reset tests, included in tb_top

task automatic test_read_single();
  for (int side = 0; side < SIDES; side++) begin
    queue_read(side, make_read(int'(BURST_INCR), 0, 4, int'($urandom_range(0, 255))));
    drain(DRAIN_TIMEOUT);
  end
endtask

task automatic test_read_burst_lengths();
  for (int length = 0; length < 256; length++) begin
    queue_read(0, make_read(int'(BURST_INCR), length, -1, int'($urandom_range(0, 255))));
  end
  for (int i = 0; i < 32; i++) begin
    queue_read(1, make_read(int'(BURST_INCR), int'($urandom_range(0, 255)), -1, -1));
  end
  drain(DRAIN_TIMEOUT);
endtask

task automatic test_read_burst_types();
  for (int side = 0; side < SIDES; side++) begin
    for (int size = 0; size <= 4; size++) begin
      for (int k = 0; k < 4; k++) begin
        queue_read(side, make_read(int'(BURST_WRAP), (2 << k) - 1, size, -1));
        queue_read(side, make_read(int'(BURST_FIXED), int'($urandom_range(0, 15)), size, -1));
        queue_read(side, make_read(int'(BURST_INCR), int'($urandom_range(0, 63)), size, -1));
      end
      queue_read(side, make_read(int'(BURST_FIXED), 15, size, -1));
      queue_read(side, make_read(int'(BURST_FIXED), 0, size, -1));
    end
  end
  drain(DRAIN_TIMEOUT);
endtask

task automatic test_read_many_ids();
  memory_a.max_delay = 40;
  memory_b.max_delay = 40;
  for (int side = 0; side < SIDES; side++) begin
    for (int i = 0; i < 150; i++) begin
      queue_read(side, make_read(-1, int'($urandom_range(0, 7)), -1, int'($urandom_range(0, 255))
                 ));
    end
    for (int i = 0; i < 150; i++) begin
      queue_read(side, make_read(-1, int'($urandom_range(0, 3)), -1, int'($urandom_range(0, 3))));
    end
  end
  drain(DRAIN_TIMEOUT);
endtask

task automatic test_read_random_backpressure();
  set_backpressure(int'($urandom_range(20, 70)), int'($urandom_range(20, 70)),
                   int'($urandom_range(0, 30)));
  queue_random_reads(0, 400, 31, 16);
  queue_random_reads(1, 400, 31, 16);
  drain(DRAIN_TIMEOUT);
endtask

task automatic test_read_both_directions();
  set_backpressure(10, 10, 5);
  queue_random_reads(0, 600, 63, 64);
  queue_random_reads(1, 600, 63, 64);
  drain(DRAIN_TIMEOUT);
endtask

task automatic test_lane_rates();
  int dividers[4] = '{1, 2, 4, 8};
  for (int i = 0; i < 4; i++) begin
    set_rate(dividers[i]);
    repeat (64) @(posedge clk);
    queue_random_reads(0, 30, 31, 16);
    queue_random_reads(1, 30, 31, 16);
    drain(DRAIN_TIMEOUT);
    $display("lane rate %0d Mb/s passed", 2048 / dividers[i]);
  end
endtask

task automatic test_lane_skew();
  queue_random_reads(0, 60, 31, 16);
  queue_random_reads(1, 60, 31, 16);
  drain(DRAIN_TIMEOUT);
  for (int lane = 0; lane < URA_NUM_PHY_LANES; lane++) begin
    link_down_both();
    channel_ab.clear_skew();
    channel_ba.clear_skew();
    channel_ab.skew[lane] = 3;
    channel_ba.skew[lane] = 3;
    link_up_both(URA_FEC_SSC3);
    queue_random_reads(0, 6, 15, 8);
    queue_random_reads(1, 6, 15, 8);
    drain(DRAIN_TIMEOUT);
  end
endtask

task automatic test_reset_mid_traffic();
  int victim, peer;
  int outstanding_at_reset;
  logic [URA_APB_DATA_BITS-1:0] irq_status;
  longint unsigned slverr_before;
  longint unsigned start;

  set_backpressure(10, 20, 10);
  queue_random_reads(0, 400, 15, 32);
  queue_random_reads(1, 400, 15, 32);
  repeat ($urandom_range(300, 1500)) @(posedge clk);

  // Reset one adapter with its own host and memory
  victim = int'($urandom_range(0, 1));
  peer   = 1 - victim;
  @(negedge clk);
  if (victim == 0) rst_n_a = 1'b0;
  else rst_n_b = 1'b0;
  monitor_ab.stop();
  monitor_ba.stop();
  model.flush_side(victim);
  model.host_link_lost(peer);
  model.make_optional();
  if (peer == 0) host_a.drop_commands();
  else host_b.drop_commands();
  outstanding_at_reset = model.host_outstanding(peer);
  slverr_before = model.slverr_reads[peer];
  $display("reset of side %s with %0d reads outstanding at side %s", side_name(victim),
           outstanding_at_reset, side_name(peer));
  repeat ($urandom_range(5, 40)) @(posedge clk);

  // A read in the first cycle after reset meets a link that is DOWN
  @(negedge clk);
  if (victim == 0) begin
    host_a.link_down = 1;
    host_a.arm_exit_read(make_read(-1, -1, -1, -1));
  end else begin
    host_b.link_down = 1;
    host_b.arm_exit_read(make_read(-1, -1, -1, -1));
  end
  @(negedge clk);
  if (victim == 0) rst_n_a = 1'b1;
  else rst_n_b = 1'b1;

  // The peer completes its outstanding reads with SLVERR once its link is DOWN.
  // We poll its state while it drains, and an OKAY beat seen a few cycles
  // after the poll read DOWN fails the test.
  start = cycle;
  fork
    begin
      while (!all_idle()) begin
        if (cycle - start > longint'(DRAIN_TIMEOUT)) begin
          string state;
          state = $sformatf(
              "after the reset of side %s: reads outstanding at host A %0d, host B %0d",
              side_name(
                  victim
              ),
              model.host_outstanding(
                  0
              ),
              model.host_outstanding(
                  1
              )
          );
          tb_fail({state, link_summary()});
        end
        @(posedge clk);
      end
    end
    begin
      if (peer == 0) firmware_a.wait_state(URA_LINK_DOWN, BRINGUP_TIMEOUT);
      else firmware_b.wait_state(URA_LINK_DOWN, BRINGUP_TIMEOUT);
      model.okay_deadline[peer] = cycle + 2;
    end
  join
  model.okay_deadline[peer] = '1;
  if (peer == 0) firmware_a.apb_read(REG_IRQ_STATUS, irq_status);
  else firmware_b.apb_read(REG_IRQ_STATUS, irq_status);
  if (!irq_status[1]) begin
    tb_fail($sformatf("side %s reads DOWN but IRQ_STATUS.LINK_DOWN is clear", side_name(peer)));
  end
  if (outstanding_at_reset > 0 && model.slverr_reads[peer] == slverr_before) begin
    tb_fail($sformatf(
            "host %s had %0d reads outstanding at the peer reset and saw no SLVERR",
            side_name(
                peer
            ),
            outstanding_at_reset
            ));
  end

  // Back up, with traffic both ways
  model.flush_wire();
  model.flush_manager();
  host_a.link_down = 0;
  host_b.link_down = 0;
  model.host_link_back(peer);
  link_up_both(URA_FEC_SSC3);
  queue_random_reads(0, 150, 15, 32);
  queue_random_reads(1, 150, 15, 32);
  drain(DRAIN_TIMEOUT);
endtask

task automatic test_latency();
  longint unsigned tx_cycles, rx_cycles, arrival;
  int worst_tx, worst_rx;
  worst_tx = 0;
  worst_rx = 0;
  // Random moments first, then requests timed to meet a marker beat
  for (int probe = 0; probe < 16; probe++) begin
    int side;
    int lead;
    side = probe % 2;
    repeat ($urandom_range(100, 700)) @(posedge clk);
    if (probe >= 4) begin
      lead = DEFAULT_MARKER_INTERVAL - 2 - (probe - 4) / 2;
      if (side == 0) wait (monitor_ab.period_beat == lead);
      else wait (monitor_ba.period_beat == lead);
    end
    flit_check[side].probe_armed = 1;
    flit_check[side].probe_hit   = 0;
    if (side == 0) begin
      host_a.ar_probe.arm();
      channel_ab.record_arrival = 1;
      memory_b.ar_probe.arm();
    end else begin
      host_b.ar_probe.arm();
      channel_ba.record_arrival = 1;
      memory_a.ar_probe.arm();
    end
    queue_read(side, make_read(int'(BURST_INCR), 0, 4, int'($urandom_range(0, 255))));
    drain(DRAIN_TIMEOUT);
    if (!flit_check[side].probe_hit) tb_fail("latency probe saw no AR slot on the lanes");
    if (side == 0) begin
      tx_cycles = flit_check[0].probe_cycle - host_a.ar_probe.at;
      arrival = channel_ab.arrival_of(flit_check[0].probe_beat);
      rx_cycles = memory_b.ar_probe.at - arrival;
      host_a.ar_probe.disarm();
      memory_b.ar_probe.disarm();
      channel_ab.record_arrival = 0;
    end else begin
      tx_cycles = flit_check[1].probe_cycle - host_b.ar_probe.at;
      arrival = channel_ba.arrival_of(flit_check[1].probe_beat);
      rx_cycles = memory_a.ar_probe.at - arrival;
      host_b.ar_probe.disarm();
      memory_a.ar_probe.disarm();
      channel_ba.record_arrival = 0;
    end
    flit_check[side].probe_armed = 0;
    $display(
        "latency %s->%s: s_axi_arvalid to PHY %0d cycles (target 6), PHY to m_axi_arvalid %0d cycles (target 8)",
        side_name(side), side_name(1 - side), tx_cycles, rx_cycles);
    $display("METRIC latency_tx_%s%s %0d cycles, target 6", side_name(side), side_name(1 - side),
             tx_cycles);
    $display("METRIC latency_rx_%s%s %0d cycles, target 8", side_name(side), side_name(1 - side),
             rx_cycles);
    if (arrival == 0) tb_fail("latency probe lost the arrival of the AR flit");
    if (int'(tx_cycles) > worst_tx) worst_tx = int'(tx_cycles);
    if (int'(rx_cycles) > worst_rx) worst_rx = int'(rx_cycles);
  end
  if (worst_tx > 6) tb_fail($sformatf("transmit latency %0d cycles, target 6", worst_tx));
  if (worst_rx > 8) tb_fail($sformatf("receive latency %0d cycles, target 8", worst_rx));
endtask

// Firmware of one side
task automatic fw_write(int side, logic [URA_APB_ADDR_BITS-1:0] addr,
                        logic [URA_APB_DATA_BITS-1:0] value);
  if (side == 0) firmware_a.apb_write_ok(addr, value);
  else firmware_b.apb_write_ok(addr, value);
endtask

task automatic fw_read(int side, logic [URA_APB_ADDR_BITS-1:0] addr,
                       output logic [URA_APB_DATA_BITS-1:0] value);
  if (side == 0) firmware_a.apb_read(addr, value);
  else firmware_b.apb_read(addr, value);
endtask

task automatic write_both(logic [URA_APB_ADDR_BITS-1:0] addr,
                          logic [URA_APB_DATA_BITS-1:0] value);
  fork
    firmware_a.apb_write_ok(addr, value);
    firmware_b.apb_write_ok(addr, value);
  join
endtask

task automatic read_counter(int side, int index, output longint unsigned value);
  logic [URA_APB_DATA_BITS-1:0] data;
  fw_read(side, 12'(int'(REG_COUNTERS) + 4 * index), data);
  value = longint'(data);
endtask

task automatic wait_until_sent(int dir, int flits, int timeout);
  longint unsigned start;
  start = cycle;
  while (flit_check[dir].data_flits < longint'(flits)) begin
    if (cycle - start > longint'(timeout)) begin
      tb_fail($sformatf(
              "only %0d DATA flits %s->%s after %0d cycles, %0d wanted",
              flit_check[dir].data_flits,
              side_name(
                  dir
              ),
              side_name(
                  1 - dir
              ),
              timeout,
              flits
              ));
    end
    @(posedge clk);
  end
endtask

function automatic void aim_channel(int dir, int slot, bit [3:0] types, int seq, int skip,
                                    int every, int count, int bytes[$]);
  if (dir == 0) channel_ab.aim(slot, types, seq, skip, every, count, bytes);
  else channel_ba.aim(slot, types, seq, skip, every, count, bytes);
endfunction

function automatic void aims_off();
  channel_ab.aim_off();
  channel_ba.aim_off();
endfunction

// Index of the n-th NAK (from 1) with this E sent by side since entry from, or -1
function automatic int find_nak(int side, int from, int expected, int nth);
  int seen;
  seen = 0;
  for (int i = from; i < flit_check[side].nak_expected.size(); i++) begin
    if (flit_check[side].nak_expected[i] == expected) begin
      seen++;
      if (seen == nth) return i;
    end
  end
  return -1;
endfunction

task automatic wait_nak(int side, int from, int expected, int nth, int timeout, output int index);
  longint unsigned start;
  start = cycle;
  index = find_nak(side, from, expected, nth);
  while (index < 0) begin
    if (cycle - start > longint'(timeout)) begin
      tb_fail($sformatf(
              "side %s sent no NAK number %0d for E %0d within %0d cycles%s",
              side_name(
                  side
              ),
              nth,
              expected,
              timeout,
              link_summary()
              ));
    end
    @(posedge clk);
    index = find_nak(side, from, expected, nth);
  end
endtask

// Uncorrectable damage patterns: three symbols of way 2, and the CRC bytes
// (54 and 57 both fall in way 0)
function automatic void uncorrectable_symbols(output int bytes[$]);
  bytes = '{20, 23, 26};
endfunction

function automatic void uncorrectable_crc(output int bytes[$]);
  bytes = '{54, 55, 56, 57};
endfunction

task automatic test_ber_1e5();
  longint unsigned counters[SIDES][COUNTERS];
  longint unsigned damaged, dropped, corrections, start;
  longint unsigned ways_min[SIDES], ways_max[SIDES], uncorrectable[SIDES];
  real percent;
  errors_expected = 1;
  set_backpressure(5, 5, 4);
  channel_ab.clear_damage();
  channel_ba.clear_damage();
  channel_ab.start_random_errors(1e-5);
  channel_ba.start_random_errors(1e-5);

  // Reads both ways until enough flits were damaged
  start = cycle;
  while (channel_ab.damaged_flits + channel_ba.damaged_flits < BER_DAMAGED_TARGET) begin
    if (host_a.commands.size() < 40) queue_random_reads(0, 80, 63, 64);
    if (host_b.commands.size() < 40) queue_random_reads(1, 80, 63, 64);
    if (cycle - start > 1_500_000) begin
      tb_fail($sformatf(
              "only %0d damaged flits after %0d cycles",
              channel_ab.damaged_flits + channel_ba.damaged_flits,
              cycle - start
              ));
    end
    repeat (64) @(posedge clk);
  end
  host_a.drop_commands();
  host_b.drop_commands();
  drain(DRAIN_TIMEOUT);
  channel_ab.stop_random_errors();
  channel_ba.stop_random_errors();
  repeat (200) @(posedge clk);

  // Side d receives what channel 1-d damaged
  for (int side = 0; side < SIDES; side++) begin
    for (int i = 0; i < COUNTERS; i++) read_counter(side, i, counters[side][i]);
  end
  ways_min[1] = channel_ab.correctable_ways;
  ways_max[1] = channel_ab.single_symbol_ways + channel_ab.multi_symbol_ways;
  uncorrectable[1] = channel_ab.uncorrectable_flits;
  ways_min[0] = channel_ba.correctable_ways;
  ways_max[0] = channel_ba.single_symbol_ways + channel_ba.multi_symbol_ways;
  uncorrectable[0] = channel_ba.uncorrectable_flits;
  damaged = channel_ab.damaged_flits + channel_ba.damaged_flits;
  dropped = 0;
  for (int side = 0; side < SIDES; side++) begin
    corrections = counters[side][CNT_FEC_CORR_WAY0] + counters[side][CNT_FEC_CORR_WAY0+1] +
        counters[side][CNT_FEC_CORR_WAY0+2];
    dropped += counters[side][CNT_CRC_ERR] + counters[side][CNT_FEC_UNCORR];
    $display(
        "side %s received: damaged flits %0d (NULL %0d DATA %0d DATA_CREDIT %0d NAK %0d), correctable %0d, uncorrectable %0d, ways to correct %0d to %0d; counted corrections %0d, CRC_ERR %0d, FEC_UNCORR %0d, NAK_SENT %0d, FIFO_DROPS %0d",
        side_name(side), side == 0 ? channel_ba.damaged_flits : channel_ab.damaged_flits,
        side == 0 ? channel_ba.damaged_by_type[0] : channel_ab.damaged_by_type[0],
        side == 0 ? channel_ba.damaged_by_type[1] : channel_ab.damaged_by_type[1],
        side == 0 ? channel_ba.damaged_by_type[2] : channel_ab.damaged_by_type[2],
        side == 0 ? channel_ba.damaged_by_type[3] : channel_ab.damaged_by_type[3],
        side == 0 ? channel_ba.correctable_flits : channel_ab.correctable_flits,
        uncorrectable[side], ways_min[side], ways_max[side], corrections,
        counters[side][CNT_CRC_ERR], counters[side][CNT_FEC_UNCORR],
        counters[side][CNT_NAK_SENT], counters[side][CNT_FIFO_DROPS]);
    if (corrections < ways_min[side] || corrections > ways_max[side]) begin
      tb_fail($sformatf(
              "side %s counted %0d FEC corrections, the channel damaged %0d to %0d correctable ways",
              side_name(
                  side
              ),
              corrections,
              ways_min[side],
              ways_max[side]
              ));
    end
    if (counters[side][CNT_CRC_ERR] + counters[side][CNT_FEC_UNCORR] < uncorrectable[side]) begin
      tb_fail($sformatf(
              "side %s counted %0d CRC and FEC failures for %0d uncorrectable flits",
              side_name(
                  side
              ),
              counters[side][CNT_CRC_ERR] + counters[side][CNT_FEC_UNCORR],
              uncorrectable[side]
              ));
    end
  end

  // Every flit dropped for an error is NAKed and replayed
  percent = (dropped >= damaged) ? 0.0 : 100.0 * real'(damaged - dropped) / real'(damaged);
  $display("METRIC ber_corrected_without_replay %0.2f target 99", percent);
  $display("METRIC ber_damaged_flits %0d", damaged);
  if (damaged < 1000) tb_fail($sformatf("only %0d damaged flits, 1000 wanted", damaged));
  if (percent < BER_TARGET_PERCENT) begin
    tb_fail($sformatf(
            "%0.2f%% of %0d damaged flits corrected without replay, target 99%%", percent, damaged
            ));
  end
endtask

task automatic test_fec_off_reads();
  logic [URA_APB_DATA_BITS-1:0] status;
  $display("FEC off, CREDIT_INTERVAL %0d", credit_interval_setting);
  for (int side = 0; side < SIDES; side++) begin
    fw_read(side, REG_LINK_STATUS, status);
    if (status[8])
      tb_fail($sformatf(
              "side %s LINK_STATUS.FEC reads 1 after link-up with FEC off", side_name(side)));
  end
  set_backpressure(10, 10, 5);
  queue_random_reads(0, 400, 63, 64);
  queue_random_reads(1, 400, 63, 64);
  drain(DRAIN_TIMEOUT);

  // Through DOWN to FEC on and back
  link_down_both();
  link_up_both(URA_FEC_SSC3);
  queue_random_reads(0, 60, 31, 16);
  queue_random_reads(1, 60, 31, 16);
  drain(DRAIN_TIMEOUT);
  link_down_both();
  link_up_both(URA_FEC_NONE);
  queue_random_reads(0, 150, 63, 64);
  queue_random_reads(1, 150, 63, 64);
  drain(DRAIN_TIMEOUT);
endtask

// Returns the DATA flit A->B that B NAKs while A holds 63 unacknowledged
// flits. Memory A answers slowly, so most A->B flits carry a single R slot
// and the R and AR credits cover a whole window.
task automatic full_window_nak(int wrap_from, int second_offset, output int target,
                               output int window, output int nak_index);
  int bytes[$];
  int from;
  memory_a.r_gap_percent = 75;
  host_a.ar_gap_percent  = 85;
  for (int i = 0; i < 40; i++) queue_read(1, make_read(int'(BURST_INCR), 63, 4, i % 8));
  for (int i = 0; i < 200; i++) queue_read(0, make_read(int'(BURST_INCR), 0, 4, i % 16));
  wait_until_sent(0, 64, 200_000);
  while (!(flit_check[0].next_seq >= wrap_from && flit_check[0].next_seq < wrap_from + 16)) begin
    @(posedge clk);
  end
  target = (flit_check[0].next_seq + 2) % 256;
  from   = flit_check[1].nak_expected.size();

  // Drop the target flit and lose the first NAK for it
  uncorrectable_symbols(bytes);
  aim_channel(0, 0, AIM_DATA, target, 0, 1, 1, bytes);
  if (second_offset > 0)
    aim_channel(0, 1, AIM_DATA, (target + second_offset) % 256, 1, 1, 1, bytes);
  uncorrectable_crc(bytes);
  aim_channel(1, 0, AIM_NAK, target, 0, 1, 1, bytes);
  wait_nak(1, from, target, 2, 20_000, nak_index);
  window = flit_check[1].nak_window[nak_index];
  $display("B NAKs %0d a second time with %0d flits unacknowledged at A", target, window);
endtask

task automatic test_nak_oldest_wrap();
  int target, window, nak_index;
  longint unsigned replays;
  errors_expected = 1;
  write_both(REG_ACK_TIMEOUT, 32'd60000);
  full_window_nak(196, 0, target, window, nak_index);
  if (window != int'(URA_MAX_UNACKED)) begin
    tb_fail($sformatf(
            "NAK for %0d met %0d unacknowledged flits at A, the stimulus wants %0d",
            target,
            window,
            URA_MAX_UNACKED
            ));
  end
  if (target + window <= 256) begin
    tb_fail($sformatf("window %0d from %0d does not wrap past 255", window, target));
  end
  aims_off();
  drain(DRAIN_TIMEOUT);
  if (find_nak(1, 0, target, 2) < 0 || flit_check[0].seq_sends[target] < 2) begin
    tb_fail($sformatf("flit %0d was not replayed after the NAK", target));
  end
  read_counter(0, CNT_REPLAYS, replays);
  if (replays == 0) tb_fail("side A counted no replay");
endtask

task automatic test_corrupt_null_nak();
  int bytes_symbols[$], bytes_crc[$], bytes_data[$];
  errors_expected = 1;
  write_both(REG_NAK_TIMEOUT, 32'd200);
  uncorrectable_symbols(bytes_symbols);
  uncorrectable_crc(bytes_crc);
  bytes_data = '{30, 33};
  set_backpressure(30, 30, 10);
  for (int round = 0; round < 2; round++) begin
    queue_random_reads(0, 200, 31, 32);
    queue_random_reads(1, 200, 31, 32);

    // NULL flits, the NAKs that DATA losses cause, and the NAK repeats
    for (int dir = 0; dir < SIDES; dir++) begin
      if (round == 0) begin
        aim_channel(dir, 0, AIM_NULL, -1, 3, 4, 40, bytes_symbols);
        aim_channel(dir, 1, AIM_NAK, -1, 0, 1, 8, bytes_crc);
      end else begin
        aim_channel(dir, 0, AIM_NULL, -1, 3, 4, 40, bytes_crc);
        aim_channel(dir, 1, AIM_NAK, -1, 0, 1, 8, bytes_symbols);
      end
      aim_channel(dir, 2, AIM_DATA, -1, 20, 40, 12, bytes_data);
    end
    drain(DRAIN_TIMEOUT);
    aims_off();
    repeat (500) @(posedge clk);
  end
  for (int dir = 0; dir < SIDES; dir++) begin
    longint unsigned null_hits, nak_hits;
    null_hits = dir == 0 ? channel_ab.aimed_by_type[URA_FLIT_NULL] :
        channel_ba.aimed_by_type[URA_FLIT_NULL];
    nak_hits = dir == 0 ? channel_ab.aimed_by_type[URA_FLIT_NAK] :
        channel_ba.aimed_by_type[URA_FLIT_NAK];
    $display("direction %s->%s: corrupted %0d NULL and %0d NAK flits", side_name(dir), side_name(
             1 - dir), null_hits, nak_hits);
    if (null_hits < 20 || nak_hits < 2) begin
      tb_fail($sformatf(
              "stimulus corrupted only %0d NULL and %0d NAK flits %s->%s",
              null_hits,
              nak_hits,
              side_name(
                  dir
              ),
              side_name(
                  1 - dir
              )
              ));
    end
  end
endtask

task automatic test_replay_timeout();
  int bytes[$], nak_bytes[$];
  longint unsigned timeouts_before[SIDES], timeouts_after;
  errors_expected = 1;
  write_both(REG_ACK_TIMEOUT, 32'd300);
  uncorrectable_symbols(bytes);
  uncorrectable_crc(nak_bytes);
  for (int side = 0; side < SIDES; side++)
    read_counter(side, CNT_ACK_TIMEOUTS, timeouts_before[side]);
  for (int round = 0; round < 6; round++) begin
    int side, target;
    side = round % 2;
    repeat ($urandom_range(50, 400)) @(posedge clk);
    target = flit_check[side].next_seq;

    // The only DATA flit of the round and every NAK for it are lost
    aim_channel(side, 0, AIM_DATA, target, 0, 1, 1, bytes);
    aim_channel(1 - side, 0, AIM_NAK, target, 0, 1, 1000, nak_bytes);
    queue_read(side, make_read(int'(BURST_INCR), 0, 4, -1));
    drain(DRAIN_TIMEOUT);
    aims_off();
    if (flit_check[side].seq_sends[target] < 2) begin
      tb_fail($sformatf("flit %0d from %s was never replayed", target, side_name(side)));
    end
    read_counter(side, CNT_ACK_TIMEOUTS, timeouts_after);
    if (timeouts_after == timeouts_before[side]) begin
      tb_fail($sformatf("side %s counted no ACK timeout for flit %0d", side_name(side), target));
    end
    timeouts_before[side] = timeouts_after;
  end
endtask

task automatic test_nak_during_replay();
  int target, window, nak_index, second, restart;
  errors_expected = 1;
  write_both(REG_ACK_TIMEOUT, 32'd60000);

  // Lose the replay of the sixth flit of the window as well
  full_window_nak(int'($urandom_range(0, 200)), 5, target, window, nak_index);
  second = (target + 5) % 256;
  wait_nak(1, 0, second, 1, 20_000, nak_index);
  aims_off();
  drain(DRAIN_TIMEOUT);

  // The second NAK restarts the replay before it reaches the end of the window
  restart = -1;
  foreach (flit_check[0].replay_start_seq[i]) begin
    if (flit_check[0].replay_start_seq[i] == second) restart = i;
  end
  if (restart < 0) tb_fail($sformatf("no replay restarted from %0d", second));
  if (flit_check[0].replay_start_prev[restart] < 0) begin
    tb_fail($sformatf("the replay from %0d started after new data, not during a replay", second));
  end
  if (flit_check[0].replay_start_prev[restart] == (target + window - 1) % 256) begin
    tb_fail($sformatf("the replay from %0d started only after the first replay ended", second));
  end
  $display("replay from %0d restarted from %0d after flit %0d, window end %0d", target, second,
           flit_check[0].replay_start_prev[restart], (target + window - 1) % 256);
endtask

task automatic test_ack_wrap_one_way();
  longint unsigned reverse_data, forward_start, start;
  int first, bytes[$];
  errors_expected = 1;

  // Long reads from host B, so only R data flows A->B and only NULL flits return
  for (int i = 0; i < 5; i++) queue_read(1, make_read(int'(BURST_INCR), 255, 4, i));
  start = cycle;
  while (memory_a.ar_count < 5) begin
    if (cycle - start > 10_000) tb_fail("the long reads never reached memory A");
    @(posedge clk);
  end
  repeat (20) @(posedge clk);
  reverse_data  = flit_check[1].data_flits;
  forward_start = flit_check[0].data_flits;
  drain(DRAIN_TIMEOUT);
  if (flit_check[1].data_flits != reverse_data) begin
    tb_fail($sformatf(
            "B sent %0d DATA flits in the one-way phase", flit_check[1].data_flits - reverse_data
            ));
  end
  if (flit_check[0].data_flits - forward_start <= 300) begin
    tb_fail(
        $sformatf(
        "only %0d DATA flits A->B in the one-way phase", flit_check[0].data_flits - forward_start
        ));
  end
  $display("one-way phase: %0d DATA flits A->B, none B->A",
           flit_check[0].data_flits - forward_start);

  // Reverse burst with its oldest flits and their first replays lost
  first = flit_check[1].next_seq;
  uncorrectable_symbols(bytes);
  aim_channel(1, 0, AIM_DATA, first, 0, 1, 2, bytes);
  aim_channel(1, 1, AIM_DATA, (first + 1) % 256, 1, 1, 1, bytes);
  aim_channel(1, 2, AIM_DATA, (first + 2) % 256, 0, 1, 1, bytes);
  for (int i = 0; i < 5; i++) queue_read(0, make_read(int'(BURST_INCR), 255, 4, i));
  queue_random_reads(1, 40, 15, 8);
  drain(DRAIN_TIMEOUT);
  aims_off();
  if (flit_check[1].seq_sends[first] < 3 || flit_check[1].seq_sends[(first+1)%256] < 3) begin
    tb_fail($sformatf("flits %0d and %0d B->A were not replayed twice", first, (first + 1) % 256
            ));
  end
endtask

// One side drops the link while the other keeps its state. A hard reset
// takes the side's host and memory with it.
task automatic drop_one_side(int victim, bit hard_reset);
  int peer;
  longint unsigned start;
  ura_link_state_e victim_state;
  peer = 1 - victim;
  host_a.drop_commands();
  host_b.drop_commands();
  if (!hard_reset) begin
    while (host_a.arvalid || host_b.arvalid) @(posedge clk);
  end
  monitor_ab.stop();
  monitor_ba.stop();
  if (hard_reset) begin
    @(negedge clk);
    if (victim == 0) rst_n_a = 1'b0;
    else rst_n_b = 1'b0;
    model.flush_side(victim);
  end else begin
    model.host_link_lost(victim);
  end
  model.host_link_lost(peer);
  model.make_optional();
  host_a.drop_commands();
  host_b.drop_commands();
  if (hard_reset) begin
    repeat ($urandom_range(5, 40)) @(posedge clk);
    @(negedge clk);
    if (victim == 0) rst_n_a = 1'b1;
    else rst_n_b = 1'b1;
    repeat (4) @(posedge clk);
  end else begin
    // Down and straight back up, with no access between the two writes
    if (victim == 0) begin
      firmware_a.ura_link_down();
      firmware_a.ura_link_up(16, 2'b11, URA_FEC_SSC3);
      firmware_a.link_state(victim_state);
    end else begin
      firmware_b.ura_link_down();
      firmware_b.ura_link_up(16, 2'b11, URA_FEC_SSC3);
      firmware_b.link_state(victim_state);
    end
    $display("side %s reads state %0d after the link-down and link-up requests", side_name(victim
             ), victim_state);
  end

  // The peer must see the markers stop and go DOWN
  start = cycle;
  forever begin
    ura_link_state_e states[SIDES];
    firmware_a.link_state(states[0]);
    firmware_b.link_state(states[1]);
    if (states[peer] == URA_LINK_DOWN) break;
    if (cycle - start > longint'(BRINGUP_TIMEOUT)) begin
      tb_fail($sformatf(
              "side %s stays in state %0d for %0d cycles while side %s is in state %0d",
              side_name(
                  peer
              ),
              states[peer],
              cycle - start,
              side_name(
                  victim
              ),
              states[victim]
              ));
    end
    repeat (64) @(posedge clk);
  end

  // Responses the managers dropped leave wire expectations behind
  start = cycle;
  while (!all_idle()) begin
    if (cycle - start > longint'(DRAIN_TIMEOUT)) begin
      tb_fail({
              $sformatf(
                  "reads outstanding at host A %0d, host B %0d after the link dropped",
                  model.host_outstanding(
                      0
                  ),
                  model.host_outstanding(
                      1
                  )
              ),
              link_summary()
              });
    end
    @(posedge clk);
  end
  model.flush_wire();
  model.flush_manager();
  model.host_link_back(0);
  model.host_link_back(1);
  aims_off();
  if (hard_reset) begin
    link_up_both(URA_FEC_SSC3);
  end else begin
    if (peer == 0) firmware_a.ura_link_up(16, 2'b11, URA_FEC_SSC3);
    else firmware_b.ura_link_up(16, 2'b11, URA_FEC_SSC3);
    wait_active(URA_FEC_SSC3);
  end
endtask

// The first DATA flit after a fresh start is new data numbered 0
task automatic check_fresh_traffic(string label);
  queue_random_reads(0, 40, 15, 16);
  queue_random_reads(1, 40, 15, 16);
  drain(DRAIN_TIMEOUT);
  for (int d = 0; d < SIDES; d++) begin
    if (flit_check[d].first_data_seq != 0) begin
      tb_fail($sformatf(
              "%s: first DATA flit %s->%s after link-up has sequence number %0d",
              label,
              side_name(
                  d
              ),
              side_name(
                  1 - d
              ),
              flit_check[d].first_data_seq
              ));
    end
  end
endtask

task automatic test_fresh_start_reset();
  int bytes[$], nak_bytes[$], victim;
  longint unsigned start, memory_ars;
  errors_expected = 1;
  uncorrectable_symbols(bytes);
  uncorrectable_crc(nak_bytes);

  // A's DATA 0 reached B, then A is reset alone
  memory_b.max_delay = 300;
  queue_read(0, make_read(int'(BURST_INCR), 3, 4, -1));
  start = cycle;
  while (memory_b.ar_count == 0) begin
    if (cycle - start > 10_000) tb_fail("the first read never reached memory B");
    @(posedge clk);
  end
  drop_one_side(0, 1);
  memory_b.max_delay = 0;
  check_fresh_traffic("reset of A after B took DATA 0");

  // A's DATA 0 and every NAK for it are lost, A replays it, then B is reset alone
  link_down_both();
  link_up_both(URA_FEC_SSC3);
  memory_ars = memory_b.ar_count;
  write_both(REG_ACK_TIMEOUT, 32'd150);
  aim_channel(0, 0, AIM_DATA, 0, 0, 1, 1000, bytes);
  aim_channel(1, 0, AIM_NAK, 0, 0, 1, 1000, nak_bytes);
  queue_read(0, make_read(int'(BURST_INCR), 3, 4, -1));
  start = cycle;
  while (flit_check[0].seq_sends[0] < 3) begin
    if (cycle - start > 10_000) tb_fail("A did not replay its lost DATA 0");
    @(posedge clk);
  end
  drop_one_side(1, 1);
  write_both(REG_ACK_TIMEOUT, 32'd4096);
  if (memory_b.ar_count != memory_ars) tb_fail("memory B took the AR of the lost flit");
  check_fresh_traffic("reset of B while A replayed DATA 0");

  // Reset in mid-traffic
  victim = int'($urandom_range(0, 1));
  queue_random_reads(0, 200, 15, 32);
  queue_random_reads(1, 200, 15, 32);
  repeat ($urandom_range(300, 1200)) @(posedge clk);
  $display("reset of side %s alone in mid-traffic", side_name(victim));
  drop_one_side(victim, 1);
  check_fresh_traffic("reset in mid-traffic");

  // Link down and straight back up on one side in mid-traffic
  victim = int'($urandom_range(0, 1));
  set_backpressure(10, 20, 10);
  queue_random_reads(0, 200, 15, 32);
  queue_random_reads(1, 200, 15, 32);
  repeat ($urandom_range(300, 1200)) @(posedge clk);
  $display("link down and up on side %s alone", side_name(victim));
  drop_one_side(victim, 0);
  set_backpressure(0, 0, 0);
  check_fresh_traffic("link down and up on one side");
endtask

task automatic test_marker_lookalike();
  logic [URA_APB_DATA_BITS-1:0] value;
  int rounds;
  int rate_dividers[3] = '{1, 4, 2};
  lookalike_data = 1;
  rounds = 0;
  while (!(monitor_ab.lookalikes_everywhere(
      URA_PAYLOAD_FEC_BYTES
  ) && monitor_ba.lookalikes_everywhere(
      URA_PAYLOAD_FEC_BYTES
  ))) begin
    if (rounds == 40) tb_fail("lane protocol words did not reach every lane in 40 rounds");

    // At full rate each flit carries about one R slot, always at the same
    // offsets, so slower lanes are needed to pack slots at every offset
    set_rate(rate_dividers[rounds%3]);
    repeat (64) @(posedge clk);
    for (int side = 0; side < SIDES; side++) begin
      for (int i = 0; i < 60; i++) begin
        ura_addr_rec_t rec;
        rec = make_read(int'(BURST_INCR), int'($urandom_range(0, 31)), 4, -1);
        rec.addr[63:32] = LOOKALIKE_PAGE;
        queue_read(side, rec);
      end
    end
    drain(DRAIN_TIMEOUT);
    rounds++;
  end
  for (int k = 0; k < LOOKALIKE_KINDS; k++) begin
    string text;
    text = "";
    for (int l = 0; l < URA_NUM_LANES; l++) begin
      text = {
        text, $sformatf(" %0d/%0d", monitor_ab.lookalikes[k][l], monitor_ba.lookalikes[k][l])
      };
    end
    $display("lookalike kind %0d by lane, A->B/B->A:%s", k, text);
  end
  $display("lookalike coverage complete after %0d rounds", rounds);

  // Still ACTIVE, never left it, no marker errors
  for (int side = 0; side < SIDES; side++) begin
    fw_read(side, REG_LINK_STATUS, value);
    if (value[2:0] != 3'(URA_LINK_ACTIVE)) begin
      tb_fail($sformatf(
              "side %s is in state %0d after the lookalike reads", side_name(side), value[2:0]));
    end
    fw_read(side, REG_IRQ_STATUS, value);
    if (value[1] || value[3]) begin
      tb_fail($sformatf(
              "side %s IRQ_STATUS %02x shows a link drop or recovery", side_name(side), value));
    end
    for (int l = 0; l < URA_NUM_PHY_LANES; l++) begin
      fw_read(side, 12'(12'h0C8 + 4 * l), value);
      if (value != 0) begin
        tb_fail($sformatf("side %s LANE_MARKER_ERR[%0d] is %0d", side_name(side), l, value));
      end
    end
  end
endtask

// Registers, counters and ports in reset ---------------------------------------

localparam logic [11:0] CSR_LANE_CORR = 12'h080;
localparam logic [11:0] CSR_LANE_MARKER_ERR = 12'h0C8;
localparam logic [11:0] CSR_DROPS = 12'h110;
localparam int CSR_DROP_COUNTERS = 4;
localparam int CSR_STRM_IN_DROPS = 0;
localparam int CSR_STRM_OUT_DROPS = 1;
localparam int CSR_STRM_TRUNC = 2;
localparam int CSR_MSG_DROPS = 3;
localparam int CSR_RW_REGS = 9;
localparam int CSR_PRS_ENTRIES = 32;
localparam int CSR_PRS_WORDS = 9;
localparam logic [31:0] CSR_PRS_CTRL_MASK = 32'h1FF7_3F1F;
localparam logic [31:0] CSR_PRS_FIELD_MASK = 32'h803F_01FF;
localparam int CSR_LEN_BASE_MAX = 58;
localparam int CSR_SEQ_GAPS = 11;
localparam int CSR_DUP_DROPS = 12;
localparam int CSR_PROTOCOL_ERRORS = 14;
localparam logic [31:0] IRQ_BIT_PROTOCOL_ERROR = 32'h01;
localparam logic [31:0] IRQ_BIT_LINK_DOWN = 32'h02;
localparam logic [31:0] IRQ_BIT_LINK_UP = 32'h04;
localparam logic [31:0] IRQ_BIT_TRAIN_TIMEOUT = 32'h10;
localparam logic [31:0] IRQ_ALL_BITS = 32'h1F;
localparam logic [31:0] CSR_STATE_TRAIN = 32'd1;

// Read-write registers: offset, writable bits and reset value
function automatic void csr_rw_reg(int index, output logic [11:0] addr, output logic [31:0] mask,
                                   output logic [31:0] reset_value);
  case (index)
    0: begin
      addr = REG_LINK_CTRL;
      mask = 32'h0000_013C;
      reset_value = 32'h0000_0130;
    end
    1: begin
      addr = REG_IRQ_ENABLE;
      mask = 32'h0000_001F;
      reset_value = 32'h0;
    end
    2: begin
      addr = REG_VC_WEIGHT;
      mask = 32'h0000_FFFF;
      reset_value = 32'h0000_1111;
    end
    3: begin
      addr = REG_ACK_TIMEOUT;
      mask = 32'h0000_FFFF;
      reset_value = 32'd4096;
    end
    4: begin
      addr = REG_NAK_TIMEOUT;
      mask = 32'h0000_FFFF;
      reset_value = 32'd1024;
    end
    5: begin
      addr = REG_MARKER_INTERVAL;
      mask = 32'h0000_03FC;
      reset_value = 32'd256;
    end
    6: begin
      addr = REG_CREDIT_INTERVAL;
      mask = 32'h0000_001F;
      reset_value = 32'd16;
    end
    7: begin
      addr = REG_MARKER_ERR_LIMIT;
      mask = 32'h0000_00FF;
      reset_value = 32'd32;
    end
    default: begin
      addr = REG_TRAIN_TIMEOUT;
      mask = 32'h00FF_FFFF;
      reset_value = 32'h0010_0000;
    end
  endcase
endfunction

function automatic logic [11:0] csr_prs_addr(int entry, int word);
  return 12'(int'(REG_PRS_CTRL) + int'(REG_PRS_STRIDE) * entry + 4 * word);
endfunction

task automatic csr_bus(int side, logic [11:0] addr, bit write, logic [31:0] wdata,
                       output logic [31:0] rdata, output bit slverr);
  if (side == 0) firmware_a.apb_access(addr, write, wdata, rdata, slverr);
  else firmware_b.apb_access(addr, write, wdata, rdata, slverr);
endtask

task automatic csr_read(int side, logic [11:0] addr, output logic [31:0] value);
  bit slverr;
  csr_bus(side, addr, 1'b0, '0, value, slverr);
  if (slverr) tb_fail($sformatf("side %s: PSLVERR reading %03x", side_name(side), addr));
endtask

// A read that must return the expected bits under mask
task automatic csr_expect(int side, logic [11:0] addr, logic [31:0] mask, logic [31:0] expected,
                          string what);
  logic [31:0] value;
  csr_read(side, addr, value);
  if ((value & mask) !== (expected & mask)) begin
    tb_fail($sformatf(
            "side %s: %s at %03x reads %08x, expected %08x under mask %08x",
            side_name(
                side
            ),
            what,
            addr,
            value,
            expected & mask,
            mask
            ));
  end
endtask

task automatic csr_write(int side, logic [11:0] addr, logic [31:0] value, bit error_expected,
                         string what);
  logic [31:0] unused;
  bit slverr;
  csr_bus(side, addr, 1'b1, value, unused, slverr);
  if (slverr != error_expected) begin
    tb_fail($sformatf(
            "side %s: writing %08x to %s at %03x gave PSLVERR %0d, expected %0d",
            side_name(
                side
            ),
            value,
            what,
            addr,
            slverr,
            error_expected
            ));
  end
endtask

function automatic logic side_irq(int side);
  return (side == 0) ? irq_a : irq_b;
endfunction

task automatic csr_expect_irq(int side, logic [31:0] status, logic [31:0] enable, string label);
  logic expected;
  expected = |(status & enable & IRQ_ALL_BITS);
  repeat (2) @(posedge clk);
  if (side_irq(side) !== expected) begin
    tb_fail($sformatf(
            "side %s %s: irq is %b with IRQ_STATUS %02x and IRQ_ENABLE %02x",
            side_name(
                side
            ),
            label,
            side_irq(
                side
            ),
            status,
            enable
            ));
  end
endtask

// Every register of the map against its value after reset, link DOWN
task automatic csr_check_reset_values(int side);
  logic [11:0] addr;
  logic [31:0] mask, reset_value;
  csr_expect(side, REG_ID, '1, ID_VALUE, "ID");
  for (int r = 0; r < CSR_RW_REGS; r++) begin
    csr_rw_reg(r, addr, mask, reset_value);
    csr_expect(side, addr, '1, reset_value, "read-write register after reset");
  end
  csr_expect(side, REG_LINK_STATUS, 32'hFFFF_FC0F, 32'h0, "LINK_STATUS state and reserved bits");
  csr_expect(side, REG_LANE_GOOD, 32'hFFFC_0000, 32'h0, "LANE_GOOD reserved bits");
  csr_expect(side, REG_LANE_LOCKED, 32'hFFFC_0000, 32'h0, "LANE_LOCKED reserved bits");
  csr_expect(side, REG_IRQ_STATUS, '1, 32'h0, "IRQ_STATUS");
  for (int i = 0; i < int'(COUNTERS); i++) begin
    csr_expect(side, 12'(int'(REG_COUNTERS) + 4 * i), '1, 32'h0, counter_name(i));
  end
  for (int l = 0; l < URA_NUM_PHY_LANES; l++) begin
    csr_expect(side, 12'(int'(CSR_LANE_CORR) + 4 * l), '1, 32'h0, "LANE_CORR");
    csr_expect(side, 12'(int'(CSR_LANE_MARKER_ERR) + 4 * l), '1, 32'h0, "LANE_MARKER_ERR");
  end
  for (int i = 0; i < CSR_DROP_COUNTERS; i++) begin
    csr_expect(side, 12'(int'(CSR_DROPS) + 4 * i), '1, 32'h0, "drop counter");
  end
  for (int e = 0; e < CSR_PRS_ENTRIES; e++) begin
    for (int w = 0; w < CSR_PRS_WORDS; w++) begin
      csr_expect(side, csr_prs_addr(e, w), '1, 32'h0, "parser table word");
    end
  end
  csr_expect_irq(side, 32'h0, 32'h0, "after reset");
endtask

// Gaps in the map, parser entry words past field 7 among them
task automatic csr_check_unmapped(int side);
  logic [11:0] holes[$];
  logic [31:0] value;
  bit slverr;
  holes = '{12'h038, 12'h03C, 12'h120, 12'h7FC};
  holes.push_back(12'(12'h124 + 4 * $urandom_range(0, (12'h7F8 - 12'h124) / 4)));
  for (int k = 0; k < 4; k++) begin
    holes.push_back(csr_prs_addr(int'($urandom_range(0, CSR_PRS_ENTRIES - 1)),
                                 CSR_PRS_WORDS + int'($urandom_range(0, 6))));
  end
  foreach (holes[k]) begin
    csr_bus(side, holes[k], 1'b0, '0, value, slverr);
    if (!slverr) begin
      tb_fail($sformatf("side %s: read of unmapped %03x without PSLVERR", side_name(side),
                        holes[k]));
    end
    csr_write(side, holes[k], $urandom, 1'b1, "unmapped address");
  end
endtask

// A write to a read-only register completes without PSLVERR and changes nothing
task automatic csr_check_read_only(int side);
  logic [11:0] read_only[4];
  logic [31:0] previous;
  read_only = '{REG_ID, REG_LINK_STATUS, REG_LANE_GOOD, REG_LANE_LOCKED};
  foreach (read_only[k]) begin
    csr_read(side, read_only[k], previous);
    csr_write(side, read_only[k], $urandom, 1'b0, "read-only register");
    csr_expect(side, read_only[k], '1, previous, "read-only register after a write");
  end
endtask

// Parser table writes while the link is not DOWN get PSLVERR and change nothing
task automatic csr_check_table_locked(int side, int writes);
  logic [31:0] value, previous;
  for (int k = 0; k < writes; k++) begin
    int entry, word;
    entry = (k == 0) ? int'(URA_SLOT_R) : int'($urandom_range(0, CSR_PRS_ENTRIES - 1));
    word  = (k < 2) ? k : int'($urandom_range(0, CSR_PRS_WORDS - 1));
    csr_read(side, csr_prs_addr(entry, word), previous);
    value = $urandom;
    if (word == 0) value[13:8] = 6'($urandom_range(1, CSR_LEN_BASE_MAX));
    csr_write(side, csr_prs_addr(entry, word), value, 1'b1, "parser table while the link is not DOWN");
    csr_expect(side, csr_prs_addr(entry, word), '1, previous, "parser table after a refused write");
  end
endtask

// Writable fields with random values, read-only registers and counters under writes
task automatic csr_check_read_write(int side);
  logic [11:0] addr;
  logic [31:0] mask, reset_value, value;
  for (int round = 0; round < 4; round++) begin
    for (int r = 0; r < CSR_RW_REGS; r++) begin
      csr_rw_reg(r, addr, mask, reset_value);
      value = $urandom;
      // No link-up request while we test the fields, and only the widths defined
      if (addr == REG_LINK_CTRL) begin
        value[0] = 1'b0;
        value[3:2] = 2'($urandom_range(0, 2));
      end
      if (addr == REG_MARKER_INTERVAL && value[9:2] == '0) value[9:2] = 8'($urandom_range(1, 255));
      csr_write(side, addr, value, 1'b0, "read-write register");
      csr_expect(side, addr, '1, value & mask, "read-write register after a write");
      if (addr == REG_IRQ_ENABLE) csr_expect_irq(side, 32'h0, value, "no status bits set");
    end
  end
  for (int r = 0; r < CSR_RW_REGS; r++) begin
    csr_rw_reg(r, addr, mask, reset_value);
    csr_write(side, addr, reset_value, 1'b0, "read-write register");
  end

  csr_check_read_only(side);
  for (int i = 0; i < int'(COUNTERS); i++) begin
    csr_write(side, 12'(int'(REG_COUNTERS) + 4 * i), $urandom, 1'b0, counter_name(i));
    csr_expect(side, 12'(int'(REG_COUNTERS) + 4 * i), '1, 32'h0, counter_name(i));
  end
  for (int l = 0; l < URA_NUM_PHY_LANES; l++) begin
    csr_write(side, 12'(int'(CSR_LANE_CORR) + 4 * l), $urandom, 1'b0, "LANE_CORR");
    csr_write(side, 12'(int'(CSR_LANE_MARKER_ERR) + 4 * l), $urandom, 1'b0, "LANE_MARKER_ERR");
  end
endtask

// Every parser table word, with LEN_BASE over 58 refused
task automatic csr_check_table(int side);
  logic [31:0] shadow[CSR_PRS_ENTRIES][CSR_PRS_WORDS];
  logic [31:0] value;
  bit refused;
  for (int e = 0; e < CSR_PRS_ENTRIES; e++) begin
    value = $urandom;
    case (e % 4)
      0: value[13:8] = 6'(CSR_LEN_BASE_MAX + 1 + int'($urandom_range(0, 4)));
      1: value[13:8] = 6'(CSR_LEN_BASE_MAX);
      default: ;
    endcase
    refused = int'(value[13:8]) > CSR_LEN_BASE_MAX || (value[0] && value[3:1] == 3'd7);
    csr_write(side, csr_prs_addr(e, 0), value, refused, "PRS_CTRL");
    shadow[e][0] = refused ? 32'h0 : (value & CSR_PRS_CTRL_MASK);
    for (int w = 1; w < CSR_PRS_WORDS; w++) begin
      value = $urandom;
      csr_write(side, csr_prs_addr(e, w), value, 1'b0, "PRS_FIELD");
      shadow[e][w] = value & CSR_PRS_FIELD_MASK;
    end
  end
  for (int e = 0; e < CSR_PRS_ENTRIES; e++) begin
    for (int w = 0; w < CSR_PRS_WORDS; w++) begin
      csr_expect(side, csr_prs_addr(e, w), '1, shadow[e][w], "parser table word");
    end
  end

  // A refused write over a valid entry leaves it as it was
  value = 32'h0000_3F01;
  csr_write(side, csr_prs_addr(1, 0), value, 1'b1, "PRS_CTRL with LEN_BASE 63");
  csr_expect(side, csr_prs_addr(1, 0), '1, shadow[1][0], "PRS_CTRL after a refused write");
  for (int e = 0; e < CSR_PRS_ENTRIES; e++) begin
    for (int w = 0; w < CSR_PRS_WORDS; w++) begin
      csr_write(side, csr_prs_addr(e, w), 32'h0, 1'b0, "parser table word");
    end
  end
endtask

// A marker interval below four beats and a valid parser entry of channel 7
// are refused and change nothing
task automatic csr_check_refused(int side);
  logic [31:0] previous;
  csr_read(side, REG_MARKER_INTERVAL, previous);
  for (int value = 0; value < 4; value++) begin
    csr_write(side, REG_MARKER_INTERVAL, 32'(value) | ($urandom & 32'hFFFF_FC00), 1'b1,
              "MARKER_INTERVAL below 4");
  end
  csr_expect(side, REG_MARKER_INTERVAL, '1, previous, "MARKER_INTERVAL after refused writes");
  csr_read(side, csr_prs_addr(2, 0), previous);
  csr_write(side, csr_prs_addr(2, 0), 32'h0000_140F, 1'b1, "PRS_CTRL of channel 7");
  csr_expect(side, csr_prs_addr(2, 0), '1, previous, "PRS_CTRL after a refused write");
  csr_write(side, csr_prs_addr(2, 0), 32'h0000_140E, 1'b0, "PRS_CTRL of channel 7, not valid");
  csr_write(side, csr_prs_addr(2, 0), previous, 1'b0, "PRS_CTRL");
endtask

// Write-one-to-clear of IRQ_STATUS from a known set of bits, with irq following
task automatic csr_check_w1c(int side, logic [31:0] status);
  logic [31:0] enable, clear;
  csr_expect(side, REG_IRQ_STATUS, '1, status, "IRQ_STATUS before the clears");
  for (int round = 0; round < 8 && status != 0; round++) begin
    enable = $urandom & IRQ_ALL_BITS;
    if (round == 0) enable = status;
    csr_write(side, REG_IRQ_ENABLE, enable, 1'b0, "IRQ_ENABLE");
    csr_expect_irq(side, status, enable, "before a clear");
    clear = (round == 0) ? 32'h0 : ($urandom & IRQ_ALL_BITS);
    csr_write(side, REG_IRQ_STATUS, clear | ($urandom & 32'hFFFF_FFE0), 1'b0, "IRQ_STATUS");
    status &= ~clear;
    csr_expect(side, REG_IRQ_STATUS, '1, status, "IRQ_STATUS after a write-one-to-clear");
    csr_expect_irq(side, status, enable, "after a clear");
  end
  csr_write(side, REG_IRQ_STATUS, IRQ_ALL_BITS, 1'b0, "IRQ_STATUS");
  csr_expect(side, REG_IRQ_STATUS, '1, 32'h0, "IRQ_STATUS after clearing every bit");
  csr_expect_irq(side, 32'h0, enable, "after clearing every bit");
  csr_write(side, REG_IRQ_ENABLE, 32'h0, 1'b0, "IRQ_ENABLE");
endtask

task automatic test_csr_access();
  logic [31:0] value, previous;
  longint unsigned start;

  // Link DOWN after reset
  for (int side = 0; side < SIDES; side++) begin
    csr_check_reset_values(side);
    csr_check_unmapped(side);
    csr_check_read_write(side);
    csr_check_table(side);
    csr_check_refused(side);
    csr_check_reset_values(side);
  end

  // Link up: status, read-only writes ignored, unmapped addresses and the table refused
  link_up_both(URA_FEC_SSC3);
  for (int side = 0; side < SIDES; side++) begin
    csr_expect(side, REG_LINK_STATUS, '1, 32'h0000_0104, "LINK_STATUS at 16 lanes with FEC");
    csr_write(side, REG_LINK_STATUS, 32'h0000_0000, 1'b0, "LINK_STATUS while the link is up");
    csr_write(side, REG_ID, $urandom, 1'b0, "ID while the link is up");
    csr_expect(side, REG_LINK_STATUS, '1, 32'h0000_0104, "LINK_STATUS after a write");
    csr_expect(side, REG_ID, '1, ID_VALUE, "ID after a write");
    csr_check_unmapped(side);
    csr_expect(side, REG_LANE_GOOD, 32'hFFFC_FFFF, 32'h0000_FFFF, "LANE_GOOD");
    csr_expect(side, REG_LANE_LOCKED, 32'hFFFC_FFFF, 32'h0000_FFFF, "LANE_LOCKED");
    csr_expect(side, REG_IRQ_STATUS, '1, IRQ_BIT_LINK_UP, "IRQ_STATUS after link-up");
    csr_check_table_locked(side, 4);
    csr_check_read_only(side);
    csr_check_unmapped(side);
  end
  queue_random_reads(0, 30, 15, 16);
  queue_random_reads(1, 30, 15, 16);
  drain(DRAIN_TIMEOUT);

  // Link DOWN: both status bits, clears, counters cleared by any write
  link_down_both();
  for (int side = 0; side < SIDES; side++) begin
    csr_check_w1c(side, IRQ_BIT_LINK_UP | IRQ_BIT_LINK_DOWN);
    csr_read(side, REG_COUNTERS, value);
    if (value == 0) tb_fail($sformatf("side %s counted no flit sent", side_name(side)));
    for (int i = 0; i < int'(COUNTERS); i++) begin
      csr_write(side, 12'(int'(REG_COUNTERS) + 4 * i), $urandom, 1'b0, counter_name(i));
      csr_expect(side, 12'(int'(REG_COUNTERS) + 4 * i), '1, 32'h0, counter_name(i));
    end
  end

  // Training timeout of one side whose peer stays DOWN
  for (int side = 0; side < SIDES; side++) begin
    csr_write(side, REG_TRAIN_TIMEOUT, 32'd3000, 1'b0, "TRAIN_TIMEOUT");
    if (side == 0) firmware_a.ura_link_up(16, 2'b11, URA_FEC_SSC3);
    else firmware_b.ura_link_up(16, 2'b11, URA_FEC_SSC3);
    start = cycle;

    // Its peer stays DOWN, so the side trains until the timeout
    csr_expect(side, REG_LINK_STATUS, 32'h7, CSR_STATE_TRAIN, "LINK_STATUS.STATE while training alone");
    csr_check_table_locked(side, 3);
    csr_expect(side, REG_LINK_STATUS, 32'h7, CSR_STATE_TRAIN, "LINK_STATUS.STATE while training alone");
    do begin
      repeat (64) @(posedge clk);
      csr_read(side, REG_IRQ_STATUS, value);
      if (cycle - start > 40_000) begin
        tb_fail($sformatf("side %s: no TRAIN_TIMEOUT status 40000 cycles after link-up alone",
                          side_name(side)));
      end
    end while (value == 0);
    if (side == 0) firmware_a.wait_state(URA_LINK_DOWN, 1000);
    else firmware_b.wait_state(URA_LINK_DOWN, 1000);
    $display("side %s: training timeout after about %0d cycles", side_name(side), cycle - start);
    csr_check_w1c(side, IRQ_BIT_TRAIN_TIMEOUT);
    csr_write(side, REG_TRAIN_TIMEOUT, 32'h0010_0000, 1'b0, "TRAIN_TIMEOUT");
  end

  // The link still comes up and carries traffic
  link_up_both(URA_FEC_SSC3);
  queue_random_reads(0, 30, 15, 16);
  queue_random_reads(1, 30, 15, 16);
  drain(DRAIN_TIMEOUT);
endtask

// Counters and interrupts -------------------------------------------------------

function automatic logic [11:0] csr_counter_addr(int index);
  return 12'(int'(REG_COUNTERS) + 4 * index);
endfunction

function automatic logic [11:0] csr_drop_addr(int index);
  return 12'(int'(CSR_DROPS) + 4 * index);
endfunction

function automatic string csr_drop_name(int index);
  case (index)
    CSR_STRM_IN_DROPS: return "STRM_IN_DROPS";
    CSR_STRM_OUT_DROPS: return "STRM_OUT_DROPS";
    CSR_STRM_TRUNC: return "STRM_TRUNC";
    default: return "MSG_DROPS";
  endcase
endfunction

task automatic csr_clear_counters();
  for (int side = 0; side < SIDES; side++) begin
    for (int i = 0; i < int'(COUNTERS); i++) csr_write(side, csr_counter_addr(i), 32'h0, 1'b0, "counter");
    for (int l = 0; l < URA_NUM_PHY_LANES; l++) begin
      csr_write(side, 12'(int'(CSR_LANE_CORR) + 4 * l), 32'h0, 1'b0, "LANE_CORR");
    end
    for (int i = 0; i < CSR_DROP_COUNTERS; i++) csr_write(side, csr_drop_addr(i), 32'h0, 1'b0, "drop counter");
  end
endtask

task automatic csr_expect_counter(int side, int index, longint unsigned expected);
  csr_expect(side, csr_counter_addr(index), '1, 32'(expected), counter_name(index));
endtask

task automatic csr_expect_drops(int side, longint unsigned strm_in, longint unsigned strm_out,
                                longint unsigned trunc, longint unsigned msgs);
  longint unsigned expected[CSR_DROP_COUNTERS];
  expected = '{strm_in, strm_out, trunc, msgs};
  for (int i = 0; i < CSR_DROP_COUNTERS; i++) begin
    csr_expect(side, csr_drop_addr(i), '1, 32'(expected[i]), csr_drop_name(i));
  end
endtask

function automatic longint unsigned channel_aimed(int dir);
  return (dir == 0) ? channel_ab.aimed_flits : channel_ba.aimed_flits;
endfunction

// Single-symbol errors on any flit type of one direction, each byte in its own way
task automatic count_corrections(int dir, int flits, int bytes[$]);
  int rx;
  int way_hit[URA_FEC_WAYS];
  bit word_hit[URA_NUM_LANES];
  longint unsigned start;
  rx = 1 - dir;
  csr_clear_counters();
  if (dir == 0) channel_ab.clear_damage();
  else channel_ba.clear_damage();
  aim_channel(dir, 0, 4'b1111, -1, 0, 3, flits, bytes);
  start = cycle;
  while (channel_aimed(dir) < longint'(flits)) begin
    if (cycle - start > 100_000) begin
      tb_fail($sformatf("only %0d of %0d flits damaged %s->%s", channel_aimed(dir), flits,
                        side_name(dir), side_name(rx)));
    end
    @(posedge clk);
  end
  aims_off();
  repeat (200) @(posedge clk);

  // At 16 lanes with no repair flit word j travels on physical lane j
  foreach (way_hit[w]) way_hit[w] = 0;
  foreach (word_hit[l]) word_hit[l] = 0;
  foreach (bytes[i]) begin
    way_hit[bytes[i]%URA_FEC_WAYS]++;
    word_hit[bytes[i]/4] = 1;
  end
  for (int w = 0; w < URA_FEC_WAYS; w++) begin
    if (way_hit[w] > 1) tb_fail("correction stimulus puts two bytes in one way");
    csr_expect_counter(rx, CNT_FEC_CORR_WAY0 + w, (way_hit[w] != 0) ? longint'(flits) : 0);
    csr_expect_counter(dir, CNT_FEC_CORR_WAY0 + w, 0);
  end
  for (int l = 0; l < URA_NUM_PHY_LANES; l++) begin
    csr_expect(rx, 12'(int'(CSR_LANE_CORR) + 4 * l), '1,
               (l < URA_NUM_LANES && word_hit[l % URA_NUM_LANES]) ? 32'(flits) : 32'h0,
               $sformatf("LANE_CORR[%0d]", l));
    csr_expect(dir, 12'(int'(CSR_LANE_CORR) + 4 * l), '1, 32'h0, $sformatf("LANE_CORR[%0d]", l));
  end
  for (int side = 0; side < SIDES; side++) begin
    csr_expect_counter(side, CNT_FEC_UNCORR, 0);
    csr_expect_counter(side, CNT_CRC_ERR, 0);
    csr_expect_counter(side, CNT_NAK_SENT, 0);
    csr_expect_counter(side, CNT_REPLAYS, 0);
  end
  $display("%s->%s: %0d flits with bytes %p corrected and counted", side_name(dir), side_name(rx),
           flits, bytes);
endtask

// One DATA flit lost at a time, each replayed before the next. A damaged flit
// counts in FEC_UNCORR when the decoder gives up and in CRC_ERR otherwise.
task automatic count_lost_data(int dir, int flits, int bytes[$], bit fec_detects,
                               int corrected_way = -1);
  int rx;
  rx = 1 - dir;
  csr_clear_counters();
  for (int k = 0; k < flits; k++) begin
    aim_channel(dir, 0, AIM_DATA, -1, 0, 1, 1, bytes);
    queue_read(dir, make_read(int'(BURST_INCR), 0, 4, -1));
    drain(DRAIN_TIMEOUT);
    aims_off();
  end
  // A flit the decoder flags counts in FEC_UNCORR alone, and one whose decode
  // passed (or FEC off) and whose CRC failed in CRC_ERR alone
  if (fec_detects) begin
    csr_expect_counter(rx, CNT_FEC_UNCORR, longint'(flits));
    csr_expect_counter(rx, CNT_CRC_ERR, 0);
  end else begin
    csr_expect_counter(rx, CNT_CRC_ERR, longint'(flits));
    csr_expect_counter(rx, CNT_FEC_UNCORR, 0);
  end
  for (int w = 0; w < URA_FEC_WAYS; w++) begin
    csr_expect_counter(rx, CNT_FEC_CORR_WAY0 + w, (w == corrected_way) ? longint'(flits) : 0);
  end
  $display("side %s: %0d lost flits counted in %s only", side_name(rx), flits,
           fec_detects ? "FEC_UNCORR" : "CRC_ERR");
  csr_expect_counter(rx, CNT_NAK_SENT, longint'(flits));
  csr_expect_counter(rx, CSR_SEQ_GAPS, 0);
  csr_expect_counter(rx, CSR_DUP_DROPS, 0);
  csr_expect_counter(dir, CNT_NAK_RCVD, longint'(flits));
  csr_expect_counter(dir, CNT_REPLAYS, longint'(flits));
  csr_expect_counter(dir, CNT_ACK_TIMEOUTS, 0);
  for (int i = CNT_CRC_ERR; i <= CNT_NAK_SENT; i++) csr_expect_counter(dir, i, 0);
  csr_expect_counter(rx, CNT_NAK_RCVD, 0);
  csr_expect_counter(rx, CNT_REPLAYS, 0);
endtask

// Three inverted symbols of way 1 whose error location k lies past the way
// length, so the decoder flags the way without correcting a symbol
function automatic void beyond_way_bytes(output int bytes[$]);
  logic [7:0] sum;
  int length;
  length = (URA_FLIT_BYTES - 1 - 1) / URA_FEC_WAYS + 1;
  for (int a = 0; a < length; a++) begin
    for (int b = a + 1; b < length; b++) begin
      for (int c = b + 1; c < length; c++) begin
        sum = gf_pow(a) ^ gf_pow(b) ^ gf_pow(c);
        for (int k = length; k < 255 && sum != 0; k++) begin
          if (gf_pow(k) == sum) begin
            bytes = '{3 * a + 1, 3 * b + 1, 3 * c + 1};
            return;
          end
        end
      end
    end
  end
  tb_fail("no three symbols of way 1 put the error location past the way");
endfunction

// Error values of FF in four symbols of way 0 whose powers of alpha sum to zero
// leave both syndromes zero, so only the CRC sees the damage
function automatic void crc_only_bytes(output int bytes[$]);
  logic [7:0] sum;
  bytes = '{9, 15, 48, 51};
  sum = 8'h00;
  foreach (bytes[i]) begin
    if (bytes[i] % URA_FEC_WAYS != 0) tb_fail("CRC-only stimulus leaves way 0");
    sum ^= gf_pow(bytes[i] / URA_FEC_WAYS);
  end
  if (sum != 8'h00) tb_fail($sformatf("CRC-only stimulus has syndrome S1 %02x", sum));
endfunction

task automatic csr_all_irq(logic [31:0] enable, logic [31:0] status_expected[SIDES], string label);
  for (int side = 0; side < SIDES; side++) begin
    csr_write(side, REG_IRQ_ENABLE, enable, 1'b0, "IRQ_ENABLE");
    csr_expect(side, REG_IRQ_STATUS, '1, status_expected[side], {"IRQ_STATUS ", label});
    csr_expect_irq(side, status_expected[side], enable, label);
  end
endtask

task automatic test_csr_counters();
  int bytes[$];
  logic [31:0] status[SIDES];
  longint unsigned start, beats_before[SIDES], beats_taken[SIDES], packets_before;
  int messages_down[SIDES];
  errors_expected = 1;
  for (int side = 0; side < SIDES; side++) csr_check_w1c(side, IRQ_BIT_LINK_UP);

  // Corrected symbols, by way and by lane
  bytes = '{30, 31, 32};
  count_corrections(0, 40, bytes);
  bytes = '{3, 7, 62};
  count_corrections(1, 25, bytes);
  bytes = '{52};
  count_corrections(0, 10, bytes);

  // Lost DATA flits: uncorrectable, then caught by the CRC only
  bytes = '{20, 23};
  count_lost_data(0, 6, bytes, 1);
  count_lost_data(1, 5, bytes, 1);
  beyond_way_bytes(bytes);
  $display("bytes %p put the error location of way 1 past its end", bytes);
  count_lost_data(0, 4, bytes, 1);
  count_lost_data(1, 3, bytes, 1);
  crc_only_bytes(bytes);
  count_lost_data(0, 5, bytes, 0);
  count_lost_data(1, 6, bytes, 0);

  // A corrected way does not save a flit whose CRC still fails
  bytes.push_back(22);
  count_lost_data(0, 4, bytes, 0, 1);

  // With FEC off every damaged flit is a CRC failure
  link_down_both();
  link_up_both(URA_FEC_NONE);
  for (int side = 0; side < SIDES; side++) csr_check_w1c(side, IRQ_BIT_LINK_UP | IRQ_BIT_LINK_DOWN);
  bytes = '{20, 23, 26};
  count_lost_data(0, 4, bytes, 0);
  bytes = '{59};
  count_lost_data(1, 4, bytes, 0);
  link_down_both();
  link_up_both(URA_FEC_SSC3);
  for (int side = 0; side < SIDES; side++) csr_check_w1c(side, IRQ_BIT_LINK_UP | IRQ_BIT_LINK_DOWN);

  // None of these errors sets a status bit
  status = '{32'h0, 32'h0};
  csr_all_irq(IRQ_ALL_BITS, status, "after link errors");

  // Stream packet open at sink B when the link goes DOWN
  csr_clear_counters();
  sink_b.stall_percent = 100;
  queue_packets(0, 1, 1500, 1500);
  start = cycle;
  while (!(m_axis_tvalid_b && source_a.idle())) begin
    if (cycle - start > 50_000) tb_fail("the packet never reached stream output B");
    @(posedge clk);
  end
  repeat (2000) @(posedge clk);
  monitor_ab.stop();
  monitor_ba.stop();
  model.traffic_link_lost();
  firmware_a.ura_link_down();
  fork
    firmware_a.wait_state(URA_LINK_DOWN, BRINGUP_TIMEOUT);
    firmware_b.wait_state(URA_LINK_DOWN, BRINGUP_TIMEOUT);
  join
  packets_before = model.packets_done[0];
  sink_b.stall_percent = 0;
  start = cycle;
  while (model.packets_done[0] == packets_before || model.sink_open[1]) begin
    if (cycle - start > 10_000) tb_fail("stream output B never closed the open packet");
    @(posedge clk);
  end
  repeat (50) @(posedge clk);
  csr_expect_drops(0, 0, 0, 0, 0);
  csr_expect_drops(1, 0, 1, 1, 0);
  status = '{IRQ_BIT_LINK_DOWN, IRQ_BIT_LINK_DOWN};
  csr_all_irq(IRQ_BIT_LINK_DOWN, status, "after the link-down");

  // Transfers taken while DOWN are dropped and counted
  set_link_down_knobs(0, 1);
  set_link_down_knobs(1, 1);
  beats_before = '{source_a.beats_sent, source_b.beats_sent};
  messages_down = '{int'($urandom_range(1, 8)), int'($urandom_range(1, 8))};
  for (int side = 0; side < SIDES; side++) begin
    queue_packets(side, int'($urandom_range(1, 4)), 1, 400);
    queue_messages(side, messages_down[side]);
  end
  start = cycle;
  while (!all_idle()) begin
    if (cycle - start > 50_000) tb_fail("stream and message inputs stall while the link is DOWN");
    @(posedge clk);
  end
  repeat (20) @(posedge clk);
  beats_taken = '{source_a.beats_sent - beats_before[0], source_b.beats_sent - beats_before[1]};
  $display("while DOWN: beats taken A %0d B %0d, messages A %0d B %0d", beats_taken[0],
           beats_taken[1], messages_down[0], messages_down[1]);
  csr_expect_drops(0, beats_taken[0], 0, 0, longint'(messages_down[0]));
  csr_expect_drops(1, beats_taken[1], 1, 1, longint'(messages_down[1]));
  for (int side = 0; side < SIDES; side++) csr_check_w1c(side, IRQ_BIT_LINK_DOWN);

  // Protocol error: side B comes up with no table entry for messages
  model.flush_wire();
  model.flush_manager();
  set_link_down_knobs(0, 0);
  set_link_down_knobs(1, 0);
  model.traffic_link_back();
  fork
    begin
      firmware_a.program_default_table(URA_FEC_SSC3);
      firmware_a.ura_link_up(16, 2'b11, URA_FEC_SSC3);
    end
    begin
      firmware_b.program_default_table(URA_FEC_SSC3);
      firmware_b.apb_write_ok(csr_prs_addr(int'(URA_SLOT_MSG), 0), 32'h0);
      firmware_b.ura_link_up(16, 2'b11, URA_FEC_SSC3);
    end
  join
  wait_active(URA_FEC_SSC3);
  for (int side = 0; side < SIDES; side++) csr_check_w1c(side, IRQ_BIT_LINK_UP);
  monitor_ab.stop();
  monitor_ba.stop();
  model.traffic_link_lost();
  queue_messages(0, 1);
  fork
    firmware_a.wait_state(URA_LINK_DOWN, BRINGUP_TIMEOUT);
    firmware_b.wait_state(URA_LINK_DOWN, BRINGUP_TIMEOUT);
  join
  start = cycle;
  while (!all_idle()) begin
    if (cycle - start > 20_000) tb_fail("the message never left input A");
    @(posedge clk);
  end
  csr_expect_counter(1, CSR_PROTOCOL_ERRORS, 1);
  csr_expect_counter(0, CSR_PROTOCOL_ERRORS, 0);
  csr_check_w1c(1, IRQ_BIT_PROTOCOL_ERROR | IRQ_BIT_LINK_DOWN);
  csr_check_w1c(0, IRQ_BIT_LINK_DOWN);

  // Back up with the full table, traffic on every port
  model.flush_wire();
  model.flush_manager();
  model.traffic_link_back();
  csr_clear_counters();
  link_up_both(URA_FEC_SSC3);
  queue_all_traffic(0, 5);
  queue_all_traffic(1, 5);
  drain(DRAIN_TIMEOUT);
endtask

// Ports in reset and in the first cycle after it -----------------------------------

localparam int RESET_PORTS = 17;

bit reset_watch = 0;
logic reset_last_a = 1'b1;
logic reset_last_b = 1'b1;
longint unsigned reset_edges_checked[SIDES] = '{0, 0};

function automatic string reset_port_name(int index);
  case (index)
    0: return "s_axi_awready";
    1: return "s_axi_wready";
    2: return "s_axi_arready";
    3: return "m_axi_rready";
    4: return "m_axi_bready";
    5: return "s_axis_tready";
    6: return "msg_in_ready";
    7: return "apb_pready in an access phase";
    8: return "s_axi_bvalid";
    9: return "s_axi_rvalid";
    10: return "m_axi_awvalid";
    11: return "m_axi_wvalid";
    12: return "m_axi_arvalid";
    13: return "m_axis_tvalid";
    14: return "msg_out_valid";
    15: return "irq";
    default: return "a nonzero phy_tx_data word";
  endcase
endfunction

function automatic void check_reset_ports(int side, logic in_reset,
                                          logic [RESET_PORTS-1:0] active);
  reset_edges_checked[side]++;
  for (int i = 0; i < RESET_PORTS; i++) begin
    if (active[i] !== 1'b0) begin
      tb_fail($sformatf("side %s: %s (%b) %s", side_name(side), reset_port_name(i), active[i],
                        in_reset ? "while rst_n is low" : "in the first cycle after reset"));
    end
  end
endfunction

always @(posedge clk) begin
  if (reset_watch && (!rst_n_a || !reset_last_a)) begin
    check_reset_ports(0, !rst_n_a, {
                      |phy_tx_data_a,
                      irq_a,
                      msg_out_valid_a,
                      m_axis_tvalid_a,
                      m_axi_arvalid_a,
                      m_axi_wvalid_a,
                      m_axi_awvalid_a,
                      s_axi_rvalid_a,
                      s_axi_bvalid_a,
                      apb_psel_a && apb_penable_a && apb_pready_a,
                      msg_in_ready_a,
                      s_axis_tready_a,
                      m_axi_bready_a,
                      m_axi_rready_a,
                      s_axi_arready_a,
                      s_axi_wready_a,
                      s_axi_awready_a
                      });
  end
  if (reset_watch && (!rst_n_b || !reset_last_b)) begin
    check_reset_ports(1, !rst_n_b, {
                      |phy_tx_data_b,
                      irq_b,
                      msg_out_valid_b,
                      m_axis_tvalid_b,
                      m_axi_arvalid_b,
                      m_axi_wvalid_b,
                      m_axi_awvalid_b,
                      s_axi_rvalid_b,
                      s_axi_bvalid_b,
                      apb_psel_b && apb_penable_b && apb_pready_b,
                      msg_in_ready_b,
                      s_axis_tready_b,
                      m_axi_bready_b,
                      m_axi_rready_b,
                      s_axi_arready_b,
                      s_axi_wready_b,
                      s_axi_awready_b
                      });
  end
  reset_last_a <= rst_n_a;
  reset_last_b <= rst_n_b;
end

// Every input of one adapter offers a transfer, whatever its model drives
task automatic offer_in_reset(int side, bit on);
  if (side == 0 && on) begin
    force s_axi_awvalid_a = 1'b1;
    force s_axi_wvalid_a = 1'b1;
    force s_axi_arvalid_a = 1'b1;
    force s_axi_rready_a = 1'b1;
    force s_axi_bready_a = 1'b1;
    force m_axi_awready_a = 1'b1;
    force m_axi_wready_a = 1'b1;
    force m_axi_arready_a = 1'b1;
    force m_axi_rvalid_a = 1'b1;
    force m_axi_bvalid_a = 1'b1;
    force s_axis_tvalid_a = 1'b1;
    force m_axis_tready_a = 1'b1;
    force msg_in_valid_a = 1'b1;
    force msg_out_ready_a = 1'b1;
  end else if (side == 0) begin
    release s_axi_awvalid_a;
    release s_axi_wvalid_a;
    release s_axi_arvalid_a;
    release s_axi_rready_a;
    release s_axi_bready_a;
    release m_axi_awready_a;
    release m_axi_wready_a;
    release m_axi_arready_a;
    release m_axi_rvalid_a;
    release m_axi_bvalid_a;
    release s_axis_tvalid_a;
    release m_axis_tready_a;
    release msg_in_valid_a;
    release msg_out_ready_a;
  end else if (on) begin
    force s_axi_awvalid_b = 1'b1;
    force s_axi_wvalid_b = 1'b1;
    force s_axi_arvalid_b = 1'b1;
    force s_axi_rready_b = 1'b1;
    force s_axi_bready_b = 1'b1;
    force m_axi_awready_b = 1'b1;
    force m_axi_wready_b = 1'b1;
    force m_axi_arready_b = 1'b1;
    force m_axi_rvalid_b = 1'b1;
    force m_axi_bvalid_b = 1'b1;
    force s_axis_tvalid_b = 1'b1;
    force m_axis_tready_b = 1'b1;
    force msg_in_valid_b = 1'b1;
    force msg_out_ready_b = 1'b1;
  end else begin
    release s_axi_awvalid_b;
    release s_axi_wvalid_b;
    release s_axi_arvalid_b;
    release s_axi_rready_b;
    release s_axi_bready_b;
    release m_axi_awready_b;
    release m_axi_wready_b;
    release m_axi_arready_b;
    release m_axi_rvalid_b;
    release m_axi_bvalid_b;
    release s_axis_tvalid_b;
    release m_axis_tready_b;
    release msg_in_valid_b;
    release msg_out_ready_b;
  end
endtask

// One adapter held in reset with every port offered, then an access on every
// input in the first cycle after it
task automatic reset_with_offers(int victim);
  int peer, exit_beats;
  longint unsigned start, beats_before;
  logic [31:0] apb_data;
  bit apb_slverr, apb_done, offered;
  peer = 1 - victim;
  drain(DRAIN_TIMEOUT);
  csr_clear_counters();
  for (int side = 0; side < SIDES; side++) csr_write(side, REG_IRQ_STATUS, IRQ_ALL_BITS, 1'b0, "IRQ_STATUS");
  beats_before = (victim == 0) ? source_a.beats_sent : source_b.beats_sent;

  @(negedge clk);
  if (victim == 0) rst_n_a = 1'b0;
  else rst_n_b = 1'b0;
  offer_in_reset(victim, 1);
  if (victim == 0) firmware_a.hold_access(REG_ID);
  else firmware_b.hold_access(REG_ID);
  monitor_ab.stop();
  monitor_ba.stop();
  model.flush_side(victim);
  model.traffic_link_lost();
  repeat ($urandom_range(4, 40)) @(posedge clk);
  if (victim == 0) begin
    offered = s_axi_awvalid_a && s_axi_wvalid_a && s_axi_arvalid_a && s_axi_rready_a &&
        s_axi_bready_a && m_axi_awready_a && m_axi_wready_a && m_axi_arready_a && m_axi_rvalid_a &&
        m_axi_bvalid_a && s_axis_tvalid_a && m_axis_tready_a && msg_in_valid_a && msg_out_ready_a &&
        apb_psel_a && apb_penable_a;
  end else begin
    offered = s_axi_awvalid_b && s_axi_wvalid_b && s_axi_arvalid_b && s_axi_rready_b &&
        s_axi_bready_b && m_axi_awready_b && m_axi_wready_b && m_axi_arready_b && m_axi_rvalid_b &&
        m_axi_bvalid_b && s_axis_tvalid_b && m_axis_tready_b && msg_in_valid_b && msg_out_ready_b &&
        apb_psel_b && apb_penable_b;
  end
  if (!offered) tb_fail($sformatf("side %s: not every port offered a transfer during reset",
                                 side_name(victim)));

  // The offers end while reset is still low, and the models arm one access each
  @(negedge clk);
  offer_in_reset(victim, 0);
  if (victim == 0) firmware_a.release_bus();
  else firmware_b.release_bus();
  set_link_down_knobs(victim, 1);
  exit_beats = int'($urandom_range(1, 300));
  if (victim == 0) begin
    host_a.arm_exit_read(make_read(-1, -1, -1, -1));
    host_a.arm_exit_write(make_write(-1, -1, -1, -1, STROBES_MIXED));
    source_a.arm_exit_packet(exit_beats);
    exit_beats = source_a.exit_beats.size();
    messages_a.arm_exit_message();
  end else begin
    host_b.arm_exit_read(make_read(-1, -1, -1, -1));
    host_b.arm_exit_write(make_write(-1, -1, -1, -1, STROBES_MIXED));
    source_b.arm_exit_packet(exit_beats);
    exit_beats = source_b.exit_beats.size();
    messages_b.arm_exit_message();
  end

  // The APB setup phase falls in the first cycle after reset
  apb_done = 0;
  fork
    begin
      if (victim == 0) firmware_a.apb_access(REG_ID, 1'b0, '0, apb_data, apb_slverr);
      else firmware_b.apb_access(REG_ID, 1'b0, '0, apb_data, apb_slverr);
      apb_done = 1;
    end
  join_none
  @(negedge clk);
  if (victim == 0) rst_n_a = 1'b1;
  else rst_n_b = 1'b1;
  @(posedge clk);
  #1ps;
  if (victim == 0) begin
    offered = s_axi_arvalid_a && s_axi_awvalid_a && s_axi_wvalid_a && s_axis_tvalid_a &&
        msg_in_valid_a && apb_psel_a;
  end else begin
    offered = s_axi_arvalid_b && s_axi_awvalid_b && s_axi_wvalid_b && s_axis_tvalid_b &&
        msg_in_valid_b && apb_psel_b;
  end
  if (!offered) tb_fail($sformatf("side %s: not every input offered an access in the first cycle after reset",
                                 side_name(victim)));

  // Everything offered then is taken later and completed as the link is DOWN
  start = cycle;
  while (!apb_done) begin
    if (cycle - start > 100) tb_fail("the APB read of the first cycle never completed");
    @(posedge clk);
  end
  if (apb_slverr || apb_data != ID_VALUE) begin
    tb_fail($sformatf("side %s: APB read of ID in the first cycle after reset gave %08x, PSLVERR %0d",
                      side_name(victim), apb_data, apb_slverr));
  end
  if (peer == 0) firmware_a.wait_state(URA_LINK_DOWN, BRINGUP_TIMEOUT);
  else firmware_b.wait_state(URA_LINK_DOWN, BRINGUP_TIMEOUT);
  start = cycle;
  while (!all_idle()) begin
    if (cycle - start > longint'(DRAIN_TIMEOUT)) begin
      tb_fail($sformatf("after the reset of side %s: reads A %0d B %0d, writes A %0d B %0d outstanding",
                        side_name(victim), model.host_outstanding(0), model.host_outstanding(1),
                        model.host_writes_outstanding(0), model.host_writes_outstanding(1)));
    end
    @(posedge clk);
  end
  repeat (20) @(posedge clk);
  if (((victim == 0) ? source_a.beats_sent : source_b.beats_sent) - beats_before != longint'(exit_beats)) begin
    tb_fail($sformatf("stream input %s took %0d beats, the first-cycle packet has %0d", side_name(victim),
                      ((victim == 0) ? source_a.beats_sent : source_b.beats_sent) - beats_before, exit_beats));
  end
  csr_expect_drops(victim, longint'(exit_beats), 0, 0, 1);
  csr_expect_drops(peer, 0, 0, 0, 0);
  $display("side %s: first-cycle read and write completed, %0d stream beats and one message dropped",
           side_name(victim), exit_beats);

  // Back up, with every kind of traffic both ways
  model.flush_wire();
  model.flush_manager();
  set_link_down_knobs(victim, 0);
  model.traffic_link_back();
  csr_write(peer, REG_IRQ_STATUS, IRQ_ALL_BITS, 1'b0, "IRQ_STATUS");
  link_up_both(URA_FEC_SSC3);
  queue_all_traffic(0, 4);
  queue_all_traffic(1, 4);
  drain(DRAIN_TIMEOUT);
endtask

task automatic test_reset_first_cycle();
  int first;
  first = int'($urandom_range(0, 1));
  reset_with_offers(first);
  reset_with_offers(1 - first);
  if (reset_edges_checked[0] < 15 || reset_edges_checked[1] < 15) begin
    tb_fail($sformatf("ports checked at only %0d and %0d reset edges", reset_edges_checked[0],
                      reset_edges_checked[1]));
  end
  $display("ports checked at %0d reset edges of A and %0d of B", reset_edges_checked[0],
           reset_edges_checked[1]);
endtask


// Test selection for this group
function automatic bit basic_has(string name);
  return name inside {"read_single", "read_burst_lengths", "read_burst_types", "read_many_ids",
                      "read_random_backpressure", "read_both_directions", "lane_rates",
                      "lane_skew", "reset_mid_traffic", "latency", "ber_1e5", "fec_off_reads",
                      "nak_oldest_wrap", "corrupt_null_nak", "replay_timeout",
                      "nak_during_replay", "ack_wrap_one_way", "fresh_start_reset",
                      "marker_lookalike", "csr_access", "csr_counters", "reset_first_cycle"};
endfunction

function automatic void basic_setup(string name);
  if (name != "lane_skew") begin
    channel_ab.clear_skew();
    channel_ba.clear_skew();
  end
  if (name == "lane_rates") set_rate(1 << $urandom_range(0, 3));
  if (name inside {"lane_skew", "reset_mid_traffic", "ber_1e5", "fresh_start_reset"}) begin
    watchdog_limit = 4_000_000;
  end
  if (name == "csr_access") custom_link_up = 1;
  if (name == "reset_first_cycle") reset_watch = 1;
  if (name == "fec_off_reads") begin
    first_fec = URA_FEC_NONE;
    credit_interval_setting = int'($urandom_range(4, 31));
  end
endfunction

`URA_TEST(read_single)
`URA_TEST(read_burst_lengths)
`URA_TEST(read_burst_types)
`URA_TEST(read_many_ids)
`URA_TEST(read_random_backpressure)
`URA_TEST(read_both_directions)
`URA_TEST(lane_rates)
`URA_TEST(lane_skew)
`URA_TEST(reset_mid_traffic)
`URA_TEST(latency)
`URA_TEST(ber_1e5)
`URA_TEST(fec_off_reads)
`URA_TEST(nak_oldest_wrap)
`URA_TEST(corrupt_null_nak)
`URA_TEST(replay_timeout)
`URA_TEST(nak_during_replay)
`URA_TEST(ack_wrap_one_way)
`URA_TEST(fresh_start_reset)
`URA_TEST(marker_lookalike)
`URA_TEST(csr_access)
`URA_TEST(csr_counters)
`URA_TEST(reset_first_cycle)
