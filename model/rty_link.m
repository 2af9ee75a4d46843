-- Retry protocol between two adapters: DATA one way, NULL and NAK back

const
  SEQ_SIZE: 8;       -- 8-bit sequence numbers, scaled to 3 bits
  ACK_SIZE: 4;       -- ACK field E mod 64, scaled to E mod 4
  WINDOW: 3;         -- at most 63 unacknowledged, scaled to 3
  DATA_SIZE: 16;
  CHAN_CAP: 2;
  FRESH_FLAG: 1;     -- 0 drops the fresh-start flag from CONFIG
  LINK_EVENTS: 2;    -- recoveries and resets per run

type
  seq_t: 0..SEQ_SIZE-1;
  dist_t: 0..SEQ_SIZE-1;
  ack_t: 0..ACK_SIZE-1;
  data_t: 0..DATA_SIZE-1;
  epoch_t: 0..1;
  kind_t: enum { DATA, REVERSE, NUL, NAK, CONFIG, BAD };
  link_t: enum { ACTIVE, RECOVERY };

  msg_t: record
    kind: kind_t;
    seq: seq_t;
    ack: ack_t;
    data: data_t;
    epoch: epoch_t;
    fresh: boolean;
  end;

  chan_t: record
    items: array [0..CHAN_CAP-1] of msg_t;
    count: 0..CHAN_CAP;
  end;

  entry_t: record
    data: data_t;
    epoch: epoch_t;
  end;

var
  epoch: epoch_t;
  link_events: 0..LINK_EVENTS;
  ab: chan_t;
  ba: chan_t;

  -- Transmitter A
  a_link: link_t;
  a_fresh: boolean;
  a_next: seq_t;
  a_oldest: seq_t;
  a_replay: seq_t;
  a_replaying: boolean;
  a_count: data_t;
  a_buf: array [0..ACK_SIZE-1] of entry_t;

  -- Receiver B
  b_link: link_t;
  b_fresh: boolean;
  b_expected: seq_t;
  b_delivered: data_t;  -- data labels count from each fresh start
  b_nak_mode: boolean;
  b_nak_pending: boolean;
  b_progress: boolean;

function dist(a: seq_t; b: seq_t): dist_t;
begin
  return (a + SEQ_SIZE - b) % SEQ_SIZE;
end;

function seq_inc(a: seq_t): seq_t;
begin
  return (a + 1) % SEQ_SIZE;
end;

procedure push(var c: chan_t; m: msg_t);
begin
  assert c.count < CHAN_CAP "channel overflow";
  c.items[c.count] := m;
  c.count := c.count + 1;
end;

procedure pop(var c: chan_t);
begin
  for i: 0..CHAN_CAP-2 do
    c.items[i] := c.items[i+1];
  end;
  undefine c.items[CHAN_CAP-1];
  c.count := c.count - 1;
end;

procedure flush(var c: chan_t);
begin
  undefine c.items;
  c.count := 0;
end;

procedure a_clear();
begin
  a_next := 0;
  a_oldest := 0;
  undefine a_replay;
  a_replaying := false;
  a_count := 0;
  undefine a_buf;
end;

procedure b_clear();
begin
  b_expected := 0;
  b_delivered := 0;
  b_nak_mode := false;
  b_nak_pending := false;
end;

procedure b_error();
begin
  if !b_nak_mode then
    b_nak_mode := true;
    b_nak_pending := true;
  end;
end;

-- Both sides send CONFIG after training words flushed the channels
procedure start_config();
var m: msg_t;
begin
  flush(ab);
  flush(ba);
  link_events := link_events + 1;
  a_link := RECOVERY;
  b_link := RECOVERY;
  b_nak_mode := false;
  b_nak_pending := false;
  undefine m;
  m.kind := CONFIG;
  m.seq := 0;
  m.fresh := a_fresh;
  push(ab, m);
  undefine m;
  m.kind := CONFIG;
  m.seq := b_expected;
  m.fresh := b_fresh;
  push(ba, m);
end;

-- ACK field and explicit E from a good NULL or NAK
procedure a_acknowledge(m: msg_t);
var step: dist_t;
begin
  step := (m.ack + ACK_SIZE - (a_oldest % ACK_SIZE)) % ACK_SIZE;
  assert step <= dist(a_next, a_oldest) "ACK beyond N";
  a_oldest := (a_oldest + step) % SEQ_SIZE;
  if m.kind = NUL | m.kind = NAK then
    assert dist(m.seq, a_oldest) <= dist(a_next, a_oldest) "explicit E outside [O, N]";
    a_oldest := m.seq;
  end;
end;

startstate "fresh link"
  epoch := 0;
  link_events := 0;
  a_fresh := false;
  b_fresh := false;
  a_clear();
  b_clear();
  b_progress := false;
  flush(ab);
  flush(ba);
  a_link := ACTIVE;
  b_link := ACTIVE;
end;

-- A: new DATA, only outside replay and with room in the window
rule "A sends new DATA"
  a_link = ACTIVE & !a_replaying & dist(a_next, a_oldest) < WINDOW & ab.count < CHAN_CAP
==>
var m: msg_t;
begin
  undefine m;
  m.kind := DATA;
  m.seq := a_next;
  m.data := a_count;
  m.epoch := epoch;
  a_buf[a_next % ACK_SIZE].data := a_count;
  a_buf[a_next % ACK_SIZE].epoch := epoch;
  push(ab, m);
  a_next := seq_inc(a_next);
  a_count := (a_count + 1) % DATA_SIZE;
  b_progress := false;
end;

rule "A replays DATA"
  a_link = ACTIVE & a_replaying & ab.count < CHAN_CAP
==>
var m: msg_t;
begin
  undefine m;
  m.kind := DATA;
  m.seq := a_replay;
  m.data := a_buf[a_replay % ACK_SIZE].data;
  m.epoch := a_buf[a_replay % ACK_SIZE].epoch;
  push(ab, m);
  a_replay := seq_inc(a_replay);
  if a_replay = a_next then
    a_replaying := false;
    undefine a_replay;
  end;
  b_progress := false;
end;

-- No ACK progress for the timeout: replay from O
rule "A ACK timeout"
  a_link = ACTIVE & a_oldest != a_next
==>
begin
  a_replay := a_oldest;
  a_replaying := true;
  b_progress := false;
end;

rule "A receives"
  ba.count > 0 & ba.items[0].kind != CONFIG
==>
var m: msg_t;
begin
  m := ba.items[0];
  pop(ba);
  assert a_link = ACTIVE "flit during CONFIG";
  switch m.kind
  case REVERSE, NUL:
    a_acknowledge(m);
  case NAK:
    a_acknowledge(m);
    -- Rewind to E, restarting a replay under way
    if a_oldest != a_next then
      a_replay := a_oldest;
      a_replaying := true;
    else
      undefine a_replay;
      a_replaying := false;
    end;
  case BAD:
  else
    error "unexpected flit at A";
  end;
  b_progress := false;
end;

rule "A receives CONFIG"
  ba.count > 0 & ba.items[0].kind = CONFIG
==>
var m: msg_t;
begin
  m := ba.items[0];
  pop(ba);
  assert a_link = RECOVERY "CONFIG while active";
  if a_fresh then
    -- Already cleared
  elsif m.fresh & FRESH_FLAG = 1 then
    a_clear();
  else
    assert dist(m.seq, a_oldest) <= dist(a_next, a_oldest) "peer E outside window in recovery";
    a_oldest := m.seq;
    if a_oldest != a_next then
      a_replay := a_oldest;
      a_replaying := true;
    else
      undefine a_replay;
      a_replaying := false;
    end;
  end;
  a_link := ACTIVE;
  a_fresh := false;
  b_progress := false;
end;

-- B: its own DATA carries only the ACK field for A
rule "B sends DATA"
  b_link = ACTIVE & ba.count < CHAN_CAP & !b_nak_pending
==>
var m: msg_t;
begin
  undefine m;
  m.kind := REVERSE;
  m.ack := b_expected % ACK_SIZE;
  push(ba, m);
  b_progress := false;
end;

-- B: NULL with E any time, NAK when due
rule "B sends NULL"
  b_link = ACTIVE & ba.count < CHAN_CAP & !b_nak_pending
==>
var m: msg_t;
begin
  undefine m;
  m.kind := NUL;
  m.seq := b_expected;
  m.ack := b_expected % ACK_SIZE;
  push(ba, m);
  b_progress := false;
end;

rule "B sends NAK"
  b_link = ACTIVE & ba.count < CHAN_CAP & b_nak_pending
==>
var m: msg_t;
begin
  undefine m;
  m.kind := NAK;
  m.seq := b_expected;
  m.ack := b_expected % ACK_SIZE;
  push(ba, m);
  b_nak_pending := false;
  b_progress := false;
end;

rule "B NAK timeout"
  b_link = ACTIVE & b_nak_mode & !b_nak_pending
==>
begin
  b_nak_pending := true;
  b_progress := false;
end;

ruleset room: boolean do
rule "B receives"
  ab.count > 0 & ab.items[0].kind != CONFIG
==>
var m: msg_t;
begin
  m := ab.items[0];
  pop(ab);
  assert b_link = ACTIVE "flit during CONFIG";
  b_progress := false;
  switch m.kind
  case DATA:
    if m.seq = b_expected & room then
      assert m.epoch = epoch "stale flit delivered after a fresh start";
      assert m.data = b_delivered "flit delivered out of order or twice";
      b_delivered := (b_delivered + 1) % DATA_SIZE;
      b_expected := seq_inc(b_expected);
      b_nak_mode := false;
      b_nak_pending := false;
      b_progress := true;
    elsif m.seq = b_expected then
      b_error();
    elsif dist(b_expected, m.seq) <= WINDOW then
      -- Duplicate, dropped silently
    else
      b_error();
    end;
  case BAD:
    b_error();
  else
    error "unexpected flit at B";
  end;
end;
end;

rule "B receives CONFIG"
  ab.count > 0 & ab.items[0].kind = CONFIG
==>
var m: msg_t;
begin
  m := ab.items[0];
  pop(ab);
  assert b_link = RECOVERY "CONFIG while active";
  if m.fresh & !b_fresh & FRESH_FLAG = 1 then
    b_clear();
  end;
  b_link := ACTIVE;
  b_fresh := false;
  b_progress := false;
end;

-- Faults: corruption anywhere in flight, loss of the oldest flit
ruleset i: 0..CHAN_CAP-1 do
rule "corrupt A to B"
  i < ab.count & ab.items[i].kind != CONFIG & ab.items[i].kind != BAD
==>
begin
  undefine ab.items[i];
  ab.items[i].kind := BAD;
end;

rule "corrupt B to A"
  i < ba.count & ba.items[i].kind != CONFIG & ba.items[i].kind != BAD
==>
begin
  undefine ba.items[i];
  ba.items[i].kind := BAD;
end;
end;

rule "lose A to B"
  ab.count > 0 & ab.items[0].kind != CONFIG
==>
begin
  pop(ab);
end;

rule "lose B to A"
  ba.count > 0 & ba.items[0].kind != CONFIG
==>
begin
  pop(ba);
end;

-- Link events, taken from a running link
rule "recovery"
  a_link = ACTIVE & b_link = ACTIVE & link_events < LINK_EVENTS
==>
begin
  start_config();
end;

rule "reset A alone"
  a_link = ACTIVE & b_link = ACTIVE & link_events < LINK_EVENTS
==>
begin
  a_clear();
  a_fresh := true;
  epoch := (epoch + 1) % 2;
  b_delivered := 0;
  start_config();
end;

rule "reset B alone"
  a_link = ACTIVE & b_link = ACTIVE & link_events < LINK_EVENTS
==>
begin
  b_clear();
  b_fresh := true;
  epoch := (epoch + 1) % 2;
  a_count := 0;
  start_config();
end;

invariant "window limit"
  dist(a_next, a_oldest) <= WINDOW;

invariant "receiver never ahead of transmitter"
  a_link = RECOVERY | b_link = RECOVERY | a_fresh | b_fresh |
  dist(b_expected, a_oldest) <= dist(a_next, a_oldest);

liveness "delivery stays reachable"
  b_progress;
