// Retry: sequence numbers, acknowledgement and go-back-N replay
//
// We number DATA flits with N, keep every unacknowledged one in the replay
// buffer at index seq mod 64, and retire them as the peer's ACK field moves
// the oldest pointer O. A NAK, an ACK timeout or a recovery restarts replay
// from a given sequence number, and the header, ACK field and credit block are
// written after the transmit multiplexer, so replays carry current values. On
// the receive side we accept only the flit numbered E, send one NAK per loss
// and drop everything else until E arrives.
module ura_rty
  import ura_pkg::*;
#(
    // Smaller sizes are for the formal proofs only
    parameter int unsigned SEQ_BITS = URA_SEQ_BITS,
    parameter int unsigned REPLAY_DEPTH = URA_REPLAY_DEPTH
) (
    input logic clk,
    input logic rst_n,

    // Transmit flits from the formatter
    input logic fmt_rty_valid_t3,
    input ura_payload_t fmt_rty_payload_t3,
    input logic fmt_rty_credit_t3,
    output logic rty_fmt_take_t3,
    output logic rty_fmt_credit_due,
    // Transmit flits to integrity and lanes
    output logic rty_lan_valid_t3,
    output logic rty_lan_idle_t3,
    output ura_flit_t rty_itg_flit_t3,
    input logic lan_rty_ready_t3,
    // Receive flits from integrity
    input logic itg_rty_valid_r4,
    input ura_flit_t itg_rty_flit_r4,
    input logic itg_rty_ok_r4,
    // Payload to the parser
    output logic rty_prs_valid_r4,
    output ura_payload_t rty_prs_payload_r4,
    output logic rty_prs_credit_r4,
    input logic prs_rty_room_r4,
    // Credit blocks
    output logic rty_vc_credit_valid_r4,
    output ura_credit_blk_t rty_vc_credit_blk_r4,
    input ura_credit_blk_t vc_rty_freed,
    // Link state exchange
    output logic [SEQ_BITS-1:0] rty_lan_rx_expected,
    input logic [SEQ_BITS-1:0] lan_rty_peer_expected,
    input logic lan_rty_peer_valid,
    output logic rty_lan_peer_ok,
    // Control
    input ura_csr_cfg_t csr_all_cfg,
    input ura_fec_e lan_all_fec_mode,
    input logic lan_all_active,
    input logic lan_all_down,
    output ura_rty_evt_t rty_csr_evt
);

  localparam int unsigned INDEX_BITS = $clog2(REPLAY_DEPTH);
  localparam int unsigned HDR_BITS = URA_HDR_BYTES * 8;
  localparam int unsigned CREDIT_BITS = URA_CREDIT_BYTES * 8;
  localparam int unsigned FEC_PAYLOAD_BITS = URA_PAYLOAD_FEC_BYTES * 8;
  localparam int unsigned INTERVAL_BITS = $bits(csr_all_cfg.credit_interval);
  localparam int unsigned TIMER_BITS = $bits(csr_all_cfg.ack_timeout);

  typedef logic [SEQ_BITS-1:0] seq_t;
  typedef logic [INDEX_BITS-1:0] ack_t;
  typedef logic [TIMER_BITS-1:0] timer_t;

  localparam seq_t MAX_UNACKED = seq_t'(REPLAY_DEPTH - 1);

  // Quarter of each receive queue, in ura_chan_e order
  localparam ura_credit_blk_t CREDIT_QUARTER = {
    8'(URA_DEPTH_MSG / 4),
    8'(URA_DEPTH_STRM / 4),
    8'(URA_DEPTH_B / 4),
    8'(URA_DEPTH_R / 4),
    8'(URA_DEPTH_W / 4),
    8'(URA_DEPTH_AW / 4),
    8'(URA_DEPTH_AR / 4)
  };

  typedef struct packed {
    ura_payload_t  payload;
    ura_flit_hdr_t hdr;
  } stored_flit_t;

  seq_t next_seq_q;
  seq_t oldest_seq_q;
  seq_t expected_seq_q;
  seq_t unacked;
  logic window_open;
  logic link_clear;

  assign link_clear = lan_all_down;
  assign unacked = next_seq_q - oldest_seq_q;
  assign window_open = (unacked < MAX_UNACKED);

  // ---------------------------------------------------------------------------
  // Transmit multiplexer, t3

  logic nak_pending_q;
  logic replay_active_q;
  logic held_valid;
  logic send_t3;
  logic nak_due_t3;
  logic nak_send_t3;
  logic replay_send_t3;
  logic offer_t3;
  logic take_t3;
  logic credit_insert_t3;
  ura_flit_hdr_t tx_hdr_t3;
  ura_payload_t tx_body_t3;
  ura_payload_t tx_payload_t3;
  ura_payload_t payload_mask;
  stored_flit_t replay_flit_t3;

  assign payload_mask = (lan_all_fec_mode == URA_FEC_SSC3) ?
      ura_payload_t'({FEC_PAYLOAD_BITS{1'b1}}) : '1;

  // Priority: NAK, replay, new DATA, NULL. The peer E from CONFIG arrives in
  // the first ACTIVE cycle, and that cycle always sends a NULL. A replay flit
  // held from RECOVERY is stale there, and new data must wait for the replay
  // that the peer E starts.
  assign send_t3 = lan_all_active && lan_rty_ready_t3;
  assign nak_send_t3 = send_t3 && nak_due_t3;
  assign replay_send_t3 = send_t3 && !nak_pending_q && !lan_rty_peer_valid && held_valid;
  assign offer_t3 = !nak_pending_q && !replay_active_q && !lan_rty_peer_valid &&
      fmt_rty_valid_t3 && window_open;
  assign take_t3 = send_t3 && offer_t3;

  // The peer E in CONFIG asks for the same replay as a NAK would, so a NAK
  // still pending when the link comes back from RECOVERY is withdrawn
  assign nak_due_t3 = nak_pending_q && !lan_rty_peer_valid;

  assign rty_lan_valid_t3 = lan_all_active;
  assign rty_fmt_take_t3 = take_t3;

  // The flit is built from the offer, not the take. Lanes reads the flit and
  // the idle flag only in a cycle it takes them, and this keeps
  // lan_all_active and lan_rty_ready_t3 off the path to integrity.
  always_comb begin
    tx_hdr_t3.ack = ack_t'(expected_seq_q);
    tx_hdr_t3.seq = expected_seq_q;
    tx_hdr_t3.flit_type = URA_FLIT_NULL;
    tx_body_t3 = '0;
    if (nak_due_t3) begin
      tx_hdr_t3.flit_type = URA_FLIT_NAK;
    end else if (held_valid && !lan_rty_peer_valid) begin
      tx_hdr_t3.seq = replay_flit_t3.hdr.seq;
      tx_hdr_t3.flit_type = replay_flit_t3.hdr.flit_type;
      tx_body_t3 = replay_flit_t3.payload;
    end else if (offer_t3) begin
      tx_hdr_t3.seq = next_seq_q;
      tx_hdr_t3.flit_type = fmt_rty_credit_t3 ? URA_FLIT_DATA_CREDIT : URA_FLIT_DATA;
      tx_body_t3 = fmt_rty_payload_t3 & payload_mask;
    end
  end

  assign credit_insert_t3 = (tx_hdr_t3.flit_type != URA_FLIT_DATA);

  always_comb begin
    tx_payload_t3 = tx_body_t3;
    if (credit_insert_t3) begin
      tx_payload_t3[CREDIT_BITS-1:0] = vc_rty_freed;
    end
  end

  assign rty_itg_flit_t3 = ura_flit_t'({tx_payload_t3, tx_hdr_t3});

  // ---------------------------------------------------------------------------
  // Replay buffer

  typedef logic [INDEX_BITS-1:0] index_t;

  seq_t read_seq_q;
  logic replay_start;
  logic replay_stop;
  logic replay_flush;
  seq_t replay_from;
  logic replay_write_t3;
  logic replay_read_t3;
  logic replay_start_read;
  logic replay_next_read;
  logic replay_end;
  logic [1:0] replay_queued;
  logic replay_room;
  index_t replay_index;
  stored_flit_t store_flit_t3;

  logic ram_en_q;
  logic ram_wr_q;
  index_t ram_addr_q;
  stored_flit_t ram_data_q;
  logic ram_read_live_q;
  stored_flit_t ram_rd_data;
  logic out_valid_q;
  logic skid_valid_q;
  stored_flit_t skid_flit_q;
  logic skid_load;

  // Every RAM pin comes from the request register, so each access reaches the
  // RAM one cycle after it is decided, and its read data one cycle after that.
  // Writes and reads share the register in the order they were decided, which
  // puts the write of flit N at the RAM before any read that could name it. A
  // write is decided only with no replay running and a read only while one
  // runs, so there is one request per cycle.
  assign store_flit_t3.hdr.ack = '0;
  assign store_flit_t3.hdr.seq = next_seq_q;
  assign store_flit_t3.hdr.flit_type = fmt_rty_credit_t3 ? URA_FLIT_DATA_CREDIT : URA_FLIT_DATA;
  assign store_flit_t3.payload = fmt_rty_payload_t3 & payload_mask;

  // Replay flits wait at the RAM output, and one more in the skid register
  // when lanes stalls with a read already under way. A read is issued while
  // at most one flit would be left waiting after this cycle, which keeps one
  // flit a cycle going out on a 16-lane link. The first read of a replay goes
  // out with its start, unless that cycle writes new flit N.
  assign replay_flush = replay_start || replay_stop;
  assign replay_queued = 2'(out_valid_q) + 2'(skid_valid_q) + 2'(ram_read_live_q);
  assign replay_room = (replay_queued - 2'(replay_send_t3)) <= 2'd1;
  assign replay_start_read = replay_start && !take_t3;
  assign replay_next_read = replay_active_q && !replay_flush && (read_seq_q != next_seq_q) &&
      replay_room;

  assign replay_write_t3 = take_t3;
  assign replay_read_t3 = replay_start_read || replay_next_read;
  assign replay_index = replay_start ? index_t'(replay_from) : index_t'(read_seq_q);

  assign held_valid = out_valid_q || skid_valid_q;
  assign replay_flit_t3 = skid_valid_q ? skid_flit_q : ram_rd_data;
  assign replay_end = replay_send_t3 && (read_seq_q == next_seq_q) && (replay_queued == 2'd1);

  // Request register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_en_q <= 1'b0;
      ram_wr_q <= 1'b0;
    end else begin
      ram_en_q <= replay_write_t3 || replay_read_t3;
      ram_wr_q <= replay_write_t3;
    end
  end

  always_ff @(posedge clk) begin
    if (replay_write_t3 || replay_read_t3) begin
      ram_addr_q <= replay_write_t3 ? index_t'(next_seq_q) : replay_index;
    end
    if (replay_write_t3) begin
      ram_data_q <= store_flit_t3;
    end
  end

  ura_ram_1p #(
      .WIDTH(URA_STORED_BITS),
      .DEPTH(REPLAY_DEPTH)
  ) u_replay_ram (
      .clk(clk),
      .rst_n(rst_n),
      .en(ram_en_q),
      .wr_en(ram_wr_q),
      .addr(ram_addr_q),
      .wr_data(ram_data_q),
      .rd_data(ram_rd_data)
  );

  // Read data in flight and waiting. A read that lands while the RAM output
  // still holds an unsent flit moves that flit to the skid register first.
  assign skid_load = ram_read_live_q && out_valid_q && !(replay_send_t3 && !skid_valid_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_read_live_q <= 1'b0;
      out_valid_q <= 1'b0;
      skid_valid_q <= 1'b0;
    end else if (link_clear) begin
      ram_read_live_q <= 1'b0;
      out_valid_q <= 1'b0;
      skid_valid_q <= 1'b0;
    end else if (replay_flush) begin
      ram_read_live_q <= replay_start_read;
      out_valid_q <= 1'b0;
      skid_valid_q <= 1'b0;
    end else begin
      ram_read_live_q <= replay_next_read;
      if (ram_read_live_q) begin
        out_valid_q  <= 1'b1;
        skid_valid_q <= skid_load;
      end else if (replay_send_t3) begin
        out_valid_q  <= skid_valid_q;
        skid_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (skid_load) begin
      skid_flit_q <= ram_rd_data;
    end
  end

  // Send sequence number
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_seq_q <= '0;
    end else if (link_clear) begin
      next_seq_q <= '0;
    end else if (take_t3) begin
      next_seq_q <= next_seq_q + 1'b1;
    end
  end

  // Replay state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replay_active_q <= 1'b0;
      read_seq_q <= '0;
    end else if (link_clear) begin
      replay_active_q <= 1'b0;
      read_seq_q <= '0;
    end else if (replay_start) begin
      replay_active_q <= 1'b1;
      read_seq_q <= replay_from + seq_t'(replay_start_read);
    end else if (replay_stop || replay_end) begin
      replay_active_q <= 1'b0;
    end else if (replay_next_read) begin
      read_seq_q <= read_seq_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Credit block scheduling

  logic [INTERVAL_BITS-1:0] data_since_credit_q;
  ura_credit_blk_t freed_sent_q;
  logic credit_sent_t3;
  logic data_sent_t3;
  logic [URA_NUM_CHAN-1:0] freed_grown;
  logic [URA_NUM_CHAN-1:0] freed_moved;

  // The interval counts new DATA flits only, replays and blocks aside
  assign credit_sent_t3 = send_t3 && credit_insert_t3;
  assign data_sent_t3   = take_t3 && !fmt_rty_credit_t3;

  always_comb begin
    for (int c = 0; c < URA_NUM_CHAN; c++) begin
      freed_grown[c] = ((vc_rty_freed[c] - freed_sent_q[c]) >= CREDIT_QUARTER[c]);
      freed_moved[c] = (vc_rty_freed[c] != freed_sent_q[c]);
    end
  end

  // A block that repeats the last one is never due
  assign rty_fmt_credit_due = (|freed_grown) ||
      ((data_since_credit_q >= csr_all_cfg.credit_interval) && (|freed_moved));

  // A NULL that repeats the last block with no new DATA since changes none of
  // our state, so lanes may drop it or let the next flit take its place. The
  // first flit after CONFIG is never idle, because it carries the block.
  assign rty_lan_idle_t3 = (tx_hdr_t3.flit_type == URA_FLIT_NULL) && !lan_rty_peer_valid &&
      !(|freed_moved) && (data_since_credit_q == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_since_credit_q <= '0;
      freed_sent_q <= '0;
    end else if (link_clear) begin
      data_since_credit_q <= '0;
      freed_sent_q <= '0;
    end else if (credit_sent_t3) begin
      data_since_credit_q <= '0;
      freed_sent_q <= vc_rty_freed;
    end else if (data_sent_t3 && (data_since_credit_q != '1)) begin
      data_since_credit_q <= data_since_credit_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Receive, r4

  ura_flit_hdr_t rx_hdr_r4;
  ura_payload_t rx_payload_r4;
  logic rx_good_r4;
  logic rx_bad_r4;
  logic rx_sequenced_r4;
  logic rx_in_order_r4;
  logic rx_duplicate_r4;
  logic rx_accept_r4;
  logic rx_dup_drop_r4;
  logic rx_gap_r4;
  logic rx_fifo_drop_r4;
  logic rx_error_r4;
  seq_t rx_behind_r4;

  assign rx_hdr_r4 = itg_rty_flit_r4[HDR_BITS-1:0];
  assign rx_payload_r4 = itg_rty_flit_r4[HDR_BITS+:URA_PAYLOAD_BITS];
  assign rx_good_r4 = itg_rty_valid_r4 && itg_rty_ok_r4 && !link_clear;
  assign rx_bad_r4 = itg_rty_valid_r4 && !itg_rty_ok_r4 && !link_clear;
  assign rx_sequenced_r4 = (rx_hdr_r4.flit_type == URA_FLIT_DATA) ||
      (rx_hdr_r4.flit_type == URA_FLIT_DATA_CREDIT);

  assign rx_behind_r4 = expected_seq_q - rx_hdr_r4.seq;
  assign rx_in_order_r4 = (rx_behind_r4 == '0);
  assign rx_duplicate_r4 = !rx_in_order_r4 && (rx_behind_r4 <= MAX_UNACKED);

  assign rx_accept_r4 = rx_good_r4 && rx_sequenced_r4 && rx_in_order_r4 && prs_rty_room_r4;
  assign rx_fifo_drop_r4 = rx_good_r4 && rx_sequenced_r4 && rx_in_order_r4 && !prs_rty_room_r4;
  assign rx_dup_drop_r4 = rx_good_r4 && rx_sequenced_r4 && rx_duplicate_r4;
  assign rx_gap_r4 = rx_good_r4 && rx_sequenced_r4 && !rx_in_order_r4 && !rx_duplicate_r4;
  assign rx_error_r4 = rx_bad_r4 || rx_gap_r4 || rx_fifo_drop_r4;

  assign rty_prs_valid_r4 = rx_accept_r4;
  assign rty_prs_payload_r4 = rx_payload_r4;
  assign rty_prs_credit_r4 = (rx_hdr_r4.flit_type == URA_FLIT_DATA_CREDIT);

  assign rty_vc_credit_valid_r4 = rx_good_r4 && (rx_hdr_r4.flit_type != URA_FLIT_DATA);
  assign rty_vc_credit_blk_r4 = rx_payload_r4[CREDIT_BITS-1:0];

  // Receive sequence number
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_seq_q <= '0;
    end else if (link_clear) begin
      expected_seq_q <= '0;
    end else if (rx_accept_r4) begin
      expected_seq_q <= expected_seq_q + 1'b1;
    end
  end

  assign rty_lan_rx_expected = expected_seq_q;

  // ---------------------------------------------------------------------------
  // NAK generation

  logic   nak_mode_q;
  logic   nak_waiting;
  logic   nak_expire;
  timer_t nak_timer_q;

  // One NAK per loss, then silence until E arrives or the timer repeats it.
  // A pending NAK is withdrawn when E is accepted before its flit slot.
  assign nak_waiting = nak_mode_q && !nak_pending_q;
  assign nak_expire = lan_all_active && nak_waiting && (csr_all_cfg.nak_timeout != '0) &&
      (nak_timer_q >= csr_all_cfg.nak_timeout);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nak_mode_q <= 1'b0;
      nak_pending_q <= 1'b0;
    end else if (link_clear || rx_accept_r4) begin
      nak_mode_q <= 1'b0;
      nak_pending_q <= 1'b0;
    end else if (rx_error_r4 && !nak_mode_q) begin
      nak_mode_q <= 1'b1;
      nak_pending_q <= 1'b1;
    end else if (nak_send_t3 || lan_rty_peer_valid) begin
      nak_pending_q <= 1'b0;
    end else if (nak_expire) begin
      nak_pending_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nak_timer_q <= '0;
    end else if (link_clear || !lan_all_active || !nak_waiting || nak_expire) begin
      nak_timer_q <= '0;
    end else if (nak_timer_q != '1) begin
      nak_timer_q <= nak_timer_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Acknowledgement and replay requests

  ack_t   ack_step_r4;
  seq_t   ack_oldest_r4;
  seq_t   explicit_step_r4;
  logic   ack_fits_r4;
  logic   explicit_fits_r4;
  logic   nak_rcvd_r4;
  logic   peer_resume;
  seq_t   peer_step;
  logic   ack_expire;
  timer_t ack_timer_q;
  logic   oldest_load_r4;
  seq_t   oldest_next_r4;

  // The ACK field is E mod 64 and at most 63 flits are outstanding, so the
  // distance from O is exact. A step past N can only come from a broken peer,
  // and we ignore it rather than retire flits that were never sent.
  assign ack_step_r4 = rx_hdr_r4.ack - ack_t'(oldest_seq_q);
  assign ack_oldest_r4 = oldest_seq_q + seq_t'(ack_step_r4);
  assign ack_fits_r4 = (seq_t'(ack_step_r4) <= unacked);

  // Explicit E in NULL and NAK, and a NAK's E, must lie in [O, N]
  assign explicit_step_r4 = rx_hdr_r4.seq - oldest_seq_q;
  assign explicit_fits_r4 = !rx_sequenced_r4 && (explicit_step_r4 <= unacked);
  assign nak_rcvd_r4 = rx_good_r4 && (rx_hdr_r4.flit_type == URA_FLIT_NAK);

  // Peer E from CONFIG must lie in [O, N]
  assign peer_step = lan_rty_peer_expected - oldest_seq_q;
  assign rty_lan_peer_ok = (peer_step <= unacked);
  assign peer_resume = lan_rty_peer_valid && rty_lan_peer_ok && !link_clear;

  always_comb begin
    oldest_load_r4 = 1'b0;
    oldest_next_r4 = ack_oldest_r4;
    if (peer_resume) begin
      oldest_load_r4 = 1'b1;
      oldest_next_r4 = lan_rty_peer_expected;
    end else if (rx_good_r4) begin
      if (explicit_fits_r4) begin
        oldest_load_r4 = (explicit_step_r4 != '0);
        oldest_next_r4 = rx_hdr_r4.seq;
      end else if (ack_fits_r4) begin
        oldest_load_r4 = (ack_step_r4 != '0);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      oldest_seq_q <= '0;
    end else if (link_clear) begin
      oldest_seq_q <= '0;
    end else if (oldest_load_r4) begin
      oldest_seq_q <= oldest_next_r4;
    end
  end

  // ACK timeout: no progress of O while flits are outstanding. Both timers
  // stay at zero outside ACTIVE, since a recovery ends in its own replay from
  // the peer E and a timeout on top of it would only send the flits twice.
  assign ack_expire = lan_all_active && (unacked != '0) && !oldest_load_r4 &&
      (csr_all_cfg.ack_timeout != '0) && (ack_timer_q >= csr_all_cfg.ack_timeout);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_timer_q <= '0;
    end else if (link_clear || !lan_all_active || oldest_load_r4 || replay_start ||
                 (unacked == '0)) begin
      ack_timer_q <= '0;
    end else if (ack_timer_q != '1) begin
      ack_timer_q <= ack_timer_q + 1'b1;
    end
  end

  // A NAK or CONFIG naming N ends a replay, and a NAK overrides the timer
  always_comb begin
    replay_start = 1'b0;
    replay_stop  = 1'b0;
    replay_from  = oldest_seq_q;
    if (peer_resume || (nak_rcvd_r4 && explicit_fits_r4)) begin
      replay_from  = peer_resume ? lan_rty_peer_expected : rx_hdr_r4.seq;
      replay_start = (replay_from != next_seq_q);
      replay_stop  = (replay_from == next_seq_q);
    end else if (ack_expire) begin
      replay_start = 1'b1;
    end
  end

  // CRC and check bytes belong to integrity, most CSR fields to other units
  /* verilator lint_off UNUSEDSIGNAL */  // sink for inputs this unit does not read
  logic unused_inputs;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_inputs = ^{itg_rty_flit_r4[URA_FLIT_BITS-1:HDR_BITS+URA_PAYLOAD_BITS], csr_all_cfg};

  // ---------------------------------------------------------------------------
  // Events

  ura_rty_evt_t evt_d;

  always_comb begin
    evt_d = '0;
    evt_d.flit_sent = take_t3;
    evt_d.flit_rcvd = rx_accept_r4;
    evt_d.nak_sent = nak_send_t3;
    evt_d.nak_rcvd = nak_rcvd_r4;
    evt_d.replay = replay_start;
    evt_d.ack_timeout = ack_expire && !peer_resume && !(nak_rcvd_r4 && explicit_fits_r4);
    evt_d.seq_gap = rx_gap_r4;
    evt_d.dup_drop = rx_dup_drop_r4;
    evt_d.fifo_drop = rx_fifo_drop_r4;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rty_csr_evt <= '0;
    end else if (link_clear) begin
      rty_csr_evt <= '0;
    end else begin
      rty_csr_evt <= evt_d;
    end
  end

endmodule
