// Retry invariants
module ura_rty_checker
  import ura_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic fmt_rty_valid_t3,
    input logic rty_fmt_take_t3,
    input logic rty_lan_valid_t3,
    input logic rty_lan_idle_t3,
    input logic lan_rty_ready_t3,
    input logic rty_prs_valid_r4,
    input logic prs_rty_room_r4,
    input logic lan_all_down,
    input logic lan_all_active,
    input logic lan_rty_peer_valid,
    input ura_flit_hdr_t tx_hdr_t3,
    input logic [URA_SEQ_BITS-1:0] next_seq_q,
    input logic [URA_SEQ_BITS-1:0] oldest_seq_q,
    input logic [URA_SEQ_BITS-1:0] expected_seq_q,
    input logic oldest_load_r4,
    input logic [URA_SEQ_BITS-1:0] oldest_next_r4,
    input logic replay_write_t3,
    input logic replay_read_t3,
    input logic replay_active_q,
    input logic held_valid,
    input logic [URA_SEQ_BITS-1:0] read_seq_q,
    input logic out_valid_q,
    input logic skid_valid_q,
    input logic ram_en_q,
    input logic ram_wr_q,
    input logic [$clog2(URA_REPLAY_DEPTH)-1:0] ram_addr_q,
    input ura_stored_flit_t ram_data_q,
    input logic ram_read_live_q,
    input logic ack_expire,
    input logic [15:0] ack_timer_q,
    input logic [15:0] nak_timer_q,
    input logic nak_send_t3,
    input logic [URA_NUM_CHAN-1:0] freed_moved,
    input logic replay_start,
    input logic [URA_SEQ_BITS-1:0] replay_from,
    input logic peer_resume,
    input logic nak_rcvd_r4,
    input ura_flit_hdr_t rx_hdr_r4,
    input logic rx_accept_r4
);

  localparam int unsigned INDEX_BITS = $clog2(URA_REPLAY_DEPTH);

  typedef logic [URA_SEQ_BITS-1:0] seq_t;

  seq_t unacked;
  logic send;
  logic send_data;
  logic nak_in_window;
  seq_t replay_next_q;

  assign unacked = next_seq_q - oldest_seq_q;
  assign send = rty_lan_valid_t3 && lan_rty_ready_t3;
  assign send_data = send && ((tx_hdr_t3.flit_type == URA_FLIT_DATA) ||
      (tx_hdr_t3.flit_type == URA_FLIT_DATA_CREDIT));
  assign nak_in_window = nak_rcvd_r4 && (seq_t'(rx_hdr_r4.seq - oldest_seq_q) < unacked);

  // Sequence number the next replayed flit must carry
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replay_next_q <= '0;
    end else if (replay_start) begin
      replay_next_q <= replay_from;
    end else if (send_data && !rty_fmt_take_t3) begin
      replay_next_q <= replay_next_q + 1'b1;
    end
  end

  // Window
  a_unacked_limit :
  assert property (@(posedge clk) disable iff (!rst_n) unacked <= seq_t'(URA_MAX_UNACKED));

  a_oldest_not_past_next :
  assert property (@(posedge clk) disable iff (!rst_n)
      oldest_load_r4 |-> (seq_t'(oldest_next_r4 - oldest_seq_q) <= unacked));

  // Every DATA flit sent is new flit N or one of the unacknowledged window below it
  a_sent_in_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      send_data |-> rty_fmt_take_t3 ? (tx_hdr_t3.seq == next_seq_q) :
      (seq_t'(next_seq_q - tx_hdr_t3.seq) >= 1 &&
       seq_t'(next_seq_q - tx_hdr_t3.seq) <= seq_t'(URA_MAX_UNACKED)));

  // A NAK whose E lies in [O, N) replays from E, a timeout replays from O,
  // and replayed flits follow each other without a gap
  a_replay_from_nak :
  assert property (@(posedge clk) disable iff (!rst_n)
      nak_in_window && !peer_resume |-> replay_start && replay_from == rx_hdr_r4.seq);

  a_replay_from_oldest :
  assert property (@(posedge clk) disable iff (!rst_n)
      replay_start && !nak_rcvd_r4 && !peer_resume |-> replay_from == oldest_seq_q);

  a_replay_sequence :
  assert property (@(posedge clk) disable iff (!rst_n)
      send_data && !rty_fmt_take_t3 && !lan_all_down |-> tx_hdr_t3.seq == replay_next_q);

  // Receive sequence
  a_accept_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_accept_r4 |-> rx_hdr_r4.seq == expected_seq_q);

  a_expected_on_accept :
  assert property (@(posedge clk) disable iff (!rst_n)
      !lan_all_down && !rty_prs_valid_r4 |=> $stable(
      expected_seq_q
  ));

  a_expected_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      !lan_all_down && rty_prs_valid_r4 |=> expected_seq_q == seq_t'($past(
      expected_seq_q
  ) + 1'b1));

  a_accept_room :
  assert property (@(posedge clk) disable iff (!rst_n) rty_prs_valid_r4 |-> prs_rty_room_r4);

  // Formatter handshake
  a_take_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      rty_fmt_take_t3 |-> fmt_rty_valid_t3 && rty_lan_valid_t3 && lan_rty_ready_t3);

  // The first flit after CONFIG carries a credit block, and the peer E
  // takes the place of a pending NAK
  a_block_after_config :
  assert property (@(posedge clk) disable iff (!rst_n)
      lan_rty_peer_valid && lan_all_active && lan_rty_ready_t3 |->
      (tx_hdr_t3.flit_type == URA_FLIT_NULL) && !rty_lan_idle_t3 && !nak_send_t3);

  // An idle NULL is one that lanes may drop: it repeats the last block
  a_idle_null :
  assert property (@(posedge clk) disable iff (!rst_n)
      rty_lan_idle_t3 |-> (tx_hdr_t3.flit_type == URA_FLIT_NULL) && (freed_moved == '0));

  // Timers stand still outside ACTIVE, so a recovery never ends in a
  // timeout replay on top of the one the peer E starts
  a_ack_timer_recovery :
  assert property (@(posedge clk) disable iff (!rst_n)
      !lan_all_active |=> (ack_timer_q == '0) && !ack_expire);

  a_nak_timer_recovery :
  assert property (@(posedge clk) disable iff (!rst_n) !lan_all_active |=> (nak_timer_q == '0));

  // Single-port replay buffer. One request per cycle, and every read finds
  // the flit it asked for: the shadow below holds the sequence number of the
  // last write that reached each entry.
  seq_t ram_seq_q[URA_REPLAY_DEPTH];
  seq_t read_want_q;

  always_ff @(posedge clk) begin
    if (ram_en_q && ram_wr_q) begin
      ram_seq_q[ram_addr_q] <= ram_data_q[URA_SEQ_BITS-1:0];
    end
    if (replay_read_t3) begin
      read_want_q <= replay_start ? replay_from : read_seq_q;
    end
  end

  a_replay_port :
  assert property (@(posedge clk) disable iff (!rst_n) !(replay_write_t3 && replay_read_t3));

  a_ram_read_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      ram_read_live_q |-> ram_en_q && !ram_wr_q &&
      ram_addr_q == read_want_q[INDEX_BITS-1:0] && ram_seq_q[ram_addr_q] == read_want_q);

  // The RAM output changes only under a flit that is no longer waiting
  a_ram_output_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      ram_en_q && !ram_read_live_q |=> !out_valid_q);

  // Replay queue: the RAM output, the skid register behind it and one read
  // in flight, never more than two flits in all
  a_replay_skid_order :
  assert property (@(posedge clk) disable iff (!rst_n) skid_valid_q |-> out_valid_q);

  a_replay_queue_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(out_valid_q && skid_valid_q && ram_read_live_q));

  // Replay state. N is frozen while a replay runs, and a replay with no flit
  // queued always has one left to read, so the last send ends it.
  a_replay_held_active :
  assert property (@(posedge clk) disable iff (!rst_n)
      held_valid || ram_read_live_q |-> replay_active_q);

  a_replay_frozen_next :
  assert property (@(posedge clk) disable iff (!rst_n) replay_active_q |-> !rty_fmt_take_t3);

  a_replay_flit_left :
  assert property (@(posedge clk) disable iff (!rst_n)
      replay_active_q && !held_valid && !ram_read_live_q |-> read_seq_q != next_seq_q);

  // A replay starts from the flit sent in the cycle before, whose write is
  // still in the request register
  c_replay_from_last_sent :
  cover property (@(posedge clk) disable iff (!rst_n)
      replay_start && ram_en_q && ram_wr_q && replay_from == seq_t'(next_seq_q - 1'b1));

  // A NAK names the oldest flit of a full window that wraps past 255
  c_nak_oldest_wrap_full :
  cover property (@(posedge clk) disable iff (!rst_n)
      nak_rcvd_r4 && rx_hdr_r4.seq == oldest_seq_q && unacked == seq_t'(URA_MAX_UNACKED) &&
      oldest_seq_q > next_seq_q);

endmodule

bind ura_rty ura_rty_checker u_rty_checker (
    .clk(clk),
    .rst_n(rst_n),
    .fmt_rty_valid_t3(fmt_rty_valid_t3),
    .rty_fmt_take_t3(rty_fmt_take_t3),
    .rty_lan_valid_t3(rty_lan_valid_t3),
    .rty_lan_idle_t3(rty_lan_idle_t3),
    .lan_rty_ready_t3(lan_rty_ready_t3),
    .rty_prs_valid_r4(rty_prs_valid_r4),
    .prs_rty_room_r4(prs_rty_room_r4),
    .lan_all_down(lan_all_down),
    .lan_all_active(lan_all_active),
    .lan_rty_peer_valid(lan_rty_peer_valid),
    .tx_hdr_t3(tx_hdr_t3),
    .next_seq_q(next_seq_q),
    .oldest_seq_q(oldest_seq_q),
    .expected_seq_q(expected_seq_q),
    .oldest_load_r4(oldest_load_r4),
    .oldest_next_r4(oldest_next_r4),
    .replay_write_t3(replay_write_t3),
    .replay_read_t3(replay_read_t3),
    .replay_active_q(replay_active_q),
    .held_valid(held_valid),
    .read_seq_q(read_seq_q),
    .out_valid_q(out_valid_q),
    .skid_valid_q(skid_valid_q),
    .ram_en_q(ram_en_q),
    .ram_wr_q(ram_wr_q),
    .ram_addr_q(ram_addr_q),
    .ram_data_q(ram_data_q),
    .ram_read_live_q(ram_read_live_q),
    .ack_expire(ack_expire),
    .ack_timer_q(ack_timer_q),
    .nak_timer_q(nak_timer_q),
    .nak_send_t3(nak_send_t3),
    .freed_moved(freed_moved),
    .replay_start(replay_start),
    .replay_from(replay_from),
    .peer_resume(peer_resume),
    .nak_rcvd_r4(nak_rcvd_r4),
    .rx_hdr_r4(rx_hdr_r4),
    .rx_accept_r4(rx_accept_r4)
);
