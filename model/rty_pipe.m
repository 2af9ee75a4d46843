-- Retry pipeline, one rule firing per clock: A transmits DATA, B returns NULL and NAK

const
  SEQ_SIZE: 8;       -- 8-bit sequence numbers, scaled to 3 bits
  ACK_SIZE: 4;       -- ACK field and replay buffer index, scaled from 64
  WINDOW: 3;         -- at most 63 unacknowledged, scaled to 3
  DATA_SIZE: 16;
  LINK_DELAY: 2;     -- link registers from t3 to the far r4

type
  seq_t: 0..SEQ_SIZE-1;
  dist_t: 0..SEQ_SIZE-1;
  ack_t: 0..ACK_SIZE-1;
  data_t: 0..DATA_SIZE-1;
  queue_t: 0..3;
  kind_t: enum { NUL, DATA, NAK };

  -- One flit on a link register between t3 and the far r4
  flit_t: record
    valid: boolean;
    ok: boolean;
    kind: kind_t;
    seq: seq_t;
    ack: ack_t;
    data: data_t;
  end;

  stored_t: record
    seq: seq_t;
    data: data_t;
  end;

var
  -- Transmitter A
  a_next: seq_t;
  a_oldest: seq_t;
  a_count: data_t;
  a_replay_active: boolean;
  a_read_seq: seq_t;
  a_ram: array [0..ACK_SIZE-1] of stored_t;

  -- Request register in front of the RAM pins. The RTL keeps the index
  -- seq mod 4, and we keep the whole seq so that a read can be checked.
  a_req_en: boolean;
  a_req_write: boolean;
  a_req_seq: seq_t;
  a_req_data: data_t;

  -- Read in flight, RAM output and skid register
  a_read_live: boolean;
  a_out_valid: boolean;
  a_ram_out: stored_t;
  a_skid_valid: boolean;
  a_skid: stored_t;

  -- Sequence number the next replayed flit must carry
  a_replay_seq: seq_t;

  -- Receiver B
  b_expected: seq_t;
  b_delivered: data_t;
  b_nak_mode: boolean;
  b_nak_pending: boolean;
  b_progress: boolean;

  -- Link registers, the far end reads the last one
  ab: array [1..LINK_DELAY] of flit_t;
  ba: array [1..LINK_DELAY] of flit_t;

function dist(a: seq_t; b: seq_t): dist_t;
begin
  return (a + SEQ_SIZE - b) % SEQ_SIZE;
end;

function seq_inc(a: seq_t): seq_t;
begin
  return (a + 1) % SEQ_SIZE;
end;

function replay_queued(): queue_t;
var
  queued: queue_t;
begin
  queued := 0;
  if a_out_valid then queued := queued + 1; end;
  if a_skid_valid then queued := queued + 1; end;
  if a_read_live then queued := queued + 1; end;
  return queued;
end;

startstate "after DOWN"
  a_next := 0;
  a_oldest := 0;
  a_count := 0;
  a_replay_active := false;
  undefine a_read_seq;
  undefine a_ram;
  a_req_en := false;
  a_req_write := false;
  undefine a_req_seq;
  undefine a_req_data;
  a_read_live := false;
  a_out_valid := false;
  undefine a_ram_out;
  a_skid_valid := false;
  undefine a_skid;
  undefine a_replay_seq;
  b_expected := 0;
  b_delivered := 0;
  b_nak_mode := false;
  b_nak_pending := false;
  b_progress := false;
  undefine ab;
  undefine ba;
  for i: 1..LINK_DELAY do
    ab[i].valid := false;
    ba[i].valid := false;
  end;
end;

-- Inputs of one cycle: lane ready on each side, formatter flit, parser room,
-- a corrupted flit on each link register, and the two timers expiring
ruleset a_ready: boolean; b_ready: boolean; fmt_valid: boolean; room: boolean;
        ab_bad: boolean; ba_bad: boolean; ack_expire: boolean; nak_expire: boolean do
rule "clock"
  -- Timers only run with something to wait for, and faults only hit a flit
  (!ack_expire | a_oldest != a_next) &
  (!nak_expire | (b_nak_mode & !b_nak_pending)) &
  (!ab_bad | ab[LINK_DELAY].valid) &
  (!ba_bad | ba[LINK_DELAY].valid)
==>
var
  a_unacked: dist_t;
  a_held: boolean;
  a_flit: stored_t;
  a_send_replay: boolean;
  a_take: boolean;
  a_start: boolean;
  a_start_seq: seq_t;
  a_stop: boolean;
  a_flush: boolean;
  a_queued: queue_t;
  a_room: boolean;
  a_start_read: boolean;
  a_next_read: boolean;
  a_read: boolean;
  a_end: boolean;
  a_skid_load: boolean;
  a_oldest_next: seq_t;
  a_step: dist_t;
  a_tx: flit_t;
  b_tx: flit_t;
  rx: flit_t;
  b_accept: boolean;
  b_error: boolean;
begin
  b_progress := false;

  ---------------------------------------------------------------- A, t3
  a_unacked := dist(a_next, a_oldest);
  a_held := a_out_valid | a_skid_valid;
  undefine a_flit;
  if a_skid_valid then
    a_flit := a_skid;
  elsif a_out_valid then
    a_flit := a_ram_out;
  end;
  a_send_replay := a_ready & a_held;
  a_take := a_ready & fmt_valid & a_unacked < WINDOW & !a_replay_active;
  assert !(a_send_replay & a_take) "replay flit and new flit in one slot";

  undefine a_tx;
  a_tx.valid := a_ready;
  if a_ready then
    a_tx.ok := true;
    if a_send_replay then
      a_tx.kind := DATA;
      a_tx.seq := a_flit.seq;
      a_tx.data := a_flit.data;
    elsif a_take then
      a_tx.kind := DATA;
      a_tx.seq := a_next;
      a_tx.data := a_count;
    else
      a_tx.kind := NUL;
    end;
  end;

  ---------------------------------------------------------------- A, r4
  a_start := false;
  a_stop := false;
  undefine a_start_seq;
  a_oldest_next := a_oldest;
  if ba[LINK_DELAY].valid & !ba_bad then
    rx := ba[LINK_DELAY];
    a_step := (rx.ack + ACK_SIZE - (a_oldest % ACK_SIZE)) % ACK_SIZE;
    assert a_step <= a_unacked "ACK beyond N";
    assert dist(rx.seq, a_oldest) <= a_unacked "explicit E outside [O, N]";
    a_oldest_next := rx.seq;
    if rx.kind = NAK then
      if rx.seq != a_next then
        a_start := true;
        a_start_seq := rx.seq;
      else
        a_stop := true;
      end;
    end;
  end;
  if ack_expire & !a_start & !a_stop then
    a_start := true;
    a_start_seq := a_oldest;
  end;

  -- Replay reads. A read is issued while at most one flit would be left
  -- waiting after this cycle, and the first read of a replay goes with its
  -- start unless that cycle writes new flit N.
  a_flush := a_start | a_stop;
  a_queued := replay_queued();
  if a_send_replay then
    a_room := a_queued <= 2;
  else
    a_room := a_queued <= 1;
  end;
  a_start_read := a_start & !a_take;
  a_next_read := a_replay_active & !a_flush & a_read_seq != a_next & a_room;
  a_read := a_start_read | a_next_read;
  a_end := a_send_replay & a_read_seq = a_next & a_queued = 1;
  assert !(a_read & a_take) "replay buffer read and written in one cycle";

  if a_send_replay then
    assert a_flit.seq = a_replay_seq "replayed flit lost or repeated";
    a_replay_seq := seq_inc(a_replay_seq);
  end;

  ---------------------------------------------------------------- B, r4
  b_accept := false;
  b_error := false;
  rx := ab[LINK_DELAY];
  if rx.valid then
    if ab_bad then
      b_error := true;
    elsif rx.kind = DATA then
      if rx.seq = b_expected & room then
        b_accept := true;
      elsif rx.seq = b_expected then
        b_error := true;
      elsif dist(b_expected, rx.seq) <= WINDOW then
        -- Duplicate, dropped silently
      else
        -- The transmitter never skips a flit, so a gap follows an earlier drop
        assert b_nak_mode "gap with no flit dropped before it";
        b_error := true;
      end;
    end;
  end;

  ---------------------------------------------------------------- B, t3
  undefine b_tx;
  b_tx.valid := b_ready;
  if b_ready then
    b_tx.ok := true;
    b_tx.kind := b_nak_pending ? NAK : NUL;
    b_tx.seq := b_expected;
    b_tx.ack := b_expected % ACK_SIZE;
  end;

  ---------------------------------------------------------------- registers
  if b_accept then
    assert rx.data = b_delivered "flit delivered out of order or twice";
    b_delivered := (b_delivered + 1) % DATA_SIZE;
    b_expected := seq_inc(b_expected);
    b_progress := true;
  end;
  if b_accept then
    b_nak_mode := false;
    b_nak_pending := false;
  elsif b_error & !b_nak_mode then
    b_nak_mode := true;
    b_nak_pending := true;
  elsif b_ready & b_nak_pending then
    b_nak_pending := false;
  elsif nak_expire then
    b_nak_pending := true;
  end;

  -- Skid register, loaded from the RAM output before a read lands on it
  a_skid_load := a_read_live & a_out_valid & !(a_send_replay & !a_skid_valid);
  if a_skid_load then
    a_skid := a_ram_out;
  end;

  -- RAM access of the request register
  if a_req_en then
    if a_req_write then
      assert !a_out_valid "replay buffer written under a held flit";
      a_ram[a_req_seq % ACK_SIZE].seq := a_req_seq;
      a_ram[a_req_seq % ACK_SIZE].data := a_req_data;
    else
      a_ram_out := a_ram[a_req_seq % ACK_SIZE];
      assert a_ram_out.seq = a_req_seq "replay buffer entry overwritten";
    end;
  end;

  -- Next request
  a_req_en := a_take | a_read;
  a_req_write := a_take;
  undefine a_req_seq;
  undefine a_req_data;
  if a_take then
    a_req_seq := a_next;
    a_req_data := a_count;
  elsif a_start_read then
    a_req_seq := a_start_seq;
  elsif a_next_read then
    a_req_seq := a_read_seq;
  end;

  -- Flits in flight and waiting
  if a_flush then
    a_read_live := a_start_read;
    a_out_valid := false;
    a_skid_valid := false;
  else
    if a_read_live then
      a_out_valid := true;
      a_skid_valid := a_skid_load;
    elsif a_send_replay then
      a_out_valid := a_skid_valid;
      a_skid_valid := false;
    end;
    a_read_live := a_next_read;
  end;
  if !a_out_valid then
    undefine a_ram_out;
  end;
  if !a_skid_valid then
    undefine a_skid;
  end;

  if a_take then
    a_next := seq_inc(a_next);
    a_count := (a_count + 1) % DATA_SIZE;
  end;
  a_oldest := a_oldest_next;

  if a_start then
    a_replay_active := true;
    a_read_seq := a_start_read ? seq_inc(a_start_seq) : a_start_seq;
    a_replay_seq := a_start_seq;
  elsif a_stop | a_end then
    a_replay_active := false;
    undefine a_read_seq;
    undefine a_replay_seq;
  elsif a_next_read then
    a_read_seq := seq_inc(a_read_seq);
  end;

  for i := LINK_DELAY to 2 by -1 do
    ab[i] := ab[i-1];
    ba[i] := ba[i-1];
  end;
  if a_tx.valid then
    ab[1] := a_tx;
  else
    undefine ab[1];
    ab[1].valid := false;
  end;
  if b_tx.valid then
    ba[1] := b_tx;
  else
    undefine ba[1];
    ba[1].valid := false;
  end;
end;
end;

invariant "window limit"
  dist(a_next, a_oldest) <= WINDOW;

invariant "receiver inside the window"
  dist(b_expected, a_oldest) <= dist(a_next, a_oldest);

invariant "read in flight matches the request register"
  a_read_live = (a_req_en & !a_req_write);

invariant "skid register holds a flit only behind the RAM output"
  !a_skid_valid | (a_out_valid & !a_read_live);

invariant "replay flits only during a replay"
  !(a_out_valid | a_read_live) | a_replay_active;

invariant "replay never stuck with nothing to send"
  !a_replay_active | replay_queued() > 0 | a_read_seq != a_next;

invariant "replay flits in sequence behind the read pointer"
  !a_replay_active |
  (dist(a_read_seq, a_replay_seq) = replay_queued() &
   (!a_skid_valid | a_skid.seq = a_replay_seq) &
   (!a_out_valid | a_ram_out.seq = (a_skid_valid ? seq_inc(a_replay_seq) : a_replay_seq)) &
   (!a_read_live | seq_inc(a_req_seq) = a_read_seq));

liveness "delivery stays reachable"
  b_progress;
