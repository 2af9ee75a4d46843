// Flow control, register boundary and interaction tests, included in tb_top

// Every ready at once ---------------------------------------------------------

localparam int STALL_ROUNDS = 5;
localparam int STALL_KNOBS = 14;

// Readies the testbench drives: per side RREADY, BREADY, the far memory's
// ARREADY, AWREADY and WREADY, the sink's TREADY and msg_out_ready
function automatic void set_ready_stall(int knob, int percent);
  case (knob)
    0: host_a.r_stall_percent = percent;
    1: host_a.b_stall_percent = percent;
    2: memory_a.ar_stall_percent = percent;
    3: memory_a.aw_stall_percent = percent;
    4: memory_a.w_stall_percent = percent;
    5: sink_a.stall_percent = percent;
    6: messages_a.stall_percent = percent;
    7: host_b.r_stall_percent = percent;
    8: host_b.b_stall_percent = percent;
    9: memory_b.ar_stall_percent = percent;
    10: memory_b.aw_stall_percent = percent;
    11: memory_b.w_stall_percent = percent;
    12: sink_b.stall_percent = percent;
    default: messages_b.stall_percent = percent;
  endcase
endfunction

function automatic string ready_name(int knob);
  string names[7] = '{"RREADY", "BREADY", "ARREADY", "AWREADY", "WREADY", "TREADY", "msg_out_ready"};
  return $sformatf("%s %s", names[knob%7], side_name(knob / 7));
endfunction

// Records held in the receive queue of channel chan at the far side of dir,
// as the wire shows them
function automatic longint unsigned queue_fill(int dir, int chan);
  return flit_check[dir].sent[chan] - flit_check[1-dir].freed[chan];
endfunction

// Every ready of both sides goes low at once while every port of both sides
// keeps offering traffic, so every receive queue and credit runs out. The
// readies then come back one at a time in random order, and the reference
// model checks every transfer. In odd rounds one side asks for a recovery
// while everything is stalled.
task automatic test_all_ready_stall();
  int order[STALL_KNOBS];
  longint unsigned peak[SIDES][URA_NUM_CHAN];
  string text;
  // The side still ACTIVE takes the training words of a recovering peer for
  // flits until its next marker beat, and counts them as damaged
  errors_expected = 1;
  for (int d = 0; d < SIDES; d++) for (int c = 0; c < URA_NUM_CHAN; c++) peak[d][c] = 0;
  lanes_bring_up(16, 2'b11, URA_FEC_SSC3);
  set_backpressure(10, 10, 10);
  set_write_backpressure(10, 10, 10);
  set_stream_backpressure(10, 10);
  set_message_backpressure(10, 10);
  soak_feeding = 1;
  fork
    soak_feed();
  join_none

  for (int round = 0; round < STALL_ROUNDS; round++) begin
    int hold;
    channel_ab.rate_divider = int'($urandom_range(1, 2));
    channel_ba.rate_divider = int'($urandom_range(1, 2));
    channel_ab.ready_percent = (round % 2 == 1) ? int'($urandom_range(40, 90)) : 100;
    channel_ba.ready_percent = (round % 2 == 1) ? int'($urandom_range(40, 90)) : 100;
    repeat ($urandom_range(1000, 3000)) @(posedge clk);

    // All stalled
    hold = int'($urandom_range(1500, 5000));
    for (int k = 0; k < STALL_KNOBS; k++) set_ready_stall(k, 100);
    repeat (hold) @(posedge clk);
    text = "";
    for (int d = 0; d < SIDES; d++) begin
      for (int c = 0; c < URA_NUM_CHAN; c++) begin
        if (queue_fill(d, c) > peak[d][c]) peak[d][c] = queue_fill(d, c);
        text = {text, $sformatf(" %0d", queue_fill(d, c))};
      end
      if (d == 0) text = {text, " |"};
    end
    $display("cycle %0d: round %0d, every ready low for %0d cycles, queue fill A->B / B->A (AR AW W R B STRM MSG):%s",
             cycle, round, hold, text);

    // In odd rounds a recovery with every queue full and every ready still low
    if (round % 2 == 1) begin
      int side;
      side = int'($urandom_range(0, 1));
      if (side == 0) firmware_a.ura_link_up(16, 2'b11, URA_FEC_SSC3);
      else firmware_b.ura_link_up(16, 2'b11, URA_FEC_SSC3);
      wait_recovered($sformatf("recovery asked for by side %s with every ready low", side_name(side)), 0);
    end

    // Back one at a time
    foreach (order[k]) order[k] = k;
    order.shuffle();
    text = "";
    foreach (order[k]) begin
      repeat ($urandom_range(0, 400)) @(posedge clk);
      set_ready_stall(order[k], int'($urandom_range(0, 30)));
      text = {text, " ", ready_name(order[k]), ","};
      for (int d = 0; d < SIDES; d++) begin
        for (int c = 0; c < URA_NUM_CHAN; c++) begin
          if (queue_fill(d, c) > peak[d][c]) peak[d][c] = queue_fill(d, c);
        end
      end
    end
    $display("round %0d readies back in the order%s", round, text);
  end

  soak_feeding = 0;
  channel_ab.rate_divider = 1;
  channel_ba.rate_divider = 1;
  channel_ab.ready_percent = 100;
  channel_ba.ready_percent = 100;
  drain(DRAIN_TIMEOUT);
  traffic_summary();

  // The W, stream and message queues must have been full at least once in
  // one direction or the other. The far manager takes AR and AW records out
  // of their queues into its own slots, so those queues need not fill.
  text = "";
  for (int d = 0; d < SIDES; d++) begin
    for (int c = 0; c < URA_NUM_CHAN; c++) text = {text, $sformatf(" %0d/%0d", peak[d][c], chan_depth(c))};
    if (d == 0) text = {text, " |"};
  end
  $display("peak receive queue fill A->B / B->A (AR AW W R B STRM MSG):%s", text);
  for (int c = 0; c < URA_NUM_CHAN; c++) begin
    if (!(c inside {int'(URA_CHAN_W), int'(URA_CHAN_STRM), int'(URA_CHAN_MSG)})) continue;
    if (peak[0][c] != longint'(chan_depth(c)) && peak[1][c] != longint'(chan_depth(c))) begin
      tb_fail($sformatf("stimulus: no receive queue of channel %0d filled (peaks %0d and %0d of %0d)",
                        c, peak[0][c], peak[1][c], chan_depth(c)));
    end
  end
endtask

// Credit interval and VC weights at their bounds --------------------------------

bit weight_writing = 0;
bit weight_writer_busy = 0;
longint unsigned weight_writes = 0;

// VC_WEIGHT written at random on a random side while traffic runs, each
// value read back
task automatic weight_writer();
  logic [15:0] corners[8] = '{16'h0000, 16'hFFFF, 16'h000F, 16'h00F0, 16'h0F00, 16'hF000,
                              16'h1F1F, 16'hF1F1};
  weight_writer_busy = 1;
  while (weight_writing) begin
    logic [31:0] value, back;
    int side;
    value = ($urandom_range(0, 3) == 0) ? 32'($urandom_range(0, 16'hFFFF)) :
        32'(corners[$urandom_range(0, 7)]);
    side = int'($urandom_range(0, 1));
    fw_write(side, REG_VC_WEIGHT, value);
    fw_read(side, REG_VC_WEIGHT, back);
    if (back != value) begin
      tb_fail($sformatf("side %s VC_WEIGHT reads %08x after a write of %08x", side_name(side),
                        back, value));
    end
    weight_writes++;
    repeat ($urandom_range(20, 500)) @(posedge clk);
  end
  weight_writer_busy = 0;
endtask

// One link-up per CREDIT_INTERVAL at its bounds (0, 1, 2 and 31) in a random
// FEC mode, with every kind of traffic both ways and then R data one way
// only. The flit checker holds every DATA flit to the credit block rule of
// the interval in use. VC_WEIGHT takes its corner values during traffic.
task automatic test_credit_weight_bounds();
  int intervals[$] = '{0, 1, 2, 31};
  intervals.shuffle();
  foreach (intervals[i]) begin
    ura_fec_e fec;
    logic [31:0] back;
    fec = ($urandom_range(0, 1) == 1) ? URA_FEC_SSC3 : URA_FEC_NONE;
    link_down_both();
    credit_interval_setting = intervals[i];
    write_both(REG_CREDIT_INTERVAL, 32'(intervals[i]));
    link_up_both(fec);
    for (int side = 0; side < SIDES; side++) begin
      fw_read(side, REG_CREDIT_INTERVAL, back);
      if (back != 32'(intervals[i])) begin
        tb_fail($sformatf("side %s CREDIT_INTERVAL reads %0d after a write of %0d", side_name(side),
                          back, intervals[i]));
      end
    end
    $display("cycle %0d: CREDIT_INTERVAL %0d, FEC %s", cycle, intervals[i],
             (fec == URA_FEC_SSC3) ? "on" : "off");

    set_backpressure(int'($urandom_range(0, 30)), int'($urandom_range(0, 30)),
                     int'($urandom_range(0, 20)));
    set_write_backpressure(int'($urandom_range(0, 30)), int'($urandom_range(0, 30)),
                           int'($urandom_range(0, 20)));
    set_stream_backpressure(int'($urandom_range(0, 30)), int'($urandom_range(0, 30)));
    set_message_backpressure(int'($urandom_range(0, 30)), int'($urandom_range(0, 30)));
    weight_writing = 1;
    fork
      weight_writer();
    join_none
    queue_all_traffic(0, 20);
    queue_all_traffic(1, 20);
    drain(DRAIN_TIMEOUT);

    // Long reads from B: R data A->B and only AR records back
    for (int k = 0; k < 24; k++) queue_read(1, make_read(int'(BURST_INCR), 63, 4, k % 8));
    drain(DRAIN_TIMEOUT);
    weight_writing = 0;
    while (weight_writer_busy) @(posedge clk);
    $display("CREDIT_INTERVAL %0d: longest runs of new DATA flits without a block A->B %0d B->A %0d, DATA_CREDIT flits checked A->B %0d B->A %0d",
             intervals[i], flit_check[0].plain_data_worst, flit_check[1].plain_data_worst,
             flit_check[0].credit_blocks_checked, flit_check[1].credit_blocks_checked);
  end
  write_both(REG_VC_WEIGHT, 32'h1111);
  $display("VC_WEIGHT written %0d times during traffic", weight_writes);
  traffic_summary();
endtask

// Retry timers at their bounds ------------------------------------------------

localparam int TIMER_SETTINGS = 7;

// ACK_TIMEOUT and NAK_TIMEOUT pairs; 0 turns a timer off
localparam int TIMER_ACK[TIMER_SETTINGS] = '{1, 0, 2, 0, 3, 1, 65535};
localparam int TIMER_NAK[TIMER_SETTINGS] = '{0, 1, 0, 2, 1, 1, 65535};

// Reads, writes and messages both ways with random bit errors and aimed
// losses of DATA flits and NAKs, at each pair of retry timer values. A lost
// NAK is recovered by whichever timer runs. With the longest values no NAK is
// aimed at, so each loss costs one NAK round trip. Each short setting also
// meets a recovery in mid-traffic. Every transfer must be delivered exactly
// once and in order, and a timer set to 0 never fires.
task automatic test_retry_timer_bounds();
  int bytes[$], nak_bytes[$];
  longint unsigned start_counts[SIDES][COUNTERS], step_counts[SIDES][COUNTERS];
  int first;
  errors_expected = 1;
  uncorrectable_symbols(bytes);
  uncorrectable_crc(nak_bytes);
  lanes_bring_up(16, 2'b11, URA_FEC_SSC3);
  set_backpressure(10, 10, 5);
  set_write_backpressure(10, 10, 5);
  set_message_backpressure(10, 10);
  first = int'($urandom_range(0, TIMER_SETTINGS - 2));
  for (int step = 0; step < TIMER_SETTINGS; step++) begin
    int s;
    longint unsigned start;
    // A random rotation of the short settings, the longest last
    s = (step == TIMER_SETTINGS - 1) ? step : (first + step) % (TIMER_SETTINGS - 1);
    write_both(REG_ACK_TIMEOUT, 32'(TIMER_ACK[s]));
    write_both(REG_NAK_TIMEOUT, 32'(TIMER_NAK[s]));
    for (int side = 0; side < SIDES; side++) begin
      for (int i = 0; i < COUNTERS; i++) read_counter(side, i, start_counts[side][i]);
    end
    channel_ab.start_random_errors(2e-5);
    channel_ba.start_random_errors(2e-5);
    aim_channel(0, 0, AIM_DATA, -1, int'($urandom_range(0, 12)), 13, 1000, bytes);
    aim_channel(1, 0, AIM_DATA, -1, int'($urandom_range(0, 16)), 17, 1000, bytes);
    if (TIMER_ACK[s] < 1000) begin
      aim_channel(0, 1, AIM_NAK, -1, 0, 2, 1000, nak_bytes);
      aim_channel(1, 1, AIM_NAK, -1, 0, 2, 1000, nak_bytes);
    end
    queue_random_reads(0, 60, 15, 16);
    queue_random_reads(1, 60, 15, 16);
    queue_random_writes(0, 30, 15, 16, STROBES_MIXED, 4);
    queue_random_writes(1, 30, 15, 16, STROBES_MIXED, 4);
    queue_messages(0, 60);
    queue_messages(1, 60);

    // A recovery in mid-traffic, asked for by a random side, with the short
    // timers running on both sides of it. Random errors pause meanwhile,
    // because one in the first marker beat after CONFIG takes the link down.
    if (TIMER_ACK[s] < 1000) begin
      int side;
      side = int'($urandom_range(0, 1));
      repeat ($urandom_range(300, 1500)) @(posedge clk);
      channel_ab.stop_random_errors();
      channel_ba.stop_random_errors();
      if (side == 0) firmware_a.ura_link_up(16, 2'b11, URA_FEC_SSC3);
      else firmware_b.ura_link_up(16, 2'b11, URA_FEC_SSC3);
      wait_recovered($sformatf("recovery asked for by side %s with ACK_TIMEOUT %0d NAK_TIMEOUT %0d",
                               side_name(side), TIMER_ACK[s], TIMER_NAK[s]), 0);
      channel_ab.start_random_errors(2e-5);
      channel_ba.start_random_errors(2e-5);
    end

    // Errors stop once the hosts have issued everything, and a few clean
    // reads follow, so a DATA flit lost last is followed by one that shows
    // the gap even with the ACK timer off
    start = cycle;
    while (!(host_a.commands.size() == 0 && host_b.commands.size() == 0 &&
             host_a.write_commands.size() == 0 && host_b.write_commands.size() == 0 &&
             messages_a.messages.size() == 0 && messages_b.messages.size() == 0)) begin
      if (cycle - start > longint'(DRAIN_TIMEOUT)) begin
        tb_fail($sformatf("ACK_TIMEOUT %0d NAK_TIMEOUT %0d: hosts still hold commands after %0d cycles%s",
                          TIMER_ACK[s], TIMER_NAK[s], cycle - start, link_summary()));
      end
      @(posedge clk);
    end
    channel_ab.stop_random_errors();
    channel_ba.stop_random_errors();
    aims_off();
    repeat (500) @(posedge clk);
    queue_random_reads(0, 4, 3, 4);
    queue_random_reads(1, 4, 3, 4);
    drain(DRAIN_TIMEOUT);

    for (int side = 0; side < SIDES; side++) begin
      for (int i = 0; i < COUNTERS; i++) begin
        read_counter(side, i, step_counts[side][i]);
        step_counts[side][i] -= start_counts[side][i];
      end
      $display("ACK_TIMEOUT %0d NAK_TIMEOUT %0d, side %s: NAK_SENT %0d NAK_RCVD %0d REPLAYS %0d ACK_TIMEOUTS %0d SEQ_GAPS %0d DUP_DROPS %0d CRC_ERR %0d FEC_UNCORR %0d, %0d cycles",
               TIMER_ACK[s], TIMER_NAK[s], side_name(side), step_counts[side][CNT_NAK_SENT],
               step_counts[side][CNT_NAK_RCVD], step_counts[side][CNT_REPLAYS], step_counts[side][CNT_ACK_TIMEOUTS],
               step_counts[side][11], step_counts[side][12], step_counts[side][CNT_CRC_ERR],
               step_counts[side][CNT_FEC_UNCORR], cycle - start);
      if (TIMER_ACK[s] == 0 && step_counts[side][CNT_ACK_TIMEOUTS] != 0) begin
        tb_fail($sformatf("side %s counted %0d ACK timeouts with ACK_TIMEOUT 0", side_name(side),
                          step_counts[side][CNT_ACK_TIMEOUTS]));
      end
      if (step_counts[side][CNT_NAK_SENT] == 0) begin
        tb_fail($sformatf("stimulus: side %s sent no NAK with ACK_TIMEOUT %0d NAK_TIMEOUT %0d",
                          side_name(side), TIMER_ACK[s], TIMER_NAK[s]));
      end
    end
  end
  write_both(REG_ACK_TIMEOUT, 32'd4096);
  write_both(REG_NAK_TIMEOUT, 32'd1024);
  traffic_summary();
endtask

// Link-down request during a recovery -------------------------------------------

localparam int DOWN_RECOVERY_ROUNDS = 6;
localparam int DOWN_RECOVERY_TRAIN_TIMEOUT = 20_000;

// Every kind of traffic both ways, a recovery started by a link-up request or
// a lane failure, and a link-down request on a random side, or in odd rounds
// a reset of it, while one side or both are in RECOVERY, DESKEW or CONFIG. A
// side left training alone reaches DOWN by the training timeout. Both sides
// must reach DOWN with LINK_DOWN set (the peer only, after a reset), every
// outstanding transfer must complete, and the link must come up again and
// carry traffic.
task automatic test_down_in_recovery();
  int hits;
  errors_expected = 1;
  hits = 0;
  write_both(REG_TRAIN_TIMEOUT, 32'(DOWN_RECOVERY_TRAIN_TIMEOUT));
  lanes_bring_up(16, 2'b11, URA_FEC_SSC3);
  for (int round = 0; round < DOWN_RECOVERY_ROUNDS; round++) begin
    int starter, requester, target;
    bit lane_event, seen;
    ura_link_state_e states[SIDES];
    logic [URA_APB_DATA_BITS-1:0] irq_status;
    longint unsigned start;
    set_backpressure(10, 30, 20);
    set_write_backpressure(10, 30, 20);
    set_stream_backpressure(5, 30);
    set_message_backpressure(10, 60);
    set_rate(1 << $urandom_range(0, 2));
    queue_all_traffic(0, 30);
    queue_all_traffic(1, 30);
    repeat ($urandom_range(500, 2000)) @(posedge clk);

    starter = int'($urandom_range(0, 1));
    lane_event = 1'($urandom_range(0, 1));
    if (lane_event) fail_random_lanes(starter, 1);
    else if (starter == 0) firmware_a.ura_link_up(16, 2'b11, URA_FEC_SSC3);
    else firmware_b.ura_link_up(16, 2'b11, URA_FEC_SSC3);

    // Follow both states until the round's target: the first poll with a
    // side out of ACTIVE, both sides out of ACTIVE, or a side in DESKEW or
    // CONFIG. A recovery that ends first leaves the request to meet ACTIVE.
    target = int'($urandom_range(0, 2));
    seen = 0;
    start = cycle;
    forever begin
      fork
        firmware_a.link_state(states[0]);
        firmware_b.link_state(states[1]);
      join
      if (states[0] == URA_LINK_DOWN || states[1] == URA_LINK_DOWN) begin
        tb_fail($sformatf("round %0d: states %0d and %0d during a recovery, no DOWN asked for",
                          round, states[0], states[1]));
      end
      if (states[0] != URA_LINK_ACTIVE || states[1] != URA_LINK_ACTIVE) seen = 1;
      else if (seen) break;
      if (target == 0 && seen) break;
      if (target == 1 && states[0] != URA_LINK_ACTIVE && states[1] != URA_LINK_ACTIVE) break;
      if (target == 2 && (states[0] inside {URA_LINK_DESKEW, URA_LINK_CONFIG} ||
                          states[1] inside {URA_LINK_DESKEW, URA_LINK_CONFIG})) break;
      if (cycle - start > 100_000) begin
        tb_fail($sformatf("round %0d: no side left ACTIVE within 100,000 cycles", round));
      end
    end
    requester = int'($urandom_range(0, 1));
    $display("cycle %0d: round %0d, %s on side %s, %s of side %s in states A %0d B %0d",
             cycle, round, lane_event ? "lane failure" : "link-up request", side_name(starter),
             (round % 2 == 1) ? "reset" : "link-down request", side_name(requester), states[0],
             states[1]);
    if (states[0] != URA_LINK_ACTIVE || states[1] != URA_LINK_ACTIVE) hits++;

    // Odd rounds reset the side instead, with its own ports, and offer a
    // transfer on every one of them in the first cycle after the reset
    if (round % 2 == 1) begin
      reset_side_now(requester);
      write_both(REG_TRAIN_TIMEOUT, 32'(DOWN_RECOVERY_TRAIN_TIMEOUT));
    end else begin
      down_from_side(requester);

      // Both sides had reached ACTIVE, so both ran the DOWN actions of a link that was up
      for (int side = 0; side < SIDES; side++) begin
        fw_read(side, REG_IRQ_STATUS, irq_status);
        $display("side %s IRQ_STATUS %02x after the link-down", side_name(side), irq_status);
        if (irq_status[0]) tb_fail($sformatf("side %s raised IRQ_STATUS.PROTOCOL_ERROR", side_name(side)));
        if (!irq_status[1]) begin
          tb_fail($sformatf("round %0d: side %s reads DOWN with IRQ_STATUS.LINK_DOWN clear",
                            round, side_name(side)));
        end
      end
    end

    // Back up with every lane healed
    model.okay_deadline[0] = '1;
    model.okay_deadline[1] = '1;
    model.flush_wire();
    model.flush_manager();
    set_link_down_knobs(0, 0);
    set_link_down_knobs(1, 0);
    model.traffic_link_back();
    heal_all();
    set_rate(1);
    lanes_bring_up(16, 2'b11, URA_FEC_SSC3);
    queue_all_traffic(0, 8);
    queue_all_traffic(1, 8);
    drain(DRAIN_TIMEOUT);
  end
  traffic_summary();
  if (hits < DOWN_RECOVERY_ROUNDS / 2) begin
    tb_fail($sformatf("stimulus: only %0d of %0d link-down requests met a recovery", hits,
                      DOWN_RECOVERY_ROUNDS));
  end
endtask

// Writes held at a link-down ---------------------------------------------------

localparam int HELD_IDS = 6;
localparam int HELD_DOWN_MIN = 40;
localparam int HELD_DOWN_MAX = 120;
localparam int HELD_FILL_TIMEOUT = 20_000;
localparam int HELD_DRAIN_TIMEOUT = 20_000;
localparam int HELD_RECOVERY_ROUNDS = 3;
localparam int HELD_RECOVERY_ATTEMPTS = 4;

// Host knobs for these tests: AW with its W beat in the same cycle, no gaps
function automatic void held_knobs(int side, int b_stall_percent, int max_writes);
  if (side == 0) begin
    host_a.aw_gap_percent = 0;
    host_a.w_gap_percent = 0;
    host_a.w_early_percent = 0;
    host_a.b_stall_percent = b_stall_percent;
    host_a.max_write_outstanding = max_writes;
  end else begin
    host_b.aw_gap_percent = 0;
    host_b.w_gap_percent = 0;
    host_b.w_early_percent = 0;
    host_b.b_stall_percent = b_stall_percent;
    host_b.max_write_outstanding = max_writes;
  end
endfunction

function automatic longint unsigned held_issued(int side);
  return (side == 0) ? host_a.writes_issued : host_b.writes_issued;
endfunction

// W beats the far memory took, and B responses it gave, for the writes of
// host side
function automatic longint unsigned held_far_w(int side);
  return (side == 0) ? memory_b.w_count : memory_a.w_count;
endfunction

function automatic longint unsigned held_far_b(int side);
  return (side == 0) ? memory_b.b_count : memory_a.b_count;
endfunction

// Writes queued at the host, and bursts whose W beats are not all taken
function automatic int held_queued(int side);
  return (side == 0) ? host_a.write_commands.size() : host_b.write_commands.size();
endfunction

function automatic int held_w_open(int side);
  return (side == 0) ? host_a.w_bursts.size() : host_b.w_bursts.size();
endfunction

function automatic bit held_aw_waits(int side);
  return (side == 0) ? (s_axi_awvalid_a && !s_axi_awready_a) :
      (s_axi_awvalid_b && !s_axi_awready_b);
endfunction

// The B response on the port: BVALID, and BID and BRESP under it
function automatic logic [10:0] held_b_port(int side);
  return (side == 0) ? {s_axi_bvalid_a, s_axi_bid_a, s_axi_bresp_a} :
      {s_axi_bvalid_b, s_axi_bid_b, s_axi_bresp_b};
endfunction

function automatic string held_ports(int side);
  if (side == 0) begin
    return $sformatf("AWVALID %0d AWREADY %0d WVALID %0d WREADY %0d BVALID %0d BREADY %0d",
                     s_axi_awvalid_a, s_axi_awready_a, s_axi_wvalid_a, s_axi_wready_a,
                     s_axi_bvalid_a, s_axi_bready_a);
  end
  return $sformatf("AWVALID %0d AWREADY %0d WVALID %0d WREADY %0d BVALID %0d BREADY %0d",
                   s_axi_awvalid_b, s_axi_awready_b, s_axi_wvalid_b, s_axi_wready_b,
                   s_axi_bvalid_b, s_axi_bready_b);
endfunction

// A write on a page the far memory answers OKAY: single-beat INCR, or with
// max_length above 0 any burst type and INCR lengths up to max_length + 1 beats
function automatic ura_tb_write held_write(int max_length);
  ura_tb_write wr;
  int burst;
  burst = (max_length == 0) ? int'(BURST_INCR) : int'($urandom_range(0, 2));
  wr = make_write(burst, (burst == int'(BURST_INCR)) ? int'($urandom_range(0, max_length)) : -1,
                  int'($urandom_range(0, 4)), int'($urandom_range(0, HELD_IDS - 1)),
                  STROBES_MIXED);
  wr.rec.addr[47:46] = 2'b00;
  return wr;
endfunction

// Each host holds BREADY low and offers single-beat writes until 32 are
// outstanding with the 33rd on AWVALID, and the far memory has taken the 32.
// It answers them with OKAY, as many as the B path takes with BREADY low.
task automatic held_fill(string label);
  longint unsigned far_before[SIDES], b_before[SIDES], start;
  for (int side = 0; side < SIDES; side++) begin
    held_knobs(side, 100, URA_AXI_OUTSTANDING + 1);
    far_before[side] = held_far_w(side);
    b_before[side] = held_far_b(side);
    for (int i = 0; i <= URA_AXI_OUTSTANDING; i++) queue_write(side, held_write(0));
  end
  memory_a.aw_stall_percent = int'($urandom_range(0, 30));
  memory_b.aw_stall_percent = int'($urandom_range(0, 30));
  memory_a.w_stall_percent = int'($urandom_range(0, 30));
  memory_b.w_stall_percent = int'($urandom_range(0, 30));
  memory_a.b_gap_percent = int'($urandom_range(0, 30));
  memory_b.b_gap_percent = int'($urandom_range(0, 30));
  memory_a.max_delay = int'($urandom_range(0, 20));
  memory_b.max_delay = int'($urandom_range(0, 20));
  start = cycle;
  forever begin
    bit full;
    full = 1;
    for (int side = 0; side < SIDES; side++) begin
      if (model.host_writes_outstanding(side) < int'(URA_AXI_OUTSTANDING) ||
          held_queued(side) != 0 ||
          held_far_w(side) - far_before[side] < longint'(URA_AXI_OUTSTANDING)) begin
        full = 0;
      end
    end
    if (full) break;
    if (cycle - start > longint'(HELD_FILL_TIMEOUT)) begin
      tb_fail($sformatf(
              "%s: BREADY low, writes outstanding A %0d B %0d (queued A %0d B %0d), far memories took A %0d B %0d after %0d cycles; ports A %s, B %s",
              label, model.host_writes_outstanding(0), model.host_writes_outstanding(1),
              held_queued(0), held_queued(1), held_far_w(0) - far_before[0],
              held_far_w(1) - far_before[1], HELD_FILL_TIMEOUT, held_ports(0), held_ports(1)));
    end
    @(posedge clk);
  end
  repeat (300) @(posedge clk);
  for (int side = 0; side < SIDES; side++) begin
    $display("cycle %0d: %s: host %s holds BREADY low with %0d writes outstanding, 33rd AW %s, far memory answered %0d",
             cycle, label, side_name(side), model.host_writes_outstanding(side),
             held_aw_waits(side) ? "waiting on AWVALID" : "taken",
             held_far_b(side) - b_before[side]);
  end
endtask

// B responses other than SLVERR that a host takes while its side is watched,
// but for the one already on BVALID at the link-down request (held_exempt,
// from held_b_port), which AXI holds as it is and which must come first
bit held_watch[SIDES] = '{0, 0};
logic [10:0] held_exempt[SIDES];
longint unsigned held_b_seen[SIDES];
int held_not_slverr[SIDES];
string held_not_slverr_text[SIDES];

function automatic void held_note_b(int side, logic [7:0] id, logic [1:0] resp);
  held_b_seen[side]++;
  if (resp == RESP_SLVERR) return;
  if (held_b_seen[side] == 1 && held_exempt[side] == {1'b1, id, resp}) return;
  held_not_slverr[side]++;
  if (held_not_slverr[side] <= 4) begin
    held_not_slverr_text[side] = {held_not_slverr_text[side],
                                  $sformatf(" ID %0d resp %0d at cycle %0d,", id, resp, cycle)};
  end
endfunction

always @(posedge clk) begin
  if (held_watch[0] && s_axi_bvalid_a && s_axi_bready_a) held_note_b(0, s_axi_bid_a, s_axi_bresp_a);
  if (held_watch[1] && s_axi_bvalid_b && s_axi_bready_b) held_note_b(1, s_axi_bid_b, s_axi_bresp_b);
end

// One side after a link-down was requested. Once it reads DOWN, the host
// holds BREADY low for 0 to 12 more cycles, then high, and offers 40 to 120
// single-beat writes back to back. Every write must be answered once, with
// SLVERR: those outstanding at the link-down, but for the response on BVALID
// at the request (b_port), and those taken while DOWN. A write taken while
// DOWN fails at once on any other response; a write outstanding at the
// link-down is counted here, so that a hang is told apart from it.
task automatic held_side_down(int side, logic [10:0] b_port, string label);
  longint unsigned issued_before, done_before, start;
  int held, count, delay;
  if (side == 0) firmware_a.wait_state(URA_LINK_DOWN, BRINGUP_TIMEOUT);
  else firmware_b.wait_state(URA_LINK_DOWN, BRINGUP_TIMEOUT);
  if (b_port[10] && held_b_port(side) != b_port) begin
    tb_fail($sformatf("%s: host %s: BID and BRESP changed under BVALID with BREADY low, ports %s",
                      label, side_name(side), held_ports(side)));
  end
  model.okay_deadline[side] = '1;
  held_exempt[side] = b_port;
  held_b_seen[side] = 0;
  held_not_slverr[side] = 0;
  held_not_slverr_text[side] = "";
  held_watch[side] = 1;
  set_link_down_knobs(side, 1);
  held = model.host_writes_outstanding(side);
  issued_before = held_issued(side) - longint'(held);
  done_before = model.writes_done[side];
  count = int'($urandom_range(HELD_DOWN_MIN, HELD_DOWN_MAX));
  delay = int'($urandom_range(0, 12));
  repeat (delay) @(posedge clk);
  $display("cycle %0d: %s: side %s DOWN with %0d writes outstanding%s, BREADY high and %0d writes back to back",
           cycle, label, side_name(side), held,
           b_port[10] ? $sformatf(", a B of ID %0d resp %0d on BVALID", b_port[9:2], b_port[1:0]) : "",
           count);
  held_knobs(side, 0, 1_000_000);
  for (int i = 0; i < count; i++) queue_write(side, held_write(0));
  start = cycle;
  while (model.host_writes_outstanding(side) != 0 || held_queued(side) != 0 ||
         held_w_open(side) != 0) begin
    if (cycle - start > longint'(HELD_DRAIN_TIMEOUT)) begin
      tb_fail($sformatf(
              "%s: host %s with the link DOWN: %0d of %0d writes answered after %0d cycles, %0d outstanding, %0d not yet offered, ports %s",
              label, side_name(side), model.writes_done[side] - done_before,
              held_issued(side) - issued_before + longint'(held_queued(side)),
              HELD_DRAIN_TIMEOUT, model.host_writes_outstanding(side), held_queued(side),
              held_ports(side)));
    end
    @(posedge clk);
  end
  repeat (50) @(posedge clk);
  held_watch[side] = 0;
  if (held_not_slverr[side] != 0) begin
    tb_fail($sformatf(
            "%s: host %s: %0d of the %0d writes outstanding at the link-down completed without SLVERR, besides the B on BVALID at the request:%s",
            label, side_name(side), held_not_slverr[side], held, held_not_slverr_text[side]));
  end
  if (model.writes_done[side] - done_before != held_issued(side) - issued_before ||
      held_b_seen[side] != held_issued(side) - issued_before) begin
    tb_fail($sformatf(
            "%s: host %s issued %0d writes from the %0d outstanding at DOWN on, and took %0d B responses",
            label, side_name(side), held_issued(side) - issued_before, held, held_b_seen[side]));
  end
  $display("cycle %0d: %s: host %s had %0d writes answered, %0d of them outstanding at DOWN, all with SLVERR%s",
           cycle, label, side_name(side), held_issued(side) - issued_before, held,
           (b_port[10] && b_port[1:0] != RESP_SLVERR) ? " but the one on BVALID" : "");
endtask

// Link-down request by requester with writes held at both hosts; both sides
// run held_side_down
task automatic held_down(int requester, string label);
  logic [10:0] b_port[SIDES];
  b_port = '{held_b_port(0), held_b_port(1)};
  monitor_ab.stop();
  monitor_ba.stop();
  model.traffic_link_lost();
  $display("cycle %0d: %s: link-down request on side %s", cycle, label, side_name(requester));
  fork
    begin
      if (requester == 0) firmware_a.ura_link_down();
      held_side_down(0, b_port[0], label);
    end
    begin
      if (requester == 1) firmware_b.ura_link_down();
      held_side_down(1, b_port[1], label);
    end
  join
endtask

// Link up again: the held writes of a second fill complete with OKAY once
// BREADY comes back, and writes of every burst type land at the far memory
task automatic held_link_back(string label);
  longint unsigned slverr_before[SIDES], issued_before[SIDES], done_before[SIDES];
  model.okay_deadline[0] = '1;
  model.okay_deadline[1] = '1;
  model.flush_wire();
  model.flush_manager();
  set_link_down_knobs(0, 0);
  set_link_down_knobs(1, 0);
  model.traffic_link_back();
  heal_all();
  set_rate(1);
  lanes_bring_up(16, 2'b11, URA_FEC_SSC3);
  for (int side = 0; side < SIDES; side++) begin
    slverr_before[side] = model.slverr_writes[side];
    issued_before[side] = held_issued(side);
    done_before[side] = model.writes_done[side];
  end
  held_fill({label, ", after link-up"});
  for (int side = 0; side < SIDES; side++) begin
    held_knobs(side, int'($urandom_range(0, 20)), int'(URA_AXI_OUTSTANDING));
    for (int i = 0; i < 40; i++) queue_write(side, held_write(15));
  end
  drain(DRAIN_TIMEOUT);
  for (int side = 0; side < SIDES; side++) begin
    if (model.slverr_writes[side] != slverr_before[side] ||
        model.writes_done[side] - done_before[side] != held_issued(side) - issued_before[side]) begin
      tb_fail($sformatf(
              "%s: after link-up host %s issued %0d writes and saw %0d B responses, %0d of them SLVERR",
              label, side_name(side), held_issued(side) - issued_before[side],
              model.writes_done[side] - done_before[side],
              model.slverr_writes[side] - slverr_before[side]));
    end
  end
  $display("cycle %0d: %s: after link-up %0d and %0d writes completed at hosts A and B",
           cycle, label, held_issued(0) - issued_before[0], held_issued(1) - issued_before[1]);
endtask

// 16 lanes, FEC on, MARKER_INTERVAL 32. Each host holds BREADY low until 32
// single-beat writes over 6 IDs are outstanding, the 33rd on AWVALID, and the
// far memory has taken them and answered with OKAY. A random side requests
// link-down. Each side, once DOWN, must complete the 32 with SLVERR (but for
// the B already on BVALID) and, with BREADY high, 40 to 120 single-beat
// writes offered back to back, each once, with SLVERR. After the next link-up
// 32 writes are held again and then complete with OKAY, and 40 more of every
// burst type land at the far memory.
task automatic test_down_writes_full();
  int requester;
  set_marker_interval(32);
  lanes_bring_up(16, 2'b11, URA_FEC_SSC3);
  held_fill("held writes");
  requester = int'($urandom_range(0, 1));
  held_down(requester, "held writes");
  held_link_back("held writes");
  traffic_summary();
endtask

// As down_writes_full, but the link-down request meets a recovery started by
// a link-up request or a lane failure: at the first poll with a side out of
// ACTIVE, with both out, or with one in DESKEW or CONFIG. A recovery that
// ends before that is followed by another. TRAIN_TIMEOUT is 20,000, so a side
// left training reaches DOWN by it.
task automatic test_down_writes_recovery();
  int targets[3] = '{0, 1, 2};
  errors_expected = 1;
  write_both(REG_TRAIN_TIMEOUT, 32'(DOWN_RECOVERY_TRAIN_TIMEOUT));
  set_marker_interval(32);
  lanes_bring_up(16, 2'b11, URA_FEC_SSC3);
  targets.shuffle();
  for (int round = 0; round < HELD_RECOVERY_ROUNDS; round++) begin
    int starter, requester, target, attempt;
    bit lane_event, seen, met;
    ura_link_state_e states[SIDES];
    logic [URA_APB_DATA_BITS-1:0] irq_status;
    longint unsigned start;
    string label, event_name;
    label = $sformatf("round %0d", round);
    held_fill(label);

    // Recoveries until one is caught at the round's target; the last
    // attempt takes any side out of ACTIVE
    target = targets[round];
    met = 0;
    for (attempt = 0; attempt < HELD_RECOVERY_ATTEMPTS && !met; attempt++) begin
      starter = int'($urandom_range(0, 1));
      lane_event = (attempt == 0) && 1'($urandom_range(0, 1));
      if (attempt == HELD_RECOVERY_ATTEMPTS - 1) target = 0;
      event_name = lane_event ? string'("lane failure") : string'("link-up request");
      if (lane_event) fail_random_lanes(starter, 1);
      else if (starter == 0) firmware_a.ura_link_up(16, 2'b11, URA_FEC_SSC3);
      else firmware_b.ura_link_up(16, 2'b11, URA_FEC_SSC3);
      seen = 0;
      start = cycle;
      forever begin
        fork
          firmware_a.link_state(states[0]);
          firmware_b.link_state(states[1]);
        join
        if (states[0] == URA_LINK_DOWN || states[1] == URA_LINK_DOWN) begin
          tb_fail($sformatf("%s: states %0d and %0d during a recovery, no DOWN asked for", label,
                            states[0], states[1]));
        end
        if (states[0] != URA_LINK_ACTIVE || states[1] != URA_LINK_ACTIVE) seen = 1;
        else if (seen) break;
        if ((target == 0 && seen) ||
            (target == 1 && states[0] != URA_LINK_ACTIVE && states[1] != URA_LINK_ACTIVE) ||
            (target == 2 && (states[0] inside {URA_LINK_DESKEW, URA_LINK_CONFIG} ||
                             states[1] inside {URA_LINK_DESKEW, URA_LINK_CONFIG}))) begin
          met = 1;
          break;
        end
        if (cycle - start > 100_000) begin
          tb_fail($sformatf("%s: no side left ACTIVE within 100,000 cycles", label));
        end
      end
      $display("cycle %0d: %s, attempt %0d: %s on side %s, states A %s B %s, target %0d %s",
               cycle, label, attempt, event_name, side_name(starter), states[0].name(),
               states[1].name(), target, met ? string'("met") : string'("missed"));
    end
    if (!met) tb_fail($sformatf("stimulus: %s: no recovery caught in %0d attempts", label, attempt));

    requester = int'($urandom_range(0, 1));
    held_down(requester, $sformatf("%s, DOWN in states A %s B %s", label, states[0].name(),
                                   states[1].name()));
    for (int side = 0; side < SIDES; side++) begin
      fw_read(side, REG_IRQ_STATUS, irq_status);
      if (irq_status[0]) tb_fail($sformatf("side %s raised IRQ_STATUS.PROTOCOL_ERROR", side_name(side)));
      if (!irq_status[1]) begin
        tb_fail($sformatf("%s: side %s reads DOWN with IRQ_STATUS.LINK_DOWN clear", label,
                          side_name(side)));
      end
    end
    held_link_back(label);
  end
  traffic_summary();
endtask

// Marker interval at its bounds ------------------------------------------------

// Traffic of every kind both ways at a random lane rate, then a lane failure
// under it
task automatic marker_round(string label);
  set_backpressure(10, 10, 5);
  set_write_backpressure(10, 10, 5);
  set_stream_backpressure(10, 10);
  set_message_backpressure(10, 10);
  set_rate(1 << $urandom_range(0, 3));
  queue_all_traffic(0, 15);
  queue_all_traffic(1, 15);
  repeat ($urandom_range(500, 3000)) @(posedge clk);
  fail_random_lanes(int'($urandom_range(0, 1)), 1);
  wait_recovered(label, 1);
  drain(DRAIN_TIMEOUT);
  set_rate(1);
  traffic_summary();
endtask

// MARKER_INTERVAL 4, the smallest accepted, at 16 and at 4 lanes (a marker
// beat after every flit at 4 lanes), and 1023, which reads back as 1020, the
// largest
task automatic test_marker_interval_bounds();
  logic [URA_APB_DATA_BITS-1:0] value;
  errors_expected = 1;
  set_marker_interval(4);
  lanes_bring_up(16, 2'b11, URA_FEC_SSC3);
  marker_round("MARKER_INTERVAL 4 at 16 lanes");
  lanes_take_down();

  set_marker_interval(4);
  lanes_bring_up(4, 2'b11, URA_FEC_SSC3);
  marker_round("MARKER_INTERVAL 4 at 4 lanes");
  lanes_take_down();

  write_both(REG_MARKER_INTERVAL, 32'd1023);
  for (int side = 0; side < SIDES; side++) begin
    fw_read(side, REG_MARKER_INTERVAL, value);
    if (value != 32'd1020) begin
      tb_fail($sformatf("side %s MARKER_INTERVAL reads %0d after a write of 1023", side_name(side),
                        value));
    end
  end
  set_marker_interval(1020);
  lanes_bring_up(16, 2'b11, URA_FEC_SSC3);
  marker_round("MARKER_INTERVAL 1020 at 16 lanes");
endtask

// Width cap and spare mask changed under traffic ---------------------------------

// LINK_CTRL with a new WIDTH_CAP and SPARE_MASK and no UP, so the side keeps
// its state and uses the fields at its next CONFIG
task automatic store_link_fields(int side, int lanes, logic [1:0] spares);
  logic [1:0] width_cap;
  width_cap = (lanes == 16) ? URA_WIDTH_16 : (lanes == 8) ? URA_WIDTH_8 : URA_WIDTH_4;
  fw_write(side, REG_LINK_CTRL, {23'd0, 1'(lane_fec), 2'b00, spares, width_cap, 2'b00});
endtask

// One side stores the new fields, the other asks for a recovery with them
// through ura_link_up, and both directions must come back at the width the
// fields give
task automatic change_width(int requester, int lanes, logic [1:0] spares);
  string label;
  label = $sformatf("ura_link_up(%0d, %b) on side %s under traffic", lanes, spares,
                    side_name(requester));
  queue_all_traffic(0, 6);
  queue_all_traffic(1, 6);
  repeat ($urandom_range(200, 1500)) @(posedge clk);
  store_link_fields(1 - requester, lanes, spares);
  lane_cap = lanes;
  lane_spares = spares;
  update_maps();
  fw_write(0, REG_IRQ_STATUS, 32'h1F);
  fw_write(1, REG_IRQ_STATUS, 32'h1F);
  if (requester == 0) firmware_a.ura_link_up(lanes, spares, lane_fec);
  else firmware_b.ura_link_up(lanes, spares, lane_fec);
  wait_recovered(label, 1);

  // Every recovery ends in LINK_UP, with no LINK_DOWN on the way
  for (int side = 0; side < SIDES; side++) begin
    logic [URA_APB_DATA_BITS-1:0] irq_status;
    fw_read(side, REG_IRQ_STATUS, irq_status);
    if (irq_status[2:1] != 2'b10 || !irq_status[3]) begin
      tb_fail($sformatf("%s: side %s IRQ_STATUS %02x, expected LINK_UP and RECOVERY without LINK_DOWN",
                        label, side_name(side), irq_status));
    end
  end
  repeat ($urandom_range(500, 2000)) @(posedge clk);
endtask

// Every kind of traffic both ways at a random lane rate while firmware
// narrows the link to 8 and 4 lanes and widens it again, then drops the
// spares with a lane repaired onto one, so that direction degrades to 8
// lanes, and enables them again. The channels may reverse the lanes, and
// the steps run with FEC on and then with FEC off.
task automatic test_width_cap_change();
  ura_fec_e modes[2] = '{URA_FEC_SSC3, URA_FEC_NONE};
  errors_expected = 1;
  $display("lanes reversed A->B %0d B->A %0d", channel_ab.reversed, channel_ba.reversed);
  for (int m = 0; m < 2; m++) begin
    if (m != 0) lanes_take_down();
    lanes_bring_up(16, 2'b11, modes[m]);
    set_backpressure(10, 10, 5);
    set_write_backpressure(10, 10, 5);
    set_stream_backpressure(10, 10);
    set_message_backpressure(10, 10);
    set_rate(1 << $urandom_range(0, 2));
    change_width(0, 8, 2'b11);
    change_width(1, 4, 2'b11);
    change_width(int'($urandom_range(0, 1)), 16, 2'b11);
    change_width(int'($urandom_range(0, 1)), 8, 2'b10);
    change_width(int'($urandom_range(0, 1)), 16, 2'b11);

    // A lane repaired onto a spare, then the spares taken away and given back
    queue_all_traffic(0, 6);
    queue_all_traffic(1, 6);
    repeat ($urandom_range(200, 1500)) @(posedge clk);
    fail_random_lanes(int'($urandom_range(0, 1)), 1);
    wait_recovered("lane failure repaired onto a spare", 1);
    change_width(int'($urandom_range(0, 1)), 16, 2'b00);
    change_width(int'($urandom_range(0, 1)), 16, 2'b01);
    change_width(int'($urandom_range(0, 1)), 16, 2'b11);
    drain(DRAIN_TIMEOUT);
    set_rate(1);
  end
  traffic_summary();
endtask

// Read and write responses other than OKAY ---------------------------------------

// The far memories answer DECERR for whole bursts and EXOKAY on some beats
// of others, so every response code but SLVERR must travel back unchanged,
// beat by beat, in R and B records
task automatic test_axi_responses();
  model.resp_varied = 1;
  set_backpressure(15, 15, 10);
  set_write_backpressure(15, 15, 10);
  queue_random_reads(0, 300, 31, 32);
  queue_random_reads(1, 300, 31, 32);
  queue_random_writes(0, 150, 15, 32, STROBES_MIXED, 4);
  queue_random_writes(1, 150, 15, 32, STROBES_MIXED, 4);
  drain(DRAIN_TIMEOUT);
  model.resp_varied = 0;
  traffic_summary();
  $display("R beats OKAY %0d EXOKAY %0d SLVERR %0d DECERR %0d, B OKAY %0d EXOKAY %0d SLVERR %0d DECERR %0d",
           model.r_resp_seen[0], model.r_resp_seen[1], model.r_resp_seen[2], model.r_resp_seen[3],
           model.b_resp_seen[0], model.b_resp_seen[1], model.b_resp_seen[2], model.b_resp_seen[3]);
  if (model.r_resp_seen[1] == 0 || model.r_resp_seen[3] == 0 || model.b_resp_seen[1] == 0 ||
      model.b_resp_seen[3] == 0) begin
    tb_fail("stimulus: not every response code but SLVERR came back in R and B");
  end
endtask

// APB byte strobes ----------------------------------------------------------------

localparam int STROBE_WRITES = 24;

task automatic strobed_write(int side, logic [11:0] addr, logic [31:0] data, logic [3:0] strobes,
                             bit error_expected, string what);
  bit slverr;
  if (side == 0) firmware_a.apb_write_strobed(addr, data, strobes, slverr);
  else firmware_b.apb_write_strobed(addr, data, strobes, slverr);
  if (slverr != error_expected) begin
    tb_fail($sformatf("side %s: %s, write of %08x to %03x with strobes %b gave PSLVERR %0d, expected %0d",
                      side_name(side), what, data, addr, strobes, slverr, error_expected));
  end
endtask

function automatic logic [31:0] strobe_bits(logic [3:0] strobes);
  logic [31:0] bits;
  for (int b = 0; b < 4; b++) bits[8*b+:8] = {8{strobes[b]}};
  return bits;
endfunction

// Random writes with random strobes to one read-write register, each read
// back as the old bytes where the strobe was clear and the new ones where it
// was set. Values a refusal rule would meet, whether it looked at the written
// data or at the merged value, are not written.
task automatic strobe_register(int side, logic [11:0] addr, logic [31:0] mask);
  logic [31:0] data, held, merged, expected;
  logic [3:0] strobes;
  csr_read(side, addr, held);
  for (int k = 0; k < STROBE_WRITES; k++) begin
    strobes = (k == 0) ? 4'h0 : 4'($urandom);
    data = $urandom;
    if (addr == REG_LINK_CTRL) begin
      data[1:0] = 2'b00;
      if (k == 1) begin
        data[3:2] = 2'b11;
        strobes[0] = 1'b1;
      end
    end
    merged = (held & ~strobe_bits(strobes)) | (data & strobe_bits(strobes));
    if (addr == REG_MARKER_INTERVAL) begin
      if (data[9:2] == 0) data[9:2] = 8'($urandom_range(1, 255));
      merged = (held & ~strobe_bits(strobes)) | (data & strobe_bits(strobes));
      if (merged[9:2] == 0) continue;
    end
    expected = merged & mask;
    if (addr == REG_LINK_CTRL && strobes[0] && data[3:2] == 2'b11) expected[3:2] = 2'b10;
    strobed_write(side, addr, data, strobes, 1'b0, "read-write register");
    csr_expect(side, addr, '1, expected, $sformatf("register after a write of %08x with strobes %b",
                                                   data, strobes));
    held = expected;
  end
endtask

// Parser table words with random strobes while the link is DOWN, none of
// them meeting a refusal rule in the written data or in the merged value
task automatic strobe_table(int side);
  logic [31:0] data, held, merged;
  logic [3:0] strobes;
  for (int k = 0; k < 2 * STROBE_WRITES; k++) begin
    int entry, word;
    bit legal;
    entry = int'($urandom_range(0, CSR_PRS_ENTRIES - 1));
    word = int'($urandom_range(0, 1)) == 0 ? 0 : int'($urandom_range(1, CSR_PRS_WORDS - 1));
    csr_read(side, csr_prs_addr(entry, word), held);
    strobes = 4'($urandom);
    data = $urandom;
    merged = (held & ~strobe_bits(strobes)) | (data & strobe_bits(strobes));
    legal = 1;
    if (word == 0) begin
      if (int'(data[13:8]) > CSR_LEN_BASE_MAX || int'(merged[13:8]) > CSR_LEN_BASE_MAX) legal = 0;
      if ((data[0] && data[3:1] == 3'd7) || (merged[0] && merged[3:1] == 3'd7)) legal = 0;
    end
    if (!legal) continue;
    strobed_write(side, csr_prs_addr(entry, word), data, strobes, 1'b0, "parser table word");
    csr_expect(side, csr_prs_addr(entry, word), '1,
               merged & ((word == 0) ? CSR_PRS_CTRL_MASK : CSR_PRS_FIELD_MASK),
               $sformatf("parser table word after a write of %08x with strobes %b", data, strobes));
  end
  for (int e = 0; e < CSR_PRS_ENTRIES; e++) begin
    for (int w = 0; w < CSR_PRS_WORDS; w++) csr_write(side, csr_prs_addr(e, w), 32'h0, 1'b0, "parser table word");
  end
endtask

// Byte strobes on every kind of register. Read-write fields keep their
// unstrobed bytes, a counter clears whatever the strobes, IRQ_STATUS clears
// only in strobed bytes, and UP and DOWN act only when byte 0 is strobed,
// while a link-up with strobes 0x1 keeps FEC from byte 1.
task automatic test_csr_byte_strobes();
  logic [11:0] addr;
  logic [31:0] mask, reset_value, value, previous;
  longint unsigned start;
  ura_link_state_e state;

  // Link DOWN: read-write registers and the parser table
  for (int side = 0; side < SIDES; side++) begin
    for (int r = 0; r < CSR_RW_REGS; r++) begin
      csr_rw_reg(r, addr, mask, reset_value);
      strobe_register(side, addr, mask);
      csr_write(side, addr, reset_value, 1'b0, "read-write register");
    end
    strobe_table(side);
  end

  // UP in data with byte 0 not strobed is no link-up
  for (int side = 0; side < SIDES; side++) begin
    strobed_write(side, REG_LINK_CTRL, 32'h0000_0131, 4'hE, 1'b0, "LINK_CTRL with UP outside the strobes");
  end
  repeat (2000) @(posedge clk);
  for (int side = 0; side < SIDES; side++) begin
    csr_read(side, REG_LINK_STATUS, value);
    if (value[2:0] != 3'(URA_LINK_DOWN)) begin
      tb_fail($sformatf("side %s left DOWN (state %0d) on a LINK_CTRL write whose UP byte was not strobed",
                        side_name(side), value[2:0]));
    end
  end

  // Link-up with strobes 0x1 and FEC clear in byte 1: FEC on stays from the register
  fork
    begin
      firmware_a.program_default_table(URA_FEC_SSC3);
      strobed_write(0, REG_LINK_CTRL, {23'd0, 1'b0, 2'b00, 2'b11, 2'(URA_WIDTH_16), 2'b01}, 4'h1, 1'b0,
                    "LINK_CTRL link-up in byte 0");
    end
    begin
      firmware_b.program_default_table(URA_FEC_SSC3);
      strobed_write(1, REG_LINK_CTRL, {23'd0, 1'b0, 2'b00, 2'b11, 2'(URA_WIDTH_16), 2'b01}, 4'h1, 1'b0,
                    "LINK_CTRL link-up in byte 0");
    end
  join
  wait_active(URA_FEC_SSC3);
  for (int side = 0; side < SIDES; side++) begin
    csr_read(side, REG_LINK_STATUS, value);
    if (!value[8]) begin
      tb_fail($sformatf("side %s latched FEC off after a link-up with strobes 0x1 and FEC set in LINK_CTRL",
                        side_name(side)));
    end
    csr_read(side, REG_LINK_CTRL, value);
    if (value != 32'h0000_0130) begin
      tb_fail($sformatf("side %s LINK_CTRL reads %08x after the link-up, expected 00000130",
                        side_name(side), value));
    end
  end
  queue_random_reads(0, 60, 15, 16);
  queue_random_reads(1, 60, 15, 16);
  queue_messages(0, 40);
  queue_messages(1, 40);
  drain(DRAIN_TIMEOUT);

  // DOWN in data with byte 0 not strobed is no link-down
  for (int side = 0; side < SIDES; side++) begin
    strobed_write(side, REG_LINK_CTRL, 32'h0000_0132, 4'hE, 1'b0, "LINK_CTRL with DOWN outside the strobes");
  end
  queue_random_reads(0, 30, 15, 16);
  queue_random_reads(1, 30, 15, 16);
  drain(DRAIN_TIMEOUT);
  for (int side = 0; side < SIDES; side++) begin
    csr_read(side, REG_LINK_STATUS, value);
    if (value[2:0] != 3'(URA_LINK_ACTIVE)) begin
      tb_fail($sformatf("side %s left ACTIVE (state %0d) on a LINK_CTRL write whose DOWN byte was not strobed",
                        side_name(side), value[2:0]));
    end
  end

  // Counters clear whatever the strobes
  for (int side = 0; side < SIDES; side++) begin
    for (int i = 0; i < 2; i++) begin
      logic [3:0] strobes;
      strobes = (i == 0) ? 4'h0 : 4'($urandom_range(1, 14));
      csr_read(side, 12'(int'(REG_COUNTERS) + 4 * i), previous);
      strobed_write(side, 12'(int'(REG_COUNTERS) + 4 * i), $urandom, strobes, 1'b0, counter_name(i));
      csr_read(side, 12'(int'(REG_COUNTERS) + 4 * i), value);
      $display("side %s %s: %0d before a write with strobes %b, %0d after", side_name(side),
               counter_name(i), previous, strobes, value);
      if (previous < 100) tb_fail($sformatf("stimulus: side %s %s only %0d", side_name(side), counter_name(i), previous));
      if (value >= 20) begin
        tb_fail($sformatf("side %s %s reads %0d after a write with strobes %b, not cleared",
                          side_name(side), counter_name(i), value, strobes));
      end
    end
  end

  // IRQ_STATUS: LINK_UP is set, and only a write that strobes byte 0 clears it
  for (int side = 0; side < SIDES; side++) begin
    csr_read(side, REG_IRQ_STATUS, previous);
    if (!previous[2]) tb_fail($sformatf("side %s IRQ_STATUS.LINK_UP clear after link-up", side_name(side)));
    strobed_write(side, REG_IRQ_STATUS, 32'hFFFF_FFFF, 4'hE, 1'b0, "IRQ_STATUS without byte 0");
    csr_expect(side, REG_IRQ_STATUS, '1, previous, "IRQ_STATUS after a write that strobes no status byte");
    strobed_write(side, REG_IRQ_STATUS, 32'h0000_001F, 4'h1, 1'b0, "IRQ_STATUS in byte 0");
    csr_expect(side, REG_IRQ_STATUS, '1, 32'h0, "IRQ_STATUS after a write-one-to-clear in byte 0");
  end
endtask

// Stream packets at the chunk boundaries ------------------------------------------

// Packet lengths around every chunk limit of the FEC mode: no bytes at all,
// a short packet in one full-control chunk, a tail that can still be joined
// to the next head or only sent as a last chunk, and a first chunk plus zero
// to three middle chunks and a tail of -2 to +2 bytes
function automatic void boundary_lengths(bit fec_on, output int lengths[$]);
  int first, middle, join_max, last_max, short_max;
  first = fec_on ? 50 : 56;
  middle = fec_on ? 51 : 57;
  join_max = fec_on ? 40 : 46;
  last_max = fec_on ? 49 : 55;
  short_max = (fec_on ? 48 : 54) - 8;
  lengths = '{0, 0, 0, 1, 2, 7, 8, 9, 63, 64, 65, 128};
  for (int d = -2; d <= 2; d++) begin
    lengths.push_back(short_max + d);
    lengths.push_back(first + join_max + d);
    lengths.push_back(first + last_max + d);
    for (int k = 0; k < 4; k++) lengths.push_back(first + middle * k + d);
  end
  lengths.shuffle();
endfunction

// Every boundary length in random order from one side, dense or sparse
function automatic void queue_boundary_packets(int side, bit fec_on);
  int lengths[$];
  boundary_lengths(fec_on, lengths);
  foreach (lengths[i]) begin
    bit sparse;
    sparse = 1'($urandom_range(0, 2) == 0);
    if (side == 0) begin
      source_a.sparse = sparse;
      if (lengths[i] == 0) source_a.queue_empty_packet(int'($urandom_range(1, 3)));
      else source_a.queue_packet(lengths[i]);
    end else begin
      source_b.sparse = sparse;
      if (lengths[i] == 0) source_b.queue_empty_packet(int'($urandom_range(1, 3)));
      else source_b.queue_packet(lengths[i]);
    end
  end
endfunction

// Back-to-back packets of the boundary lengths both ways, with FEC on and
// off, at full rate and at one beat in four, with and without source gaps
// and sink stalls
task automatic test_stream_chunk_bounds();
  ura_fec_e modes[2] = '{URA_FEC_SSC3, URA_FEC_NONE};
  for (int m = 0; m < 2; m++) begin
    if (m != 0) begin
      link_down_both();
      link_up_both(modes[m]);
    end
    for (int phase = 0; phase < 4; phase++) begin
      set_rate((phase % 2 == 0) ? 1 : 4);
      if (phase < 2) set_stream_backpressure(0, 0);
      else set_stream_backpressure(int'($urandom_range(5, 30)), int'($urandom_range(5, 50)));
      for (int r = 0; r < 3; r++) begin
        queue_boundary_packets(0, modes[m] == URA_FEC_SSC3);
        queue_boundary_packets(1, modes[m] == URA_FEC_SSC3);
      end
      drain(DRAIN_TIMEOUT);
      $display("FEC %s, rate divider %0d, phase %0d: packets A->B %0d B->A %0d, chunks A->B %0d B->A %0d",
               (modes[m] == URA_FEC_SSC3) ? "on" : "off", (phase % 2 == 0) ? 1 : 4, phase,
               model.packets_done[0], model.packets_done[1], model.chunks_checked[0],
               model.chunks_checked[1]);
    end
  end
  set_rate(1);
  source_a.sparse = 1;
  source_b.sparse = 1;
  traffic_summary();
endtask

// Every port of one side while it trains alone -------------------------------------

localparam int TRAIN_ALONE_CYCLES = 3000;
localparam int TRAIN_ALONE_MESSAGES = 24;
localparam int TRAIN_ALONE_PACKETS = 6;

// Side A trains alone with side B DOWN while its host, stream source and
// message source offer traffic. The link is not DOWN, so nothing A accepts
// may be dropped: the drop counters count only what is taken while DOWN or
// lost at a link-down. Side B then comes up, with the flit checkers running
// from the first marker, and every transfer must arrive.
task automatic test_traffic_while_training();
  ura_link_state_e state;
  longint unsigned start, drops[CSR_DROP_COUNTERS];
  logic [URA_APB_DATA_BITS-1:0] value;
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
  for (int d = 0; d < SIDES; d++) begin
    flit_check[d].restart();
    flit_check[d].fec_mode = URA_FEC_SSC3;
    flit_check[d].credit_interval = credit_interval_setting;
  end
  channel_ab.fec_on = 1;
  channel_ba.fec_on = 1;
  monitor_ab.start();
  monitor_ba.start();
  for (int i = 0; i < CSR_DROP_COUNTERS; i++) fw_write(0, csr_drop_addr(i), 32'h0);

  firmware_a.ura_link_up(16, 2'b11, URA_FEC_SSC3);
  firmware_a.wait_state(URA_LINK_TRAIN, BRINGUP_TIMEOUT);
  set_stream_backpressure(20, 0);
  set_message_backpressure(20, 0);
  queue_random_reads(0, 20, 15, 32);
  queue_random_writes(0, 10, 15, 32, STROBES_MIXED, 4);
  queue_messages(0, TRAIN_ALONE_MESSAGES);
  queue_packets(0, TRAIN_ALONE_PACKETS, 1, 400);
  start = cycle;
  repeat (TRAIN_ALONE_CYCLES) @(posedge clk);
  firmware_a.link_state(state);
  $display("side A in state %0d after %0d cycles of training: messages taken %0d of %0d, stream beats taken %0d, %0d reads and %0d writes held",
           state, cycle - start, messages_a.sent, TRAIN_ALONE_MESSAGES, source_a.beats_sent,
           model.host_outstanding(0), model.host_writes_outstanding(0));
  if (state != URA_LINK_TRAIN) tb_fail($sformatf("side A left TRAIN alone, state %0d", state));
  for (int i = 0; i < CSR_DROP_COUNTERS; i++) begin
    fw_read(0, csr_drop_addr(i), value);
    drops[i] = longint'(value);
  end
  $display("side A drop counters while training: STRM_IN_DROPS %0d STRM_OUT_DROPS %0d STRM_TRUNC %0d MSG_DROPS %0d",
           drops[0], drops[1], drops[2], drops[3]);
  if (messages_a.sent == 0 && source_a.beats_sent == 0) begin
    $display("side A took no message and no stream beat while it trained");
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
  for (int i = 0; i < CSR_DROP_COUNTERS; i++) begin
    fw_read(0, csr_drop_addr(i), value);
    if (value != 0) begin
      tb_fail($sformatf("side A %s is %0d after training alone and coming up, no DOWN met",
                        csr_drop_name(i), value));
    end
  end
  traffic_summary();
  if (model.msgs_done[0] != TRAIN_ALONE_MESSAGES || model.packets_done[0] != TRAIN_ALONE_PACKETS ||
      model.reads_done[0] != 20 || model.writes_done[0] != 10) begin
    tb_fail($sformatf("side A offered 20 reads, 10 writes, %0d messages and %0d packets while training, and %0d, %0d, %0d and %0d arrived",
                      TRAIN_ALONE_MESSAGES, TRAIN_ALONE_PACKETS, model.reads_done[0],
                      model.writes_done[0], model.msgs_done[0], model.packets_done[0]));
  end
  lane_traffic(40);
endtask

// Training timeout at its bounds ----------------------------------------------------

// Side A comes up alone with TRAIN_TIMEOUT 0 (no timeout), 1 (the shortest)
// and 2000 cycles, then both sides come up with the reset value. A bring-up
// that times out reaches DOWN with IRQ_STATUS.TRAIN_TIMEOUT set and
// LINK_DOWN clear, because the link never reached ACTIVE. The reads and
// writes host A offers meanwhile are held, or taken while DOWN, and all end
// with SLVERR.
task automatic test_train_timeout_bounds();
  int timeouts[3] = '{0, 1, 2000};
  logic [URA_APB_DATA_BITS-1:0] value;
  ura_link_state_e state;
  longint unsigned start, took;
  for (int k = 0; k < 3; k++) begin
    longint unsigned slverr_before;
    fw_write(0, REG_IRQ_STATUS, 32'h1F);
    fw_write(0, REG_TRAIN_TIMEOUT, 32'(timeouts[k]));
    firmware_a.program_default_table(URA_FEC_SSC3);
    start = cycle;
    firmware_a.ura_link_up(16, 2'b11, URA_FEC_SSC3);

    // Requests that side A holds while it trains end with SLVERR at its DOWN
    model.traffic_link_lost();
    slverr_before = model.slverr_reads[0] + model.slverr_writes[0];
    queue_random_reads(0, 8, 7, 8);
    queue_random_writes(0, 4, 7, 8, STROBES_FULL, 4);
    if (timeouts[k] == 0) begin
      repeat (30_000) @(posedge clk);
      firmware_a.link_state(state);
      if (state != URA_LINK_TRAIN) begin
        tb_fail($sformatf("side A in state %0d 30,000 cycles into a bring-up with TRAIN_TIMEOUT 0",
                          state));
      end
      firmware_a.ura_link_down();
      firmware_a.wait_state(URA_LINK_DOWN, 1000);
    end else begin
      firmware_a.wait_state(URA_LINK_DOWN, timeouts[k] + 20_000);
      took = cycle - start;
      $display("TRAIN_TIMEOUT %0d: side A back in DOWN %0d cycles after its link-up request",
               timeouts[k], took);
      if (took < longint'(timeouts[k])) begin
        tb_fail($sformatf("side A left training after %0d cycles with TRAIN_TIMEOUT %0d", took,
                          timeouts[k]));
      end
      if (took > longint'(timeouts[k]) + 2 * DEFAULT_MARKER_INTERVAL + 200) begin
        tb_fail($sformatf("side A reached DOWN %0d cycles after its link-up request with TRAIN_TIMEOUT %0d",
                          took, timeouts[k]));
      end
    end
    model.okay_deadline[0] = cycle + 2;
    start = cycle;
    while (!all_idle()) begin
      if (cycle - start > longint'(DRAIN_TIMEOUT)) begin
        tb_fail($sformatf("TRAIN_TIMEOUT %0d: host A still has %0d reads and %0d writes outstanding at DOWN",
                          timeouts[k], model.host_outstanding(0), model.host_writes_outstanding(0)));
      end
      @(posedge clk);
    end
    if (model.slverr_reads[0] + model.slverr_writes[0] != slverr_before + 12) begin
      tb_fail($sformatf("TRAIN_TIMEOUT %0d: %0d of the 12 requests offered while side A trained ended with SLVERR",
                        timeouts[k], model.slverr_reads[0] + model.slverr_writes[0] - slverr_before));
    end
    model.okay_deadline[0] = '1;
    model.flush_wire();
    model.flush_manager();
    model.traffic_link_back();
    fw_read(0, REG_IRQ_STATUS, value);
    $display("TRAIN_TIMEOUT %0d: side A IRQ_STATUS %02x", timeouts[k], value);
    if (value[1]) tb_fail($sformatf("side A LINK_DOWN set by a bring-up that never reached ACTIVE (TRAIN_TIMEOUT %0d)",
                                    timeouts[k]));
    if (value[4] != (timeouts[k] != 0)) begin
      tb_fail($sformatf("side A IRQ_STATUS.TRAIN_TIMEOUT %0d with TRAIN_TIMEOUT %0d", value[4],
                        timeouts[k]));
    end
    repeat (2000) @(posedge clk);
  end

  // Both sides come up after the timeouts and carry traffic
  fw_write(0, REG_TRAIN_TIMEOUT, 32'h0010_0000);
  lanes_bring_up(16, 2'b11, URA_FEC_SSC3);
  lane_traffic(60);
endtask

// Marker error limit -------------------------------------------------------------

localparam int LIMIT_MARKER_INTERVAL = 16;

// One bit of the XOR check byte flipped in count marker words of one transmit
// lane, spacing marker periods apart
task automatic damage_markers(int dir, int lane, int count, int spacing);
  for (int i = 0; i < count; i++) begin
    longint unsigned start;
    if (dir == 0) begin
      channel_ab.aim_word(lane, 32'hFFFF_0000, {8'h4D, 5'(lane), 19'h0}, 0,
                          int'($urandom_range(0, 7)));
    end else begin
      channel_ba.aim_word(lane, 32'hFFFF_0000, {8'h4D, 5'(lane), 19'h0}, 0,
                          int'($urandom_range(0, 7)));
    end
    start = cycle;
    while (((dir == 0) ? channel_ab.word_aim_lane : channel_ba.word_aim_lane) >= 0) begin
      if (cycle - start > 100_000) tb_fail($sformatf("no marker word on lane %0d to damage", lane));
      @(posedge clk);
    end
    repeat (spacing * (LIMIT_MARKER_INTERVAL + 1)) @(posedge clk);
  end
endtask

// MARKER_ERR_LIMIT L of 1 to 4 on an idle link. Exactly L check failures on
// a lane in use, spaced apart, each way, must leave every lane good with no
// recovery and count L in LANE_MARKER_ERR. Then 2L + 2 failures in a row on
// spare lane 17, which is not in use, must mark it failed in LANE_GOOD, with
// no recovery either, because only a lane in use starts one. The link then
// carries traffic.
task automatic test_marker_err_limit();
  int limit, lanes[SIDES];
  logic [URA_APB_DATA_BITS-1:0] value;
  limit = int'($urandom_range(1, 4));
  set_marker_interval(LIMIT_MARKER_INTERVAL);
  write_both(REG_MARKER_ERR_LIMIT, 32'(limit));
  lanes_bring_up(16, 2'b11, URA_FEC_SSC3);
  repeat (200) @(posedge clk);
  for (int side = 0; side < SIDES; side++) begin
    for (int l = 0; l < URA_NUM_PHY_LANES; l++) fw_write(side, 12'(int'(REG_LANE_MARKER_ERR) + 4 * l), 32'h0);
  end

  // At the limit, on a lane in use each way
  lanes = '{int'($urandom_range(0, 15)), int'($urandom_range(0, 15))};
  $display("MARKER_ERR_LIMIT %0d: %0d check failures on A->B lane %0d and B->A lane %0d", limit,
           limit, lanes[0], lanes[1]);
  fork
    damage_markers(0, lanes[0], limit, 3);
    damage_markers(1, lanes[1], limit, 3);
  join
  repeat (10 * (LIMIT_MARKER_INTERVAL + 1)) @(posedge clk);
  for (int dir = 0; dir < SIDES; dir++) begin
    fw_read(1 - dir, 12'(int'(REG_LANE_MARKER_ERR) + 4 * lanes[dir]), value);
    if (value != 32'(limit)) begin
      tb_fail($sformatf("side %s LANE_MARKER_ERR[%0d] reads %0d after %0d damaged markers",
                        side_name(1 - dir), lanes[dir], value, limit));
    end
    fw_read(1 - dir, REG_LANE_GOOD, value);
    if (value[URA_NUM_PHY_LANES-1:0] != ALL_LANES) begin
      tb_fail($sformatf("side %s LANE_GOOD %05x after %0d marker check failures with MARKER_ERR_LIMIT %0d",
                        side_name(1 - dir), value, limit, limit));
    end
  end

  // Over the limit, on a spare lane out of use
  $display("%0d check failures in a row on spare lane 17 each way", 2 * limit + 2);
  fork
    damage_markers(0, URA_NUM_PHY_LANES - 1, 2 * limit + 2, 0);
    damage_markers(1, URA_NUM_PHY_LANES - 1, 2 * limit + 2, 0);
  join
  repeat (10 * (LIMIT_MARKER_INTERVAL + 1)) @(posedge clk);
  for (int side = 0; side < SIDES; side++) begin
    fw_read(side, REG_LANE_GOOD, value);
    $display("side %s LANE_GOOD %05x", side_name(side), value);
    if (value[URA_NUM_PHY_LANES-1:0] != (ALL_LANES >> 1)) begin
      tb_fail($sformatf("side %s LANE_GOOD %05x after %0d marker check failures in a row on unused spare lane 17, expected %05x",
                        side_name(side), value, 2 * limit + 2, ALL_LANES >> 1));
    end
    fw_read(side, REG_LINK_STATUS, value);
    if (value[2:0] != 3'(URA_LINK_ACTIVE)) begin
      tb_fail($sformatf("side %s in state %0d after marker failures on an unused spare", side_name(side),
                        value[2:0]));
    end
  end
  lane_traffic(60);
endtask

// APB accesses back to back ------------------------------------------------------

localparam int B2B_BURSTS = 40;
localparam logic [11:0] B2B_UNMAPPED = 12'h038;

// Shadow of the read-write registers and parser table words of each side,
// with the writable bits of each
logic [31:0] b2b_shadow[SIDES][int];
logic [31:0] b2b_mask[int];

task automatic b2b_load(int side);
  logic [11:0] addr;
  logic [31:0] mask, reset_value, value;
  b2b_shadow[side].delete();
  for (int r = 0; r < CSR_RW_REGS; r++) begin
    csr_rw_reg(r, addr, mask, reset_value);
    csr_read(side, addr, value);
    b2b_shadow[side][int'(addr)] = value;
    b2b_mask[int'(addr)] = mask;
  end
  for (int e = 0; e < CSR_PRS_ENTRIES; e++) begin
    for (int w = 0; w < CSR_PRS_WORDS; w++) begin
      addr = csr_prs_addr(e, w);
      csr_read(side, addr, value);
      b2b_shadow[side][int'(addr)] = value;
      b2b_mask[int'(addr)] = (w == 0) ? CSR_PRS_CTRL_MASK : CSR_PRS_FIELD_MASK;
    end
  end
endtask

// One burst of random accesses with no idle cycle between them, each
// checked against the shadow: ID, an unmapped address, counters, read-write
// registers (while ACTIVE only those that leave the link alone) and parser
// table words (refused while ACTIVE)
task automatic b2b_burst(int side, bit active, int count);
  logic [11:0] addrs[$];
  bit writes[$], errors[$], checks[$], slverrs[$];
  logic [31:0] data[$], expects[$], read_data[$];
  logic [3:0] strobes[$];
  logic [11:0] reg_addr, reg_list[$];
  logic [31:0] mask, reset_value;
  for (int r = 0; r < CSR_RW_REGS; r++) begin
    csr_rw_reg(r, reg_addr, mask, reset_value);
    if (!active || !(reg_addr inside {REG_MARKER_INTERVAL, REG_CREDIT_INTERVAL})) reg_list.push_back(reg_addr);
  end
  for (int i = 0; i < count; i++) begin
    int kind;
    logic [11:0] a;
    logic [31:0] d, merged, expected;
    logic [3:0] st;
    bit w, err, chk, legal;
    kind = int'($urandom_range(0, 9));
    st = ($urandom_range(0, 3) == 0) ? 4'($urandom) : 4'hF;
    d = $urandom;
    w = 1'($urandom_range(0, 1));
    err = 0;
    chk = 0;
    expected = '0;
    if (kind == 0) begin
      a = REG_ID;
      w = 0;
      chk = 1;
      expected = ID_VALUE;
    end else if (kind == 1) begin
      a = B2B_UNMAPPED;
      err = 1;
      chk = !w;
    end else if (kind == 2) begin
      a = 12'(int'(REG_COUNTERS) + 4 * int'($urandom_range(0, COUNTERS - 1)));
      w = 0;
    end else begin
      if (kind <= 6) a = reg_list[$urandom_range(0, reg_list.size() - 1)];
      else a = csr_prs_addr(int'($urandom_range(0, CSR_PRS_ENTRIES - 1)),
                            int'($urandom_range(0, CSR_PRS_WORDS - 1)));
      if (a == REG_LINK_CTRL) begin
        d[1:0] = 2'b00;
        d[8] = 1'b1;
      end
      if (active && a inside {REG_ACK_TIMEOUT, REG_NAK_TIMEOUT}) d[15:9] |= 7'h01;
      if (active && a == REG_MARKER_ERR_LIMIT) d[7:0] |= 8'h01;
      if (a == REG_MARKER_INTERVAL && d[9:2] == 0) d[9:2] = 8'h01;
      merged = (b2b_shadow[side][int'(a)] & ~strobe_bits(st)) | (d & strobe_bits(st));
      legal = 1;
      if (a == REG_MARKER_INTERVAL && merged[9:2] == 0) legal = 0;
      if (a >= REG_PRS_CTRL && ((int'(a) - int'(REG_PRS_CTRL)) % int'(REG_PRS_STRIDE)) == 0) begin
        if (int'(d[13:8]) > CSR_LEN_BASE_MAX || int'(merged[13:8]) > CSR_LEN_BASE_MAX) legal = 0;
        if ((d[0] && d[3:1] == 3'd7) || (merged[0] && merged[3:1] == 3'd7)) legal = 0;
      end
      if (!legal) w = 0;
      if (w) begin
        if (a >= REG_PRS_CTRL && active) begin
          err = 1;
        end else begin
          merged &= b2b_mask[int'(a)];
          if (a == REG_LINK_CTRL && st[0] && d[3:2] == 2'b11) merged[3:2] = 2'b10;
          b2b_shadow[side][int'(a)] = merged;
        end
      end else begin
        chk = 1;
        expected = b2b_shadow[side][int'(a)];
      end
    end
    addrs.push_back(a);
    writes.push_back(w);
    data.push_back(d);
    strobes.push_back(w ? st : 4'h0);
    errors.push_back(err);
    checks.push_back(chk);
    expects.push_back(expected);
  end
  if (side == 0) firmware_a.apb_back_to_back(addrs, writes, data, strobes, read_data, slverrs);
  else firmware_b.apb_back_to_back(addrs, writes, data, strobes, read_data, slverrs);
  foreach (addrs[i]) begin
    if ($test$plusargs("B2B_TRACE")) begin
      $display("cycle %0d side %s access %0d of %0d: %s %03x data %08x strobes %b, PSLVERR %0d, read %08x",
               cycle, side_name(side), i, addrs.size(), writes[i] ? "write" : "read ", addrs[i],
               data[i], strobes[i], slverrs[i], read_data[i]);
    end
    if (slverrs[i] != errors[i] || (checks[i] && read_data[i] != expects[i])) begin
      for (int j = 0; j <= i; j++) begin
        $display("side %s burst access %0d: %s %03x data %08x strobes %b, PSLVERR %0d, read %08x",
                 side_name(side), j, writes[j] ? "write" : "read ", addrs[j], data[j], strobes[j],
                 slverrs[j], read_data[j]);
      end
    end
    if (slverrs[i] != errors[i]) begin
      tb_fail($sformatf("side %s, access %0d of a back-to-back burst: %s of %08x at %03x with strobes %b gave PSLVERR %0d, expected %0d",
                        side_name(side), i, writes[i] ? "write" : "read", data[i], addrs[i],
                        strobes[i], slverrs[i], errors[i]));
    end
    if (checks[i] && read_data[i] != expects[i]) begin
      tb_fail($sformatf("side %s, access %0d of a back-to-back burst: read of %03x gave %08x, expected %08x",
                        side_name(side), i, addrs[i], read_data[i], expects[i]));
    end
  end
endtask

// Bursts of APB accesses with PSEL held high from one transfer to the next,
// first with the link DOWN and then ACTIVE under reads both ways. Every
// write must land with its strobes, every read return the shadow, and the
// link must stay ACTIVE.
task automatic test_csr_back_to_back();
  logic [11:0] addr;
  logic [31:0] mask, reset_value;
  for (int side = 0; side < SIDES; side++) begin
    b2b_load(side);
    for (int k = 0; k < B2B_BURSTS; k++) b2b_burst(side, 0, int'($urandom_range(2, 12)));
    for (int r = 0; r < CSR_RW_REGS; r++) begin
      csr_rw_reg(r, addr, mask, reset_value);
      csr_write(side, addr, reset_value, 1'b0, "read-write register");
    end
    for (int e = 0; e < CSR_PRS_ENTRIES; e++) begin
      for (int w = 0; w < CSR_PRS_WORDS; w++) csr_write(side, csr_prs_addr(e, w), 32'h0, 1'b0, "parser table word");
    end
  end
  link_up_both(URA_FEC_SSC3);
  queue_random_reads(0, 200, 15, 32);
  queue_random_reads(1, 200, 15, 32);
  fork
    begin
      b2b_load(0);
      for (int k = 0; k < B2B_BURSTS; k++) b2b_burst(0, 1, int'($urandom_range(2, 12)));
    end
    begin
      b2b_load(1);
      for (int k = 0; k < B2B_BURSTS; k++) b2b_burst(1, 1, int'($urandom_range(2, 12)));
    end
  join
  drain(DRAIN_TIMEOUT);
  for (int side = 0; side < SIDES; side++) begin
    logic [31:0] value;
    csr_read(side, REG_LINK_STATUS, value);
    if (value[2:0] != 3'(URA_LINK_ACTIVE)) begin
      tb_fail($sformatf("side %s in state %0d after back-to-back register accesses", side_name(side),
                        value[2:0]));
    end
  end
endtask

// Stream chunk behind another slot ---------------------------------------------

localparam int STREAM_SECOND_PAIRS = 8;
localparam int STREAM_SECOND_PROBES = 96;

// A message or an AR, then 0 to 3 cycles later a 16-byte packet, whose
// full-control chunk follows it in the same flit, as in latency_all_kinds.
// The receive latency of the chunk, from the last lane word of its flit on
// the PHY to m_axis_tvalid, is reported with no target, because the latency
// target covers a lone transfer only.
task automatic test_latency_stream_second_slot();
  int pairs, worst, best;
  string kinds;
  pairs = 0;
  worst = 0;
  best = 1000;
  for (int probe = 0; probe < STREAM_SECOND_PROBES && pairs < STREAM_SECOND_PAIRS; probe++) begin
    int side, gap, divider, spacing, lead_chan, dummy_tx, rx_lead, rx_stream;
    bit lead_message;
    side = probe % 2;
    lead_message = 1'((probe / 2) % 2);
    lead_chan = lead_message ? int'(URA_CHAN_MSG) : int'(URA_CHAN_AR);
    gap = (probe / 4) % 4;
    divider = ((probe / 16) % 2 == 0) ? 2 : 4;
    spacing = 1 + (probe / 32) % 3;
    set_rate(divider);
    repeat ($urandom_range(100, 300)) @(posedge clk);
    arm_slot(side, lead_chan);
    arm_slot(side, int'(URA_CHAN_STRM));
    if (side == 0) begin
      host_a.ar_probe.arm();
      memory_b.ar_probe.arm();
      messages_a.probe_cycle = 0;
      messages_a.probe_armed = 1;
      messages_b.out_probe_cycle = 0;
      messages_b.out_probe_armed = 1;
      source_a.probe_cycle = 0;
      source_a.probe_armed = 1;
      source_a.sparse = 0;
      sink_b.probe_cycle = 0;
      sink_b.probe_armed = 1;
    end else begin
      host_b.ar_probe.arm();
      memory_a.ar_probe.arm();
      messages_b.probe_cycle = 0;
      messages_b.probe_armed = 1;
      messages_a.out_probe_cycle = 0;
      messages_a.out_probe_armed = 1;
      source_b.probe_cycle = 0;
      source_b.probe_armed = 1;
      source_b.sparse = 0;
      sink_a.probe_cycle = 0;
      sink_a.probe_armed = 1;
    end

    // Two AW records just ahead hold the flit register and the hold
    // register, so the pair collects in the formatter's front flit
    @(negedge clk);
    if (side == 0) host_a.w_gap_percent = 100;
    else host_b.w_gap_percent = 100;
    queue_write(side, make_write(int'(BURST_INCR), 0, 4, -1, STROBES_FULL));
    repeat (spacing) @(negedge clk);
    queue_write(side, make_write(int'(BURST_INCR), 0, 4, -1, STROBES_FULL));
    @(negedge clk);
    if (lead_message) queue_messages(side, 1);
    else queue_read(side, make_read(int'(BURST_INCR), 0, 4, -1));
    repeat (gap) @(negedge clk);
    if (side == 0) source_a.queue_packet(16);
    else source_b.queue_packet(16);
    repeat (20) @(negedge clk);
    if (side == 0) host_a.w_gap_percent = 0;
    else host_b.w_gap_percent = 0;
    drain(DRAIN_TIMEOUT);

    dummy_tx = 0;
    rx_lead = 0;
    rx_stream = 0;
    if (side == 0) begin
      if (lead_message) begin
        latency_probe($sformatf("message (rate divider %0d)", divider), 0, lead_chan,
                      messages_a.probe_cycle, messages_b.out_probe_cycle, 0, dummy_tx, rx_lead);
      end else begin
        latency_probe($sformatf("AR (rate divider %0d)", divider), 0, lead_chan,
                      host_a.ar_probe.at, memory_b.ar_probe.at, 0, dummy_tx, rx_lead);
      end
      latency_probe($sformatf("stream (rate divider %0d)", divider), 0, int'(URA_CHAN_STRM),
                    source_a.probe_cycle, sink_b.probe_cycle, 0, dummy_tx, rx_stream);
      host_a.ar_probe.disarm();
      memory_b.ar_probe.disarm();
      messages_a.probe_armed = 0;
      messages_b.out_probe_armed = 0;
      source_a.probe_armed = 0;
      sink_b.probe_armed = 0;
    end else begin
      if (lead_message) begin
        latency_probe($sformatf("message (rate divider %0d)", divider), 1, lead_chan,
                      messages_b.probe_cycle, messages_a.out_probe_cycle, 0, dummy_tx, rx_lead);
      end else begin
        latency_probe($sformatf("AR (rate divider %0d)", divider), 1, lead_chan,
                      host_b.ar_probe.at, memory_a.ar_probe.at, 0, dummy_tx, rx_lead);
      end
      latency_probe($sformatf("stream (rate divider %0d)", divider), 1, int'(URA_CHAN_STRM),
                    source_b.probe_cycle, sink_a.probe_cycle, 0, dummy_tx, rx_stream);
      host_b.ar_probe.disarm();
      memory_a.ar_probe.disarm();
      messages_b.probe_armed = 0;
      messages_a.out_probe_armed = 0;
      source_b.probe_armed = 0;
      sink_a.probe_armed = 0;
    end
    if (model.slot_beat[side][URA_CHAN_STRM] == model.slot_beat[side][lead_chan] &&
        model.slot_offset[side][URA_CHAN_STRM] > model.slot_offset[side][lead_chan]) begin
      pairs++;
      $display("stream pair %0d: chunk at payload byte %0d behind a %s at byte %0d, PHY to m_axis_tvalid %0d cycles (the %s %0d)",
               pairs, model.slot_offset[side][URA_CHAN_STRM], lead_message ? "message" : "AR",
               model.slot_offset[side][lead_chan], rx_stream, lead_message ? "message" : "AR",
               rx_lead);
      if (rx_stream > worst) worst = rx_stream;
      if (rx_stream < best) best = rx_stream;
    end
  end
  set_rate(1);
  source_a.sparse = 1;
  source_b.sparse = 1;
  $display("METRIC latency_rx_stream_second_slot %0d cycles worst, %0d best, over %0d chunks behind another slot (reported only)",
           worst, best, pairs);
  if (pairs == 0) begin
    tb_fail($sformatf("stimulus: no stream chunk shared a flit behind another slot in %0d probes",
                      STREAM_SECOND_PROBES));
  end
endtask

// One write held at the far memory over a DOWN --------------------------------

localparam int HOLD_ID = 224;
localparam int HOLD_ROUNDS = 6;
localparam int HOLD_SLVERR_TIMEOUT = 10_000;

// B handshakes of ID HOLD_ID at each host, by response
int hold_b_seen[SIDES][4];
int hold_b_total[SIDES];
longint unsigned hold_b_cycle[SIDES];

function automatic void note_hold_b(int side, logic valid, logic ready, logic [7:0] id,
                                    logic [1:0] resp);
  if (valid && ready && id == 8'(HOLD_ID)) begin
    hold_b_cycle[side] = cycle;
    hold_b_seen[side][resp]++;
    hold_b_total[side]++;
  end
endfunction

always @(posedge clk) begin
  note_hold_b(0, s_axi_bvalid_a, s_axi_bready_a, s_axi_bid_a, s_axi_bresp_a);
  note_hold_b(1, s_axi_bvalid_b, s_axi_bready_b, s_axi_bid_b, s_axi_bresp_b);
end

function automatic void hold_b_clear();
  for (int s = 0; s < SIDES; s++) begin
    hold_b_total[s] = 0;
    for (int r = 0; r < 4; r++) hold_b_seen[s][r] = 0;
  end
endfunction

// A write of up to max_len + 1 beats, on a page answered OKAY or, at random, DECERR
function automatic ura_tb_write hold_write(int side, int id, int max_len, bit okay_page);
  ura_tb_write wr;
  int len;
  len = int'($urandom_range(0, max_len));
  wr = make_write((len inside {1, 3, 7}) ? int'($urandom_range(0, 2)) : int'($urandom_range(0, 1)),
                  len, -1, id, STROBES_MIXED);
  wr.rec.addr[47:46] = (okay_page || 1'($urandom_range(0, 1))) ? 2'b00 : 2'b11;
  queue_write(side, wr);
  return wr;
endfunction

function automatic int hold_other_id();
  int id;
  do id = ($urandom_range(0, 3) == 0) ? int'($urandom_range(0, 255)) : int'($urandom_range(216, 231));
  while (id == HOLD_ID);
  return id;
endfunction

function automatic longint unsigned writes_issued(int side);
  return (side == 0) ? host_a.writes_issued : host_b.writes_issued;
endfunction

// Every write accepted at each host since the marks has had exactly one B
function automatic void check_writes_answered(string label, longint unsigned issued[SIDES],
                                              longint unsigned done[SIDES]);
  for (int s = 0; s < SIDES; s++) begin
    if (writes_issued(s) - issued[s] != model.writes_done[s] - done[s] ||
        model.host_writes_outstanding(s) != 0) begin
      tb_fail($sformatf("%s: host %s accepted %0d writes, %0d answered, %0d outstanding", label,
                        side_name(s), writes_issued(s) - issued[s], model.writes_done[s] - done[s],
                        model.host_writes_outstanding(s)));
    end
  end
endfunction

// Host `host` writes one burst of ID HOLD_ID, AWLEN 0 to 3, whose B the far
// memory holds, then `later` writes of other IDs, all answered and taken.
// Firmware of a random side then asks for DOWN with only the held write
// outstanding: it must get one SLVERR while the memory still holds its B.
// Writes taken while DOWN, ID HOLD_ID among them, get SLVERR, and after the
// next link-up writes of HOLD_ID and other IDs complete with OKAY.
task automatic hold_round(int round, int host, int later);
  ura_tb_write held;
  int far, requester, id_writes;
  longint unsigned issued[SIDES], done[SIDES], start, down_cycle;
  string label;
  far = 1 - host;
  label = $sformatf("round %0d", round);
  for (int s = 0; s < SIDES; s++) begin
    issued[s] = writes_issued(s);
    done[s] = model.writes_done[s];
  end
  hold_b_clear();
  if (far == 0) memory_a.b_hold_id = HOLD_ID;
  else memory_b.b_hold_id = HOLD_ID;
  held = hold_write(host, HOLD_ID, 3, 0);
  for (int i = 0; i < later; i++) void'(hold_write(host, hold_other_id(), 7, 0));
  start = cycle;
  while (!(model.writes_done[host] - done[host] == longint'(later) &&
           model.host_writes_outstanding(host) == 1 &&
           ((far == 0) ? memory_a.b_held() : memory_b.b_held()) == 1)) begin
    if (cycle - start > 200_000) begin
      tb_fail($sformatf("%s: %0d of %0d later writes answered at host %s in 200,000 cycles", label,
                        model.writes_done[host] - done[host], later, side_name(host)));
    end
    @(posedge clk);
  end
  repeat ($urandom_range(0, 40)) @(posedge clk);
  if (hold_b_total[host] != 0 || model.host_writes[host][0] != held) begin
    tb_fail($sformatf("%s: B of id %0d at host %s (%0d seen) while memory %s holds it", label,
                      HOLD_ID, side_name(host), hold_b_total[host], side_name(far)));
  end

  // DOWN with the held write alone outstanding
  requester = int'($urandom_range(0, 1));
  monitor_ab.stop();
  monitor_ba.stop();
  model.traffic_link_lost();
  down_cycle = cycle;
  $display("cycle %0d: %s, host %s write id %0d len %0d held at memory %s after %0d later writes answered, DOWN from side %s",
           cycle, label, side_name(host), HOLD_ID, held.rec.attr.len, side_name(far), later,
           side_name(requester));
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
  start = cycle;
  while (hold_b_total[host] == 0) begin
    if (cycle - start > longint'(HOLD_SLVERR_TIMEOUT)) begin
      tb_fail($sformatf("%s: write id %0d at host %s not answered within %0d cycles of both sides reading DOWN (DOWN asked at cycle %0d), %0d writes outstanding",
                        label, HOLD_ID, side_name(host), HOLD_SLVERR_TIMEOUT, down_cycle,
                        model.host_writes_outstanding(host)));
    end
    @(posedge clk);
  end
  if (hold_b_seen[host][RESP_SLVERR] != 1 || hold_b_total[host] != 1) begin
    tb_fail($sformatf("%s: write id %0d at host %s answered %0d times, %0d with SLVERR", label,
                      HOLD_ID, side_name(host), hold_b_total[host],
                      hold_b_seen[host][RESP_SLVERR]));
  end
  $display("cycle %0d: %s, write id %0d answered SLVERR at host %s, %0d cycles after the DOWN request",
           hold_b_cycle[host], label, HOLD_ID, side_name(host), hold_b_cycle[host] - down_cycle);
  if (far == 0) memory_a.b_hold_id = -1;
  else memory_b.b_hold_id = -1;

  // Writes taken while DOWN, two of them of HOLD_ID
  set_link_down_knobs(0, 1);
  set_link_down_knobs(1, 1);
  id_writes = 2;
  for (int i = 0; i < 8; i++) void'(hold_write(host, (i % 4 == 1) ? HOLD_ID : hold_other_id(), 7, 1));
  start = cycle;
  while (!all_idle()) begin
    if (cycle - start > longint'(DRAIN_TIMEOUT)) begin
      tb_fail($sformatf("%s: with the link DOWN writes outstanding at host A %0d B %0d, memory A idle %0d B %0d",
                        label, model.host_writes_outstanding(0), model.host_writes_outstanding(1),
                        memory_a.idle(), memory_b.idle()));
    end
    @(posedge clk);
  end
  if (hold_b_seen[host][RESP_SLVERR] != 1 + id_writes || hold_b_total[host] != 1 + id_writes) begin
    tb_fail($sformatf("%s: %0d B of id %0d at host %s while DOWN, %0d with SLVERR, expected %0d",
                      label, hold_b_total[host], HOLD_ID, side_name(host),
                      hold_b_seen[host][RESP_SLVERR], 1 + id_writes));
  end
  check_writes_answered({label, " while DOWN"}, issued, done);

  // Back up: writes of HOLD_ID and other IDs complete with OKAY
  model.okay_deadline[0] = '1;
  model.okay_deadline[1] = '1;
  model.flush_wire();
  model.flush_manager();
  set_link_down_knobs(0, 0);
  set_link_down_knobs(1, 0);
  model.traffic_link_back();
  link_up_both(URA_FEC_SSC3);
  hold_b_clear();
  id_writes = 4;
  for (int i = 0; i < 16; i++) void'(hold_write(host, (i % 4 == 0) ? HOLD_ID : hold_other_id(), 7, 1));
  for (int i = 0; i < 8; i++) void'(hold_write(far, hold_other_id(), 7, 1));
  drain(DRAIN_TIMEOUT);
  if (hold_b_seen[host][RESP_OKAY] != id_writes || hold_b_total[host] != id_writes) begin
    tb_fail($sformatf("%s: after link-up %0d B of id %0d at host %s, %0d OKAY, expected %0d", label,
                      hold_b_total[host], HOLD_ID, side_name(host), hold_b_seen[host][RESP_OKAY],
                      id_writes));
  end
  check_writes_answered({label, " after link-up"}, issued, done);
endtask

// Six rounds, host A, host B, then a random host, each at its own backpressure
task automatic test_down_write_held();
  for (int round = 0; round < HOLD_ROUNDS; round++) begin
    set_write_backpressure(int'($urandom_range(0, 20)), int'($urandom_range(0, 30)),
                           int'($urandom_range(0, 20)));
    hold_round(round, (round < 2) ? round : int'($urandom_range(0, 1)),
               int'($urandom_range(33, 63)));
  end
  traffic_summary();
endtask

// Test selection for this group
function automatic bit stress_has(string name);
  return name inside {"all_ready_stall", "credit_weight_bounds", "retry_timer_bounds",
                      "down_in_recovery", "marker_interval_bounds", "width_cap_change",
                      "csr_byte_strobes", "stream_chunk_bounds", "axi_responses",
                      "traffic_while_training", "train_timeout_bounds", "marker_err_limit",
                      "csr_back_to_back", "latency_stream_second_slot", "down_write_held",
                      "down_writes_full", "down_writes_recovery"};
endfunction

function automatic void stress_setup(string name);
  watchdog_limit = 6_000_000;
  if (name inside {"csr_byte_strobes", "marker_err_limit", "csr_back_to_back",
                   "down_writes_full"}) custom_link_up = 1;
  if (name == "width_cap_change") set_reversed(1'($urandom_range(0, 1)), 1'($urandom_range(0, 1)));
  if (name inside {"down_in_recovery", "down_writes_recovery", "marker_interval_bounds",
                   "width_cap_change", "traffic_while_training", "train_timeout_bounds",
                   "retry_timer_bounds", "all_ready_stall"}) begin
    custom_link_up = 1;
    monitor_ab.exits_allowed = 1;
    monitor_ba.exits_allowed = 1;
  end
endfunction

`URA_TEST_THEN(all_ready_stall, check_recoveries)
`URA_TEST(credit_weight_bounds)
`URA_TEST_THEN(retry_timer_bounds, check_recoveries)
`URA_TEST(down_in_recovery)
`URA_TEST(down_writes_full)
`URA_TEST(down_writes_recovery)
`URA_TEST_THEN(marker_interval_bounds, check_recoveries)
`URA_TEST_THEN(width_cap_change, check_recoveries)
`URA_TEST(csr_byte_strobes)
`URA_TEST(stream_chunk_bounds)
`URA_TEST(axi_responses)
`URA_TEST_THEN(traffic_while_training, check_recoveries)
`URA_TEST_THEN(train_timeout_bounds, check_recoveries)
`URA_TEST(marker_err_limit)
`URA_TEST(csr_back_to_back)
`URA_TEST(latency_stream_second_slot)
`URA_TEST(down_write_held)
