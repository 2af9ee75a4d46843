Uranophane-D2D interface specification
======================================

Uranophane-D2D is a symmetric die-to-die link adapter. Two copies face each
other across 16 data lanes and 2 spare lanes in each direction, and carry AXI4,
AXI4-Stream and message traffic in 64-byte flits. This document specifies what
is seen at the ports, on the lanes and in the registers. It is written so that
the block can be verified from it alone.

Everything runs on one clock, the adapter clock (64 MHz, 15.625 ns), and every
port is synchronous to its rising edge (see `Port timing`_). Byte and
bit numbering is little-endian throughout: byte ``i`` of a vector is bits
``[8i+7:8i]``, and bit ``b`` of a byte string is bit ``b mod 8`` of byte
``b div 8``.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 25 10 15 50

   * - signal
     - dir
     - width
     - meaning
   * - ``clk``
     - in
     - 1
     - adapter clock
   * - ``rst_n``
     - in
     - 1
     - active-low asynchronous reset, released synchronously to ``clk`` by the integrator
   * - ``apb_paddr``, ``apb_psel``, ``apb_penable``, ``apb_pwrite``, ``apb_pwdata``, ``apb_pstrb``, ``apb_pprot``
     - in
     - 12, 1, 1, 1, 32, 4, 3
     - APB4 requester side of the register port. ``apb_pprot`` is ignored, and a write changes only the bytes whose ``apb_pstrb`` bit is set
   * - ``apb_pready``, ``apb_prdata``, ``apb_pslverr``
     - out
     - 1, 32, 1
     - APB4 completer response, zero wait states
   * - ``s_axi_*``
     - 
     - 
     - AXI4 subordinate: AW, W, B, AR and R channels with 64-bit address, 128-bit data, 8-bit IDs, ``len``, ``size``, ``burst``, ``lock``, ``cache``, ``prot``, ``qos``, ``region``; no user signals
   * - ``m_axi_*``
     - 
     - 
     - AXI4 manager with the same signals and widths
   * - ``s_axis_tvalid``, ``s_axis_tdata``, ``s_axis_tkeep``, ``s_axis_tlast``, ``s_axis_tuser``, ``s_axis_tready``
     - in / out
     - 1, 512, 64, 1, 64, 1
     - AXI4-Stream input; ``tuser`` is the 64-bit packet timestamp, sampled on the first beat of a packet
   * - ``m_axis_*``
     - out / in
     - as above
     - AXI4-Stream output
   * - ``msg_in_valid``, ``msg_in_data``, ``msg_in_ready``
     - in / out
     - 1, 64, 1
     - message input
   * - ``msg_out_valid``, ``msg_out_data``, ``msg_out_ready``
     - out / in
     - 1, 64, 1
     - message output
   * - ``phy_tx_data``
     - out
     - 18 x 32
     - transmit lane words, lane ``l`` in bits ``[32l+31:32l]``
   * - ``phy_tx_ready``
     - in
     - 1
     - the PHY takes all 18 transmit words in a cycle where this is high
   * - ``phy_rx_data``
     - in
     - 18 x 32
     - receive lane words
   * - ``phy_rx_valid``
     - in
     - 18
     - one valid per receive lane
   * - ``irq``
     - out
     - 1
     - level interrupt, high while any ``IRQ_STATUS`` bit is set together with its ``IRQ_ENABLE`` bit

The AXI4 and AXI4-Stream ports follow the AMBA rules: a transfer happens in a
cycle where valid and ready are both high, and a source holds its payload
stable while valid is high and ready is low.

The stream input removes every byte whose ``tkeep`` bit is low, wherever it
sits in the beat, and a beat with no kept bytes is allowed. A packet's
timestamp is ``tuser`` of its first beat, and ``tuser`` of its other beats is
ignored. The stream output delivers each packet as its kept bytes, in order,
in 64-byte beats. Every beat but the last of a packet has all ``tkeep`` bits
set, and the last has the low ``n`` bytes kept (``n`` from 1 to 64) and the
rest of ``tdata`` zero. ``tuser`` carries the packet's timestamp on every beat.
A packet with no kept bytes comes out as one beat with ``tlast`` set and
``tkeep`` zero. For example, a 150-byte packet comes out as two full beats and
a last beat with ``tkeep`` 0x3F_FFFF.

The message ports carry one 64-bit word per transfer, and messages arrive at
the far ``msg_out`` in the order they were taken at ``msg_in``.

Port timing
~~~~~~~~~~~

The block is timed with the budget below at every port, and the logic outside
it, the PHY included, must keep within the same budget.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - ports
     - assumed
   * - ``clk``
     - 15.625 ns period (64 MHz), exactly 50% duty cycle, no jitter or uncertainty
   * - every input but ``clk``, ``rst_n`` included
     - input delay at most 4.688 ns (30% of the period) and at least 0 ns, so an input settles within 4.688 ns of the rising edge that launches it and holds until the next one
   * - every output
     - output delay at most 4.688 ns and at least 0 ns, so an output is valid 4.688 ns before the edge that captures it, and the capturing logic must need no hold time after that edge
   * - every port
     - ideal transitions (no driving cell and no load)
   * - ``apb_pslverr``
     - combinational from ``apb_psel``, ``apb_penable``, ``apb_pwrite``, ``apb_paddr``, ``apb_pwdata`` and ``apb_pstrb``, which leaves 6.25 ns inside the block between the two budgets. No other output depends on an input in the same cycle

The RAM wrappers copy every SRAM macro input on the falling edge of ``clk``,
so those paths have half a cycle, and any duty-cycle error or jitter of the
clock comes out of their slack. ``rst_n`` is asserted asynchronously, but its
release is timed against the rising edge like any other input.

Flits
-----

A flit is 64 bytes. Its layout depends on the FEC mode, which is latched at a
fresh start of the link (see `Link states`_).

.. list-table::
   :header-rows: 1

   * - bytes, FEC on (SSC3)
     - bytes, FEC off
     - contents
   * - 0 to 1
     - 0 to 1
     - header
   * - 2 to 53
     - 2 to 59
     - payload (52 or 58 bytes)
   * - 54 to 57
     - 60 to 63
     - CRC-32, least significant byte first
   * - 58 to 63
     - none
     - FEC check symbols

The header is 16 bits: bits ``[7:0]`` are the sequence field, bits ``[9:8]``
the flit type and bits ``[15:10]`` the ACK field.

.. list-table::
   :header-rows: 1

   * - type
     - code
     - sequence field
     - payload
   * - NULL
     - 0
     - E, the next sequence number the sender's receiver expects
     - credit block, then zero bytes
   * - DATA
     - 1
     - the flit's own sequence number
     - slots
   * - DATA_CREDIT
     - 2
     - the flit's own sequence number
     - credit block, then slots
   * - NAK
     - 3
     - E; asks for a replay starting at E
     - credit block, then zero bytes

The ACK field of every flit is E mod 64 at the time the flit is sent, so a
replayed flit carries the current value, not the one it had first.

The CRC is zlib's ``crc32`` (reflected polynomial 0xEDB88320, initial value
0xFFFFFFFF, final complement) over the header and payload, 54 bytes with FEC on
and 60 bytes with FEC off. For example, a header and payload of 54 zero bytes
gives ``crc32 = 0x35A36DFD``, placed as bytes FD 6D A3 35.

FEC
~~~

With FEC on, flit byte ``i`` is symbol ``j = i div 3`` of way ``w = i mod 3``.
Way 0 has 22 symbols and ways 1 and 2 have 21. Symbols are elements of GF(2^8)
built on ``x^8+x^7+x^5+x^3+1``, with ``alpha`` a root of that polynomial and a
byte read as the polynomial of its bits (bit 0 is the constant term). The check
symbols of each way are its two bytes among 58 to 63:

.. list-table::
   :header-rows: 1

   * - way
     - check bytes
     - check symbol positions
   * - 0
     - 60, 63
     - 20, 21
   * - 1
     - 58, 61
     - 19, 20
   * - 2
     - 59, 62
     - 19, 20

The transmitter chooses them so that ``S0 = sum c_j`` and
``S1 = sum c_j alpha^j`` are both zero for every way, the sums running over all
symbols of the way. The CRC bytes are protected like the payload.

The receiver computes S0 and S1 for each way:

* S0 and S1 both zero: the way is clean.
* both nonzero: ``k = log S1 - log S0 mod 255``. If ``k`` is below the way
  length, symbol ``k`` is corrected by adding S0. Otherwise the way is
  uncorrectable.
* exactly one of them zero: the way is uncorrectable.

The CRC is then checked on the corrected flit. A flit with an uncorrectable way
or a failed CRC is dropped. A corrected symbol is counted per way and per
physical lane. With FEC off, only the CRC is checked.

Credit block
~~~~~~~~~~~~

The credit block is 7 bytes at payload bytes 0 to 6. Byte ``c`` is the count,
mod 256, of records the sender has freed from its receive queue of channel
``c`` (channels in the order AR, AW, W, R, B, STRM, MSG) since the last fresh
start. It is written when the flit is sent, replays included. Every NULL and NAK
flit carries one.

A DATA flit carries a block only when one is due. The sender keeps the counts
of the last block it sent, in a flit of any type, and counts the new DATA flits
it has sent since then. Replayed flits and DATA_CREDIT flits are not counted,
and a replayed flit keeps the type it was first sent with. A block is due while
either of these holds:

* a freed count exceeds its value in the last block by at least a quarter of
  its queue depth (4 for AR, AW, B and MSG and 16 for W, R and STRM at the
  default depths);
* at least ``CREDIT_INTERVAL`` new DATA flits have been sent since the last
  block, and some freed count differs from its value in that block.

Counts only grow, so a block that is due stays due until the next block is
sent. When no freed count moves, as on a one-way stream with an idle return
path, DATA flits carry no block at all.

The formatter makes the choice when it opens a DATA flit, that is when it
writes the first slot byte into it. If a block is due and no flit it opened
earlier is still waiting with a block, the new flit becomes a DATA_CREDIT flit
and its slot bytes start at payload byte 7. A slot that opens the flit by
straddling into it from the previous flit continues at byte 7, around the
block. If the part of that slot in the new flit would then run past its end
(the part is longer than the payload less 7 bytes), the whole slot starts at
byte 7 of the new flit instead, and the 1 to 6 bytes it leaves at the end of
the previous flit are NOP padding. No slot spans more than two flits.

When a block becomes due, at most three flits that the formatter has opened are
still unsent, so at most three more new DATA flits go out before the
DATA_CREDIT flit. Here a flit is sent when the retry unit hands it to the
lanes unit. Ahead of it, the lanes unit can still hold one whole flit in its
flit register and the last beat of another in the PHY output register, so at
the PHY the rule reads as follows. Number the new DATA flits sent since the
last block 1, 2 and so on. If flit ``k`` carries no block and ``k`` is greater
than ``CREDIT_INTERVAL + 3``, then in the cycle the PHY took the last beat of
flit ``k - 6`` every freed count equalled its value in the last block, and none
had grown by a quarter. While a flit with a block waits, up to four opened flits
can be unsent, so a DATA_CREDIT flit numbered 5 or higher was opened after the
last block was sent, and a block was due against that last block when it was
opened. For example, with ``CREDIT_INTERVAL`` at 16 and streams in both
directions, at most 19 DATA flits pass between blocks, and a block costs 7
payload bytes, or at most 13 with padding.

The rule holds across a recovery because no flit that has been sent is lost
before the PHY, apart from a NULL that only repeats the last block. On entry to RECOVERY the lanes unit finishes the flits it has
taken before it sends training words. The first flit after CONFIG is always a
NULL, so a block goes out before any DATA flit.

Slots
-----

The payloads of consecutive DATA and DATA_CREDIT flits, less their credit
blocks, form one byte stream of slots, in sequence-number order. A slot is 1 byte
up to one payload long and may straddle two flits. The low nibble of its first
byte is the slot type. A slot of type NOP means the rest of that flit's payload
is padding; the next slot starts at the next flit's payload (after its credit
block). Padding bytes are zero. A flit's payload can begin with the remainder
of a slot that started in the previous DATA flit.

.. list-table::
   :header-rows: 1

   * - code
     - slot
     - channel
   * - 0
     - NOP
     - none
   * - 1
     - AR
     - AR
   * - 2
     - AW
     - AW
   * - 3
     - W with all strobes set
     - W
   * - 4
     - W with some strobes clear
     - W
   * - 5
     - R
     - R
   * - 6
     - B
     - B
   * - 7
     - stream first chunk
     - STRM
   * - 8
     - stream middle chunk
     - STRM
   * - 9
     - stream last chunk
     - STRM
   * - 10
     - message
     - MSG
   * - 11
     - stream chunk with full control (a packet tail joined to the next head, or a short packet)
     - STRM
   * - 12 to 15
     - reserved
     - none

Records
~~~~~~~

A record is one transfer of one channel. Inside the adapter it is a packed
structure whose bits are the low bits of a 512-bit record image of eight 64-bit
lanes, and the slot layouts and parser table refer to these lanes.

.. list-table::
   :header-rows: 1

   * - channel
     - lane 0
     - lane 1
     - lane 2
     - lane 7
   * - AR, AW
     - address
     - attributes: id [7:0], len [15:8], size [18:16], burst [20:19], lock [21], cache [25:22], prot [28:26], qos [32:29], region [36:33]
     - 
     - 
   * - W
     - data [63:0]
     - data [127:64]
     - last [0], inverted strobes [16:1]
     - 
   * - R
     - data [63:0]
     - data [127:64]
     - id [7:0], resp [9:8], last [10]
     - 
   * - B
     - id [7:0], resp [9:8]
     - 
     - 
     - 
   * - STRM
     - chunk bytes 0 to 7
     - bytes 8 to 15 (lanes 2 to 6 continue)
     - 
     - byte 56 [7:0], sop [8], eop [9], count [15:10], split [21:16]
   * - MSG
     - data
     - 
     - 
     - 

The W record carries inverted strobes so that the all-strobes case, whose slot
carries no strobes, rebuilds from zero. A stream chunk holds up to 57 bytes. A
``count`` of zero means a full chunk (51 bytes in a middle chunk with FEC on,
57 with FEC off; 50 and 56 in a first chunk). ``sop`` means a packet starts at
chunk byte ``split``, with its 8-byte timestamp first. Bytes before ``split``
end the previous packet. ``eop`` means the last byte of the chunk ends a packet. A packet's timestamp
always lies wholly inside the chunk that starts the packet, and a chunk with
``sop`` and ``split`` zero is sent only when no packet is open.

Where a packet is cut into chunks depends on when its beats reach the stream
input, so the chunk sequence is not a function of the packets alone. For
example, a packet tail is joined to the next packet's head only if that head
has arrived when the tail is cut. A receiver takes any chunk sequence that
follows the rules above, and a checker must rebuild packets from the chunks
rather than predict the chunks. The sender also keeps to these rules:

* a chunk with ``count`` zero (a first or middle chunk) never holds the last
  byte of a packet;
* a join (``sop`` with ``split`` nonzero) holds at most 40 tail bytes with FEC
  on and 46 with FEC off, so the next timestamp fits;
* the last byte of a packet is never sent without ``eop``.

With packets offered back to back faster than the link drains them, the
chunks of a long packet are a first chunk, middle chunks, and a tail that is
joined to the next head or sent as a last chunk, as the stream front-end
notes describe with an example.

Default slot layouts
~~~~~~~~~~~~~~~~~~~~

These are the layouts of the default microcode and of the default parser
table. Bits not listed are zero. Every slot has its type code in bits 3 to 0.

.. list-table::
   :header-rows: 1
   :widths: 15 10 75

   * - slot
     - length
     - contents (slot bit ranges)
   * - AR, AW
     - 14
     - 8 to 71 address (lane 0); 72 to 108 attributes (lane 1 bits 36:0)
   * - W all strobes
     - 18
     - 8 to 135 data (lanes 0, 1); 136 last (lane 2 bit 0)
   * - W partial
     - 19
     - 4 to 20 last and inverted strobes (lane 2 bits 16:0); 24 to 151 data
   * - R
     - 18
     - 4 to 14 id, resp, last (lane 2 bits 10:0); 16 to 143 data
   * - B
     - 2
     - 4 to 13 id, resp (lane 0 bits 9:0)
   * - MSG
     - 9
     - 8 to 71 data (lane 0)
   * - stream middle
     - 52 / 58
     - from bit 8, 51 / 57 chunk bytes (lanes 0 to 6, then lane 7 bits 7:0)
   * - stream first
     - 52 / 58
     - 4 to 12 lane 7 bits 8:0 (sop set); from bit 16, 50 / 56 chunk bytes, the timestamp first
   * - stream last
     - 3 + count
     - 4 to 19 lane 7 bits 15:0 (eop set, count 1 to 49 / 55); from bit 24, count chunk bytes
   * - stream full control
     - 4 + count
     - 4 to 25 lane 7 bits 21:0 (count 1 to 48 / 54); from bit 32, count chunk bytes

Where two figures are given, the first applies with FEC on and the second with
FEC off. A stream middle chunk with FEC on is one 52-byte slot, so with FEC on
and stream traffic alone every flit carries exactly one chunk.

Parser table
~~~~~~~~~~~~

The receive parser keeps a one-bit state, zero after a fresh start. Each slot
is looked up in a 32-entry table at index ``{state, slot type}``. The entry
gives:

* ``VALID`` and ``CHAN``, the channel whose receive queue takes the record;
* the slot length, ``LEN_BASE`` plus, when ``LEN_WIDTH`` is nonzero, the
  unsigned ``LEN_WIDTH``-bit value found at slot bit ``LEN_OFFSET``;
* up to eight fields, each with ``EN``, ``OFFSET`` (slot bit 0 to 511) and
  ``WIDTH_M1`` (width 1 to 64, less one). Field ``k`` is placed, zero-extended,
  in lane ``k`` of the record image. Field bits beyond the end of the slot
  read as zero;
* ``NEXT_STATE``, the state after this slot.

The default table is the layouts above at state 0, with ``NEXT_STATE`` 0. For
example, the R slot's entry is index 5, channel R, length 18, field 0 at offset
16 width 64, field 1 at offset 80 width 64, field 2 at offset 4 width 11. The
table for stream slots depends on the FEC mode, so firmware programs it for the
mode it will bring the link up in.

A NOP slot needs no entry. A slot whose entry is not valid, whose length is
zero or whose length exceeds the payload is a protocol error. ``CHAN`` 7 names
no channel, so a write that would leave a valid entry with it is refused.

Channels and credit
-------------------

.. list-table::
   :header-rows: 1

   * - channel
     - VC
     - receive queue depth (credits)
     - transmitted by
   * - AR
     - request
     - 16
     - subordinate
   * - AW
     - request
     - 16
     - subordinate
   * - W
     - request
     - 64
     - subordinate
   * - R
     - response
     - 64
     - manager
   * - B
     - response
     - 16
     - manager
   * - STRM
     - stream
     - 64
     - stream input
   * - MSG
     - message
     - 16
     - message input

A side sends a record of channel ``c`` only when it holds a credit for ``c``.
Its credit is the peer's depth, exchanged in CONFIG at a fresh start, less the
records it has sent, plus the peer's latest freed count from a credit block, all
mod 256. Credit blocks that do not move a freed count forward are ignored, so a
lost or repeated block does no harm. A block whose count would pass the number
of records sent is a credit overflow, which is a protocol error. Because of
this, a receive queue can never be full when a record arrives. A record arriving
at a full queue is a protocol error.

Ordering
--------

Records of one channel are delivered at the far port exactly once and in the
order they were accepted at the near port, across replays, recovery and width
changes. There is no order between channels or between VCs. In particular:

* an AR and an AW to the same address, or to overlapping addresses, reach the
  far manager in either order, so the outcome of a read and a write that are
  both outstanding to one address is free. A host that needs an order waits for
  the first response.
* responses never wait behind requests: R and B have their own queues and
  credits.
* read responses for one AXI ID come back in issue order, because the far
  manager issues AR records in arrival order and returns R beats in AXI order.
  The same holds for B responses and write IDs.
* a message and a stream chunk accepted in one order may arrive in the other.

Lanes
-----

At width ``W`` (16, 8 or 4 lanes), flit word ``j`` (flit bits
``[32j+31:32j]``) is sent on logical lane ``j mod W`` in beat ``j div W`` of
the flit, so a flit takes one, two or four beats. At 16 lanes with no repair,
logical lane ``l`` is physical lane ``l``. A beat is a cycle where
``phy_tx_ready`` is high; the receiver counts a beat when every lane in use has
delivered its word.

Each direction's map is set by its receiver, which sends the transmit lanes
it can use in CONFIG. The usable lanes are the good transmit lanes 0 to 15 and
the spares that ``SPARE_MASK`` enables (bit 0 for lane 16, bit 1 for lane 17).
The width is 16 with 16 or more usable lanes, 8 with 8 or more and 4 with 4 or
more, capped by ``WIDTH_CAP``, and logical lane ``l`` is the ``l``-th usable
lane in ascending order. For example, with both spares enabled and transmit
lane 5 failed, logical lanes 5 to 15 move to lanes 6 to 16. A reversed channel
delivers transmit lane ``t`` on receive lane ``17 - t``, and the receiver
undoes it.

After the CONFIG exchange, the transmitter of each direction sends a marker
beat, then ``MARKER_INTERVAL`` flit beats (a multiple of four, 256 after reset),
then a marker beat, and so on. A marker beat carries a marker word on every
lane, spares included. The receiver looks for markers only at those beat
positions, so payload bytes are never taken for a marker or a training word.
Lanes not in use, spares included, carry zero words between markers.

.. list-table::
   :header-rows: 1

   * - word
     - bits 31:24
     - bits 23:19
     - bits 18:8
     - bits 7:0
   * - marker
     - 0x4D
     - transmitter's physical lane number
     - bits 18:16 zero, bits 15:8 the marker count (0 at the first marker after CONFIG, one more at every marker)
     - XOR of all bytes of all words sent on that lane since the previous marker

The training, deskew and CONFIG words and their exchange are described in the
lanes unit notes. In DOWN the transmit lanes send zero words,
except for the link-down notice below.

Link states
-----------

.. list-table::
   :header-rows: 1

   * - state
     - code
     - behaviour
   * - DOWN
     - 0
     - after reset or a link-down request. Transmit lanes send zero, after a notice when DOWN was reached while training. Sequence numbers, ACK state, replay buffer, credit and freed counts, queues and parser state are cleared
   * - TRAIN
     - 1
     - training words with physical lane numbers on all 18 lanes, per-lane pattern lock, lane reversal found from the numbers
   * - DESKEW
     - 2
     - alignment on deskew words of up to 3 cycles of skew between lanes
   * - CONFIG
     - 3
     - both sides exchange good-lane masks, FEC mode, fresh-start flag, queue depths and E
   * - ACTIVE
     - 4
     - flits and markers
   * - RECOVERY
     - 5
     - after a lane failure, training words from the peer at a marker beat, or ``ura_link_up`` with the latched FEC mode while ACTIVE (which applies a new ``WIDTH_CAP`` or ``SPARE_MASK``). The link retrains through DESKEW and CONFIG with new lane maps, and each transmitter replays from the E its peer sent in CONFIG

``ura_link_up`` moves a DOWN side to TRAIN. A side leaving DOWN sets the
fresh-start flag in its CONFIG. A side in RECOVERY that sees the peer's
fresh-start flag, or a peer E outside its own window of unacknowledged flits,
takes the DOWN actions before it continues, so it never replays old flits into
a restarted peer. The FEC mode is latched at a fresh start. A CONFIG carrying
another FEC mode sends both sides to DOWN, and ``ura_link_up`` with a new FEC
mode while the link is up takes it DOWN first. A side that does not reach
ACTIVE within ``TRAIN_TIMEOUT`` cycles goes to DOWN.

A receiver in TRAIN or RECOVERY acts on a nonempty set of locked lanes only
once it has stayed the same for ``MARKER_INTERVAL`` + 64 beats, counted both
on the words of the lowest lane of the set and on its own ``phy_tx_ready``.
With 4 or more usable lanes it is then locked, and with fewer it is left with
fewer than 4 good lanes. The wait outlasts the flits that a peer still ACTIVE
may send, whose payload can lock lanes with training words, even when the two
directions run at different lane rates. For example, at the reset interval
and a beat every cycle, a receiver is locked, or left with 3 lanes goes DOWN,
about 320 cycles after the last lane of its set locked.

From the word that locks it until DESKEW ends, a lane stays locked only while
it delivers live words: training or deskew words with a good CRC-8, the lane
number it locked on and a beat count one above the previous valid word on the
lane, or CONFIG words that follow on the lane (lanes unit notes, CONFIG
record). A lane unlocks after 8 valid words in a row that are not live
(consecutive link-down notice words do not count), or once 16 cycles in which
some locked lane delivers a word pass with no word from it. In TRAIN and
RECOVERY the set then changes and the wait starts again without it. In DESKEW
the lane leaves the set. Before alignment the receiver aligns again on the
remaining lanes, and after it logical lane 0 moves to a live lane. With fewer
than 4 usable lanes left the receiver is left with fewer than 4 good lanes. A
lane that dies in CONFIG is repaired from ACTIVE by the lane health checks,
because each CONFIG part is read from the lowest good lane whose CONFIG word
follows, so a lane that is silent or stuck at one word is passed over. A lane
that dies while the link trains therefore ends as one that dies in ACTIVE,
repaired on a spare or at a narrower width, while a single damaged word never
unlocks a working lane.

A side that goes DOWN from TRAIN, DESKEW, CONFIG or RECOVERY because its
receiver is left with fewer than 4 good lanes, because of a FEC mode mismatch
or because of the training timeout sends link-down notice words (tag 0x2B, its
physical lane number in bits 23:19, a beat count in bits 15:8 and the CRC-8 of
the training words) on all 18 lanes for ``MARKER_INTERVAL`` + 16 beats. A
receive lane has seen the notice after ``MARKER_INTERVAL`` + 4 notice words in
a row, each with the lane's own number (k or 17-k on receive lane k), a good
CRC-8 and a beat count one above the word before it. A peer in TRAIN, DESKEW,
CONFIG or RECOVERY whose lanes have seen it on 3 or more lanes (in TRAIN and
RECOVERY only once one of its lanes has locked on training words) goes to DOWN
within ``MARKER_INTERVAL`` + 3 beats plus 4 cycles after the first notice word
of the third such lane is on its ``phy_rx_data``, so the DOWN actions run on
both sides. A peer still ACTIVE goes to DOWN at its next marker beat. A
link-down request, a protocol error and a DOWN from ACTIVE send no notice.

The notice is recognized only where flit payload cannot stand. An ACTIVE side
sends a marker word on every lane after at most ``MARKER_INTERVAL`` flit
beats, and a marker word ends a notice run, so flits from a peer that has not
yet left ACTIVE give at most ``MARKER_INTERVAL`` notice words in a row on any
lane, whatever their payload. No payload can therefore take a link DOWN, not
even in the first marker period after a side leaves ACTIVE or DOWN, while its
peer still sends flits. Both sides must be programmed with the same
``MARKER_INTERVAL``.

An ACTIVE side takes its peer as DOWN or reset at a marker beat where 3 or more
good lanes carry no marker and none carries one. When several lanes fail at
once while at least one good lane still carries its marker, they are lane
failures, whatever they deliver (zero words included), and the link goes to
RECOVERY and degrades or goes DOWN by the rules above. Only every good lane
failing within one marker period looks like a peer that went DOWN.

``ura_link_up`` with the latched FEC mode is ignored in TRAIN, DESKEW, CONFIG
and RECOVERY. The receiver reads ``WIDTH_CAP`` and ``SPARE_MASK`` while it
locks in TRAIN or RECOVERY and whenever it rebuilds its lane map in DESKEW, so
a value written before then applies to the next lane map.
``CREDIT_INTERVAL`` acts at once. ``MARKER_INTERVAL`` acts at once on the
framing of both directions of a side, so a change while the link is up breaks
the link. Firmware writes it only while the link is DOWN.


Retry
-----

DATA and DATA_CREDIT flits are numbered 0, 1, 2 and so on mod 256 from a fresh
start, and kept in a 64-entry replay buffer until acknowledged, so at most 63
are unacknowledged. A receiver accepts a DATA flit whose sequence number equals
E and that passed FEC and CRC, when its payload FIFO has room. It drops a flit
with a sequence number in ``[E-63, E)`` silently as a duplicate. It answers a
flit that failed FEC or CRC, a gap in the numbers, or a full payload FIFO with
one NAK, then drops DATA flits until sequence number E arrives, and repeats
the NAK after ``NAK_TIMEOUT`` cycles without progress.

The transmitter takes the ACK field of every flit that passed FEC and CRC and
moves its oldest unacknowledged pointer O to ``O + ((ACK - O) mod 64)``. The E
in a NULL or NAK sequence field is applied only if it falls in ``(O, N]``, N
being the next sequence number to send. A NAK rewinds transmission to its E,
restarting a replay under way. With no ACK progress for ``ACK_TIMEOUT`` cycles
while flits are unacknowledged, the transmitter replays from O. New data waits
while 63 flits are unacknowledged or a replay runs. A NAK is always sent at the
next flit slot, ahead of replay and new data. When a side has nothing else to
send, it sends a NULL flit. A NULL that repeats the last credit block, with no
new DATA flit sent since that block, may be left out or overtaken by the next
flit, so an idle link does not send a NULL in every flit slot.

The ``ACK_TIMEOUT`` and ``NAK_TIMEOUT`` timers count only while the link is
ACTIVE, and they start from zero when it returns from RECOVERY. The first flit
after CONFIG is a NULL, and a NAK that was pending is not sent, because the E
exchanged in CONFIG already asks for the replay. No ACK timeout falls due
while a side is in RECOVERY, however long that lasts. A side still runs its
timer while it stays ACTIVE after its peer has left, which lasts up to one
marker period plus the drain and channel delays. With ``ACK_TIMEOUT`` longer
than that, one recovery starts exactly one replay on a side that has flits
outstanding beyond the peer's E, and none on a side that has not.

The following cases are settled as well:

* ``ACK_TIMEOUT`` or ``NAK_TIMEOUT`` set to 0 turns that timer off, and
  ``TRAIN_TIMEOUT`` set to 0 turns off the training timeout. With both retry
  timers off a lost NAK is never repeated, the sender's window fills and the
  link stalls, so firmware keeps at least one of them running. A receiver that
  locks no lane at all never gives up on its own, so with the timeout off a
  side whose receive lanes are all dead stays in TRAIN or RECOVERY, holding
  the AXI requests it has accepted, until firmware requests link-down.
* A NAK whose E equals N ends a running replay and replays nothing.
* The ACK timer does not expire in a cycle where O moves.
* A pending NAK is withdrawn when flit E is accepted before the NAK is sent.
* A NAK that arrives in the same cycle as new DATA flit N is sent is checked
  against the window before that flit. A NAK naming N replays nothing, and
  flit N goes out once. A NAK naming an E below N replays E to N,
  flit N included, because the receiver is waiting for E and drops N as a
  gap. The flit counts once as new DATA for the credit interval and its
  replay does not count.

Errors and reset
----------------

.. list-table::
   :header-rows: 1

   * - event
     - action
   * - correctable FEC error
     - corrected, counted per way and per lane
   * - uncorrectable FEC error, CRC failure, sequence gap, full payload FIFO
     - flit dropped, NAK, counted
   * - replay timeout
     - replay from the oldest unacknowledged flit, counted
   * - unknown slot type, invalid table entry, bad slot length, credit overflow, receive queue overflow
     - protocol error: ``IRQ_STATUS.PROTOCOL_ERROR``, link to DOWN
   * - lane marker errors over ``MARKER_ERR_LIMIT`` in a window of 64 markers, no marker at two marker beats in a row, lost lock
     - lane marked failed, RECOVERY if the lane is in use or lost lock
   * - parser table write while the link is not DOWN
     - PSLVERR, no write

When the link goes to DOWN with transfers outstanding:

* the AXI subordinate completes every outstanding read with SLVERR on all its
  beats and every outstanding write with an SLVERR response. While the link is
  DOWN it accepts new requests and completes them the same way, so a host never
  hangs. While the link is training it accepts requests and holds them.
* the AXI manager finishes write bursts it has started toward memory with
  beats whose strobes are all clear, and drops the responses of requests it
  issued. It drives a burst's W beats only once that burst's AW is on AWVALID,
  and holds an AW it has put on AWVALID until it is accepted, so write data can
  never be left in memory without its address. The subordinate accepts W beats
  only after their AW, for the same reason.
* stream and message data in flight is dropped and counted. While the link
  is DOWN, the stream and message inputs accept transfers and drop them.
  Messages already offered at ``msg_out`` stay there until taken. The stream output
  closes an open packet with a ``tlast`` beat counted as truncated, and the
  stream input discards beats up to the ``tlast`` of a packet that was open.
  The closing beat carries one zero byte (``tkeep`` 1) and the packet's
  timestamp, and it follows any beat already waiting on ``m_axis_tvalid``.
  A packet is open at the output once a beat of it without ``tlast`` has been
  offered. Packets that had not started on ``m_axis`` are dropped whole. The
  first beat taken at the input after a link-down, or after the discarded
  ``tlast``, starts a new packet. Around a link-down a packet may be lost or
  truncated, but packets are never merged, repeated or reordered, and which
  packets in flight survive is free.

The drop counters count as follows:

.. list-table::
   :header-rows: 1

   * - counter
     - adds one for
   * - ``STRM_IN_DROPS``
     - every beat taken at ``s_axis`` and discarded, and every link-down that
       finds accepted stream data not yet passed to the scheduler
   * - ``STRM_OUT_DROPS``
     - every link-down that finds received stream data not yet fully
       offered on ``m_axis``, and every stream record dropped at the output
       (received while DOWN, or continuing no open packet)
   * - ``STRM_TRUNC``
     - every packet closed early with the one-byte ``tlast`` beat
   * - ``MSG_DROPS``
     - every message lost: taken at ``msg_in`` while DOWN, held in the input
       register at a link-down, or received behind the message on ``msg_out``
       at a link-down

These counters cover data lost at the ports. Records that a link-down
clears from the transmit and receive queues, or that were in flits not yet
delivered, are not counted, because no side can tell which of those the peer
had already taken. For example, with both ports idle and the queues empty,
``MSG_DROPS`` equals the messages taken at ``msg_in`` while the link was
DOWN. The stream counters count events, not bytes.

A reset of one adapter alone takes it to DOWN with its transmit lanes sending
zero. The reset must also reset the AXI, stream and message logic attached to
that adapter's ports, because the adapter keeps no record of the transfers
that logic has in progress (a memory still holding a read response for the old
session would otherwise return it for a new read). The peer sees markers stop,
goes to DOWN and completes its outstanding transfers as above. No port accepts
a transfer while ``rst_n`` is low, nor in the first cycle after it rises, and
no port offers one in those cycles. A transfer offered in that first cycle is
taken in a later cycle, and an APB access whose setup phase falls in it
completes normally. After reset, firmware brings the link up
again on both sides.

Registers
---------

Registers are 32 bits wide on the APB port. Reads of reserved bits return zero,
and writes to them are ignored. Address bits ``apb_paddr[1:0]`` are ignored,
so an access to 0x006 reaches ``LINK_CTRL`` like one to 0x004, without
PSLVERR. Every access completes with zero wait states, and PSLVERR is given
only in the cases below.

A write changes only the bytes whose ``apb_pstrb`` bit is set and keeps the
others, so ``UP``, ``DOWN`` and the ``IRQ_STATUS`` bits act only in strobed
bytes. For example, a ``LINK_CTRL`` write with ``apb_pstrb`` 0x1 takes ``UP``,
``DOWN``, ``WIDTH_CAP`` and ``SPARE_MASK`` from byte 0 and keeps ``FEC``, which
sits in byte 1. A counter is cleared by any write to it, whatever the strobes.
Only reset and a write clear a counter.

.. list-table::
   :header-rows: 1
   :widths: 50 12 38

   * - access
     - PSLVERR
     - effect
   * - read or write of an address not listed in the map
     - yes
     - none, a read returns zero
   * - write to a read-only register (``ID``, ``LINK_STATUS``, ``LANE_GOOD``, ``LANE_LOCKED``)
     - no
     - none
   * - write to a counter
     - no
     - clears the counter
   * - write to the parser table while ``LINK_STATUS.STATE`` is not DOWN
     - yes
     - none
   * - ``PRS_CTRL`` write with ``LEN_BASE`` over 58, or with ``VALID`` set and ``CHAN`` 7
     - yes
     - none
   * - ``MARKER_INTERVAL`` write whose value, after the byte strobes merge, is below 4
     - yes
     - none
   * - any other read or write
     - no
     - as listed in the map

.. list-table::
   :header-rows: 1
   :widths: 10 20 10 60

   * - offset
     - register
     - access
     - fields
   * - 0x000
     - ``ID``
     - RO
     - 0x5552_4132
   * - 0x004
     - ``LINK_CTRL``
     - RW
     - [0] ``UP`` (write 1 to request link-up, reads 0), [1] ``DOWN`` (write 1 to request link-down, reads 0; wins over ``UP`` in the same write), [3:2] ``WIDTH_CAP`` (0: 16, 1: 8, 2: 4 lanes; a write of 3 is stored as 2), [5:4] ``SPARE_MASK``, [8] ``FEC`` (0 none, 1 SSC3). Reset 0x0000_0130
   * - 0x008
     - ``LINK_STATUS``
     - RO
     - [2:0] ``STATE``, [5:4] ``TX_WIDTH``, [7:6] ``RX_WIDTH`` (both coded as ``WIDTH_CAP``: 0 for 16, 1 for 8, 2 for 4 lanes), [8] ``FEC`` latched, [9] ``RX_REVERSED``
   * - 0x00C
     - ``LANE_GOOD``
     - RO
     - [17:0] receive lanes in good health
   * - 0x010
     - ``LANE_LOCKED``
     - RO
     - [17:0] receive lanes with pattern lock
   * - 0x014
     - ``IRQ_STATUS``
     - W1C
     - [0] ``PROTOCOL_ERROR``, [1] ``LINK_DOWN`` (the DOWN actions ran after the link had reached ACTIVE: a DOWN from ACTIVE or from any state of a recovery, or a recovery restarted as a fresh start. A bring-up that fails before ACTIVE leaves it clear), [2] ``LINK_UP`` (the link reached ACTIVE, also at the end of every recovery), [3] ``RECOVERY``, [4] ``TRAIN_TIMEOUT``
   * - 0x018
     - ``IRQ_ENABLE``
     - RW
     - same bits as ``IRQ_STATUS``. Reset 0
   * - 0x01C
     - ``VC_WEIGHT``
     - RW
     - [3:0] request, [7:4] response, [11:8] stream, [15:12] message; a VC may take up to its weight of consecutive dispatches while another VC waits; 0 acts as 1. Reset 0x1111
   * - 0x020
     - ``ACK_TIMEOUT``
     - RW
     - [15:0] cycles without ACK progress before a replay. Reset 4096
   * - 0x024
     - ``NAK_TIMEOUT``
     - RW
     - [15:0] cycles before a NAK is repeated. Reset 1024
   * - 0x028
     - ``MARKER_INTERVAL``
     - RW
     - [9:0] flit beats between markers, bits 1:0 read zero. Reset 256
   * - 0x02C
     - ``CREDIT_INTERVAL``
     - RW
     - [4:0] DATA flits between credit blocks. Reset 16
   * - 0x030
     - ``MARKER_ERR_LIMIT``
     - RW
     - [7:0] marker check failures in a window of 64 markers that mark a lane failed. Windows start at the first marker after CONFIG, and a marker beat that carries the peer's training words does not count toward the limit. Reset 32
   * - 0x034
     - ``TRAIN_TIMEOUT``
     - RW
     - [23:0] cycles. Reset 0x10_0000
   * - 0x040 to 0x07C
     - counters
     - RO, write clears
     - ``FLITS_SENT``, ``FLITS_RCVD``, ``CRC_ERR``, ``FEC_UNCORR``, ``FEC_CORR_WAY0``, ``FEC_CORR_WAY1``, ``FEC_CORR_WAY2``, ``NAK_SENT``, ``NAK_RCVD``, ``REPLAYS``, ``ACK_TIMEOUTS``, ``SEQ_GAPS``, ``DUP_DROPS``, ``FIFO_DROPS``, ``PROTOCOL_ERRORS``, ``RECOVERIES``, in that order, 32-bit wrapping
   * - 0x080 + 4l
     - ``LANE_CORR[l]``
     - RO, write clears
     - flit words received on physical lane ``l`` (0 to 17) with at least one corrected symbol, so two corrected bytes in one word add one. A word counts on the lane that carried it under the receive map in use (width, spare repair and reversal), so a lane out of use never counts
   * - 0x0C8 + 4l
     - ``LANE_MARKER_ERR[l]``
     - RO, write clears
     - marker check failures on physical lane ``l``. A marker beat that carries training words, because the peer entered RECOVERY, adds one on every good lane
   * - 0x110 to 0x11C
     - drop counters
     - RO, write clears
     - ``STRM_IN_DROPS``, ``STRM_OUT_DROPS``, ``STRM_TRUNC``, ``MSG_DROPS``, in that order (see `Errors and reset`_)
   * - 0x800 + 0x40i
     - ``PRS_CTRL[i]``
     - RW
     - parser entry ``i = {state, slot type}``: [0] ``VALID``, [3:1] ``CHAN``, [4] ``NEXT_STATE``, [13:8] ``LEN_BASE``, [18:16] ``LEN_WIDTH``, [28:20] ``LEN_OFFSET``
   * - 0x804 + 0x40i + 4f
     - ``PRS_FIELD[i][f]``
     - RW
     - field ``f`` (0 to 7): [8:0] ``OFFSET``, [21:16] ``WIDTH_M1``, [31] ``EN``

The parser table resets to zero, so every entry is invalid until firmware
writes it. A counter write in the same cycle as one of its events clears the
counter and the event is not counted. ``IRQ_STATUS`` bits set by an event in
the same cycle as a write of 1 to them stay set.

A received flit that is dropped as damaged counts in exactly one of
``FEC_UNCORR`` and ``CRC_ERR``. ``FEC_UNCORR`` counts flits in which the FEC
decoder marks at least one way uncorrectable. Such a flit is not counted in
``CRC_ERR``, although its CRC will normally fail too. ``CRC_ERR`` counts flits
whose decode passed (no error, or every error corrected) or that arrived with
FEC off, and whose CRC then failed. ``FEC_CORR_WAYn`` counts every flit in which
way n was corrected, including one that is then dropped for another way or for
its CRC.

``CRC_ERR``, ``FEC_UNCORR``, ``FEC_CORR_WAYn``, ``LANE_CORR[l]`` and
``NAK_SENT`` are exact only across ACTIVE periods, because a receiver learns of
a recovery only at a marker beat. When a marker beat starts a recovery, up to
two flits behind it are already in the receive pipeline, and they are still
decoded and counted. A side that is still ACTIVE decodes its peer's training
words as flits until its next marker beat, counts them as damaged and answers
them with a NAK.

Firmware calls
--------------

The C header ``sw/ura_regs.h`` gives the register map and these calls. The
testbench has tasks of the same names and arguments.

.. list-table::
   :header-rows: 1

   * - call
     - effect
   * - ``ura_link_up(lanes, spare_mask, fec)``
     - writes ``LINK_CTRL`` with the width cap (16, 8 or 4), spare mask, FEC mode (``URA_FEC_NONE`` or ``URA_FEC_SSC3``) and ``UP``
   * - ``ura_link_down()``
     - writes ``LINK_CTRL.DOWN``
   * - ``ura_parse_slot(slot_type, chan, len_base, len_offset, len_width, next_state)``
     - writes ``PRS_CTRL`` of entry ``slot_type`` with ``VALID``
   * - ``ura_parse_entry(slot_type, field, offset, width)``
     - writes ``PRS_FIELD`` of entry ``slot_type`` with ``EN``

``slot_type`` in both parser calls is the 5-bit table index ``{state, slot type}``.
For example, ``ura_parse_entry(4, 2, 4, 17)`` sets field 2 of the W partial
slot in state 0 to 17 bits at slot bit 4.

``ura_link_up`` with another FEC mode while the link is up restarts the link
at once, which leaves no time in DOWN to rewrite the stream entries of the
parser table for the new mode. To change the FEC mode, call ``ura_link_down``,
rewrite the stream entries for the new mode, then call ``ura_link_up``, on
each side.

Latency and throughput
----------------------

The latency to the PHY is counted from the first cycle a transfer's valid is
high at the port to the cycle in which ``phy_tx_ready`` takes the first beat of
the flit that carries it. The latency from the PHY is counted from the cycle
the last lane word of that flit is on ``phy_rx_data`` to the first cycle of
valid at the far port. Both apply to a lone transfer on an idle link with FEC
on at 16 lanes, for every record kind.

The link is idle for a transfer when, from its first cycle of valid until the
PHY takes the first beat of its flit, the side sends no flit ahead of that one
but NULLs that may be left out (see `Retry`_). For a stream, the bounds apply
to a packet whose first beat holds a kept byte or ``tlast``.

.. list-table::
   :header-rows: 1

   * - lane rate
     - to the PHY
     - from the PHY
   * - 2.048 Gb/s (a beat every cycle)
     - at most 6 cycles
     - at most 8 cycles
   * - a beat every D cycles (D = 2, 4 and 8 for 1.024, 0.512 and 0.256 Gb/s)
     - at most 6 + 2 x (D - 1) cycles, or 6 + 3 x (D - 1) when a marker beat
       is taken on the way
     - at most 8 + (D - 1) cycles

The transfer may wait for one beat to load the PHY output register and one
more to be taken, which gives the 2 x (D - 1). A marker beat is on the way
when ``phy_tx_ready`` takes it after the first cycle of valid and before the
first beat of the flit. At 2.048 Gb/s the 6 cycles include such a marker beat.
At a lower rate it costs D cycles instead of one, hence the second bound. For
example, at 0.256 Gb/s a lone AR is on the lanes within 20 cycles, or 27 when
a marker beat comes first.

The default and dense format sets meet both bounds at every lane rate. The
sequenced set meets the bound from the PHY but not the one to the PHY, because
most of its programs take more than one cycle in the formatter, one a word and
one more for the bubble after a taken branch. A record whose program takes n
cycles reaches the PHY n - 1 cycles later than a one-word record, which takes
5 cycles at 2.048 Gb/s. The budget of 6 leaves one spare cycle, and a marker
beat on the way uses it too. So at 2.048 Gb/s a one-word program meets the
bound in every case, a two-cycle program only when no marker beat is taken on
the way, and a longer one never. Note that a message with data bits 63:32 set
has two words on its path but takes three cycles. The sequenced set gives the
figures below (``make test TEST=latency_all_kinds SEED=1 FORMAT=seq``, the
same on seeds 1 and 2).

.. list-table::
   :header-rows: 1

   * - record, sequenced set
     - cycles in the formatter
     - to the PHY at 2.048 Gb/s
   * - AR, AW
     - 5
     - 9
   * - W with a strobe clear
     - 4
     - 8
   * - message with data bits 63:32 set
     - 3
     - 7
   * - R, B
     - 2
     - 6
   * - W with all strobes, stream chunk
     - 1
     - 5

At a beat every 2, 4 and 8 cycles the rule gives a lone AR of the sequenced
set at most 12, 16 and 24 cycles to the PHY (bounds 8, 12 and 20), or 13, 19
and 31 when a marker beat is taken on the way (bounds 9, 15 and 27). The
cycles it takes depend on the phase of the beat. A lone message stays within
its bounds at these rates. From the PHY the sequenced set takes 7 cycles, and
8 for a stream chunk and for the second slot of a flit, as the default set
does.

A stream packet whose first beat has no kept byte and no ``tlast`` takes the
slow path of the stream input (see the stream front-end notes, Idle fast
path). The bounds to the PHY then grow by 2 cycles, counted from the beat that
lets the chunker cut the packet's first chunk.

A response that the memory returns within a few cycles of its request is
usually not on an idle link. Taking the request out of its receive queue moves
a freed count, and the NULL flit that carries the new credit block may not be
left out. Below 2.048 Gb/s each such NULL that the PHY takes between the
response's first cycle of valid and its flit adds up to D cycles. Behind one
such NULL a response is on the lanes within 6 + 2 x (D - 1) + D cycles, or
6 + 3 x (D - 1) + D when a marker beat is taken on the way (28 or 35 at
0.256 Gb/s). At 2.048 Gb/s the flit register frees at every beat, so the NULL
costs nothing and a response keeps to 6 cycles. The latency tests measure
responses only at 2.048 Gb/s.

Stream goodput is at least 95% of payload capacity for packets of 1 KB and
longer, at every lane width and at 0.512 and 2.048 Gb/s per lane.
