Retry
=====

The retry unit numbers every DATA and DATA_CREDIT flit, keeps it in a 64-entry
replay buffer until the peer acknowledges it, and resends from a given sequence
number after a NAK, an ACK timeout or a recovery. On the receive side it
accepts only the next flit in sequence, hands its payload to the parser, and
asks for a replay when a flit is lost. The flit format, the ACK rules and the
timeout registers are specified in the interface specification. This page
covers how the unit is built and what the protocol models showed.

Pointers
--------

We keep four sequence numbers, all 8 bits wide and compared mod 256.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - pointer
     - meaning
   * - N
     - next sequence number to send as new data
   * - O
     - oldest unacknowledged flit; ``N - O`` is at most 63
   * - E
     - next sequence number our receiver expects, sent as ``rty_lan_rx_expected``
   * - R
     - next replay buffer entry to read while a replay runs

New data is taken only while ``N - O`` is below 63, so entry ``N mod 64`` is
never one that may still be replayed. ``lan_all_down`` clears every pointer,
timer and flag.

Transmit
--------

The unit works in t3. Whenever ``lan_all_active`` is high it drives
``rty_lan_valid_t3``, and in every cycle with ``lan_rty_ready_t3`` it sends one
flit, picked in this order:

.. list-table::
   :header-rows: 1
   :widths: 20 35 45

   * - flit
     - condition
     - header
   * - NAK
     - a NAK is pending, no ``lan_rty_peer_valid``
     - seq = E, type NAK
   * - replay
     - the RAM output holds a replay flit, no ``lan_rty_peer_valid``
     - seq and type as stored
   * - new DATA
     - ``fmt_rty_valid_t3``, fewer than 63 unacknowledged, no replay running,
       no ``lan_rty_peer_valid``
     - seq = N, DATA or DATA_CREDIT after ``fmt_rty_credit_t3``
   * - NULL
     - otherwise
     - seq = E, type NULL

In the cycle of ``lan_rty_peer_valid`` (the first ACTIVE cycle after CONFIG)
only a NULL is sent, never a held replay flit or a NAK. A flit held from a
replay read just before the link left ACTIVE is stale, and the peer E restarts
or ends that replay anyway. Our own E went to the peer in CONFIG and asks for
the same replay a NAK would, so a pending NAK is withdrawn in that cycle. A
block therefore always comes first after CONFIG. We count a block as sent when
lanes takes it, which holds because lanes finishes every flit it has taken
before it leaves ACTIVE for RECOVERY.

A NULL sent while no freed count has moved since the last block and no new
DATA flit has gone out since then changes none of our state, since it
repeats the last block and the interval count is already zero. We mark such
a NULL with ``rty_lan_idle_t3``, and lanes may drop it or let the next flit
take its place before it leaves. This keeps a slow link from queueing filler
in front of a record (see the lanes notes). The first NULL after a DATA flit
or after a freed count moves is never idle, and neither is the NULL sent with
``lan_rty_peer_valid``, so every block that matters reaches the wire.

Every flit gets ``ack = E mod 64`` after this multiplexer, and every NULL, NAK
and DATA_CREDIT flit gets ``vc_rty_freed`` in payload bytes 0 to 6 at the same
point, so a replayed flit always carries current values. With FEC on, payload
bytes 52 to 57 are forced to zero, and flit bytes past the payload are always
zero. Integrity adds CRC and FEC to ``rty_itg_flit_t3`` in the same cycle, so
the multiplexer is kept to a select on flopped state and the offer of new data,
with one more level for the credit block. The multiplexer picks new DATA when
the formatter offers a flit that could be taken, whether or not lanes takes it
in that cycle. Lanes looks at the flit and at ``rty_lan_idle_t3`` only in a
cycle with ``lan_rty_ready_t3``, where offer and take agree, and this keeps
``lan_all_active`` and ``lan_rty_ready_t3`` off the path to integrity.

``rty_fmt_credit_due`` is high when any channel's freed count has grown by a
quarter of its queue depth since the last block sent, or when
``credit_interval`` new DATA flits have been taken from the formatter since
the last block and some freed count differs from that block. Replayed flits
and DATA_CREDIT flits do not count toward the interval, so a link whose counts
stand still sends no blocks in DATA flits.

Replay buffer
-------------

The replay buffer is ``ura_ram_1p``, a single-port RAM of 64 stored flits (480
bits each) behind a wrapper, built from eight ``RM_IHPSG13_1P_64x64_c2_bm_bist``
macros side by side in the macro build. All of its inputs (enable, write enable, address and write data) come from a
request register in the unit, so no input port of the unit reaches a macro
pin. An access therefore reaches the RAM one cycle after it is decided, and its
read data comes one cycle after that. In the macro build the wrapper copies
every input on the falling clock edge for the macros' hold time, which leaves
this timing as it is.

A new DATA flit leaves for integrity in the cycle it is taken. Its
copy, the header and the payload as the formatter gave it, is loaded into the
request register in that cycle and written at index ``N mod 64`` in the next.
The flit itself sees no extra latency.

A replay reads entry R into the request register, and the flit appears at the
RAM output two cycles later. To keep one flit a cycle going out on a 16-lane
link, reads run ahead of the sends. Up to two replay flits wait: one at the RAM
output, which holds its data until the next access, and an older one in a skid
register. A read is issued while at most one flit would still be waiting after
the current cycle. If lanes stalls while a read is under way, the flit at the
RAM output moves to the skid register as the new one lands, and the skid
register goes out first. The first read of a replay is issued in the cycle the
replay starts, so the first replayed flit is ready two cycles later and a NULL
goes out if lanes asks for a flit in the cycle between. A NAK that arrives in
the cycle a new flit is taken delays the first read by one cycle, since the
write of that flit has the request register then.

The one port gives two rules, which the checker and the formal proof assert:

* **One access per cycle.** New data is taken only while no replay runs, and a
  replay read is issued only while one runs, so the request register never
  holds a write and a read together.
* **A read follows the write of its entry.** Writes and reads pass through the
  same register in the order they were decided. A read of entry X can only be
  decided after flit X was taken, because R never passes N, so the write of X
  reaches the RAM at least one cycle before the read. This holds for a NAK or
  an ACK timeout that replays the flit sent in the cycle before, whose write is
  still in the register when the replay starts.

The RAM output is replaced only by a replay read. A write is decided only
while no replay runs, when no flit waits at the output, and a start or stop
drops the flits that wait.

A replay always starts at a sequence number other than N, and N stays put while
it runs. A replay with no flit waiting and no read under way therefore always
has a flit left to read, and the send of the flit read at N - 1 is what ends
it. The replay state has no other way out, and the checker asserts the
invariant instead.

Receive
-------

In r4 the unit sorts every flit from integrity. A flit that is not
``itg_rty_ok_r4`` is dropped. For a good flit:

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - flit
     - action
   * - DATA or DATA_CREDIT, seq = E, ``prs_rty_room_r4``
     - accepted. ``rty_prs_valid_r4`` in the same cycle, E increments
   * - DATA or DATA_CREDIT, seq = E, no room
     - dropped, ``fifo_drop``
   * - DATA or DATA_CREDIT, seq in ``[E-63, E)``
     - duplicate, dropped silently, ``dup_drop``
   * - any other DATA or DATA_CREDIT
     - gap, dropped, ``seq_gap``
   * - NULL, NAK or DATA_CREDIT
     - credit block to ``rty_vc_credit_valid_r4``, whatever the sequence fate

A bad flit, a gap or a full FIFO sends the receiver into NAK mode with one NAK
pending. The NAK goes out at the next flit slot. While in NAK mode further
losses send nothing. When ``nak_timeout`` cycles pass after the NAK was sent,
another NAK is made pending. Accepting flit E ends NAK mode and withdraws a NAK
that has not gone out yet, because nothing is missing any more.

Acknowledgement and replay
--------------------------

Every good flit moves O to ``O + ((ack - O) mod 64)``. A NULL or NAK also
carries E in its sequence field, which we apply when it lies in ``(O, N]``. A
step that would pass N can only come from a broken peer, and we ignore it.

A replay starts from a sequence number in one of three ways, checked in this
order:

#. ``lan_rty_peer_valid`` during recovery, when ``lan_rty_peer_expected`` lies
   in ``[O, N]`` (``rty_lan_peer_ok``). O is set to the peer's E.
#. A good NAK whose E lies in ``[O, N]``.
#. No movement of O for ``ack_timeout`` cycles while flits are unacknowledged.
   The replay starts from O.

A start restarts a replay under way and drops the flits that wait and the read
under way.
A NAK or CONFIG naming N itself ends a running replay instead, since the flit
the peer asks for has not been sent yet. Flits that are acknowledged while a
replay runs are still resent, and the peer drops them as duplicates. This keeps
the read pointer free of the ACK path.

The ACK timer is cleared when O moves, when a replay starts and when nothing
is outstanding. It must be set longer than the ACK round trip, or a replay will
be restarted before its first ACK returns.

Both timers count only while the link is ACTIVE. Outside ACTIVE they are held
at zero and cannot expire, so they start afresh when the link comes back. A
recovery ends in the replay that the peer E starts, and a timer that had run
through a long retrain would only add a second replay of the same flits. For
example, with ``ACK_TIMEOUT`` at 120 and a recovery of several hundred cycles,
the transmitter replays exactly once, from the peer E, and counts no ACK
timeout. The timer does run while this side is still ACTIVE and its peer has
already left, which lasts up to one marker period, so ``ACK_TIMEOUT`` must
also be longer than that to keep the replay single.

Events
------

``rty_csr_evt`` is registered, one cycle after the flit that caused it.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - event
     - pulse
   * - ``flit_sent``
     - new DATA or DATA_CREDIT flit sent (replays are not counted)
   * - ``flit_rcvd``
     - flit accepted
   * - ``nak_sent``
     - NAK flit sent
   * - ``nak_rcvd``
     - good NAK received
   * - ``replay``
     - replay started, for any of the three reasons
   * - ``ack_timeout``
     - replay started by the ACK timer
   * - ``seq_gap``, ``dup_drop``, ``fifo_drop``
     - as in the receive table

Choices the specification leaves open
-------------------------------------

* ``ACK_TIMEOUT`` or ``NAK_TIMEOUT`` set to 0 turns that timer off.
* A NAK naming N ends a running replay.
* The ACK timer does not expire in a cycle where O moves.
* A pending NAK is withdrawn when flit E is accepted first, and in the first
  ACTIVE cycle after CONFIG.
* The ACK and NAK timers stand still outside ACTIVE.
* A NAK received in the cycle that sends new DATA flit N is checked against
  ``[O, N]`` before that flit. If it names an E below N, the replay runs from
  E up to and including N, since the peer is waiting for E and drops N as a
  gap. Resending N costs one flit slot, while leaving it out would cost a
  second NAK round trip, or an ACK timeout if no new data followed.

Protocol models
---------------

The ACK, NAK and replay rules were checked with two Murphi models in
``model/``, run by ``make model`` with rumur. ``rty_link.m`` models the
messages between two adapters, and ``rty_pipe.m`` models the retry pipeline one
clock at a time.

Both run at a reduced size: 3-bit sequence numbers, a window of 3
unacknowledged flits, an ACK field and replay buffer index of E mod 4, and data
labels mod 16. The rules depend on these sizes only through three relations,
which hold at both sizes:

* the window is one less than the ACK modulus (63 and 64, or 3 and 4), so the
  ACK step from O is exact;
* the replay buffer has as many entries as the ACK modulus, so entry
  ``N mod 64`` is never an unacknowledged one;
* twice the window fits in the sequence space (126 in 256, or 6 in 8), so
  duplicates ``[E-W, E)`` and flits still to come ``[E, E+W)`` never overlap.

The model sizes meet the last relation with less slack than the RTL, so they
are the harder case. A window of 3 is the smallest at which a NAK, an ACK
timeout and a replay can all be in flight together.

Message model
~~~~~~~~~~~~~

Side A sends DATA and side B returns NULL, NAK and its own DATA flits, which
matter to A only through their ACK field. Each direction is an in-order
channel of two flits. Any flit in flight can be corrupted (the receiver sees a
bad flit) or lost outright. Up to two link events are taken from a running
link: a recovery, in which both sides keep their state and resume through
CONFIG, or a reset of one side alone, which sets the fresh-start flag. Timers
are free to expire whenever their condition holds, which covers every timeout
value, and also covers the RTL, whose timers do not run outside ACTIVE. A flit that a side does not expect in its state (a flit during CONFIG,
CONFIG while active, an ACK step or explicit E outside ``[O, N]``, a peer E
outside the window in recovery without a fresh start) is an error. B checks
that it delivers the data labels in order, each once, and never one sent
before the last fresh start. A liveness property requires that a delivery is
always reachable.

Pipeline model
~~~~~~~~~~~~~~

One rule is one clock. Its parameters are the inputs of that cycle: lane
ready on both sides, a formatter flit, parser room, a corrupted flit on either
link, and either timer expiring. The model holds the transmit multiplexer with
its priorities, the receive accept with NAK mode, and the ACK and NAK updates
of O and the replay pointer, with two link registers between t3 and the far
r4. The replay buffer sits behind its request register as in the RTL. A write
or read reaches the RAM one cycle after it is decided, and read data appears
at the RAM output one cycle after that. Replay flits wait at the RAM output
and in the skid register, and a new read is issued only while at most one
flit would be left waiting. The first read of a replay is decided in the
cycle of its start, unless that cycle takes new flit N.

The ACK and NAK timers may expire in any cycle their condition allows, as in
the message model, which includes cycles where the RTL's timers would not.

The model checks delivery order and exactly-once, and that a gap only follows
an earlier drop (so the transmitter never skips a flit). For the replay
buffer it checks that a read and a write are never decided in one cycle, that
every read returns the entry it names, and that no write reaches the RAM
while its output holds an unsent flit, so the design does not depend on what
the macro's output does during a write. Every replayed flit must carry the
number after the previous one of its replay, starting from the replay's
start, so a stall or a restart that lost or repeated a flit fails at once.
Invariants tie the flits waiting and in flight to the read pointer (they are
the ones just below it, the oldest in the skid register) and state that a
running replay always has a flit in flight or one still to read. The same
liveness property is checked.

As a check of the model, altered copies were run. With the skid register
loaded also when the flit at the RAM output leaves in the same cycle, the
invariant on the replay flits' order failed after 1,718 states. With a read
issued while two flits already wait, the skid register invariant failed after
5,414 states. An added invariant that the skid register stays empty failed
after 1,716 states, and an added assertion that no replay starts in a cycle
that takes new flit N failed after 25, so both cases are reached.

Results
~~~~~~~

The figures come from one run of ``make model RUMUR="rumur --threads 2"``
with rumur 2025.02.02, on a shared and loaded 8-core machine, so the times
are longer than the models need alone.

.. list-table::
   :header-rows: 1

   * - model
     - states
     - rules fired
     - time
     - result
   * - ``rty_link``
     - 5,302,370
     - 56,470,092
     - 178 s
     - no error
   * - ``rty_pipe``
     - 287,778
     - 31,947,808
     - 414 s
     - no error

The models leave out the credit block (its counts are absolute, so loss and
repetition do no harm), data in the B to A direction beyond the ACK field, NAK
flits from A's own receiver (so A's NAK-over-replay priority is covered only
by the unit testbench), corruption of CONFIG, which training and lanes
protect, and more than two link events per run. The pipeline model has no
recovery and no link DOWN, which clears the request register and the waiting
flits, and its link is two registers deep where the real round trip is longer.

Findings
~~~~~~~~

Variants of the models, each with one rule removed, give the counterexamples
below. Each is written as a test case.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - rule removed
     - stimulus
     - expected
   * - fresh-start flag in CONFIG
     - A sends DATA 0, which is lost in a recovery. A starts replaying 0. B is
       reset alone, so its E is 0 again, inside A's window ``[0, 1]``.
     - A sees B's fresh-start flag and takes the DOWN actions. B never
       delivers the payload of the old flit 0, and the first flit after link-up
       is new data with sequence number 0.
   * - fresh-start flag in CONFIG
     - A sends DATA 0, B accepts it (E = 1). A is reset alone and comes back
       with N = 0.
     - B takes the DOWN actions. Without them B would drop A's new flit 0 as a
       duplicate and A would retire it on B's ACK of 1, losing it.
   * - ACK timeout
     - A sends one DATA flit, which is lost, and then only NULL flits.
     - B sees no gap and sends no NAK. After ``ACK_TIMEOUT`` cycles A replays
       from O and B delivers the flit once.
   * - replay read waits for the held flit
     - A NAK starts a replay on a 4-lane link (lanes take a flit every fourth
       cycle).
     - Replayed flits go out with consecutive sequence numbers and none is
       skipped.
   * - new data waits for the replay
     - The formatter offers a flit in every cycle while a replay runs.
     - No new flit is taken until the replay ends, and the replay buffer is
       never read and written in one cycle.
   * - duplicate range ``[E-63, E)``
     - Every flit from B to A is lost while A sends a full window. A replays
       all 63 flits after ``ACK_TIMEOUT``.
     - B drops all 63 as duplicates and sends no NAK.

The NAK timer is not needed for progress. With it removed the message model
still passes, because the ACK timeout recovers every lost NAK. It only shortens
the recovery. With the ACK timer removed as well, or with the ACK timer alone
removed, the liveness property fails.

Verification
------------

The unit testbench ``dv/unit/rty`` connects two retry units through a delay
line of 6 cycles each way, with formatter, parser and credit models on both
sides and a reference model of the rules on this page. It checks every flit
header, payload and credit block at send time, every accept, drop and credit
output, every event, and end-to-end delivery of every flit exactly once after
each phase. The phases are one-way traffic past sequence wrap with only NULL
flits coming back, a full window with the peer parser out of room, two-way
traffic on slow lanes with FEC off, injected duplicates, lost and corrupted
flits at every lane width, a lost flit recovered by the ACK timeout, a full
window of duplicates, short timeouts against running replays, and recoveries
in mid-traffic, recoveries that begin with a replay flit held on slow lanes and
end while the peer E equals N with a credit block lost in flight and no ACK
timeout during the recovery, and a NAK that arrives in the cycle a new DATA
flit is sent. The model also gives the idle flag of every flit sent. The delay line stands for everything after the unit,
and a recovery empties it (harsher than the lanes unit, which finishes the
flits it has taken). For every flit that leaves it the testbench
checks that the block and the count of new DATA flits the sender used are the
ones the wire has seen. ``dv/sva/ura_rty_checker.sv`` holds the window,
pointer, accept, handshake, replay state, first-block and idle NULL
assertions, and the unit-level part of the formal retry proof: every DATA
flit sent lies in the window, a replay starts at a NAK's E or at O and counts
up from there, and only flit E is accepted. It also asserts that both timers
are zero and the ACK timer cannot expire in the cycle after any cycle outside
ACTIVE. For the replay buffer it asserts the two rules of the single port, with
a shadow of the sequence number last written at each entry to show that every
read finds the flit it asked for, that the RAM output is never replaced under a
waiting flit, and that no more than two replay flits wait or are read at once.
A cover point records a replay that starts from the flit sent in the cycle
before, while its write is still in the request register. The formal retry
proof asserts the same two rules as immediate assertions, along with the
contents of the request register, the skid register and the RAM output. The
formal proofs are described in the verification notes.

At the top level, ``recovery_one_replay`` has side B ask for a recovery
while side A streams read data to it at 0.512 Gb/s per lane, with
``MARKER_INTERVAL`` at 8, so that A follows within a few tens of cycles, and
``ACK_TIMEOUT`` at 100 cycles, less than half the recovery (about 315 cycles). It checks that ``REPLAYS`` of side A grows by
exactly one, that the flit checker sees exactly one replay on the A to B
lanes, and that neither side counts an ACK timeout.
