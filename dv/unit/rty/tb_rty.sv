// Two retry units back to back through a delay-line channel
module tb_rty;
  import ura_pkg::*;

  localparam int unsigned SIDES = 2;
  localparam int unsigned HDR_BITS = URA_HDR_BYTES * 8;
  localparam int unsigned CREDIT_BITS = URA_CREDIT_BYTES * 8;
  localparam int unsigned FEC_PAYLOAD_BITS = URA_PAYLOAD_FEC_BYTES * 8;
  localparam int unsigned LATENCY = 6;
  localparam int unsigned WINDOW = URA_MAX_UNACKED;

  logic clk;
  logic rst_n;

  logic fmt_valid[SIDES];
  ura_payload_t fmt_payload[SIDES];
  logic fmt_credit[SIDES];
  logic fmt_take[SIDES];
  logic fmt_taken[SIDES];
  logic credit_due[SIDES];
  logic lan_valid[SIDES];
  ura_flit_t tx_flit[SIDES];
  logic lan_ready[SIDES];
  logic rx_valid[SIDES];
  ura_flit_t rx_flit[SIDES];
  logic rx_ok[SIDES];
  logic prs_valid[SIDES];
  ura_payload_t prs_payload[SIDES];
  logic prs_credit[SIDES];
  logic prs_room[SIDES];
  logic vc_credit_valid[SIDES];
  ura_credit_blk_t vc_credit_blk[SIDES];
  ura_credit_blk_t freed[SIDES];
  logic [URA_SEQ_BITS-1:0] rx_expected[SIDES];
  logic [URA_SEQ_BITS-1:0] peer_expected[SIDES];
  logic peer_valid[SIDES];
  logic lan_idle[SIDES];
  logic peer_ok[SIDES];
  ura_rty_evt_t evt[SIDES];
  ura_csr_cfg_t cfg;
  ura_fec_e fec_mode;
  logic link_active;
  logic link_down;

  for (genvar s = 0; s < SIDES; s++) begin : g_side
    ura_rty u_dut (
        .clk(clk),
        .rst_n(rst_n),
        .fmt_rty_valid_t3(fmt_valid[s]),
        .fmt_rty_payload_t3(fmt_payload[s]),
        .fmt_rty_credit_t3(fmt_credit[s]),
        .rty_fmt_take_t3(fmt_take[s]),
        .rty_fmt_credit_due(credit_due[s]),
        .rty_lan_valid_t3(lan_valid[s]),
        .rty_lan_idle_t3(lan_idle[s]),
        .rty_itg_flit_t3(tx_flit[s]),
        .lan_rty_ready_t3(lan_ready[s]),
        .itg_rty_valid_r4(rx_valid[s]),
        .itg_rty_flit_r4(rx_flit[s]),
        .itg_rty_ok_r4(rx_ok[s]),
        .rty_prs_valid_r4(prs_valid[s]),
        .rty_prs_payload_r4(prs_payload[s]),
        .rty_prs_credit_r4(prs_credit[s]),
        .prs_rty_room_r4(prs_room[s]),
        .rty_vc_credit_valid_r4(vc_credit_valid[s]),
        .rty_vc_credit_blk_r4(vc_credit_blk[s]),
        .vc_rty_freed(freed[s]),
        .rty_lan_rx_expected(rx_expected[s]),
        .lan_rty_peer_expected(peer_expected[s]),
        .lan_rty_peer_valid(peer_valid[s]),
        .rty_lan_peer_ok(peer_ok[s]),
        .csr_all_cfg(cfg),
        .lan_all_fec_mode(fec_mode),
        .lan_all_active(link_active),
        .lan_all_down(link_down),
        .rty_csr_evt(evt[s])
    );
  end

  // Clock
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ---------------------------------------------------------------------------
  // Reference model, one per side

  typedef struct {
    ura_flit_t flit;
    logic ok;
    longint arrival;
    logic fresh;
    ura_credit_blk_t block_sent;
    int unsigned since_block;
  } wire_flit_t;

  int unsigned model_next[SIDES];
  int unsigned model_oldest[SIDES];
  int unsigned model_expected[SIDES];
  int unsigned model_since_credit[SIDES];
  ura_credit_blk_t model_freed_sent[SIDES];
  ura_payload_t model_sent[SIDES][256];
  ura_flit_type_e model_sent_type[SIDES][256];
  logic model_nak_mode[SIDES];
  logic model_nak_pending[SIDES];
  int unsigned model_nak_timer[SIDES];
  int unsigned model_ack_timer[SIDES];
  logic model_replay[SIDES];
  int unsigned model_replay_wait[SIDES];
  int unsigned model_replay_seq[SIDES];

  // Per-cycle results, applied together at the clock edge
  logic cycle_nak_sent[SIDES];
  logic cycle_accept[SIDES];
  logic cycle_error[SIDES];
  logic cycle_start[SIDES];
  logic cycle_stop[SIDES];
  logic cycle_take[SIDES];
  int unsigned cycle_from[SIDES];
  logic cycle_oldest_load[SIDES];
  int unsigned cycle_unacked[SIDES];
  int unsigned cycle_next[SIDES];
  ura_rty_evt_t model_evt[SIDES];
  wire_flit_t channel[SIDES][$];
  ura_credit_blk_t wire_block[SIDES];
  int unsigned wire_since[SIDES];
  ura_flit_t last_data[SIDES];
  logic last_data_valid[SIDES];

  longint cycle;
  int unsigned checks;
  int unsigned errors;
  int unsigned data_sent[SIDES];
  int unsigned data_rcvd[SIDES];
  int unsigned credit_flits[SIDES];
  int unsigned stalls[SIDES];
  int unsigned count_dup[SIDES];
  int unsigned count_gap[SIDES];
  int unsigned count_fifo[SIDES];
  int unsigned count_nak[SIDES];
  int unsigned count_replay[SIDES];
  int unsigned count_timeout[SIDES];
  int unsigned recovery_cycles;
  logic resume_due;
  int unsigned sent_before;
  int unsigned held_resumes;
  int unsigned idle_nulls[SIDES];
  int unsigned naks_withdrawn[SIDES];
  int unsigned timeouts_before[SIDES];
  logic drop_once[SIDES];
  int bump_channel[SIDES];
  int unsigned nak_with_take[SIDES];
  int unsigned nak_take_resent[SIDES];
  logic nak_take_pending[SIDES];
  int unsigned nak_take_seq[SIDES];

  // Stimulus knobs
  int unsigned fmt_percent[SIDES];
  int unsigned ready_period[SIDES];
  int unsigned room_percent[SIDES];
  int unsigned corrupt_permille;
  int unsigned drop_permille;
  int unsigned drop_into[SIDES];
  int unsigned dup_permille;
  int unsigned freed_percent;

  function automatic void check(bit condition, string what);
    checks++;
    if (!condition) begin
      errors++;
      if (errors < 20) $display("%0t ERROR cycle %0d: %s", $time, cycle, what);
    end
  endfunction

  function automatic ura_payload_t random_payload();
    ura_payload_t value;
    for (int w = 0; w < URA_PAYLOAD_BITS / 32 + 1; w++) begin
      value = {value[URA_PAYLOAD_BITS-33:0], $urandom()};
    end
    return value;
  endfunction

  function automatic ura_payload_t payload_mask();
    return (fec_mode == URA_FEC_SSC3) ? ura_payload_t'({FEC_PAYLOAD_BITS{1'b1}}) : '1;
  endfunction

  function automatic int unsigned seq_diff(int unsigned a, int unsigned b);
    return (a - b) & 8'hff;
  endfunction

  function automatic void model_clear();
    for (int s = 0; s < SIDES; s++) begin
      model_next[s] = 0;
      model_oldest[s] = 0;
      model_expected[s] = 0;
      model_since_credit[s] = 0;
      model_freed_sent[s] = '0;
      model_evt[s] = '0;
      model_nak_mode[s] = 1'b0;
      model_nak_pending[s] = 1'b0;
      model_nak_timer[s] = 0;
      model_ack_timer[s] = 0;
      model_replay[s] = 1'b0;
      model_replay_wait[s] = 0;
      model_replay_seq[s] = 0;
      channel[s].delete();
      last_data_valid[s] = 1'b0;
      wire_block[s] = '0;
      wire_since[s] = 0;
      nak_take_pending[s] = 1'b0;
    end
  endfunction

  // Credit due, from the freed counts and new DATA flits since the last block
  function automatic logic model_credit_due(int s);
    int unsigned quarter[URA_NUM_CHAN];
    logic due;
    quarter = '{
        URA_DEPTH_AR / 4,
        URA_DEPTH_AW / 4,
        URA_DEPTH_W / 4,
        URA_DEPTH_R / 4,
        URA_DEPTH_B / 4,
        URA_DEPTH_STRM / 4,
        URA_DEPTH_MSG / 4
    };
    due = 1'b0;
    for (int c = 0; c < URA_NUM_CHAN; c++) begin
      if (seq_diff(freed[s][c], model_freed_sent[s][c]) >= quarter[c]) due = 1'b1;
      if (model_since_credit[s] >= cfg.credit_interval && freed[s][c] != model_freed_sent[s][c]) begin
        due = 1'b1;
      end
    end
    return due;
  endfunction

  // Transmit check for one side in the current cycle
  function automatic void model_transmit(int s);
    ura_flit_hdr_t hdr;
    ura_payload_t payload;
    ura_payload_t expected_payload;
    logic send;
    logic expect_take;
    logic [URA_FLIT_BITS-HDR_BITS-URA_PAYLOAD_BITS-1:0] tail;

    cycle_nak_sent[s] = 1'b0;
    cycle_unacked[s] = seq_diff(model_next[s], model_oldest[s]);
    cycle_next[s] = model_next[s];
    check(lan_valid[s] == link_active, "valid follows the active link");
    check(credit_due[s] == model_credit_due(s), $sformatf("side %0d credit due", s));
    send = link_active && lan_ready[s];
    expect_take = send && !model_nak_pending[s] && !model_replay[s] && !peer_valid[s] &&
        fmt_valid[s] && (cycle_unacked[s] < WINDOW);
    check(fmt_take[s] == expect_take, $sformatf("side %0d take, expected %0b", s, expect_take));
    cycle_take[s] = expect_take;
    if (send && fmt_valid[s] && !expect_take) stalls[s]++;
    if (!send) return;

    hdr = tx_flit[s][HDR_BITS-1:0];
    payload = tx_flit[s][HDR_BITS+:URA_PAYLOAD_BITS];
    tail = tx_flit[s][URA_FLIT_BITS-1:HDR_BITS+URA_PAYLOAD_BITS];
    check(tail == '0, "bytes past the payload are zero");
    check(hdr.ack == model_expected[s][URA_ACK_BITS-1:0], $sformatf("side %0d ack field", s));

    if (model_nak_pending[s] && !peer_valid[s]) begin
      check(hdr.flit_type == URA_FLIT_NAK, $sformatf("side %0d NAK due", s));
      check(hdr.seq == model_expected[s][7:0], "NAK carries E");
      expected_payload = '0;
      cycle_nak_sent[s] = 1'b1;
      model_evt[s].nak_sent = 1'b1;
      count_nak[s]++;
    end else if (peer_valid[s]) begin
      // First cycle after CONFIG: a block goes out before any replayed flit,
      // and the peer E takes the place of a pending NAK
      if (model_nak_pending[s]) naks_withdrawn[s]++;
      check(hdr.flit_type == URA_FLIT_NULL, $sformatf(
            "side %0d first flit after CONFIG is type %0d, expected NULL", s, hdr.flit_type));
      check(hdr.seq == model_expected[s][7:0], "NULL carries E");
      expected_payload = '0;
    end else if (model_replay[s] && model_replay_wait[s] != 0 && hdr.flit_type == URA_FLIT_NULL) begin
      // First replay read under way, one cycle longer when the replay starts
      // in the cycle that writes a new flit
      check(hdr.seq == model_expected[s][7:0], "NULL carries E");
      expected_payload = '0;
    end else if (model_replay[s]) begin
      check(hdr.seq == model_replay_seq[s][7:0], $sformatf(
            "side %0d replay seq %0d, expected %0d", s, hdr.seq, model_replay_seq[s]));
      check(hdr.flit_type == model_sent_type[s][model_replay_seq[s]], "replay type");
      expected_payload = model_sent[s][model_replay_seq[s]];
      if (nak_take_pending[s] && model_replay_seq[s] == nak_take_seq[s]) begin
        nak_take_resent[s]++;
        nak_take_pending[s] = 1'b0;
      end
      model_replay_seq[s] = (model_replay_seq[s] + 1) & 8'hff;
      if (model_replay_seq[s] == model_next[s]) model_replay[s] = 1'b0;
    end else if (expect_take) begin
      check(hdr.seq == model_next[s][7:0], $sformatf(
            "side %0d DATA seq %0d, expected %0d", s, hdr.seq, model_next[s]));
      check(hdr.flit_type == (fmt_credit[s] ? URA_FLIT_DATA_CREDIT : URA_FLIT_DATA), "DATA type");
      expected_payload = fmt_payload[s] & payload_mask();
      model_sent[s][model_next[s]] = expected_payload;
      model_sent_type[s][model_next[s]] = ura_flit_type_e'(hdr.flit_type);
      model_next[s] = (model_next[s] + 1) & 8'hff;
      model_evt[s].flit_sent = 1'b1;
      data_sent[s]++;
    end else begin
      check(hdr.seq == model_expected[s][7:0], "NULL carries E");
      check(hdr.flit_type == URA_FLIT_NULL, "NULL type");
      expected_payload = '0;
    end
    if (hdr.flit_type != URA_FLIT_DATA) begin
      expected_payload[CREDIT_BITS-1:0] = freed[s];
    end
    check(payload == expected_payload, $sformatf("side %0d payload of type %0d", s, hdr.flit_type));

    // A NULL that repeats the last block with no new DATA since may be dropped
    check(lan_idle[s] == (hdr.flit_type == URA_FLIT_NULL && !peer_valid[s] &&
                          freed[s] == model_freed_sent[s] && model_since_credit[s] == 0),
          $sformatf("side %0d idle flag", s));
    if (lan_idle[s]) idle_nulls[s]++;

    // Credit block bookkeeping; replays do not count toward the interval
    if (hdr.flit_type == URA_FLIT_DATA) begin
      if (expect_take && model_since_credit[s] < 31) model_since_credit[s]++;
    end else begin
      model_since_credit[s] = 0;
      model_freed_sent[s]   = freed[s];
      if (hdr.flit_type == URA_FLIT_DATA_CREDIT) credit_flits[s]++;
    end
    channel[s].push_back('{
        flit: tx_flit[s],
        ok: 1'b1,
        arrival: cycle + LATENCY,
        fresh: expect_take,
        block_sent: model_freed_sent[s],
        since_block: model_since_credit[s]
    });
  endfunction

  // The channel stands for everything after the retry unit, so a flit popped
  // from it has left the PHY. The block and the count of new DATA flits the
  // sender used for each flit must be the ones the wire has seen. A recovery
  // empties the channel, which is harsher than the lanes unit, since that
  // finishes the flits it has taken.
  function automatic void wire_credit(int s, wire_flit_t item);
    ura_flit_hdr_t hdr;
    hdr = item.flit[HDR_BITS-1:0];
    if (hdr.flit_type != URA_FLIT_DATA) begin
      wire_block[s] = item.flit[HDR_BITS+:CREDIT_BITS];
      wire_since[s] = 0;
    end else if (item.fresh && wire_since[s] < 31) begin
      wire_since[s]++;
    end
    check(wire_block[s] == item.block_sent && wire_since[s] == item.since_block, $sformatf(
          "side %0d seq %0d: sender counted block %h and %0d DATA flits since, the wire %h and %0d",
          s, hdr.seq, item.block_sent, item.since_block, wire_block[s], wire_since[s]));
  endfunction

  // Receive check for side s, flit from the peer
  function automatic void model_receive(int s);
    ura_flit_hdr_t hdr;
    ura_payload_t payload;
    ura_payload_t expected_payload;
    int unsigned peer;
    int unsigned behind;
    int unsigned step;
    int unsigned unacked;
    int unsigned oldest_next;
    logic sequenced;
    logic explicit_fits;
    logic expect_accept;

    peer = 1 - s;
    hdr = rx_flit[s][HDR_BITS-1:0];
    payload = rx_flit[s][HDR_BITS+:URA_PAYLOAD_BITS];
    sequenced = (hdr.flit_type == URA_FLIT_DATA) || (hdr.flit_type == URA_FLIT_DATA_CREDIT);
    unacked = cycle_unacked[s];
    expect_accept = 1'b0;
    cycle_accept[s] = 1'b0;
    cycle_error[s] = 1'b0;
    cycle_start[s] = 1'b0;
    cycle_stop[s] = 1'b0;
    cycle_from[s] = model_oldest[s];
    cycle_oldest_load[s] = 1'b0;
    oldest_next = model_oldest[s];

    // Peer E is accepted exactly when it lies in [O, N]
    check(peer_ok[s] == (seq_diff(peer_expected[s], model_oldest[s]) <= unacked), "peer ok");
    if (peer_valid[s]) begin
      // Resume after recovery from the peer's E
      if (seq_diff(peer_expected[s], model_oldest[s]) <= unacked) begin
        oldest_next = peer_expected[s];
        cycle_from[s] = peer_expected[s];
        cycle_start[s] = (peer_expected[s] != cycle_next[s]);
        cycle_stop[s] = (peer_expected[s] == cycle_next[s]);
      end
    end else if (rx_valid[s] && rx_ok[s] && !link_down) begin
      // Acknowledgement, explicit E first
      explicit_fits = !sequenced && (seq_diff(hdr.seq, model_oldest[s]) <= unacked);
      step = (hdr.ack - model_oldest[s]) & 6'h3f;
      if (explicit_fits) begin
        oldest_next = hdr.seq;
      end else if (step <= unacked) begin
        oldest_next = (model_oldest[s] + step) & 8'hff;
      end
      if (hdr.flit_type == URA_FLIT_NAK) begin
        model_evt[s].nak_rcvd = 1'b1;
        if (explicit_fits) begin
          cycle_from[s]  = hdr.seq;
          cycle_start[s] = (hdr.seq != cycle_next[s]);
          cycle_stop[s]  = (hdr.seq == cycle_next[s]);
          // The flit going out now is past the NAK's E, so the peer drops it
          // as a gap and the replay must send it again
          if (cycle_start[s] && model_next[s] != cycle_next[s]) begin
            nak_with_take[s]++;
            nak_take_pending[s] = 1'b1;
            nak_take_seq[s] = cycle_next[s];
          end
        end
      end

      // Credit block
      check(vc_credit_valid[s] == (hdr.flit_type != URA_FLIT_DATA), "credit valid");
      if (hdr.flit_type != URA_FLIT_DATA) begin
        check(vc_credit_blk[s] == payload[CREDIT_BITS-1:0], "credit block value");
      end

      // Sequence
      if (sequenced) begin
        behind = seq_diff(model_expected[s], hdr.seq);
        if (behind == 0 && prs_room[s]) begin
          expect_accept = 1'b1;
        end else if (behind == 0) begin
          model_evt[s].fifo_drop = 1'b1;
          cycle_error[s] = 1'b1;
          count_fifo[s]++;
        end else if (behind <= WINDOW) begin
          model_evt[s].dup_drop = 1'b1;
          count_dup[s]++;
        end else begin
          model_evt[s].seq_gap = 1'b1;
          cycle_error[s] = 1'b1;
          count_gap[s]++;
        end
      end
    end else begin
      check(!vc_credit_valid[s], "no credit from a bad flit");
      if (rx_valid[s] && !link_down) cycle_error[s] = 1'b1;
    end
    cycle_oldest_load[s] = (oldest_next != model_oldest[s]);
    model_oldest[s] = oldest_next;

    // ACK timeout when nothing else restarts the replay
    if (link_active && !cycle_start[s] && !cycle_stop[s] && !cycle_oldest_load[s] &&
        unacked != 0 && cfg.ack_timeout != 0 &&
        model_ack_timer[s] >= cfg.ack_timeout) begin
      cycle_start[s] = 1'b1;
      cycle_from[s] = model_oldest[s];
      model_evt[s].ack_timeout = 1'b1;
      count_timeout[s]++;
    end
    if (cycle_start[s]) begin
      model_evt[s].replay = 1'b1;
      count_replay[s]++;
    end

    check(prs_valid[s] == expect_accept, $sformatf("side %0d accept, expected %0b", s, expect_accept
          ));
    if (expect_accept) begin
      expected_payload = model_sent[peer][model_expected[s]];
      if (hdr.flit_type == URA_FLIT_DATA_CREDIT) begin
        expected_payload[CREDIT_BITS-1:0] = prs_payload[s][CREDIT_BITS-1:0];
      end
      check(prs_payload[s] == expected_payload, $sformatf(
            "side %0d payload of seq %0d", s, model_expected[s]));
      check(prs_credit[s] == (hdr.flit_type == URA_FLIT_DATA_CREDIT), "payload credit flag");
      model_expected[s] = (model_expected[s] + 1) & 8'hff;
      model_evt[s].flit_rcvd = 1'b1;
      cycle_accept[s] = 1'b1;
      data_rcvd[s]++;
    end
  endfunction

  // Timers, NAK state and replay state at the clock edge
  function automatic void model_commit(int s);
    logic nak_waiting;
    logic nak_expire;

    nak_waiting = model_nak_mode[s] && !model_nak_pending[s];
    nak_expire = link_active && nak_waiting && cfg.nak_timeout != 0 &&
        model_nak_timer[s] >= cfg.nak_timeout;
    model_nak_timer[s] = (!link_active || !nak_waiting || nak_expire) ? 0 : model_nak_timer[s] + 1;
    if (cycle_accept[s]) begin
      model_nak_mode[s] = 1'b0;
      model_nak_pending[s] = 1'b0;
    end else if (cycle_error[s] && !model_nak_mode[s]) begin
      model_nak_mode[s] = 1'b1;
      model_nak_pending[s] = 1'b1;
    end else if (cycle_nak_sent[s] || peer_valid[s]) begin
      model_nak_pending[s] = 1'b0;
    end else if (nak_expire) begin
      model_nak_pending[s] = 1'b1;
    end

    if (!link_active || cycle_oldest_load[s] || cycle_start[s] || cycle_unacked[s] == 0) begin
      model_ack_timer[s] = 0;
    end else if (model_ack_timer[s] < 16'hffff) begin
      model_ack_timer[s]++;
    end

    if (model_replay_wait[s] != 0) model_replay_wait[s]--;
    if (cycle_start[s]) begin
      model_replay[s] = 1'b1;
      model_replay_wait[s] = cycle_take[s] ? 2 : 1;
      model_replay_seq[s] = cycle_from[s];
    end else if (cycle_stop[s]) begin
      model_replay[s] = 1'b0;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Drivers

  task automatic drive_inputs();
    // Recovery: training words replace flits, and the flits in flight are
    // lost. CONFIG brings the peer's E in the first ACTIVE cycle.
    if (recovery_cycles != 0) begin
      link_active = 1'b0;
      for (int s = 0; s < SIDES; s++) begin
        channel[s].delete();
        peer_valid[s] = 1'b0;
        peer_expected[s] = 8'($urandom());
      end
      recovery_cycles--;
      resume_due = (recovery_cycles == 0);
    end else begin
      link_active = !link_down;
      for (int s = 0; s < SIDES; s++) begin
        peer_valid[s] = resume_due;
        peer_expected[s] = resume_due ? 8'(model_expected[1-s]) : 8'($urandom());
      end
      if (resume_due && g_side[0].u_dut.held_valid) held_resumes++;
      resume_due = 1'b0;
    end

    for (int s = 0; s < SIDES; s++) begin
      int unsigned peer;
      peer = 1 - s;

      // Formatter: the offered flit stays until taken
      if (fmt_taken[s]) fmt_valid[s] = 1'b0;
      fmt_taken[s] = 1'b0;
      if (!fmt_valid[s] && ($urandom_range(99) < fmt_percent[s])) begin
        fmt_valid[s]   = 1'b1;
        fmt_credit[s]  = credit_due[s];
        fmt_payload[s] = random_payload();
        if (fmt_credit[s]) fmt_payload[s][CREDIT_BITS-1:0] = '0;
      end

      lan_ready[s] = (ready_period[s] <= 1) || (cycle % ready_period[s] == 0);
      prs_room[s]  = ($urandom_range(99) < room_percent[s]);

      // Freed counts only grow
      if (bump_channel[s] >= 0) begin
        freed[s][bump_channel[s]] = freed[s][bump_channel[s]] + 8'd1;
        bump_channel[s] = -1;
      end
      if ($urandom_range(99) < freed_percent) begin
        int unsigned c;
        c = $urandom_range(URA_NUM_CHAN - 1);
        freed[s][c] = freed[s][c] + 8'($urandom_range(5));
      end

      // Channel from the peer
      rx_valid[s] = 1'b0;
      rx_ok[s] = 1'b1;
      rx_flit[s] = '0;
      if (!link_active || peer_valid[s]) begin
        // Nothing arrives during recovery, nor with the peer E
      end else if (channel[peer].size() != 0 && channel[peer][0].arrival <= cycle) begin
        wire_flit_t item;
        item = channel[peer].pop_front();
        wire_credit(peer, item);
        if (drop_once[s] && item.flit[9:8] == 2'(URA_FLIT_DATA)) begin
          drop_once[s] = 1'b0;
          item.ok = 1'b0;
        end else if ($urandom_range(999) < drop_permille + drop_into[s]) begin
          item.ok = 1'b0;
        end else begin
          rx_valid[s] = 1'b1;
          rx_flit[s] = item.flit;
          rx_ok[s] = item.ok;
          if ($urandom_range(999) < corrupt_permille) begin
            rx_ok[s] = 1'b0;
            rx_flit[s][$urandom_range(URA_FLIT_BITS-1)] ^= 1'b1;
          end
          if (rx_ok[s] && item.flit[9:8] != 2'(URA_FLIT_NULL) &&
              item.flit[9:8] != 2'(URA_FLIT_NAK)) begin
            last_data[s] = item.flit;
            last_data_valid[s] = 1'b1;
          end
        end
      end else if (last_data_valid[s] && ($urandom_range(999) < dup_permille)) begin
        rx_valid[s] = 1'b1;
        rx_flit[s]  = last_data[s];
      end
    end
  endtask

  task automatic step_cycle();
    @(negedge clk);

    // Registered events of the previous cycle
    for (int s = 0; s < SIDES; s++) begin
      check(evt[s] == model_evt[s], $sformatf(
            "side %0d events %b, expected %b", s, evt[s], model_evt[s]));
      model_evt[s] = '0;
    end

    drive_inputs();
    #1;
    for (int s = 0; s < SIDES; s++) begin
      model_transmit(s);
      fmt_taken[s] = fmt_take[s];
    end
    for (int s = 0; s < SIDES; s++) begin
      model_receive(s);
      model_commit(s);
    end
    cycle++;
  endtask

  task automatic link_restart(ura_fec_e mode);
    @(negedge clk);
    link_active = 1'b0;
    link_down   = 1'b1;
    for (int s = 0; s < SIDES; s++) begin
      fmt_valid[s] = 1'b0;
      fmt_taken[s] = 1'b0;
      rx_valid[s]  = 1'b0;
      lan_ready[s] = 1'b0;
    end
    repeat (3) @(negedge clk);
    for (int s = 0; s < SIDES; s++) begin
      check(evt[s] == '0, "no events while down");
      check(rx_expected[s] == '0, "E cleared while down");
    end
    fec_mode = mode;
    model_clear();
    link_down = 1'b0;
    @(negedge clk);
    link_active = 1'b1;
  endtask

  task automatic quiet_knobs();
    for (int s = 0; s < SIDES; s++) begin
      fmt_percent[s]  = 0;
      ready_period[s] = 1;
      room_percent[s] = 100;
    end
    corrupt_permille = 0;
    drop_permille = 0;
    dup_permille = 0;
    freed_percent = 0;
    drop_into[0] = 0;
    drop_into[1] = 0;
  endtask

  task automatic drain(int unsigned cycles);
    for (int s = 0; s < SIDES; s++) begin
      fmt_percent[s]  = 0;
      room_percent[s] = 100;
    end
    corrupt_permille = 0;
    drop_permille = 0;
    dup_permille = 0;
    drop_into[0] = 0;
    drop_into[1] = 0;
    repeat (cycles) step_cycle();
  endtask

  // Every flit sent once has been delivered exactly once
  function automatic void check_delivered(string phase);
    for (int s = 0; s < SIDES; s++) begin
      check(data_rcvd[1-s] == data_sent[s], $sformatf(
            "%s: side %0d sent %0d, peer got %0d", phase, s, data_sent[s], data_rcvd[1-s]));
      check(model_oldest[s] == model_next[s], {phase, ": all acknowledged"});
    end
  endfunction


  function automatic void check_model_state(string phase);
    for (int s = 0; s < SIDES; s++) begin
      check(g_side[0].u_dut.next_seq_q == 8'(model_next[0]), {phase, " side 0 N"});
      check(g_side[1].u_dut.next_seq_q == 8'(model_next[1]), {phase, " side 1 N"});
      check(g_side[0].u_dut.oldest_seq_q == 8'(model_oldest[0]), {phase, " side 0 O"});
      check(g_side[1].u_dut.oldest_seq_q == 8'(model_oldest[1]), {phase, " side 1 O"});
      check(rx_expected[s] == 8'(model_expected[s]), {phase, " E"});
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Cases

  int unsigned seed;
  int unsigned count_before;

  initial begin
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    checks = 0;
    errors = 0;
    cycle = 0;
    rst_n = 1'b0;
    link_active = 1'b0;
    link_down = 1'b1;
    fec_mode = URA_FEC_SSC3;
    cfg = '0;
    cfg.credit_interval = 5'd16;
    cfg.ack_timeout = 16'd200;
    cfg.nak_timeout = 16'd100;
    for (int s = 0; s < SIDES; s++) begin
      fmt_valid[s] = 1'b0;
      fmt_taken[s] = 1'b0;
      fmt_credit[s] = 1'b0;
      fmt_payload[s] = '0;
      lan_ready[s] = 1'b0;
      rx_valid[s] = 1'b0;
      rx_ok[s] = 1'b0;
      rx_flit[s] = '0;
      prs_room[s] = 1'b1;
      freed[s] = '0;
      peer_expected[s] = '0;
      peer_valid[s] = 1'b0;
      drop_once[s] = 1'b0;
      bump_channel[s] = -1;
      nak_with_take[s] = 0;
      nak_take_resent[s] = 0;
      data_sent[s] = 0;
      data_rcvd[s] = 0;
      credit_flits[s] = 0;
      stalls[s] = 0;
      count_dup[s] = 0;
      count_gap[s] = 0;
      count_fifo[s] = 0;
      count_nak[s] = 0;
      count_replay[s] = 0;
      count_timeout[s] = 0;
    end
    recovery_cycles = 0;
    resume_due = 1'b0;
    held_resumes = 0;
    model_clear();
    quiet_knobs();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    link_restart(URA_FEC_SSC3);

    // One way past sequence wrap, only NULL flits back
    quiet_knobs();
    fmt_percent[0] = 100;
    cfg.credit_interval = 5'd16;
    repeat (400) step_cycle();
    drain(2 * LATENCY + 4);
    check(data_sent[0] > 300 && data_rcvd[1] == data_sent[0], "one-way run past wrap");
    check(credit_flits[0] == 0, "no DATA_CREDIT while the freed counts stand still");
    check_model_state("one-way");
    check_delivered("one-way");

    // Window full: the peer parser has no room, so ACKs stop and NAKs repeat
    quiet_knobs();
    fmt_percent[0] = 100;
    room_percent[1] = 0;
    count_before = stalls[0];
    repeat (400) step_cycle();
    check(stalls[0] > count_before, "window stall at 63 unacknowledged");
    check(count_fifo[1] > 0 && count_nak[1] > 1, "FIFO-full drop, NAK and repeat");
    drain(1500);
    check_model_state("window full");
    check_delivered("window full");

    // Both ways, slow lanes, FEC off, credit activity
    link_restart(URA_FEC_NONE);
    quiet_knobs();
    fmt_percent[0] = 70;
    fmt_percent[1] = 60;
    ready_period[0] = 2;
    ready_period[1] = 4;
    freed_percent = 30;
    cfg.credit_interval = 5'd3;
    repeat (2000) step_cycle();
    drain(8 * LATENCY);
    check(data_rcvd[0] > 100 && data_rcvd[1] > 100, "two-way traffic delivered");
    check_model_state("two-way");
    check_delivered("two-way");

    // Duplicates on an otherwise clean link
    link_restart(URA_FEC_SSC3);
    quiet_knobs();
    fmt_percent[0] = 50;
    fmt_percent[1] = 50;
    ready_period[0] = 2;
    ready_period[1] = 2;
    dup_permille = 300;
    count_before = count_dup[0] + count_dup[1];
    repeat (1000) step_cycle();
    drain(4 * LATENCY);
    check(count_dup[0] + count_dup[1] > count_before, "duplicates seen");
    check_model_state("duplicates");
    check_delivered("duplicates");

    // Lost and corrupted flits, recovered by NAK and timeout replay
    for (int round = 0; round < 6; round++) begin
      link_restart(($urandom_range(1) != 0) ? URA_FEC_SSC3 : URA_FEC_NONE);
      quiet_knobs();
      fmt_percent[0] = 80;
      fmt_percent[1] = $urandom_range(80);
      ready_period[0] = 1 << $urandom_range(2);
      ready_period[1] = 1 << $urandom_range(2);
      room_percent[0] = 90;
      room_percent[1] = 90;
      freed_percent = 10;
      cfg.credit_interval = 5'($urandom_range(31));
      cfg.ack_timeout = 16'($urandom_range(60, 300));
      cfg.nak_timeout = 16'($urandom_range(0, 150));
      drop_permille = 5;
      corrupt_permille = 10;
      repeat (1500) step_cycle();
      drain(3000);
      check_model_state("errors");
      check_delivered("errors");
    end
    check(count_gap[0] + count_gap[1] > 0, "gaps seen");

    // A lost DATA flit followed only by NULL flits needs the ACK timeout
    link_restart(URA_FEC_SSC3);
    quiet_knobs();
    cfg.ack_timeout = 16'd40;
    cfg.nak_timeout = 16'd50;
    fmt_percent[0] = 1;
    drop_permille = 300;
    count_before = count_timeout[0];
    repeat (3000) step_cycle();
    drain(1000);
    check(count_timeout[0] > count_before, "ACK timeout replay");
    check_model_state("ACK timeout");
    check_delivered("ACK timeout");

    // Every ACK lost: a full window is replayed onto a receiver 63 ahead
    link_restart(URA_FEC_SSC3);
    quiet_knobs();
    cfg.ack_timeout = 16'd100;
    fmt_percent[0] = 100;
    drop_into[0] = 1000;
    count_before = count_dup[1];
    repeat (300) step_cycle();
    check(count_dup[1] >= count_before + WINDOW, "full window of duplicates");
    drain(500);
    check_model_state("ACK loss");
    check_delivered("ACK loss");

    // Short ACK timeout and corrupted NULL flits: NAKs naming N meet running replays
    link_restart(URA_FEC_SSC3);
    quiet_knobs();
    cfg.ack_timeout  = 16'd12;
    cfg.nak_timeout  = 16'd20;
    fmt_percent[0]   = 30;
    fmt_percent[1]   = 10;
    corrupt_permille = 30;
    repeat (4000) step_cycle();
    drain(1000);
    check_model_state("short timeout");
    check_delivered("short timeout");
    cfg.nak_timeout = 16'd100;

    // Recovery in mid-traffic resumes from the peer's E
    link_restart(URA_FEC_SSC3);
    quiet_knobs();
    fmt_percent[0] = 90;
    fmt_percent[1] = 20;
    for (int round = 0; round < 24; round++) begin
      cfg.ack_timeout = (round < 8) ? 16'd0 : 16'd12;
      repeat ($urandom_range(20, 200)) step_cycle();
      recovery_cycles = $urandom_range(2, 10);
      repeat (12) step_cycle();
    end
    drain(500);
    check_model_state("recovery");
    check_delivered("recovery");
    cfg.ack_timeout = 16'd200;

    // Recovery on an idle link resumes from E = N, which replays nothing, and
    // new data must flow again afterwards
    sent_before = data_sent[0] + data_sent[1];
    recovery_cycles = 5;
    repeat (40) step_cycle();
    fmt_percent[0] = 50;
    fmt_percent[1] = 50;
    repeat (400) step_cycle();
    drain(500);
    check(data_sent[0] + data_sent[1] > sent_before + 100, "new data after an idle recovery");
    check_model_state("idle recovery");
    check_delivered("idle recovery");

    // A block still in flight when the link leaves ACTIVE is lost with it.
    // Side 0 hears no ACK, so its ACK timer replays on slow lanes, and the
    // link leaves ACTIVE while a replay flit is held. The timers stand still
    // in the recovery, and at its end the peer E equals N and restarts no
    // replay. New data follows at once.
    held_resumes = 0;
    for (int round = 0; round < 8; round++) begin
      int unsigned waited;
      link_restart(URA_FEC_SSC3);
      quiet_knobs();
      cfg.ack_timeout = 16'd30;
      drop_into[0] = 1000;
      repeat (10) step_cycle();
      fmt_percent[0] = 100;
      repeat (2) step_cycle();
      fmt_percent[0] = 0;
      ready_period[0] = 16;
      repeat ($urandom_range(40, 80)) step_cycle();
      bump_channel[0] = round % URA_NUM_CHAN;
      repeat (3) step_cycle();
      waited = 0;
      while (!g_side[0].u_dut.held_valid && waited < 200) begin
        step_cycle();
        waited++;
      end
      for (int s = 0; s < SIDES; s++) timeouts_before[s] = count_timeout[s];
      ready_period[0] = 1;
      recovery_cycles = 40;
      repeat (41) step_cycle();
      for (int s = 0; s < SIDES; s++) begin
        check(count_timeout[s] == timeouts_before[s],
              $sformatf("side %0d ACK timeout replay during a recovery", s));
      end
      fmt_percent[0] = 100;
      repeat (30) step_cycle();
      drain(500);
      check_model_state("block lost in a recovery");
      check_delivered("block lost in a recovery");
    end
    check(held_resumes >= 4, $sformatf("%0d recoveries ended with a replay flit held",
                                       held_resumes));
    cfg.ack_timeout = 16'd200;

    // A NAK arriving in the cycle that sends new DATA flit N. Side 1 loses
    // one flit while side 0 streams, and the replay from the NAK's E must
    // send N again, because the peer dropped it as a gap.
    for (int s = 0; s < SIDES; s++) begin
      nak_with_take[s] = 0;
      nak_take_resent[s] = 0;
    end
    for (int round = 0; round < 4; round++) begin
      link_restart(URA_FEC_SSC3);
      quiet_knobs();
      fmt_percent[0] = 100;
      fmt_percent[1] = (round % 2 == 0) ? 0 : 50;
      ready_period[0] = (round < 2) ? 1 : 2;
      repeat (20) step_cycle();
      drop_once[1] = 1'b1;
      repeat (60) step_cycle();
      drain(300);
      check_model_state("NAK with new DATA");
      check_delivered("NAK with new DATA");
    end
    check(nak_with_take[0] >= 2, $sformatf("NAK met a new DATA flit %0d times", nak_with_take[0]));
    check(nak_take_resent[0] == nak_with_take[0], $sformatf(
          "flit sent with the NAK replayed %0d of %0d times", nak_take_resent[0], nak_with_take[0]));

    for (int s = 0; s < SIDES; s++) begin
      $display(
          "side %0d: sent %0d, received %0d, NAK %0d, replay %0d, timeout %0d, gap %0d, dup %0d, full %0d",
          s, data_sent[s], data_rcvd[s], count_nak[s], count_replay[s], count_timeout[s],
          count_gap[s], count_dup[s], count_fifo[s]);
    end
    for (int s = 0; s < SIDES; s++) begin
      $display("side %0d: %0d idle NULL flits offered, %0d pending NAKs withdrawn after CONFIG", s,
               idle_nulls[s], naks_withdrawn[s]);
    end
    if (errors == 0) begin
      $display("PASS rty %0d checks", checks);
      $finish;
    end else begin
      $display("FAIL rty %0d of %0d checks failed", errors, checks);
      $fatal(1, "rty unit test failed");
    end
  end

endmodule
