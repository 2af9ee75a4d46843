// Two retry units back to back through a channel that drops, corrupts and delays flits
// The progress run takes the safety properties, proven in the other run, as
// assumptions
`define SAFETY(property) if (PROGRESS) assume(property); else assert(property)

module rty_link_formal
  import ura_pkg::*;
#(
    parameter int unsigned SEQ_BITS = 3,
    parameter int unsigned REPLAY_DEPTH = 4,
    parameter int unsigned CHANNEL_DEPTH = 2,
    // Progress run: fixed timeouts, and a calm phase in which the channel stops failing
    parameter bit PROGRESS = 1'b0,
    parameter int unsigned ACK_TIMEOUT = 12,
    parameter int unsigned NAK_TIMEOUT = 6,
    parameter int unsigned DELIVERY_BOUND = 24,
    parameter int unsigned TAKE_BOUND = 24,
    // Cover run: every fault and every replay cause is reachable
    parameter bit COVER = 1'b0
) (
    input logic clk,
    input logic a_fmt_valid,
    input logic a_fmt_credit,
    input logic a_lan_ready,
    input logic b_lan_ready,
    input logic a_prs_room,
    input logic b_prs_room,
    input logic ab_drop,
    input logic ab_pop,
    input logic ab_corrupt,
    input logic ba_drop,
    input logic ba_pop,
    input logic ba_corrupt,
    input ura_flit_t junk_flit,
    input logic calm_start,
    input logic [15:0] any_ack_timeout,
    input logic [15:0] any_nak_timeout,
    input logic [4:0] any_credit_interval
);

  localparam int unsigned INDEX_BITS = $clog2(REPLAY_DEPTH);
  localparam int unsigned MAX_UNACKED = REPLAY_DEPTH - 1;
  localparam int unsigned HDR_BITS = URA_HDR_BYTES * 8;
  localparam int unsigned TAG_BITS = 8;
  // Tag in payload byte 7, clear of the credit block in bytes 0 to 6
  localparam int unsigned TAG_LSB = 56;
  localparam int unsigned COUNT_BITS = $clog2(CHANNEL_DEPTH + 1);

  typedef logic [SEQ_BITS-1:0] seq_t;
  typedef logic [TAG_BITS-1:0] tag_t;
  typedef logic [COUNT_BITS-1:0] count_t;

  // Tags count whole sequence numbers, so the sizes must keep them apart
  if (2 * MAX_UNACKED >= (1 << SEQ_BITS) || TAG_BITS <= SEQ_BITS) begin : g_size_check
    $error("rty_link_formal sizes out of range");
  end

  logic rst_n;
  initial rst_n = 1'b0;
  always_ff @(posedge clk) rst_n <= 1'b1;

  // Configuration: free inputs held stable from the first cycle on, so every
  // value is covered, 0 included
  logic [15:0] any_ack_timeout_q;
  logic [15:0] any_nak_timeout_q;
  logic [4:0] any_credit_interval_q;
  ura_csr_cfg_t cfg;

  always_ff @(posedge clk) begin
    any_ack_timeout_q <= any_ack_timeout;
    any_nak_timeout_q <= any_nak_timeout;
    any_credit_interval_q <= any_credit_interval;
  end

  always_comb begin
    if (rst_n) begin
      assume (any_ack_timeout == any_ack_timeout_q);
      assume (any_nak_timeout == any_nak_timeout_q);
      assume (any_credit_interval == any_credit_interval_q);
    end
  end

  always_comb begin
    cfg = '0;
    cfg.ack_timeout = PROGRESS ? 16'(ACK_TIMEOUT) : any_ack_timeout;
    cfg.nak_timeout = PROGRESS ? 16'(NAK_TIMEOUT) : any_nak_timeout;
    cfg.credit_interval = any_credit_interval;
  end

  // Calm phase. The flag is gated with PROGRESS outside the flop, because a
  // flop that only holds its value is optimized into a free constant.
  logic calm_q;
  logic calm;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      calm_q <= 1'b0;
    end else if (calm_start) begin
      calm_q <= 1'b1;
    end
  end

  assign calm = PROGRESS && calm_q;

  // ---------------------------------------------------------------------------
  // Units

  logic a_take;
  ura_flit_t a_tx_flit;
  logic a_rx_valid;
  ura_flit_t a_rx_flit;
  logic a_rx_ok;
  logic a_prs_valid;
  ura_payload_t a_prs_payload;
  logic a_ready;

  logic b_take;
  ura_flit_t b_tx_flit;
  logic b_rx_valid;
  ura_flit_t b_rx_flit;
  logic b_rx_ok;
  logic b_prs_valid;
  ura_payload_t b_prs_payload;
  logic b_ready;

  tag_t sent_tag_q;
  tag_t delivered_tag_q;

  /* verilator lint_off PINCONNECTEMPTY */
  ura_rty #(
      .SEQ_BITS(SEQ_BITS),
      .REPLAY_DEPTH(REPLAY_DEPTH)
  ) u_a (
      .clk(clk),
      .rst_n(rst_n),
      .fmt_rty_valid_t3(a_fmt_valid),
      .fmt_rty_payload_t3(ura_payload_t'(sent_tag_q) << TAG_LSB),
      .fmt_rty_credit_t3(a_fmt_credit),
      .rty_fmt_take_t3(a_take),
      .rty_fmt_credit_due(),
      .rty_lan_valid_t3(),
      .rty_itg_flit_t3(a_tx_flit),
      .lan_rty_ready_t3(a_ready),
      .itg_rty_valid_r4(a_rx_valid),
      .itg_rty_flit_r4(a_rx_flit),
      .itg_rty_ok_r4(a_rx_ok),
      .rty_prs_valid_r4(a_prs_valid),
      .rty_prs_payload_r4(a_prs_payload),
      .rty_prs_credit_r4(),
      .prs_rty_room_r4(a_prs_room || calm),
      .rty_vc_credit_valid_r4(),
      .rty_vc_credit_blk_r4(),
      .vc_rty_freed('0),
      .rty_lan_rx_expected(),
      .lan_rty_peer_expected('0),
      .lan_rty_peer_valid(1'b0),
      .rty_lan_peer_ok(),
      .csr_all_cfg(cfg),
      .lan_all_fec_mode(URA_FEC_NONE),
      .lan_all_active(1'b1),
      .lan_all_down(1'b0),
      .rty_csr_evt()
  );

  // B sends no data of its own, only NULL and NAK flits
  ura_rty #(
      .SEQ_BITS(SEQ_BITS),
      .REPLAY_DEPTH(REPLAY_DEPTH)
  ) u_b (
      .clk(clk),
      .rst_n(rst_n),
      .fmt_rty_valid_t3(1'b0),
      .fmt_rty_payload_t3('0),
      .fmt_rty_credit_t3(1'b0),
      .rty_fmt_take_t3(b_take),
      .rty_fmt_credit_due(),
      .rty_lan_valid_t3(),
      .rty_itg_flit_t3(b_tx_flit),
      .lan_rty_ready_t3(b_ready),
      .itg_rty_valid_r4(b_rx_valid),
      .itg_rty_flit_r4(b_rx_flit),
      .itg_rty_ok_r4(b_rx_ok),
      .rty_prs_valid_r4(b_prs_valid),
      .rty_prs_payload_r4(b_prs_payload),
      .rty_prs_credit_r4(),
      .prs_rty_room_r4(b_prs_room || calm),
      .rty_vc_credit_valid_r4(),
      .rty_vc_credit_blk_r4(),
      .vc_rty_freed('0),
      .rty_lan_rx_expected(),
      .lan_rty_peer_expected('0),
      .lan_rty_peer_valid(1'b0),
      .rty_lan_peer_ok(),
      .csr_all_cfg(cfg),
      .lan_all_fec_mode(URA_FEC_NONE),
      .lan_all_active(1'b1),
      .lan_all_down(1'b0),
      .rty_csr_evt()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Formatter holds an offer until it is taken
  logic a_offer_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_offer_q <= 1'b0;
    end else begin
      a_offer_q <= a_fmt_valid && !a_take;
    end
  end

  always_comb begin
    if (rst_n) begin
      assume (!a_offer_q || a_fmt_valid);
    end
  end

  // Tags: sent counts A's takes, delivered counts B's accepts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_tag_q <= '0;
      delivered_tag_q <= '0;
    end else begin
      if (a_take) begin
        sent_tag_q <= sent_tag_q + 1'b1;
      end
      if (b_prs_valid) begin
        delivered_tag_q <= delivered_tag_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Channels. Each is an in-order queue. A flit can be lost on entry, and is
  // marked bad on exit; a bad flit carries arbitrary bits. The ghost field
  // records A's tag count (A to B) or B's delivered count (B to A) at send.

  ura_flit_hdr_t [CHANNEL_DEPTH-1:0] ab_hdr_q;
  tag_t [CHANNEL_DEPTH-1:0] ab_tag_q;
  tag_t [CHANNEL_DEPTH-1:0] ab_ghost_q;
  count_t ab_count_q;
  ura_flit_hdr_t [CHANNEL_DEPTH-1:0] ba_hdr_q;
  tag_t [CHANNEL_DEPTH-1:0] ba_ghost_q;
  count_t ba_count_q;

  logic ab_send;
  logic ab_push;
  logic ab_pull;
  logic ba_send;
  logic ba_push;
  logic ba_pull;
  ura_flit_hdr_t a_tx_hdr;
  tag_t a_tx_tag;
  ura_flit_hdr_t b_tx_hdr;
  tag_t a_tx_ghost;

  assign a_tx_hdr = a_tx_flit[HDR_BITS-1:0];
  assign a_tx_tag = a_tx_flit[HDR_BITS+TAG_LSB+:TAG_BITS];
  assign b_tx_hdr = b_tx_flit[HDR_BITS-1:0];
  assign a_tx_ghost = sent_tag_q + tag_t'(a_take);

  assign a_ready = (a_lan_ready || calm) && (ab_count_q != count_t'(CHANNEL_DEPTH));
  assign b_ready = (b_lan_ready || calm) && (ba_count_q != count_t'(CHANNEL_DEPTH));
  assign ab_send = a_ready;
  assign ba_send = b_ready;
  assign ab_push = ab_send && !(ab_drop && !calm);
  assign ba_push = ba_send && !(ba_drop && !calm);
  assign ab_pull = (ab_pop || calm) && (ab_count_q != '0);
  assign ba_pull = (ba_pop || calm) && (ba_count_q != '0);

  assign b_rx_valid = ab_pull;
  assign b_rx_ok = !(ab_corrupt && !calm);
  assign a_rx_valid = ba_pull;
  assign a_rx_ok = !(ba_corrupt && !calm);

  always_comb begin
    b_rx_flit = '0;
    b_rx_flit[HDR_BITS-1:0] = ab_hdr_q[0];
    b_rx_flit[HDR_BITS+TAG_LSB+:TAG_BITS] = ab_tag_q[0];
    if (!b_rx_ok) begin
      b_rx_flit = junk_flit;
    end
    a_rx_flit = '0;
    a_rx_flit[HDR_BITS-1:0] = ba_hdr_q[0];
    if (!a_rx_ok) begin
      a_rx_flit = junk_flit;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ab_count_q <= '0;
      ba_count_q <= '0;
    end else begin
      ab_count_q <= ab_count_q + count_t'(ab_push) - count_t'(ab_pull);
      ba_count_q <= ba_count_q + count_t'(ba_push) - count_t'(ba_pull);
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned i = 0; i < CHANNEL_DEPTH; i++) begin
      if (ab_pull && i + 1 < CHANNEL_DEPTH) begin
        ab_hdr_q[i]   <= ab_hdr_q[i+1];
        ab_tag_q[i]   <= ab_tag_q[i+1];
        ab_ghost_q[i] <= ab_ghost_q[i+1];
      end
      if (ab_push && count_t'(i) == ab_count_q - count_t'(ab_pull)) begin
        ab_hdr_q[i]   <= a_tx_hdr;
        ab_tag_q[i]   <= a_tx_tag;
        ab_ghost_q[i] <= a_tx_ghost;
      end
      if (ba_pull && i + 1 < CHANNEL_DEPTH) begin
        ba_hdr_q[i]   <= ba_hdr_q[i+1];
        ba_ghost_q[i] <= ba_ghost_q[i+1];
      end
      if (ba_push && count_t'(i) == ba_count_q - count_t'(ba_pull)) begin
        ba_hdr_q[i]   <= b_tx_hdr;
        ba_ghost_q[i] <= delivered_tag_q;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // A's pointers as tags

  seq_t a_unacked;
  tag_t oldest_tag;
  tag_t read_tag;
  seq_t read_distance;
  seq_t replay_queued;
  logic a_is_data;
  logic a_nak_rcvd;
  logic a_nak_replays;
  logic a_nak_ends;
  tag_t a_nak_tag;
  tag_t replay_next_q;
  tag_t replay_from_tag;

  function automatic logic is_data(ura_flit_hdr_t hdr);
    return (hdr.flit_type == URA_FLIT_DATA) || (hdr.flit_type == URA_FLIT_DATA_CREDIT);
  endfunction

  function automatic logic seq_matches(logic [URA_SEQ_BITS-1:0] seq, tag_t tag);
    return seq == URA_SEQ_BITS'(seq_t'(tag));
  endfunction

  assign a_unacked = u_a.next_seq_q - u_a.oldest_seq_q;
  assign oldest_tag = sent_tag_q - tag_t'(a_unacked);
  assign read_distance = u_a.next_seq_q - u_a.read_seq_q;
  assign read_tag = sent_tag_q - tag_t'(read_distance);
  assign replay_queued = seq_t'(u_a.out_valid_q) + seq_t'(u_a.skid_valid_q) +
      seq_t'(u_a.ram_read_live_q);
  assign a_is_data = is_data(a_tx_hdr);

  // A good NAK whose E lies in [O, N) must start a replay there, and one naming N ends it
  assign a_nak_rcvd = a_rx_valid && a_rx_ok && (ba_hdr_q[0].flit_type == URA_FLIT_NAK);
  assign a_nak_tag = ba_ghost_q[0];
  assign a_nak_replays = a_nak_rcvd && (tag_t'(a_nak_tag - oldest_tag) < tag_t'(a_unacked));
  assign a_nak_ends = a_nak_rcvd && (a_nak_tag == sent_tag_q);
  assign replay_from_tag = a_nak_replays ? a_nak_tag : oldest_tag;

  // Tag of the next replayed flit A must send
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replay_next_q <= '0;
    end else if (u_a.replay_start) begin
      replay_next_q <= replay_from_tag;
    end else if (ab_send && a_is_data && !a_take) begin
      replay_next_q <= replay_next_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Properties

  always_comb begin
    if (rst_n) begin
      // Delivery in order and exactly once: the k-th accepted flit carries tag k
      `SAFETY(!b_prs_valid || b_prs_payload[TAG_LSB+:TAG_BITS] == delivered_tag_q);

      // Window
      `SAFETY(a_unacked <= seq_t'(MAX_UNACKED));
      `SAFETY(!a_take || a_unacked < seq_t'(MAX_UNACKED));

      // Every DATA flit sent is the new one at N or one of the last MAX_UNACKED
      // before it, and its sequence number matches its payload
      if (ab_send && a_is_data) begin
        `SAFETY(seq_matches(a_tx_hdr.seq, a_tx_tag));
        if (a_take) begin
          `SAFETY(a_tx_tag == sent_tag_q);
        end else begin
          `SAFETY(tag_t'(sent_tag_q - a_tx_tag) >= 1);
          `SAFETY(tag_t'(sent_tag_q - a_tx_tag) <= tag_t'(MAX_UNACKED));
        end
      end

      // Replay starts: from a NAK's E, or from O on a timeout, and runs on
      // with consecutive sequence numbers
      if (a_nak_replays) begin
        `SAFETY(u_a.replay_start && u_a.replay_from == seq_t'(a_nak_tag));
      end
      if (a_nak_ends) begin
        `SAFETY(!u_a.replay_start && (u_a.replay_stop || !u_a.replay_active_q));
      end
      if (u_a.replay_start && !a_nak_rcvd) begin
        `SAFETY(u_a.replay_from == u_a.oldest_seq_q);
      end
      if (ab_send && a_is_data && !a_take) begin
        `SAFETY(a_tx_tag == replay_next_q);
      end

      // Replay buffer port: one request per cycle, and a read reaches the
      // RAM only after the write of the flit it names
      `SAFETY(!(u_a.replay_write_t3 && u_a.replay_read_t3));
      if (u_a.ram_read_live_q) begin
        `SAFETY(u_a.ram_en_q && !u_a.ram_wr_q);
        `SAFETY(u_a.ram_addr_q == INDEX_BITS'(read_tag - 1'b1));
        `SAFETY(seq_matches(u_a.u_replay_ram.mem_q[u_a.ram_addr_q][URA_SEQ_BITS-1:0],
                            read_tag - 1'b1));
      end

      // Inductive strengthening: pointers
      `SAFETY(seq_t'(sent_tag_q) == u_a.next_seq_q);
      `SAFETY(seq_t'(delivered_tag_q) == u_b.expected_seq_q);
      `SAFETY(tag_t'(delivered_tag_q - oldest_tag) <= tag_t'(a_unacked));
      `SAFETY(u_a.expected_seq_q == '0);
      `SAFETY(u_b.next_seq_q == '0 && u_b.oldest_seq_q == '0);
      `SAFETY(!u_b.replay_active_q && !u_b.held_valid && !u_b.ram_read_live_q && !u_b.ram_en_q);

      // Inductive strengthening: replay queue
      `SAFETY(!u_a.skid_valid_q || u_a.out_valid_q);
      `SAFETY(replay_queued <= seq_t'(2));
      `SAFETY(u_a.replay_active_q || replay_queued == '0);
      `SAFETY(u_a.ram_read_live_q == (u_a.ram_en_q && !u_a.ram_wr_q));
      if (u_a.ram_en_q && u_a.ram_wr_q) begin
        `SAFETY(!u_a.out_valid_q);
        `SAFETY(u_a.ram_addr_q == INDEX_BITS'(sent_tag_q - 1'b1));
        `SAFETY(is_data(u_a.ram_data_q.hdr));
        `SAFETY(seq_matches(u_a.ram_data_q.hdr.seq, sent_tag_q - 1'b1));
        `SAFETY(u_a.ram_data_q.payload[TAG_LSB+:TAG_BITS] == sent_tag_q - 1'b1);
      end
      if (u_a.replay_active_q) begin
        `SAFETY(int'(read_distance) + int'(replay_queued) <= MAX_UNACKED);
        `SAFETY(replay_queued != '0 || read_distance != '0);
        `SAFETY(replay_next_q == read_tag - tag_t'(replay_queued));
      end
      if (u_a.skid_valid_q) begin
        `SAFETY(is_data(u_a.skid_flit_q.hdr));
        `SAFETY(seq_matches(u_a.skid_flit_q.hdr.seq, replay_next_q));
        `SAFETY(u_a.skid_flit_q.payload[TAG_LSB+:TAG_BITS] == replay_next_q);
      end
      if (u_a.out_valid_q) begin
        `SAFETY(is_data(u_a.ram_rd_data.hdr));
        `SAFETY(seq_matches(u_a.ram_rd_data.hdr.seq, replay_next_q + tag_t'(u_a.skid_valid_q)));
        `SAFETY(u_a.ram_rd_data.payload[TAG_LSB+:TAG_BITS] ==
                replay_next_q + tag_t'(u_a.skid_valid_q));
      end

      // Inductive strengthening: replay buffer holds every flit still in the
      // window or still to be replayed, but for the newest while its write
      // waits in the request register
      for (int unsigned distance = 1; distance <= MAX_UNACKED; distance++) begin
        tag_t entry_tag;
        logic live;
        entry_tag = sent_tag_q - tag_t'(distance);
        live = ((seq_t'(distance) <= a_unacked) ||
                (u_a.replay_active_q && (distance <= int'(read_distance) + int'(replay_queued)))) &&
            !(distance == 1 && u_a.ram_en_q && u_a.ram_wr_q);
        if (live) begin
          `SAFETY(is_data(u_a.u_replay_ram.mem_q[INDEX_BITS'(entry_tag)][HDR_BITS-1:0]));
          `SAFETY(seq_matches(
              u_a.u_replay_ram.mem_q[INDEX_BITS'(entry_tag)][URA_SEQ_BITS-1:0], entry_tag));
          `SAFETY(u_a.u_replay_ram.mem_q[INDEX_BITS'(entry_tag)][HDR_BITS+TAG_LSB+:TAG_BITS] ==
                  entry_tag);
        end
      end

      // Inductive strengthening: flits in flight
      `SAFETY(ab_count_q <= count_t'(CHANNEL_DEPTH) && ba_count_q <= count_t'(CHANNEL_DEPTH));
      for (int unsigned i = 0; i < CHANNEL_DEPTH; i++) begin
        if (count_t'(i) < ab_count_q) begin
          if (is_data(ab_hdr_q[i])) begin
            `SAFETY(seq_matches(ab_hdr_q[i].seq, ab_tag_q[i]));
            `SAFETY(tag_t'(ab_ghost_q[i] - ab_tag_q[i]) >= 1);
            `SAFETY(tag_t'(ab_ghost_q[i] - ab_tag_q[i]) <= tag_t'(MAX_UNACKED));
          end else begin
            `SAFETY(ab_hdr_q[i].seq == '0 && ab_hdr_q[i].ack == '0);
          end
          `SAFETY(tag_t'(ab_ghost_q[i] - delivered_tag_q) <= tag_t'(sent_tag_q - delivered_tag_q));
          if (i > 0) begin
            `SAFETY(tag_t'(ab_ghost_q[i] - delivered_tag_q) >=
                    tag_t'(ab_ghost_q[i-1] - delivered_tag_q));
          end
        end
        if (count_t'(i) < ba_count_q) begin
          `SAFETY(!is_data(ba_hdr_q[i]));
          `SAFETY(seq_matches(ba_hdr_q[i].seq, ba_ghost_q[i]));
          `SAFETY(ba_hdr_q[i].ack == URA_ACK_BITS'(INDEX_BITS'(ba_ghost_q[i])));
          `SAFETY(tag_t'(ba_ghost_q[i] - oldest_tag) <= tag_t'(delivered_tag_q - oldest_tag));
          if (i > 0) begin
            `SAFETY(tag_t'(ba_ghost_q[i] - oldest_tag) >= tag_t'(ba_ghost_q[i-1] - oldest_tag));
          end
        end
      end
    end
  end

  // Reachability
  always_comb begin
    if (rst_n && COVER) begin
      cover (b_rx_valid && !b_rx_ok);
      cover (ab_send && !ab_push);
      cover (ab_count_q == count_t'(CHANNEL_DEPTH));
      cover (u_b.nak_pending_q);
      cover (u_a.replay_start && a_nak_rcvd);
      cover (u_a.replay_start && !a_nak_rcvd);
      cover (ab_send && a_is_data && !a_take);
      cover (b_prs_valid && delivered_tag_q == 8'd2);
      cover (u_a.replay_start && u_a.ram_en_q && u_a.ram_wr_q &&
             u_a.replay_from == seq_t'(u_a.next_seq_q - 1'b1));
      cover (u_a.skid_valid_q && ab_send && a_is_data);
    end
  end

  // ---------------------------------------------------------------------------
  // Progress once the channel stops failing

  logic [7:0] delivery_wait_q;
  logic [7:0] take_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delivery_wait_q <= '0;
      take_wait_q <= '0;
    end else begin
      if (!calm || b_prs_valid || delivered_tag_q == sent_tag_q) begin
        delivery_wait_q <= '0;
      end else if (delivery_wait_q != '1) begin
        delivery_wait_q <= delivery_wait_q + 1'b1;
      end
      if (!calm || a_take || !a_fmt_valid) begin
        take_wait_q <= '0;
      end else if (take_wait_q != '1) begin
        take_wait_q <= take_wait_q + 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n && PROGRESS) begin
      assert (delivery_wait_q < 8'(DELIVERY_BOUND));
      assert (take_wait_q < 8'(TAKE_BOUND));
    end
  end

endmodule
