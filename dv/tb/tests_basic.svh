// Read, retry, FEC and reset tests, included in tb_top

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
      host_a.probe_cycle = 0;
      host_a.probe_armed = 1;
      channel_ab.record_arrival = 1;
      memory_b.probe_cycle = 0;
      memory_b.probe_armed = 1;
    end else begin
      host_b.probe_cycle = 0;
      host_b.probe_armed = 1;
      channel_ba.record_arrival = 1;
      memory_a.probe_cycle = 0;
      memory_a.probe_armed = 1;
    end
    queue_read(side, make_read(int'(BURST_INCR), 0, 4, int'($urandom_range(0, 255))));
    drain(DRAIN_TIMEOUT);
    if (!flit_check[side].probe_hit) tb_fail("latency probe saw no AR slot on the lanes");
    if (side == 0) begin
      tx_cycles = flit_check[0].probe_cycle - host_a.probe_cycle;
      arrival = channel_ab.arrival_of(flit_check[0].probe_beat);
      rx_cycles = memory_b.probe_cycle - arrival;
      host_a.probe_armed = 0;
      memory_b.probe_armed = 0;
      channel_ab.record_arrival = 0;
    end else begin
      tx_cycles = flit_check[1].probe_cycle - host_b.probe_cycle;
      arrival = channel_ba.arrival_of(flit_check[1].probe_beat);
      rx_cycles = memory_a.probe_cycle - arrival;
      host_b.probe_armed = 0;
      memory_a.probe_armed = 0;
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

// Test selection for this group
function automatic bit basic_has(string name);
  return name inside {"read_single", "read_burst_lengths", "read_burst_types", "read_many_ids",
                      "read_random_backpressure", "read_both_directions", "lane_rates",
                      "lane_skew", "reset_mid_traffic", "latency", "ber_1e5", "fec_off_reads",
                      "nak_oldest_wrap", "corrupt_null_nak", "replay_timeout",
                      "nak_during_replay", "ack_wrap_one_way", "fresh_start_reset",
                      "marker_lookalike"};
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
