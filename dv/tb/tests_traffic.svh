// Write, stream, message and mixed traffic tests, included in tb_top

localparam real GOODPUT_TARGET_PERCENT = 95.0;
localparam int GOODPUT_WINDOW_FLITS = 600;
localparam int GOODPUT_WARMUP_FLITS = 200;

// Write bursts --------------------------------------------------------------

// Strobe modes: every active lane, a random subset of them, or either at random
localparam int STROBES_FULL = 0;
localparam int STROBES_RANDOM = 1;
localparam int STROBES_MIXED = 2;

function automatic ura_tb_write make_write(int burst_kind, int length, int size, int id,
                                           int strobes);
  /* verilator no_inline_task */
  ura_tb_write wr;
  logic [63:0] addr;
  int low, high;
  bit subset;
  wr = new();
  wr.rec = make_read(burst_kind, length, size, id);
  for (int beat = 0; beat <= int'(wr.rec.attr.len); beat++) begin
    logic [URA_AXI_DATA_BITS-1:0] data;
    logic [URA_AXI_STRB_BITS-1:0] strb;
    for (int w = 0; w < URA_AXI_DATA_BITS / 32; w++) data[32*w+:32] = $urandom;
    addr = beat_address(wr.rec.addr, wr.rec.attr.len, wr.rec.attr.size, wr.rec.attr.burst, beat);
    beat_lanes(addr, wr.rec.attr.size, low, high);
    subset = (strobes == STROBES_RANDOM) || (strobes == STROBES_MIXED && $urandom_range(0, 1));
    strb = '0;
    for (int b = low; b <= high; b++) strb[b] = subset ? 1'($urandom_range(0, 1)) : 1'b1;
    wr.data.push_back(data);
    wr.strb.push_back(strb);
  end
  return wr;
endfunction

function automatic void queue_write(int side, ura_tb_write wr);
  if (side == 0) host_a.queue_write(wr);
  else host_b.queue_write(wr);
endfunction

function automatic void queue_random_writes(int side, int count, int max_length, int id_count,
                                            int strobes, int max_size);
  ura_tb_write wr;
  for (int i = 0; i < count; i++) begin
    int burst;
    burst = int'($urandom_range(0, 2));
    wr = make_write(burst, (burst == int'(BURST_INCR)) ? int'($urandom_range(0, max_length)) : -1,
                    int'($urandom_range(0, max_size)), int'($urandom_range(0, id_count - 1)),
                    strobes);
    queue_write(side, wr);
  end
endfunction

function automatic void set_write_backpressure(int host_percent, int memory_percent, int delay);
  host_a.aw_gap_percent = host_percent;
  host_a.w_gap_percent = host_percent;
  host_a.b_stall_percent = host_percent;
  host_b.aw_gap_percent = host_percent;
  host_b.w_gap_percent = host_percent;
  host_b.b_stall_percent = host_percent;
  host_a.w_early_percent = 30;
  host_b.w_early_percent = 30;
  memory_a.aw_stall_percent = memory_percent;
  memory_a.w_stall_percent = memory_percent;
  memory_a.b_gap_percent = memory_percent;
  memory_a.max_delay = delay;
  memory_b.aw_stall_percent = memory_percent;
  memory_b.w_stall_percent = memory_percent;
  memory_b.b_gap_percent = memory_percent;
  memory_b.max_delay = delay;
endfunction

// Stream and messages ---------------------------------------------------------

function automatic void queue_packets(int side, int count, int min_length, int max_length);
  for (int i = 0; i < count; i++) begin
    if (side == 0) source_a.queue_packet(int'($urandom_range(min_length, max_length)));
    else source_b.queue_packet(int'($urandom_range(min_length, max_length)));
  end
endfunction

function automatic void queue_messages(int side, int count);
  if (side == 0) messages_a.queue_messages(count);
  else messages_b.queue_messages(count);
endfunction

function automatic void set_stream_backpressure(int source_percent, int sink_percent);
  source_a.gap_percent = source_percent;
  source_b.gap_percent = source_percent;
  sink_a.stall_percent = sink_percent;
  sink_b.stall_percent = sink_percent;
endfunction

function automatic void set_message_backpressure(int source_percent, int sink_percent);
  messages_a.gap_percent = source_percent;
  messages_b.gap_percent = source_percent;
  messages_a.stall_percent = sink_percent;
  messages_b.stall_percent = sink_percent;
endfunction

// Every kind of traffic on one side
function automatic void queue_all_traffic(int side, int scale);
  queue_random_reads(side, 4 * scale, 15, 32);
  queue_random_writes(side, 4 * scale, 15, 32, STROBES_MIXED, 4);
  queue_packets(side, scale, 1, 1500);
  queue_messages(side, 4 * scale);
endfunction

function automatic void drop_all_commands(int side);
  if (side == 0) begin
    host_a.drop_commands();
    source_a.drop_packets();
    messages_a.drop_messages();
  end else begin
    host_b.drop_commands();
    source_b.drop_packets();
    messages_b.drop_messages();
  end
endfunction

function automatic void set_link_down_knobs(int side, bit down);
  if (side == 0) begin
    host_a.link_down = down;
    source_a.link_down = down;
    messages_a.link_down = down;
  end else begin
    host_b.link_down = down;
    source_b.link_down = down;
    messages_b.link_down = down;
  end
endfunction

function automatic void traffic_summary();
  for (int d = 0; d < SIDES; d++) begin
    $display(
        "%s->%s: reads %0d (SLVERR %0d), writes %0d (SLVERR %0d), W beats checked %0d null %0d, packets %0d (truncated %0d, dropped at input %0d), bytes %0d, chunks %0d, messages %0d (dropped at input %0d)",
        side_name(d), side_name(1 - d), model.reads_done[d], model.slverr_reads[d],
        model.writes_done[d], model.slverr_writes[d], model.w_checked[1-d],
        model.w_null_beats[1-d], model.packets_done[d], model.packets_truncated[d],
        model.packets_dropped[d], model.stream_bytes[d], model.chunks_checked[d],
        model.msgs_done[d], model.msgs_dropped[d]);
  end
endfunction

// Bring-up at a width
task automatic link_up_lanes(int lanes, ura_fec_e fec);
  int lane_of[URA_NUM_LANES];
  for (int k = 0; k < URA_NUM_LANES; k++) lane_of[k] = (k < lanes) ? k : 0;
  monitor_ab.set_map(lanes, lane_of);
  monitor_ba.set_map(lanes, lane_of);
  channel_ab.set_map(lanes, lane_of);
  channel_ba.set_map(lanes, lane_of);
  fork
    begin
      firmware_a.program_default_table(fec);
      firmware_a.ura_link_up(lanes, 2'b11, fec);
    end
    begin
      firmware_b.program_default_table(fec);
      firmware_b.ura_link_up(lanes, 2'b11, fec);
    end
  join
  wait_active(fec);
endtask

// Tests -----------------------------------------------------------------------

task automatic test_writes_random();
  set_write_backpressure(int'($urandom_range(10, 50)), int'($urandom_range(10, 50)),
                         int'($urandom_range(0, 60)));
  queue_random_writes(0, 300, 31, 16, STROBES_MIXED, 4);
  queue_random_writes(1, 300, 31, 16, STROBES_MIXED, 4);
  for (int i = 0; i < 8; i++) queue_write(0, make_write(int'(BURST_INCR), 255, 4, -1, STROBES_MIXED));
  drain(DRAIN_TIMEOUT);

  // Slow responses: the hosts fill all 32 write slots
  memory_a.max_delay = 400;
  memory_b.max_delay = 400;
  queue_random_writes(0, 100, 3, 256, STROBES_FULL, 4);
  queue_random_writes(1, 100, 3, 256, STROBES_FULL, 4);
  drain(DRAIN_TIMEOUT);
  traffic_summary();
  $display("writes outstanding at most: host A %0d, host B %0d (limit %0d)", host_a.write_peak,
           host_b.write_peak, URA_AXI_OUTSTANDING);
  if (host_a.write_peak < URA_AXI_OUTSTANDING || host_b.write_peak < URA_AXI_OUTSTANDING) begin
    tb_fail($sformatf("hosts reached only %0d and %0d writes outstanding, %0d wanted",
                      host_a.write_peak, host_b.write_peak, URA_AXI_OUTSTANDING));
  end
endtask

task automatic test_writes_narrow_strobes();
  set_write_backpressure(20, 20, 10);
  for (int side = 0; side < SIDES; side++) begin
    for (int size = 0; size <= 4; size++) begin
      for (int k = 0; k < 4; k++) begin
        queue_write(side, make_write(int'(BURST_WRAP), (2 << k) - 1, size, -1, STROBES_RANDOM));
        queue_write(side, make_write(int'(BURST_FIXED), int'($urandom_range(0, 15)), size, -1,
                                     STROBES_RANDOM));
        queue_write(side, make_write(int'(BURST_INCR), int'($urandom_range(0, 40)), size, -1,
                                     STROBES_RANDOM));
        queue_write(side, make_write(int'(BURST_INCR), int'($urandom_range(0, 40)), size, -1,
                                     STROBES_FULL));
      end
    end
    queue_random_writes(side, 150, 20, 8, STROBES_RANDOM, 3);
  end
  drain(DRAIN_TIMEOUT);
  traffic_summary();
endtask

task automatic test_reads_writes_both_ways();
  set_backpressure(15, 15, 8);
  set_write_backpressure(15, 15, 8);
  for (int side = 0; side < SIDES; side++) begin
    queue_random_reads(side, 300, 31, 32);
    queue_random_writes(side, 300, 31, 32, STROBES_MIXED, 4);
  end
  drain(DRAIN_TIMEOUT);
  traffic_summary();
endtask

task automatic test_stream_random();
  set_stream_backpressure(int'($urandom_range(0, 40)), int'($urandom_range(0, 40)));
  queue_packets(0, 10, 1, 70);
  queue_packets(1, 10, 1, 70);
  queue_packets(0, 120, 1, 3000);
  queue_packets(1, 120, 1, 3000);
  drain(DRAIN_TIMEOUT);
  source_a.sparse = 0;
  source_b.sparse = 0;
  queue_packets(0, 40, 40, 2100);
  queue_packets(1, 40, 40, 2100);
  drain(DRAIN_TIMEOUT);
  traffic_summary();
endtask

task automatic test_messages();
  set_message_backpressure(int'($urandom_range(0, 50)), int'($urandom_range(0, 50)));
  queue_messages(0, 500);
  queue_messages(1, 500);
  drain(DRAIN_TIMEOUT);
  set_message_backpressure(0, 0);
  queue_messages(0, 300);
  queue_messages(1, 300);
  drain(DRAIN_TIMEOUT);
  traffic_summary();
endtask

task automatic test_all_traffic();
  set_backpressure(20, 20, 10);
  set_write_backpressure(20, 20, 10);
  set_stream_backpressure(20, 20);
  set_message_backpressure(30, 30);
  queue_all_traffic(0, 60);
  queue_all_traffic(1, 60);
  drain(DRAIN_TIMEOUT);
  traffic_summary();
endtask

// Reset of one adapter with its own host, memory, stream and message models,
// and an access on every port in the first cycle after the reset ends. The
// peer must go DOWN and finish everything outstanding.
task automatic reset_side_now(int victim);
  int peer;
  longint unsigned start;
  logic [URA_APB_DATA_BITS-1:0] irq_status;
  int reads_out, writes_out;
  longint unsigned slverr_before;

  peer = 1 - victim;
  @(negedge clk);
  if (victim == 0) rst_n_a = 1'b0;
  else rst_n_b = 1'b0;
  monitor_ab.stop();
  monitor_ba.stop();
  model.flush_side(victim);
  model.traffic_link_lost();
  drop_all_commands(peer);
  reads_out = model.host_outstanding(peer);
  writes_out = model.host_writes_outstanding(peer);
  slverr_before = model.slverr_reads[peer] + model.slverr_writes[peer];
  $display("reset of side %s with %0d reads and %0d writes outstanding at side %s, sink %s %s",
           side_name(victim), reads_out, writes_out, side_name(peer), side_name(peer),
           model.sink_open[peer] ? "inside a packet" : "between packets");
  repeat ($urandom_range(5, 40)) @(posedge clk);

  // Accesses armed for the first cycle after reset meet a link that is DOWN
  @(negedge clk);
  set_link_down_knobs(victim, 1);
  if (victim == 0) begin
    host_a.arm_exit_read(make_read(-1, -1, -1, -1));
    host_a.arm_exit_write(make_write(-1, -1, -1, -1, STROBES_MIXED));
    source_a.arm_exit_packet(int'($urandom_range(1, 300)));
    messages_a.arm_exit_message();
  end else begin
    host_b.arm_exit_read(make_read(-1, -1, -1, -1));
    host_b.arm_exit_write(make_write(-1, -1, -1, -1, STROBES_MIXED));
    source_b.arm_exit_packet(int'($urandom_range(1, 300)));
    messages_b.arm_exit_message();
  end
  @(negedge clk);
  if (victim == 0) rst_n_a = 1'b1;
  else rst_n_b = 1'b1;
  @(posedge clk);
  #1ps;
  if (victim == 0) begin
    if (!s_axi_arvalid_a || !s_axi_awvalid_a || !s_axi_wvalid_a || !s_axis_tvalid_a ||
        !msg_in_valid_a)
      tb_fail("side A models offer no access in the first cycle after reset");
  end else begin
    if (!s_axi_arvalid_b || !s_axi_awvalid_b || !s_axi_wvalid_b || !s_axis_tvalid_b ||
        !msg_in_valid_b)
      tb_fail("side B models offer no access in the first cycle after reset");
  end

  // The peer completes everything outstanding once its link is DOWN
  start = cycle;
  fork
    begin
      while (!all_idle()) begin
        if (cycle - start > longint'(DRAIN_TIMEOUT)) begin
          tb_fail($sformatf(
                  "after the reset of side %s: reads outstanding at host A %0d, host B %0d, writes A %0d, B %0d, sink A %s, sink B %s",
                  side_name(victim), model.host_outstanding(0), model.host_outstanding(1),
                  model.host_writes_outstanding(0), model.host_writes_outstanding(1),
                  model.sink_open[0] ? "open" : "closed", model.sink_open[1] ? "open" : "closed"));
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
  if (reads_out + writes_out > 0 &&
      model.slverr_reads[peer] + model.slverr_writes[peer] == slverr_before) begin
    tb_fail($sformatf("host %s had %0d reads and %0d writes outstanding at the peer reset and saw no SLVERR",
                      side_name(peer), reads_out, writes_out));
  end
  if (model.sink_open[peer]) begin
    tb_fail($sformatf("sink %s left inside a packet after the link went DOWN", side_name(peer)));
  end
  traffic_summary();
endtask

task automatic reset_one_side(int victim);
  int peer;
  peer = 1 - victim;
  queue_all_traffic(0, 40);
  queue_all_traffic(1, 40);
  repeat ($urandom_range(400, 1500)) @(posedge clk);
  reset_side_now(victim);

  // Back up, with every kind of traffic both ways
  model.flush_wire();
  model.flush_manager();
  set_link_down_knobs(0, 0);
  set_link_down_knobs(1, 0);
  model.traffic_link_back();
  if (peer == 0) firmware_a.apb_write(REG_IRQ_STATUS, 32'h1F);
  else firmware_b.apb_write(REG_IRQ_STATUS, 32'h1F);
  link_up_both(URA_FEC_SSC3);
  queue_all_traffic(0, 15);
  queue_all_traffic(1, 15);
  drain(DRAIN_TIMEOUT);
endtask

task automatic test_reset_each_side_all_traffic();
  set_backpressure(10, 20, 10);
  set_write_backpressure(10, 20, 10);
  set_stream_backpressure(10, 10);
  set_message_backpressure(20, 20);
  reset_one_side(int'($urandom_range(0, 1)));
  reset_one_side(0);
  reset_one_side(1);
  traffic_summary();
endtask

// Link DOWN by firmware of one side. Outstanding AXI transfers end with
// SLVERR, and new ones while DOWN end with SLVERR or are dropped.
task automatic down_from_side(int requester);
  longint unsigned start;
  int reads_out[SIDES], writes_out[SIDES];
  longint unsigned slverr_before[SIDES], truncated_before;
  bit sink_was_open[SIDES];

  monitor_ab.stop();
  monitor_ba.stop();
  model.traffic_link_lost();
  drop_all_commands(0);
  drop_all_commands(1);
  truncated_before = model.packets_truncated[0] + model.packets_truncated[1];
  for (int s = 0; s < SIDES; s++) begin
    reads_out[s] = model.host_outstanding(s);
    writes_out[s] = model.host_writes_outstanding(s);
    slverr_before[s] = model.slverr_reads[s] + model.slverr_writes[s];
    sink_was_open[s] = model.sink_open[s];
  end
  $display("link DOWN from side %s with reads A %0d B %0d, writes A %0d B %0d outstanding",
           side_name(requester), reads_out[0], reads_out[1], writes_out[0], writes_out[1]);
  if (requester == 0) firmware_a.ura_link_down();
  else firmware_b.ura_link_down();
  fork
    begin
      firmware_a.wait_state(URA_LINK_DOWN, BRINGUP_TIMEOUT);
      model.okay_deadline[0] = cycle + 2;
    end
    begin
      firmware_b.wait_state(URA_LINK_DOWN, BRINGUP_TIMEOUT);
      model.okay_deadline[1] = cycle + 2;
    end
  join

  // New transfers while DOWN: AXI completes with SLVERR, stream and messages are dropped
  set_link_down_knobs(0, 1);
  set_link_down_knobs(1, 1);
  queue_all_traffic(0, 3);
  queue_all_traffic(1, 3);
  start = cycle;
  while (!all_idle()) begin
    if (cycle - start > longint'(DRAIN_TIMEOUT)) begin
      tb_fail($sformatf(
              "with the link DOWN: reads outstanding A %0d B %0d, writes A %0d B %0d, sink A %0d B %0d, memory A %0d B %0d",
              model.host_outstanding(0), model.host_outstanding(1),
              model.host_writes_outstanding(0), model.host_writes_outstanding(1),
              model.sink_open[0], model.sink_open[1], memory_a.idle(), memory_b.idle()));
    end
    @(posedge clk);
  end
  for (int s = 0; s < SIDES; s++) begin
    if (reads_out[s] + writes_out[s] > 0 &&
        model.slverr_reads[s] + model.slverr_writes[s] == slverr_before[s]) begin
      tb_fail($sformatf("host %s had transfers outstanding at DOWN and saw no SLVERR",
                        side_name(s)));
    end
  end
  if (model.packets_truncated[0] + model.packets_truncated[1] == truncated_before &&
      (sink_was_open[0] || sink_was_open[1])) begin
    $display("note: no packet reached a sink truncated, the open packets ended before DOWN");
  end
  traffic_summary();
endtask

// Link DOWN by firmware of one side with transfers outstanding on every port
task automatic test_down_all_ports();
  int requester;
  longint unsigned start;

  set_backpressure(10, 30, 20);
  set_write_backpressure(10, 30, 20);
  set_stream_backpressure(5, 30);
  set_message_backpressure(10, 60);
  for (int round = 0; round < 3; round++) begin
    requester = (round < 2) ? round : int'($urandom_range(0, 1));
    queue_all_traffic(0, 40);
    queue_all_traffic(1, 40);

    // Wait for something outstanding on every port
    start = cycle;
    while (!(model.host_outstanding(0) > 0 && model.host_outstanding(1) > 0 &&
             model.host_writes_outstanding(0) > 0 && model.host_writes_outstanding(1) > 0 &&
             model.sink_open[0] && model.sink_open[1])) begin
      if (cycle - start > 60_000) tb_fail("traffic never had every port busy at once");
      @(posedge clk);
    end
    repeat ($urandom_range(0, 30)) @(posedge clk);

    down_from_side(requester);

    // Back up
    model.okay_deadline[0] = '1;
    model.okay_deadline[1] = '1;
    model.flush_wire();
    model.flush_manager();
    set_link_down_knobs(0, 0);
    set_link_down_knobs(1, 0);
    model.traffic_link_back();
    link_up_both(URA_FEC_SSC3);
    queue_all_traffic(0, 10);
    queue_all_traffic(1, 10);
    drain(DRAIN_TIMEOUT);
  end
  traffic_summary();
endtask

// Long write bursts held up at the far memory when the link goes DOWN. The
// manager finishes every burst it started with null beats and holds every AW
// it offered until the memory takes it.
task automatic test_write_orphan_down();
  longint unsigned start;
  longint unsigned null_before;
  set_write_backpressure(0, 0, 0);
  for (int round = 0; round < 3; round++) begin
    memory_a.aw_stall_percent = 85;
    memory_b.aw_stall_percent = 85;
    memory_a.w_stall_percent = 70;
    memory_b.w_stall_percent = 70;
    for (int i = 0; i < 20; i++) begin
      queue_write(0, make_write(int'(BURST_INCR), int'($urandom_range(64, 255)), 4, -1,
                                STROBES_MIXED));
      queue_write(1, make_write(int'(BURST_INCR), int'($urandom_range(64, 255)), 4, -1,
                                STROBES_MIXED));
    end
    start = cycle;
    while (!(memory_a.writes.size() > 0 && memory_b.writes.size() > 0 && memory_a.awvalid &&
             memory_b.awvalid && memory_a.writes[0].beat > 2 && memory_b.writes[0].beat > 2)) begin
      if (cycle - start > 100_000) tb_fail("far memories never held a burst and an AW at once");
      @(posedge clk);
    end
    monitor_ab.stop();
    monitor_ba.stop();
    model.traffic_link_lost();
    drop_all_commands(0);
    drop_all_commands(1);
    null_before = model.w_null_beats[0] + model.w_null_beats[1];
    if (round == 2) firmware_b.ura_link_down();
    else firmware_a.ura_link_down();
    fork
      begin
        firmware_a.wait_state(URA_LINK_DOWN, BRINGUP_TIMEOUT);
        model.okay_deadline[0] = cycle + 2;
      end
      begin
        firmware_b.wait_state(URA_LINK_DOWN, BRINGUP_TIMEOUT);
        model.okay_deadline[1] = cycle + 2;
      end
    join
    memory_a.aw_stall_percent = 20;
    memory_b.aw_stall_percent = 20;
    memory_a.w_stall_percent = 20;
    memory_b.w_stall_percent = 20;
    start = cycle;
    while (!all_idle()) begin
      if (cycle - start > longint'(DRAIN_TIMEOUT)) begin
        tb_fail($sformatf(
                "after DOWN: writes outstanding at host A %0d B %0d, bursts owed data at memory A %0d B %0d, AW waiting A %0d B %0d",
                model.host_writes_outstanding(0), model.host_writes_outstanding(1),
                memory_a.writes.size(), memory_b.writes.size(), memory_a.awvalid,
                memory_b.awvalid));
      end
      @(posedge clk);
    end
    if (model.w_null_beats[0] + model.w_null_beats[1] == null_before) begin
      tb_fail("no burst was finished with null beats after DOWN");
    end
    $display("round %0d: null beats at memory A %0d B %0d, bursts finished with null beats A %0d B %0d",
             round, model.w_null_beats[0], model.w_null_beats[1], memory_a.null_bursts,
             memory_b.null_bursts);
    model.okay_deadline[0] = '1;
    model.okay_deadline[1] = '1;
    model.flush_wire();
    model.flush_manager();
    model.traffic_link_back();
    link_up_both(URA_FEC_SSC3);
    memory_a.aw_stall_percent = 10;
    memory_b.aw_stall_percent = 10;
    queue_random_writes(0, 30, 15, 16, STROBES_MIXED, 4);
    queue_random_writes(1, 30, 15, 16, STROBES_MIXED, 4);
    drain(DRAIN_TIMEOUT);
  end
  traffic_summary();
endtask

// Mixed soak ------------------------------------------------------------------

localparam int SOAK_PHASE_MIN = 4_000;
localparam int SOAK_PHASE_MAX = 12_000;
localparam int SOAK_ROUNDS = 4;
localparam int SOAK_EVENT_LANE = 0;
localparam int SOAK_EVENT_DOWN = 1;
localparam int SOAK_EVENT_RESET = 2;

bit soak_feeding = 0;
bit soak_bursts = 0;
longint unsigned soak_burst_count = 0;

// Tops up every port of both sides while soak_feeding is set
task automatic soak_feed();
  forever begin
    if (soak_feeding) begin
      if (host_a.commands.size() < 8) queue_random_reads(0, 8, 31, 32);
      if (host_b.commands.size() < 8) queue_random_reads(1, 8, 31, 32);
      if (host_a.write_commands.size() < 8) queue_random_writes(0, 8, 31, 32, STROBES_MIXED, 4);
      if (host_b.write_commands.size() < 8) queue_random_writes(1, 8, 31, 32, STROBES_MIXED, 4);
      if (source_a.beats.size() < 64) queue_packets(0, 2, 1, 2000);
      if (source_b.beats.size() < 64) queue_packets(1, 2, 1, 2000);
      if (messages_a.messages.size() < 8) queue_messages(0, 8);
      if (messages_b.messages.size() < 8) queue_messages(1, 8);
    end
    repeat (32) @(posedge clk);
  end
endtask

// Inverts one lane in use for one to four beats, now and then, while soak_bursts is set
task automatic soak_burst_errors();
  int lanes[$];
  int dir;
  forever begin
    repeat ($urandom_range(500, 3000)) @(posedge clk);
    if (soak_bursts) begin
      dir = int'($urandom_range(0, 1));
      used_lanes(dir, lanes);
      lanes.shuffle();
      if (dir == 0) channel_ab.start_burst(lanes[0], int'($urandom_range(1, 4)));
      else channel_ba.start_burst(lanes[0], int'($urandom_range(1, 4)));
      soak_burst_count++;
    end
  end
endtask

// Fresh link-up after a DOWN or a reset, with the failed lanes healed and the
// spares swapped between none and some
task automatic soak_relink();
  logic [1:0] spares;
  spares = (lane_spares == 2'b00) ? 2'($urandom_range(1, 3)) : 2'b00;
  model.okay_deadline[0] = '1;
  model.okay_deadline[1] = '1;
  model.flush_wire();
  model.flush_manager();
  set_link_down_knobs(0, 0);
  set_link_down_knobs(1, 0);
  model.traffic_link_back();
  heal_all();
  lanes_bring_up(16, spares, URA_FEC_SSC3);
endtask

function automatic string soak_event_name(int event_kind);
  case (event_kind)
    SOAK_EVENT_LANE: return "lane failure";
    SOAK_EVENT_DOWN: return "link DOWN";
    default: return "reset of one side";
  endcase
endfunction

task automatic soak_event(int event_kind);
  int side;
  side = int'($urandom_range(0, 1));
  case (event_kind)
    SOAK_EVENT_LANE: begin
      soak_bursts = 0;
      fail_random_lanes(side, 1);
      wait_recovered($sformatf("%s->%s lane failure with spare mask %b", side_name(side),
                               side_name(1 - side), lane_spares), 0);
      check_recoveries();
      recoveries_expected = 0;
    end
    SOAK_EVENT_DOWN: begin
      soak_feeding = 0;
      soak_bursts = 0;
      down_from_side(side);
      soak_relink();
    end
    default: begin
      soak_feeding = 0;
      soak_bursts = 0;
      reset_side_now(side);
      soak_relink();
    end
  endcase
  soak_feeding = 1;
  soak_bursts = 1;
endtask

// Every kind of traffic both ways under random bit errors and bursts. Each
// round has a lane failure, a link DOWN and a reset of one side in random
// order, and the spares decide whether a failure is repaired or degrades.
task automatic test_soak_mixed();
  int events[$];
  logic [1:0] spares[4] = '{2'b00, 2'b01, 2'b10, 2'b11};
  errors_expected = 1;
  set_backpressure(int'($urandom_range(0, 30)), int'($urandom_range(0, 30)),
                   int'($urandom_range(0, 20)));
  set_write_backpressure(int'($urandom_range(0, 30)), int'($urandom_range(0, 30)),
                         int'($urandom_range(0, 20)));
  set_stream_backpressure(int'($urandom_range(0, 30)), int'($urandom_range(0, 30)));
  set_message_backpressure(int'($urandom_range(0, 40)), int'($urandom_range(0, 40)));
  lanes_bring_up(16, spares[$urandom_range(0, 3)], URA_FEC_SSC3);
  channel_ab.clear_damage();
  channel_ba.clear_damage();
  channel_ab.start_random_errors(1e-5);
  channel_ba.start_random_errors(1e-5);
  soak_feeding = 1;
  soak_bursts = 1;
  fork
    soak_feed();
    soak_burst_errors();
  join_none

  for (int round = 0; round < SOAK_ROUNDS; round++) begin
    int round_events[$];
    round_events = '{SOAK_EVENT_LANE, SOAK_EVENT_DOWN, SOAK_EVENT_RESET};
    round_events.shuffle();
    events = {events, round_events};
  end
  foreach (events[i]) begin
    repeat ($urandom_range(SOAK_PHASE_MIN, SOAK_PHASE_MAX)) @(posedge clk);
    $display("cycle %0d: soak event %0d of %0d, %s", cycle, i + 1, events.size(),
             soak_event_name(events[i]));
    soak_event(events[i]);
  end
  repeat ($urandom_range(SOAK_PHASE_MIN, SOAK_PHASE_MAX)) @(posedge clk);

  // Drain with the errors still on, then a clean end
  soak_feeding = 0;
  soak_bursts = 0;
  drain(DRAIN_TIMEOUT);
  channel_ab.stop_random_errors();
  channel_ba.stop_random_errors();
  repeat (200) @(posedge clk);
  if (!all_idle()) tb_fail("ports busy after the soak drained");
  check_lanes_status("soak end");
  check_recoveries();
  $display("soak: damaged flits A->B %0d B->A %0d, uncorrectable A->B %0d B->A %0d, bursts %0d",
           channel_ab.damaged_flits, channel_ba.damaged_flits, channel_ab.uncorrectable_flits,
           channel_ba.uncorrectable_flits, soak_burst_count);
  traffic_summary();
endtask

// Goodput -----------------------------------------------------------------------

bit goodput_feeding;
int goodput_failures;

task automatic feed_packets(bit both, int length);
  while (goodput_feeding) begin
    if (source_a.beats.size() < 128) source_a.queue_packet(length);
    if (both && source_b.beats.size() < 128) source_b.queue_packet(length);
    @(posedge clk);
  end
endtask

task automatic measure_goodput(int lanes, int divider, ura_fec_e fec, bit both, int length);
  int payload, window, warmup;
  longint unsigned bytes_ab, bytes_ba, start;
  real capacity, percent_ab, percent_ba, percent;
  string line;
  payload = (fec == URA_FEC_SSC3) ? URA_PAYLOAD_FEC_BYTES : URA_PAYLOAD_MAX_BYTES;
  set_rate(divider);
  window = GOODPUT_WINDOW_FLITS * divider * URA_NUM_LANES / lanes;
  warmup = GOODPUT_WARMUP_FLITS * divider * URA_NUM_LANES / lanes;
  capacity = real'(payload) * real'(lanes) / real'(URA_NUM_LANES) / real'(divider);
  goodput_feeding = 1;
  fork
    feed_packets(both, length);
  join_none
  repeat (warmup) @(posedge clk);
  bytes_ab = sink_b.bytes;
  bytes_ba = sink_a.bytes;
  start = cycle;
  repeat (window) @(posedge clk);
  bytes_ab = sink_b.bytes - bytes_ab;
  bytes_ba = sink_a.bytes - bytes_ba;
  percent_ab = 100.0 * real'(bytes_ab) / (capacity * real'(cycle - start));
  percent_ba = 100.0 * real'(bytes_ba) / (capacity * real'(cycle - start));
  percent = (both && percent_ba < percent_ab) ? percent_ba : percent_ab;
  goodput_feeding = 0;
  drain(DRAIN_TIMEOUT);
  line = $sformatf("goodput lanes=%0d rate=%s fec=%s dir=%s pkt=%0d: %0.1f%%", lanes,
                   divider == 1 ? "2.048" : "0.512", fec == URA_FEC_SSC3 ? "on" : "off",
                   both ? "both" : "one", length, percent);
  if (length >= 1024) begin
    $display("%s (target 95%%)%s", line, both ?
             $sformatf(" [A->B %0.1f%%, B->A %0.1f%%]", percent_ab, percent_ba) : "");
    if (percent < GOODPUT_TARGET_PERCENT) goodput_failures++;
  end else begin
    $display("%s (shorter packet, reported only)%s", line, both ?
             $sformatf(" [A->B %0.1f%%, B->A %0.1f%%]", percent_ab, percent_ba) : "");
  end
endtask

task automatic goodput_at(int lanes);
  int lengths[4] = '{64, 256, 1024, 4096};
  int dividers[2] = '{1, 4};
  ura_fec_e modes[2] = '{URA_FEC_SSC3, URA_FEC_NONE};
  goodput_failures = 0;
  set_stream_backpressure(0, 0);
  source_a.sparse = 0;
  source_b.sparse = 0;
  for (int m = 0; m < 2; m++) begin
    if (m != 0) link_down_both();
    link_up_lanes(lanes, modes[m]);
    for (int r = 0; r < 2; r++) begin
      for (int both = 0; both < 2; both++) begin
        foreach (lengths[k]) measure_goodput(lanes, dividers[r], modes[m], 1'(both), lengths[k]);
      end
    end
  end
  set_rate(1);
  traffic_summary();
  if (goodput_failures != 0) begin
    tb_fail($sformatf("%0d goodput figures for 1 KB and longer packets below 95%%",
                      goodput_failures));
  end
endtask

task automatic test_stream_goodput_16();
  goodput_at(16);
endtask

task automatic test_stream_goodput_8();
  goodput_at(8);
endtask

task automatic test_stream_goodput_4();
  goodput_at(4);
endtask

// Latency -----------------------------------------------------------------------

localparam int SECOND_SLOT_PAIRS = 4;
localparam int SECOND_SLOT_PROBES = 96;

// Worst figure of each probed kind, and the largest miss of a bound. Ties
// keep the first miss found, so the failure line does not move with the seed.
int latency_kind_tx[string];
int latency_kind_rx[string];
int latency_misses;
int latency_worst_excess;
string latency_worst_miss;

function automatic void latency_bound(string figure, int cycles, int bound);
  if (cycles > bound) begin
    latency_misses++;
    if (cycles - bound > latency_worst_excess) begin
      latency_worst_excess = cycles - bound;
      latency_worst_miss = $sformatf("%s %0d cycles, target %0d", figure, cycles, bound);
    end
  end
endfunction

// One probe: the near port's valid cycle, the far port's valid cycle, and
// the flit that carried the slot
task automatic latency_probe(string kind, int dir, int chan, longint unsigned near_cycle,
                             longint unsigned far_cycle, bit check_tx, ref int worst_tx,
                             ref int worst_rx);
  longint unsigned arrival;
  int tx_cycles, rx_cycles;
  if (model.slot_probe[dir][chan]) tb_fail($sformatf("latency probe saw no %s slot", kind));
  if (near_cycle == 0 || far_cycle == 0) tb_fail($sformatf("latency probe missed %s", kind));
  arrival = (dir == 0) ? channel_ab.arrival_of(model.slot_beat[dir][chan]) :
      channel_ba.arrival_of(model.slot_beat[dir][chan]);
  if (arrival == 0) tb_fail($sformatf("latency probe lost the arrival of the %s flit", kind));
  tx_cycles = int'(model.slot_cycle[dir][chan] - near_cycle);
  rx_cycles = int'(far_cycle - arrival);
  $display("latency %s %s->%s slot at payload byte %0d: to PHY %0d cycles (target 6), PHY to valid %0d cycles (target 8)",
           kind, side_name(dir), side_name(1 - dir), model.slot_offset[dir][chan], tx_cycles,
           rx_cycles);
  if (check_tx && tx_cycles > worst_tx) worst_tx = tx_cycles;
  if (rx_cycles > worst_rx) worst_rx = rx_cycles;
  if (check_tx && (!latency_kind_tx.exists(kind) || tx_cycles > latency_kind_tx[kind])) begin
    latency_kind_tx[kind] = tx_cycles;
  end
  if (!latency_kind_rx.exists(kind) || rx_cycles > latency_kind_rx[kind]) begin
    latency_kind_rx[kind] = rx_cycles;
  end
endtask

task automatic arm_slot(int dir, int chan);
  model.slot_probe[dir][chan] = 1;
  if (dir == 0) channel_ab.record_arrival = 1;
  else channel_ba.record_arrival = 1;
endtask

// Lone AR and message records at one lane rate, a beat every divider cycles.
// The targets are 6 + 2 x (D - 1) cycles to the PHY and 8 + (D - 1) from it,
// and a marker beat falling in between may add D - 1 to the first. Half the
// probes start just after a marker beat and half just before one.
task automatic rate_latency(int divider);
  int tx_bound, rx_bound, marker_bound;
  int worst_clear_tx, worst_marker_tx, worst_rate_rx;
  tx_bound = 6 + 2 * (divider - 1);
  marker_bound = tx_bound + (divider - 1);
  rx_bound = 8 + (divider - 1);
  worst_clear_tx = 0;
  worst_marker_tx = 0;
  worst_rate_rx = 0;
  set_rate(divider);
  for (int probe = 0; probe < 16; probe++) begin
    int side, position, tx_cycles, rx_cycles;
    bit near_marker, message;
    string kind;
    side = probe % 2;
    message = 1'((probe / 2) % 2);
    near_marker = (probe >= 8);
    position = near_marker ? int'(DEFAULT_MARKER_INTERVAL) - 1 - (probe / 4) % 2 : 8;
    kind = $sformatf("%s (rate divider %0d, %s)", message ? "message" : "AR", divider,
                     near_marker ? "before a marker" : "after a marker");
    repeat ($urandom_range(100, 300)) @(posedge clk);
    if (side == 0) wait (monitor_ab.period_beat == position);
    else wait (monitor_ba.period_beat == position);
    tx_cycles = 0;
    rx_cycles = 0;
    if (message) begin
      arm_slot(side, int'(URA_CHAN_MSG));
      if (side == 0) begin
        messages_a.probe_cycle = 0;
        messages_a.probe_armed = 1;
        messages_b.out_probe_cycle = 0;
        messages_b.out_probe_armed = 1;
      end else begin
        messages_b.probe_cycle = 0;
        messages_b.probe_armed = 1;
        messages_a.out_probe_cycle = 0;
        messages_a.out_probe_armed = 1;
      end
      queue_messages(side, 1);
      drain(DRAIN_TIMEOUT);
      if (side == 0) begin
        latency_probe(kind, 0, int'(URA_CHAN_MSG), messages_a.probe_cycle,
                      messages_b.out_probe_cycle, 1, tx_cycles, rx_cycles);
        messages_a.probe_armed = 0;
        messages_b.out_probe_armed = 0;
      end else begin
        latency_probe(kind, 1, int'(URA_CHAN_MSG), messages_b.probe_cycle,
                      messages_a.out_probe_cycle, 1, tx_cycles, rx_cycles);
        messages_b.probe_armed = 0;
        messages_a.out_probe_armed = 0;
      end
    end else begin
      arm_slot(side, int'(URA_CHAN_AR));
      if (side == 0) begin
        host_a.ar_probe.arm();
        memory_b.ar_probe.arm();
      end else begin
        host_b.ar_probe.arm();
        memory_a.ar_probe.arm();
      end
      queue_read(side, make_read(int'(BURST_INCR), 0, 4, -1));
      drain(DRAIN_TIMEOUT);
      if (side == 0) begin
        latency_probe(kind, 0, int'(URA_CHAN_AR), host_a.ar_probe.at, memory_b.ar_probe.at, 1,
                      tx_cycles, rx_cycles);
        host_a.ar_probe.disarm();
        memory_b.ar_probe.disarm();
      end else begin
        latency_probe(kind, 1, int'(URA_CHAN_AR), host_b.ar_probe.at, memory_a.ar_probe.at, 1,
                      tx_cycles, rx_cycles);
        host_b.ar_probe.disarm();
        memory_a.ar_probe.disarm();
      end
    end
    if (near_marker && tx_cycles > worst_marker_tx) worst_marker_tx = tx_cycles;
    if (!near_marker && tx_cycles > worst_clear_tx) worst_clear_tx = tx_cycles;
    if (rx_cycles > worst_rate_rx) worst_rate_rx = rx_cycles;
  end
  set_rate(1);
  $display("METRIC latency_tx_divider%0d %0d cycles, target %0d (%0d with a marker beat: %0d)",
           divider, worst_clear_tx, tx_bound, marker_bound, worst_marker_tx);
  $display("METRIC latency_rx_divider%0d %0d cycles, target %0d", divider, worst_rate_rx,
           rx_bound);

  latency_bound($sformatf("to the PHY at rate divider %0d", divider), worst_clear_tx, tx_bound);
  latency_bound($sformatf("to the PHY next to a marker at rate divider %0d", divider),
                worst_marker_tx, marker_bound);
  latency_bound($sformatf("from the PHY at rate divider %0d", divider), worst_rate_rx, rx_bound);
endtask

task automatic test_latency_all_kinds();
  string kinds[7] = '{"AR", "R", "AW", "W", "B", "stream", "message"};
  int worst_tx, worst_rx, worst_pair_rx, worst_second_rx;
  int second_slots;
  worst_tx = 0;
  worst_rx = 0;
  worst_pair_rx = 0;
  worst_second_rx = 0;
  second_slots = 0;
  latency_kind_tx.delete();
  latency_kind_rx.delete();
  latency_misses = 0;
  latency_worst_excess = 0;
  latency_worst_miss = "";
  for (int probe = 0; probe < 8; probe++) begin
    int side, peer;
    side = probe % 2;
    peer = 1 - side;
    repeat ($urandom_range(100, 600)) @(posedge clk);
    if (probe >= 4) begin
      if (side == 0) wait (monitor_ab.period_beat == DEFAULT_MARKER_INTERVAL - 2 - probe / 2);
      else wait (monitor_ba.period_beat == DEFAULT_MARKER_INTERVAL - 2 - probe / 2);
    end

    // AR then R
    arm_slot(side, int'(URA_CHAN_AR));
    arm_slot(peer, int'(URA_CHAN_R));
    if (side == 0) begin
      host_a.ar_probe.arm();
      memory_b.ar_probe.arm();
      memory_b.r_probe.arm();
      host_a.r_probe.arm();
    end else begin
      host_b.ar_probe.arm();
      memory_a.ar_probe.arm();
      memory_a.r_probe.arm();
      host_b.r_probe.arm();
    end
    queue_read(side, make_read(int'(BURST_INCR), 0, 4, -1));
    drain(DRAIN_TIMEOUT);
    if (side == 0) begin
      latency_probe("AR", 0, int'(URA_CHAN_AR), host_a.ar_probe.at, memory_b.ar_probe.at, 1,
                    worst_tx, worst_rx);
      latency_probe("R", 1, int'(URA_CHAN_R), memory_b.r_probe.at, host_a.r_probe.at, 1,
                    worst_tx, worst_rx);
      host_a.ar_probe.disarm();
      memory_b.ar_probe.disarm();
      memory_b.r_probe.disarm();
      host_a.r_probe.disarm();
    end else begin
      latency_probe("AR", 1, int'(URA_CHAN_AR), host_b.ar_probe.at, memory_a.ar_probe.at, 1,
                    worst_tx, worst_rx);
      latency_probe("R", 0, int'(URA_CHAN_R), memory_a.r_probe.at, host_b.r_probe.at, 1,
                    worst_tx, worst_rx);
      host_b.ar_probe.disarm();
      memory_a.ar_probe.disarm();
      memory_a.r_probe.disarm();
      host_b.r_probe.disarm();
    end

    // AW, then W alone once the AW is at the far memory, then B
    repeat ($urandom_range(50, 200)) @(posedge clk);
    arm_slot(side, int'(URA_CHAN_AW));
    if (side == 0) begin
      host_a.w_gap_percent = 100;
      host_a.aw_probe.arm();
      memory_b.aw_probe.arm();
    end else begin
      host_b.w_gap_percent = 100;
      host_b.aw_probe.arm();
      memory_a.aw_probe.arm();
    end
    queue_write(side, make_write(int'(BURST_INCR), 0, 4, -1, STROBES_FULL));
    repeat (60) @(posedge clk);
    arm_slot(side, int'(URA_CHAN_W));
    arm_slot(peer, int'(URA_CHAN_B));
    if (side == 0) begin
      latency_probe("AW", 0, int'(URA_CHAN_AW), host_a.aw_probe.at, memory_b.aw_probe.at, 1,
                    worst_tx, worst_rx);
      host_a.w_probe.arm();
      memory_b.w_probe.arm();
      memory_b.b_probe.arm();
      host_a.b_probe.arm();
      host_a.w_gap_percent = 0;
    end else begin
      latency_probe("AW", 1, int'(URA_CHAN_AW), host_b.aw_probe.at, memory_a.aw_probe.at, 1,
                    worst_tx, worst_rx);
      host_b.w_probe.arm();
      memory_a.w_probe.arm();
      memory_a.b_probe.arm();
      host_b.b_probe.arm();
      host_b.w_gap_percent = 0;
    end
    drain(DRAIN_TIMEOUT);
    if (side == 0) begin
      latency_probe("W", 0, int'(URA_CHAN_W), host_a.w_probe.at, memory_b.w_probe.at, 1,
                    worst_tx, worst_rx);
      latency_probe("B", 1, int'(URA_CHAN_B), memory_b.b_probe.at, host_a.b_probe.at, 1,
                    worst_tx, worst_rx);
      host_a.aw_probe.disarm();
      memory_b.aw_probe.disarm();
      host_a.w_probe.disarm();
      memory_b.w_probe.disarm();
      memory_b.b_probe.disarm();
      host_a.b_probe.disarm();
    end else begin
      latency_probe("W", 1, int'(URA_CHAN_W), host_b.w_probe.at, memory_a.w_probe.at, 1,
                    worst_tx, worst_rx);
      latency_probe("B", 0, int'(URA_CHAN_B), memory_a.b_probe.at, host_b.b_probe.at, 1,
                    worst_tx, worst_rx);
      host_b.aw_probe.disarm();
      memory_a.aw_probe.disarm();
      host_b.w_probe.disarm();
      memory_a.w_probe.disarm();
      memory_a.b_probe.disarm();
      host_b.b_probe.disarm();
    end

    // Stream packet and message
    repeat ($urandom_range(50, 200)) @(posedge clk);
    arm_slot(side, int'(URA_CHAN_STRM));
    if (side == 0) begin
      source_a.probe_cycle = 0;
      source_a.probe_armed = 1;
      sink_b.probe_cycle = 0;
      sink_b.probe_armed = 1;
      // One 40-byte beat, so the far sink's valid follows the slot's own flit
      source_a.sparse = 0;
      source_a.queue_packet(40);
    end else begin
      source_b.probe_cycle = 0;
      source_b.probe_armed = 1;
      sink_a.probe_cycle = 0;
      sink_a.probe_armed = 1;
      // One 40-byte beat, so the far sink's valid follows the slot's own flit
      source_b.sparse = 0;
      source_b.queue_packet(40);
    end
    drain(DRAIN_TIMEOUT);
    if (side == 0) begin
      latency_probe("stream", 0, int'(URA_CHAN_STRM), source_a.probe_cycle, sink_b.probe_cycle, 1,
                    worst_tx, worst_rx);
      source_a.probe_armed = 0;
      source_a.sparse = 1;
      sink_b.probe_armed = 0;
    end else begin
      latency_probe("stream", 1, int'(URA_CHAN_STRM), source_b.probe_cycle, sink_a.probe_cycle, 1,
                    worst_tx, worst_rx);
      source_b.probe_armed = 0;
      source_b.sparse = 1;
      sink_a.probe_armed = 0;
    end
    repeat ($urandom_range(50, 200)) @(posedge clk);
    arm_slot(side, int'(URA_CHAN_MSG));
    if (side == 0) begin
      messages_a.probe_cycle = 0;
      messages_a.probe_armed = 1;
      messages_b.out_probe_cycle = 0;
      messages_b.out_probe_armed = 1;
    end else begin
      messages_b.probe_cycle = 0;
      messages_b.probe_armed = 1;
      messages_a.out_probe_cycle = 0;
      messages_a.out_probe_armed = 1;
    end
    queue_messages(side, 1);
    drain(DRAIN_TIMEOUT);
    if (side == 0) begin
      latency_probe("message", 0, int'(URA_CHAN_MSG), messages_a.probe_cycle,
                    messages_b.out_probe_cycle, 1, worst_tx, worst_rx);
      messages_a.probe_armed = 0;
      messages_b.out_probe_armed = 0;
    end else begin
      latency_probe("message", 1, int'(URA_CHAN_MSG), messages_b.probe_cycle,
                    messages_a.out_probe_cycle, 1, worst_tx, worst_rx);
      messages_b.probe_armed = 0;
      messages_a.out_probe_armed = 0;
    end
  end

  // Full-rate figures by kind
  foreach (kinds[k]) begin
    string name;
    if (!latency_kind_tx.exists(kinds[k])) tb_fail({"latency probe recorded no ", kinds[k]});
    name = kinds[k].tolower();
    $display("METRIC latency_tx_%s %0d cycles, target 6", name, latency_kind_tx[kinds[k]]);
    $display("METRIC latency_rx_%s %0d cycles, target 8", name, latency_kind_rx[kinds[k]]);
    latency_bound({kinds[k], " to the PHY"}, latency_kind_tx[kinds[k]], 6);
    latency_bound({kinds[k], " from the PHY"}, latency_kind_rx[kinds[k]], 8);
  end

  // Second slot of a flit: an AR and a message offered 0 to 3 cycles apart, in
  // either order, with a beat every second or fourth cycle. On an idle link
  // the lanes unit takes a lone slot's flit at once, so two AW records go 1 to
  // 3 cycles apart just ahead. Sent together they would share one flit, and
  // apart each takes a flit of its own, one in the flit register and one in
  // the hold register, so the pair collects in the formatter's front flit.
  // Only some offsets put the two in one flit, and we probe until enough did.
  for (int probe = 0; probe < SECOND_SLOT_PROBES && second_slots < SECOND_SLOT_PAIRS; probe++) begin
    int side, gap, divider, spacing;
    bit message_first;
    int dummy_tx, rx_ar, rx_msg;
    string first_kind;
    side = probe % 2;
    message_first = 1'((probe / 2) % 2);
    if (message_first) first_kind = "message";
    else first_kind = "AR";
    gap = (probe / 4) % 4;
    divider = ((probe / 16) % 2 == 0) ? 2 : 4;
    spacing = 1 + (probe / 32) % 3;
    set_rate(divider);
    repeat ($urandom_range(100, 300)) @(posedge clk);
    arm_slot(side, int'(URA_CHAN_AR));
    arm_slot(side, int'(URA_CHAN_MSG));
    if (side == 0) begin
      host_a.ar_probe.arm();
      memory_b.ar_probe.arm();
      messages_a.probe_cycle = 0;
      messages_a.probe_armed = 1;
      messages_b.out_probe_cycle = 0;
      messages_b.out_probe_armed = 1;
    end else begin
      host_b.ar_probe.arm();
      memory_a.ar_probe.arm();
      messages_b.probe_cycle = 0;
      messages_b.probe_armed = 1;
      messages_a.out_probe_cycle = 0;
      messages_a.out_probe_armed = 1;
    end
    @(negedge clk);
    if (side == 0) host_a.w_gap_percent = 100;
    else host_b.w_gap_percent = 100;
    queue_write(side, make_write(int'(BURST_INCR), 0, 4, -1, STROBES_FULL));
    repeat (spacing) @(negedge clk);
    queue_write(side, make_write(int'(BURST_INCR), 0, 4, -1, STROBES_FULL));
    @(negedge clk);
    if (message_first) queue_messages(side, 1);
    else queue_read(side, make_read(int'(BURST_INCR), 0, 4, -1));
    repeat (gap) @(negedge clk);
    if (message_first) queue_read(side, make_read(int'(BURST_INCR), 0, 4, -1));
    else queue_messages(side, 1);
    repeat (20) @(negedge clk);
    if (side == 0) host_a.w_gap_percent = 0;
    else host_b.w_gap_percent = 0;
    drain(DRAIN_TIMEOUT);
    dummy_tx = 0;
    rx_ar = 0;
    rx_msg = 0;
    if (side == 0) begin
      latency_probe($sformatf("AR (rate divider %0d)", divider), 0, int'(URA_CHAN_AR),
                    host_a.ar_probe.at, memory_b.ar_probe.at, 0, dummy_tx, rx_ar);
      latency_probe($sformatf("message (rate divider %0d)", divider), 0, int'(URA_CHAN_MSG),
                    messages_a.probe_cycle, messages_b.out_probe_cycle, 0, dummy_tx, rx_msg);
      host_a.ar_probe.disarm();
      memory_b.ar_probe.disarm();
      messages_a.probe_armed = 0;
      messages_b.out_probe_armed = 0;
    end else begin
      latency_probe($sformatf("AR (rate divider %0d)", divider), 1, int'(URA_CHAN_AR),
                    host_b.ar_probe.at, memory_a.ar_probe.at, 0, dummy_tx, rx_ar);
      latency_probe($sformatf("message (rate divider %0d)", divider), 1, int'(URA_CHAN_MSG),
                    messages_b.probe_cycle, messages_a.out_probe_cycle, 0, dummy_tx, rx_msg);
      host_b.ar_probe.disarm();
      memory_a.ar_probe.disarm();
      messages_b.probe_armed = 0;
      messages_a.out_probe_armed = 0;
    end
    if (model.slot_beat[side][URA_CHAN_AR] == model.slot_beat[side][URA_CHAN_MSG]) begin
      int second_rx;
      second_slots++;
      second_rx = (model.slot_offset[side][URA_CHAN_MSG] > model.slot_offset[side][URA_CHAN_AR]) ?
          rx_msg : rx_ar;
      $display("latency pair %0d offered %0d cycles apart, %s first, shared a flit: second slot PHY to valid %0d cycles",
               second_slots, gap, first_kind, second_rx);
      if (second_rx > worst_second_rx) worst_second_rx = second_rx;
    end
    if (rx_ar > worst_pair_rx) worst_pair_rx = rx_ar;
    if (rx_msg > worst_pair_rx) worst_pair_rx = rx_msg;
  end
  set_rate(1);
  if (worst_pair_rx > worst_rx) worst_rx = worst_pair_rx;
  $display("METRIC latency_rx_pairs %0d cycles, target 8", worst_pair_rx);
  $display("METRIC latency_rx_second_slot %0d cycles, target 8, %0d pairs in one flit",
           worst_second_rx, second_slots);
  latency_bound("AR and message pairs from the PHY", worst_pair_rx, 8);
  latency_bound("second slot from the PHY", worst_second_rx, 8);

  // Lone records at 1.024, 0.512 and 0.256 Gb/s per lane
  for (int rate_step = 1; rate_step < 4; rate_step++) begin
    rate_latency(1 << rate_step);
  end

  $display("latency worst: to PHY %0d cycles (target 6), PHY to valid %0d cycles (target 8), second slots %0d with worst %0d, %0d figures over target",
           worst_tx, worst_rx, second_slots, worst_second_rx, latency_misses);
  if (second_slots < SECOND_SLOT_PAIRS) begin
    tb_fail($sformatf("only %0d of %0d probes put an AR and a message in one flit, %0d wanted",
                      second_slots, SECOND_SLOT_PROBES, SECOND_SLOT_PAIRS));
  end
  if (latency_misses != 0) tb_fail({"latency over target, largest miss ", latency_worst_miss});
endtask

// Idle-link latency at a beat interval of D cycles: to the PHY at most
// 6 + 2 (D - 1) cycles, or 6 + 3 (D - 1) when the PHY takes a marker beat
// between the offer and the flit, and from the PHY at most 8 + (D - 1)
localparam int REDUCED_RATE_PROBES = 12;

task automatic test_latency_reduced_rates();
  int dividers[3] = '{2, 4, 8};
  int worst_clear[3], worst_marker[3], worst_rx[3], clear_count[3], marker_count[3];
  string missed;
  missed = "";
  for (int r = 0; r < 3; r++) begin
    int divider, clear_limit, marker_limit, rx_limit;
    divider = dividers[r];
    clear_limit = 6 + 2 * (divider - 1);
    marker_limit = 6 + 3 * (divider - 1);
    rx_limit = 8 + (divider - 1);
    worst_clear[r] = 0;
    worst_marker[r] = 0;
    worst_rx[r] = 0;
    clear_count[r] = 0;
    marker_count[r] = 0;
    set_rate(divider);
    repeat (500) @(posedge clk);
    for (int probe = 0; probe < REDUCED_RATE_PROBES; probe++) begin
      int side, peer, tx_cycles, rx_cycles, tx_limit, marker_met;
      bit message;
      longint unsigned taken, offered;
      side = probe % 2;
      peer = 1 - side;
      message = 1'((probe / 2) % 2);
      tx_cycles = 0;
      rx_cycles = 0;

      // Random moments first, then offers that meet a marker beat, each at
      // a random phase of the ready strobe
      repeat ($urandom_range(100, 400)) @(posedge clk);
      if (probe >= REDUCED_RATE_PROBES / 2) begin
        if (side == 0) wait (monitor_ab.period_beat == DEFAULT_MARKER_INTERVAL - 1 - probe % 3);
        else wait (monitor_ba.period_beat == DEFAULT_MARKER_INTERVAL - 1 - probe % 3);
      end
      repeat ($urandom_range(0, divider - 1)) @(posedge clk);
      @(negedge clk);
      if (message) begin
        arm_slot(side, int'(URA_CHAN_MSG));
        if (side == 0) begin
          messages_a.probe_cycle = 0;
          messages_a.probe_armed = 1;
          messages_b.out_probe_cycle = 0;
          messages_b.out_probe_armed = 1;
        end else begin
          messages_b.probe_cycle = 0;
          messages_b.probe_armed = 1;
          messages_a.out_probe_cycle = 0;
          messages_a.out_probe_armed = 1;
        end
        queue_messages(side, 1);
      end else begin
        arm_slot(side, int'(URA_CHAN_AR));
        if (side == 0) begin
          host_a.ar_probe.arm();
          memory_b.ar_probe.arm();
        end else begin
          host_b.ar_probe.arm();
          memory_a.ar_probe.arm();
        end
        queue_read(side, make_read(int'(BURST_INCR), 0, 4, -1));
      end
      drain(DRAIN_TIMEOUT);
      if (message) begin
        if (side == 0) begin
          latency_probe($sformatf("message (rate divider %0d)", divider), 0, int'(URA_CHAN_MSG),
                        messages_a.probe_cycle, messages_b.out_probe_cycle, 1, tx_cycles,
                        rx_cycles);
          messages_a.probe_armed = 0;
          messages_b.out_probe_armed = 0;
        end else begin
          latency_probe($sformatf("message (rate divider %0d)", divider), 1, int'(URA_CHAN_MSG),
                        messages_b.probe_cycle, messages_a.out_probe_cycle, 1, tx_cycles,
                        rx_cycles);
          messages_b.probe_armed = 0;
          messages_a.out_probe_armed = 0;
        end
      end else begin
        if (side == 0) begin
          latency_probe($sformatf("AR (rate divider %0d)", divider), 0, int'(URA_CHAN_AR),
                        host_a.ar_probe.at, memory_b.ar_probe.at, 1, tx_cycles, rx_cycles);
          host_a.ar_probe.disarm();
          memory_b.ar_probe.disarm();
        end else begin
          latency_probe($sformatf("AR (rate divider %0d)", divider), 1, int'(URA_CHAN_AR),
                        host_b.ar_probe.at, memory_a.ar_probe.at, 1, tx_cycles, rx_cycles);
          host_b.ar_probe.disarm();
          memory_a.ar_probe.disarm();
        end
      end

      // Sort the record by what the monitor saw between its offer and its flit
      taken = model.slot_cycle[side][message ? URA_CHAN_MSG : URA_CHAN_AR];
      offered = taken - longint'(tx_cycles);
      marker_met = (side == 0) ? monitor_ab.marker_between(offered, taken) :
          monitor_ba.marker_between(offered, taken);
      if (marker_met < 0) begin
        tb_fail($sformatf("latency probe at divider %0d: the marker history of %s->%s does not reach back to cycle %0d",
                          divider, side_name(side), side_name(peer), offered));
      end
      $display("latency %s %s->%s at divider %0d: offered at cycle %0d, flit taken at cycle %0d, %s",
               message ? "message" : "AR", side_name(side), side_name(peer), divider, offered,
               taken, (marker_met == 1) ? "a marker beat on the way" : "no marker beat on the way");
      tx_limit = (marker_met == 1) ? marker_limit : clear_limit;
      if (tx_cycles > tx_limit || rx_cycles > rx_limit) begin
        missed = {missed, $sformatf("; %s %s->%s at divider %0d %s: to PHY %0d (limit %0d), from PHY %0d (limit %0d), offered at cycle %0d",
                                    message ? "message" : "AR", side_name(side), side_name(peer),
                                    divider, (marker_met == 1) ? "with a marker beat" :
                                    "without a marker beat", tx_cycles, tx_limit, rx_cycles,
                                    rx_limit, offered)};
      end
      if (marker_met == 1) begin
        marker_count[r]++;
        if (tx_cycles > worst_marker[r]) worst_marker[r] = tx_cycles;
      end else begin
        clear_count[r]++;
        if (tx_cycles > worst_clear[r]) worst_clear[r] = tx_cycles;
      end
      if (rx_cycles > worst_rx[r]) worst_rx[r] = rx_cycles;
    end
    $display("METRIC latency_tx_divider%0d %0d cycles, limit %0d, %0d records without a marker beat on the way",
             divider, worst_clear[r], clear_limit, clear_count[r]);
    $display("METRIC latency_tx_marker_divider%0d %0d cycles, limit %0d, %0d records with a marker beat on the way",
             divider, worst_marker[r], marker_limit, marker_count[r]);
    $display("METRIC latency_rx_divider%0d %0d cycles, limit %0d", divider, worst_rx[r], rx_limit);

    // Both cases must have been met, or the bounds went unchecked
    if (clear_count[r] == 0 || marker_count[r] == 0) begin
      missed = {missed, $sformatf("; stimulus at divider %0d: %0d records without and %0d with a marker beat on the way, both cases wanted",
                                  divider, clear_count[r], marker_count[r])};
    end
  end
  set_rate(1);
  if (missed != "") tb_fail({"reduced-rate latency out of bounds or unchecked", missed});
endtask

// Test selection for this group
// Responses past blocked requests --------------------------------------------

// Memory A takes no AR and no AW, so host B's requests fill side A's AR, AW
// and W queues and wait at side B without credit. Host A's reads and writes
// to memory B must still complete, since their R and B responses leave side
// B on the response VC.
task automatic test_responses_past_requests();
  longint unsigned start, blocked;
  memory_a.ar_stall_percent = 100;
  memory_a.aw_stall_percent = 100;
  for (int i = 0; i < 48; i++) queue_read(1, make_read(int'(BURST_INCR), 7, 4, i % 16));
  for (int i = 0; i < 32; i++) queue_write(1, make_write(int'(BURST_INCR), 7, 4, i % 16, STROBES_FULL));
  start = cycle;
  while (!(flit_check[1].sent[URA_CHAN_AR] - flit_check[0].freed[URA_CHAN_AR] == URA_DEPTH_AR &&
           flit_check[1].sent[URA_CHAN_AW] - flit_check[0].freed[URA_CHAN_AW] == URA_DEPTH_AW)) begin
    if (cycle - start > 100_000) begin
      tb_fail($sformatf("side A request queues not full: AR %0d sent %0d freed, AW %0d sent %0d freed",
                        flit_check[1].sent[URA_CHAN_AR], flit_check[0].freed[URA_CHAN_AR],
                        flit_check[1].sent[URA_CHAN_AW], flit_check[0].freed[URA_CHAN_AW]));
    end
    @(posedge clk);
  end
  repeat (500) @(posedge clk);
  blocked = flit_check[1].sent[URA_CHAN_AR] + flit_check[1].sent[URA_CHAN_AW] +
      flit_check[1].sent[URA_CHAN_W];
  $display("cycle %0d: side A holds %0d AR, %0d AW and %0d W records from side B, host B %0d reads and %0d writes outstanding",
           cycle, flit_check[1].sent[URA_CHAN_AR] - flit_check[0].freed[URA_CHAN_AR],
           flit_check[1].sent[URA_CHAN_AW] - flit_check[0].freed[URA_CHAN_AW],
           flit_check[1].sent[URA_CHAN_W] - flit_check[0].freed[URA_CHAN_W],
           model.host_outstanding(1), model.host_writes_outstanding(1));

  // A's traffic while B's requests stay blocked
  set_backpressure(0, 20, 4);
  memory_a.ar_stall_percent = 100;
  memory_a.aw_stall_percent = 100;
  queue_random_reads(0, 300, 15, 32);
  queue_random_writes(0, 150, 15, 32, STROBES_MIXED, 4);
  start = cycle;
  while (!host_a.idle()) begin
    if (cycle - start > 200_000) begin
      tb_fail($sformatf("host A not done after %0d cycles with host B's requests blocked: %0d reads and %0d writes outstanding, %0d reads and %0d writes queued",
                        cycle - start, model.host_outstanding(0), model.host_writes_outstanding(0),
                        host_a.commands.size(), host_a.write_commands.size()));
    end
    @(posedge clk);
  end
  $display("host A: 300 reads and 150 writes done in %0d cycles with host B's requests blocked",
           cycle - start);
  if (flit_check[1].sent[URA_CHAN_AR] + flit_check[1].sent[URA_CHAN_AW] +
      flit_check[1].sent[URA_CHAN_W] != blocked || host_b.idle()) begin
    tb_fail("stimulus: host B's requests did not stay blocked while host A's traffic ran");
  end

  memory_a.ar_stall_percent = 0;
  memory_a.aw_stall_percent = 0;
  drain(DRAIN_TIMEOUT);
endtask

function automatic bit traffic_has(string name);
  return name inside {"writes_random", "writes_narrow_strobes", "reads_writes_both_ways",
                      "stream_random", "messages", "all_traffic",
                      "reset_each_side_all_traffic", "down_all_ports", "write_orphan_down",
                      "stream_goodput_16", "stream_goodput_8", "stream_goodput_4",
                      "latency_all_kinds", "soak_mixed", "latency_reduced_rates",
                      "responses_past_requests"};
endfunction

function automatic void traffic_setup(string name);
  if (name == "soak_mixed") begin
    watchdog_limit = 6_000_000;
    custom_link_up = 1;
    monitor_ab.exits_allowed = 1;
    monitor_ba.exits_allowed = 1;
  end else if (name inside {"stream_goodput_16", "stream_goodput_8", "stream_goodput_4"}) begin
    watchdog_limit = 20_000_000;
    custom_link_up = 1;
  end else if (name == "latency_reduced_rates") begin
    watchdog_limit = 150_000;
  end else begin
    watchdog_limit = 6_000_000;
  end
endfunction

`URA_TEST(writes_random)
`URA_TEST(responses_past_requests)
`URA_TEST(writes_narrow_strobes)
`URA_TEST(reads_writes_both_ways)
`URA_TEST(stream_random)
`URA_TEST(messages)
`URA_TEST(all_traffic)
`URA_TEST(reset_each_side_all_traffic)
`URA_TEST(down_all_ports)
`URA_TEST(write_orphan_down)
`URA_TEST(stream_goodput_16)
`URA_TEST(stream_goodput_8)
`URA_TEST(stream_goodput_4)
`URA_TEST(latency_all_kinds)
`URA_TEST(soak_mixed)
`URA_TEST(latency_reduced_rates)
