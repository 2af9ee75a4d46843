Scheduler and credit manager
============================

The scheduler and credit manager (``ura_vc``) sits between the protocol ports
and the formatter on the transmit side, and between the parser and the ports
on the receive side. On transmit it collects records from the seven channels,
hands at most one a cycle to the formatter and sends a record only when the
peer has room for it. On receive it keeps the records rebuilt by the parser in
one queue per channel until the port takes them, and counts the records taken
so that the retry unit can return them to the peer as credit.

Channels and queues
-------------------

The seven channels map onto four VCs. Each channel has its own receive queue
and its own credit, so a VC is only a unit of arbitration.

========  ==========  ===========  ===========  ==============
VC        channel     record bits  queue depth  queue storage
========  ==========  ===========  ===========  ==============
request   AR          101          16           flops
request   AW          101          16           flops
request   W           145          64           SRAM
response  R           139          64           SRAM
response  B           10           16           flops
stream    STRM        470          64           SRAM
message   MSG         64           16           flops
========  ==========  ===========  ===========  ==============

A queue goes into the two-port RAM wrapper when its depth times its record
width is over 4,096 bits, because the flow refuses larger inferred memories.
The depths are the ``URA_DEPTH_*`` defaults and are reported to the lanes unit
on ``vc_lan_own_depth`` for the CONFIG exchange.

Transmit ingress
----------------

Behind each port input register we keep a two-entry flop FIFO. When the FIFO
is empty the port register feeds the scheduler directly, so a lone record is
offered to the formatter in t1, the same cycle it appears at the port
register. If it is not dispatched in that cycle it is written into the FIFO and
offered again from there, behind any older record.

``vc_prt_<c>_ready_t1`` is high whenever the FIFO has a free entry. It does not
depend on the grant, which keeps the port's ready path short. A channel pushes
back on its port only after its FIFO has filled, and a channel that wins in the
cycle its record arrives never does.

Dispatch and arbitration
------------------------

``vc_fmt_valid_t1`` is asserted whenever at least one channel has a record and
a credit. The record is sent as a ``ura_rec_image_t`` holding the record struct
zero-extended, with ``vc_fmt_chan_t1`` naming the channel. An offer that the
formatter does not take is held, with the same channel and record, until
``fmt_vc_ready_t1`` is seen. Only ``lan_all_down`` and the cycle of
``lan_vc_peer_valid`` withdraw an offer.

The pick works as follows:

* The VC that won the last grant wins again while it has an eligible channel
  and has taken fewer consecutive grants than its weight
  (``csr_all_cfg.vc_weight``, where a weight of 0 counts as 1).
* Otherwise the next VC after it in the order request, response, stream,
  message that has an eligible channel wins and starts a new run. When no
  other VC is eligible this can be the same VC again.
* Inside the winning VC the channels take turns in channel order, starting
  after the channel that won last time in that VC.

With weights 3, 1, 2 and 1 and all channels busy, the grants run AR, AW, W,
R, STRM, STRM, MSG, AR, AW, W, B, STRM, STRM, MSG and so on. A channel without
credit is not eligible, so a request VC that has run out of credit never holds
back responses. While it has credit it can delay a response by a few rounds of
the weights at most, because a run ends after its weight.

The grant path is short because everything it needs is registered: the FIFO
occupancy, a credit-nonzero flag per channel and the arbitration state (the
last VC, a flag saying whether it may take another grant, and the last channel
in each VC). That flag is worked out when a grant is taken, so a weight written
in the middle of a run applies from the next grant. The grant is one-hot and
drives an AND-OR multiplexer for the record image.

Credit
------

For each channel we keep four 8-bit registers: the peer's queue depth ``D``,
the number of records sent ``S``, the latest freed count from the peer ``F``
and the credit ``C``. They satisfy ::

   C = D - ((S - F) mod 256)

in each cycle. ``C`` is kept as its own register, together with a flag for
``C != 0``, so dispatch reads one flop and never waits for the subtraction.
A dispatch decrements ``C`` and increments ``S``. Counting modulo 256 is safe
because at most ``D`` records, and so at most 255, are ever in flight.

A credit block (``rty_vc_credit_valid_r4``) carries the peer's absolute freed
count ``V`` for each channel. We work out the advance ``A = (V - F) mod 256``
and the records in flight ``(S - F) mod 256``:

* An advance of 0 is a repeated value and changes nothing.
* An advance up to the records in flight is taken, so ``F`` becomes ``V`` and
  ``C`` grows by ``A``.
* A larger advance would free records that were never sent. It is refused and
  ``vc_csr_evt.credit_overflow`` pulses for one cycle.

The check is made in r4 and the result applied in r5, which keeps the
subtract, compare and add in different cycles. A block that arrives while the
previous one is still waiting to be applied is measured against that pending
value, so back-to-back blocks are handled correctly.

As an example, take the AR channel with ``D = 16``. After 300 AR records
``S`` is 44 (300 mod 256). The last block said 290, so ``F`` is 34, there are
10 records in flight and ``C`` is 6. A block with ``V = 40`` advances by 6,
which is within the 10 in flight, so ``F`` becomes 40 and ``C`` becomes 12.
Repeating ``V = 40`` does nothing. A block with ``V = 50`` would advance by 10
with only 4 in flight and raises ``credit_overflow`` instead.

``lan_vc_peer_valid`` (the CONFIG of a fresh start) loads ``D`` and ``C`` from
``lan_vc_peer_depth`` and zeroes ``S`` and ``F``. Nothing is dispatched in that
cycle. ``lan_all_down`` zeroes all four registers, so nothing is dispatched
until the next CONFIG.

Receive queues
--------------

The parser writes one record a cycle (``prs_vc_valid_r6``, ``prs_vc_chan_r6``,
``prs_vc_rec_r6``), and the queue takes the record struct from the low bits of
the image. The port reads with ``vc_prt_<c>_valid_r6``, ``vc_prt_<c>_rec_r6``
and ``prt_vc_<c>_ready_r6``. When a queue is empty the parser's record is
offered to the port in the same cycle r6 it is written, and the port registers
it at the end of r6. If the port takes it, nothing is stored.

The flop queues are the common FIFO with this bypass in front. The SRAM queues
are described below.

Each record taken by a port increments that channel's 8-bit freed count, which
the retry unit reads on ``vc_rty_freed`` and writes into outgoing credit
blocks. A write to a full queue is dropped and ``vc_csr_evt.queue_overflow``
pulses for one cycle. That can only happen when the peer sends without credit.

SRAM queues
~~~~~~~~~~~

In an SRAM queue every macro input (write enable, address and data, read
enable and address) comes from a flop of the queue, so the macro's hold time
never falls on a path from the parser or the port. In the macro build the RAM
wrapper copies each of these inputs on the falling clock edge, for the
macros' hold time, and the macro still samples them at the next rising edge.
A record bound for the RAM is loaded into a write register and reaches the
macro in the next cycle. A read is loaded into a read register one cycle before the macro
samples it, and its data appears on the macro output two cycles after it was
requested.

In front of the RAM we keep a ring of two holding slots. Slots are reserved in
record order, either by a read when it is requested or by a parser record that
is written straight into a slot. A record reaches the port from the head slot,
or straight from the macro output when the head slot is waiting for that
read, or from the parser when the whole queue is empty. The RAM part of a
queue counts every record that has been loaded into the write register and not
yet requested for reading.

* A parser record that is not taken by the bypass goes into a free holding
  slot when the RAM part is empty, even while reads are still in flight,
  because its slot lies behind theirs.
* Otherwise it goes to the write register and into the RAM.
* A read is requested whenever the RAM part holds a record and a slot is free
  after this cycle's pop.

The RAM part is used only while both slots are reserved, and a read refills a
slot in the cycle it is freed. The head slot is therefore always filled or
receiving its read data. The port sees the same behaviour as from a flop
queue. ``vc_prt_<c>_valid_r6`` is high whenever the queue holds a record,
records leave in order and once each, and with a port that is always ready one
record leaves each cycle. A queue is ready for a parser record whenever it
holds fewer than its depth, whatever the port does in that cycle.

As an example, the port is not ready in cycles 0 to 2 while the parser writes
A, B, C and D in cycles 0 to 3:

=====  ======  ==========  ==============  =============  ============
cycle  parser  port takes  write register  read register  macro output
=====  ======  ==========  ==============  =============  ============
0      A
1      B
2      C
3      D       A           C
4              B           D               C
5              C                           D              C
6              D                                          D
=====  ======  ==========  ==============  =============  ============

A and B fill the two slots, so C and D go through the RAM. The pop of A in
cycle 3 frees a slot and C is requested in the same cycle, while it is still in
the write register.

Two hazards need care. The first is a read of a record whose write has not
yet reached the macro. The record in the write register may be requested in
the cycle it sits there, because the macro samples that read one cycle later,
after the write. No forwarding path is needed. The second is a read and a
write of one address in the same cycle. The datasheet of
``RM_IHPSG13_2P_64x32_c2`` states that its two ports have no conflict
handling, so we never rely on what such a read returns. A read is requested
only for a record already in the RAM part, and the record loaded into the
write register in the same cycle lies behind it by at least one and at most
``DEPTH - 1`` entries, because a queue takes a record only while it holds
fewer than ``DEPTH``. The two addresses the macro sees in the next cycle
therefore always differ.

Link down
---------

While ``lan_all_down`` is high we empty the ingress FIFOs and the receive
queues, zero the credit registers and freed counts, and reset the arbitration
state. Dispatch and receive valids are low and parser writes are ignored. On
the transmit side ``vc_prt_<c>_ready_t1`` stays high and the records offered
are dropped, so a port never waits on a link that has gone down. The ports
decide how those transfers are completed.

Events
------

===================  ===================================================
event                cause
===================  ===================================================
``credit_overflow``  a credit block advances a freed count past the sent
                     count
``queue_overflow``   the parser writes a record into a full receive queue
===================  ===================================================

Both are registered, so they pulse in the cycle after the cause. Both are
protocol errors at the link level.

Verification
------------

The bound checker (``ura_vc_checker``) holds these properties in concurrent
SVA:

===============================  ============================================
property                         rule
===============================  ============================================
credit conservation              ``C + (S - F) = D`` modulo 256 on each channel
dispatch credit                  no dispatch on a channel with ``C = 0``
dispatch handshake               offer held until taken, except at link down
                                 or CONFIG
port handshakes                  transmit inputs and receive outputs stable
                                 while valid and not ready
queue overflow                   no write into a full receive queue
per-channel order                dispatched and delivered records match
                                 shadow queues of what was accepted
response service                 while a response channel is eligible, at most
                                 the request weight in request grants and the
                                 request, stream and message weights together
                                 in other grants before a response grant
===============================  ============================================

Each SRAM queue has a bound checker of its own (``ura_vc_ram_queue_checker``):

===============================  ============================================
property                         rule
===============================  ============================================
macro collision                  never a read and a write of one address in
                                 one cycle
macro read                       only of an entry written and not yet read
macro write                      never over an entry not yet read
occupancy                        count equals the RAM part plus the slots in
                                 use, and never exceeds the depth
holding slots                    the slots waiting for data are exactly the
                                 reads in flight, in order
RAM behind the slots             the RAM part holds records only while both
                                 slots are in use
head ready                       the port sees a record whenever the queue
                                 holds one
===============================  ============================================

The credit-loop proof (``dv/formal/vc_credit``, task ``credit``) proves the
macro collision and head ready rules by induction for the three SRAM queues of
the receiving unit, together with the slot invariants they rest on. Its
``service`` task proves the response service bound by k-induction at depth 4.
Both tasks pass when run alone with ``python3 dv/formal/run.py vc_credit``.

The unit testbench drives random records on all seven channels with random
port and formatter backpressure. A peer model with the same depths frees
records at random and returns credit blocks after a random delay. An
arbitration model written from the rules above predicts the channel of each
offer, and a second model predicts each receive output, including the bypass
in the cycle of the write and the freed counts. The runs include saturation
with fixed weights, responses flowing while the request VC saturates with and
without credit, small peer depths of 1 to 4, a peer depth of 255 used up
completely, back-to-back credit blocks, refused credit blocks, writes into
full queues, link down in mid-traffic and a reset in mid-traffic. A seed
simulates in under a second.

==================================  =========================================
run                                 result
==================================  =========================================
``make unit UNIT=vc``, seeds 1-20   pass, about 1.7 million checks per seed
saturation, weights 3, 1, 2, 1      429, 143, 286, 142 grants in 1,000 cycles
saturation, weights 1, 4, 1, 15     47, 188, 47, 718 grants in 1,000 cycles
response wait, request weight 15    at most 63 cycles from port to dispatch
==================================  =========================================

Synthesis of the unit alone (``make -C syn synth TOP=ura_vc``) gives
86,252 cells, 9,325 flops and 25 ``RM_IHPSG13_2P_64x32_c2`` macros (five each
for W and R, fifteen for STRM). After high-fanout buffering the worst setup
slack at the slow corner is 2.754 ns, on the input path from ``lan_all_down``
through the dispatch decision to ``vc_fmt_chan_t1``, and 6.788 ns between
registers inside the unit. In the netlist every address, data and enable pin
of the 25 macros is driven by a flop of its queue (``ram_write_*_q`` and
``ram_read_*_q``), and the padding data bits and unused port pins are tied.
Before any hold repair and with an ideal clock, the worst hold slack at the
fast corner is -0.241 ns, on the path from a write data flop to ``A_DIN``
with no logic between. The macro asks for about 0.35 ns, more than a flop's
clock-to-output delay, so these paths need hold buffers in layout. They carry
no other logic and have almost the whole cycle of setup margin, so the buffers
cost no setup slack.
