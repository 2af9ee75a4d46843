Stream front ends
=================

The stream input (``ura_prt_strm_in``) turns AXI4-Stream packets into stream
chunk records (``ura_strm_rec_t``) for the VC scheduler, and the stream output
(``ura_prt_strm_out``) turns the records that arrive from the far side back
into packets. A packet travels as one byte string: its 8-byte timestamp
(sampled from ``tuser`` on the first beat) followed by its kept data bytes.
The input cuts that string into chunks that fill whole slots, and the output
repacks it into 64-byte beats. Neither side keeps any state across a
link-down.

Ports
-----

.. list-table:: ``ura_prt_strm_in``
   :header-rows: 1

   * - signal
     - dir
     - width
     - meaning
   * - ``s_axis_tvalid``, ``s_axis_tready``
     - in, out
     - 1, 1
     - AXI4-Stream handshake; ``tready`` is a flop output
   * - ``s_axis_tdata``, ``s_axis_tkeep``, ``s_axis_tlast``
     - in
     - 512, 64, 1
     - beat data, byte enables, end of packet
   * - ``s_axis_tuser``
     - in
     - 64
     - timestamp, used from the first beat of a packet only
   * - ``prt_vc_strm_valid_t1``, ``prt_vc_strm_rec_t1``, ``vc_prt_strm_ready_t1``
     - out, out, in
     - 1, 470, 1
     - chunk records to the scheduler
   * - ``lan_all_fec_mode``
     - in
     - 1
     - FEC mode, which sets the chunk sizes
   * - ``lan_all_down``
     - in
     - 1
     - link is DOWN
   * - ``strm_in_drops``
     - out
     - 2
     - drop events of the cycle, counted in ``STRM_IN_DROPS``

.. list-table:: ``ura_prt_strm_out``
   :header-rows: 1

   * - signal
     - dir
     - width
     - meaning
   * - ``vc_prt_strm_valid_r6``, ``vc_prt_strm_rec_r6``, ``prt_vc_strm_ready_r6``
     - in, in, out
     - 1, 470, 1
     - chunk records from the receive queue
   * - ``m_axis_tvalid``, ``m_axis_tready``
     - out, in
     - 1, 1
     - AXI4-Stream handshake
   * - ``m_axis_tdata``, ``m_axis_tkeep``, ``m_axis_tlast``, ``m_axis_tuser``
     - out
     - 512, 64, 1, 64
     - beat, all from one output register
   * - ``lan_all_fec_mode``, ``lan_all_down``
     - in
     - 1, 1
     - as for the input
   * - ``strm_out_trunc``
     - out
     - 1
     - one-cycle pulse for every packet closed early by a link-down
   * - ``strm_out_drops``
     - out
     - 2
     - drop events of the cycle, counted in ``STRM_OUT_DROPS``

Both modules take ``clk`` and ``rst_n``. No ready of either module is high
while ``rst_n`` is low, and ``prt_vc_strm_ready_r6`` also stays low in the
first cycle after reset.

Compaction
----------

Null bytes (``tkeep`` low) can sit anywhere in a beat, so we first squeeze
every beat down to its kept bytes in order. For byte ``i`` we need the number
of null bytes below it, which is a prefix sum over the 64 keep bits, built as
a Kogge-Stone network of six levels. Each kept byte then moves down by its
count through six shift stages, by 1, 2, 4, 8, 16 and 32 bytes, taking the
count bits from the lowest up. Taken in that order two kept bytes never land
on the same position, so each stage is a plain two-way select. The first beat
of a packet gets its timestamp put in front, giving a segment of up to 72
bytes.

The whole network is combinational and sits between the ports and the
segment FIFO, so a beat is compacted in the cycle of its handshake. At 64 MHz
the six prefix levels and six select stages fit in what the 30% input delay
leaves of the cycle.

``tready`` is raised only while the eight-entry segment FIFO has room for
every beat that may still arrive, so we count free entries as credits and take
one per written segment. A credit comes back in the cycle after its segment
leaves the FIFO, which keeps the chunker's decision out of the ``tready``
path. A beat with no kept bytes still costs one cycle and one credit, and the
input takes one beat per cycle for as long as the chunker keeps up.

Idle fast path
~~~~~~~~~~~~~~

A packet's first beat that finds the input empty (segment FIFO and ring
empty, no packet open, and room in the two-entry record FIFO) does not wait
for the chunker. Its chunk starts at byte 0 of the compacted segment, so the
chunk kind follows from the segment size and ``tlast`` alone and the record
is cut from the segment in the handshake cycle, straight into the record
FIFO. With ``c`` the segment size (timestamp included) and FEC on:

.. list-table:: Fast-path chunks, FEC on (FEC off: 56, 54)
   :header-rows: 1

   * - segment
     - chunk sent
     - left for the chunker
   * - ``c`` > 50
     - first chunk of 50 bytes
     - ``c`` - 50
   * - ``tlast``, ``c`` up to 48
     - full control with ``sop`` and ``eop``, ``c`` bytes
     - nothing
   * - ``tlast``, ``c`` of 49 or 50
     - full control with ``sop``, 48 bytes
     - ``c`` - 48
   * - no ``tlast``, ``c`` from 9 to 50
     - full control with ``sop``, ``c`` - 1 bytes, at most 48
     - the rest, at least one byte
   * - no ``tlast``, no kept bytes
     - nothing
     - the timestamp

The first three rows are the chunks the chunker itself would cut from an
empty ring. The fourth holds back the last byte because the packet has not
ended, and its end must be marked in a chunk that still holds data. Only a
first beat of 0 kept bytes without ``tlast`` takes the slow path, since its
timestamp alone cannot be sent.

The rest of the segment goes into the FIFO with the number of bytes already
sent. The chunker writes the whole segment into the ring and moves the read
pointer past the sent bytes, and the packet continues without its start. A
whole short packet never enters the FIFO and costs no credit.

.. list-table:: Input latency, cycles after the handshake
   :header-rows: 1

   * - path
     - register
     - cycle
   * - fast
     - record on ``prt_vc_strm_valid_t1``
     - 1
   * - slow
     - segment FIFO output
     - 1
   * - slow
     - byte ring
     - 2
   * - slow
     - record on ``prt_vc_strm_valid_t1``
     - 3

With the empty-queue bypass of the VC queues this puts a stream record on the
PHY 5 cycles after ``tvalid`` on an idle link, as for the other record kinds.

Chunking
--------

The chunker keeps the byte string in a 128-byte ring and tracks at most two
packets in it: the one being cut and the one behind it. Each cycle it picks
one chunk from byte counts alone and sends it as a record. It takes a segment
from the FIFO when the ring, after this cycle's chunk, has room for a whole
one (72 bytes for a packet's first beat, 64 otherwise), so the segment size
stays out of the timing path. A third packet waits in the FIFO. The chunk kinds
and their sizes follow the default slot layouts.

Both directions use the same ring, ``ura_prt_strm_ring``. A write turns the
incoming bytes (a segment of up to 72 here, a record of up to 57 at the
output) to the write pointer through a rotator, so every ring byte has its
own enable, and a read returns the bytes from the read pointer on. The users
keep the pointers and fill levels.

.. list-table:: Chunk kinds
   :header-rows: 1

   * - kind
     - record fields
     - bytes, FEC on / off
     - slot bytes
   * - first
     - ``sop``, ``split`` 0, ``count`` 0
     - 50 / 56, timestamp first
     - 52 / 58
   * - middle
     - ``count`` 0
     - 51 / 57
     - 52 / 58
   * - last
     - ``eop``, ``count`` = bytes
     - 1 to 49 / 55
     - 3 + bytes
   * - full control
     - any other combination, ``count`` = bytes
     - 1 to 48 / 54
     - 4 + bytes

The rules are applied in this order:

* At the start of a packet we send a first chunk once more than 50 (56) bytes
  of it are in the ring. A packet that ends within 48 (54) bytes goes out
  whole as one full-control chunk with ``sop`` and ``eop``. One of 49 or 50
  (55 or 56) bytes goes out as a 48 (54) byte full-control chunk with ``sop``,
  and its rest is cut as below.
* Inside a packet we send a middle chunk while more than 51 (57) bytes of it
  are in the ring. We never send a middle chunk that holds the last byte,
  because a middle chunk cannot mark the end.
* When the packet's end is in the ring, at most 40 (46) bytes remain and the
  next packet has started, we join them. The full-control chunk holds the tail
  with ``split`` set to its length, then the next timestamp and as many bytes
  of the next packet as fit in 48 (54). ``eop`` is set when the next packet
  ends in the same chunk.
* Otherwise a tail of up to 49 (55) bytes goes out as a last chunk, and a tail
  of 50 or 51 (56 or 57) bytes first loses 48 (54) bytes in a full-control
  chunk without ``sop`` or ``eop``.

Two rules of the format come out of this. The timestamp always lies whole
inside the chunk that sets ``sop``, so a join needs ``split`` of at most 40
(46), and the output relies on it. A chunk with ``sop`` and ``split`` 0 is
only sent when no packet is open. We also never cut the last bytes of an
unfinished packet, so its end can always be marked in a chunk that still
holds data. Bytes past ``count`` in a record are zero.

For example, with FEC on, three 1 KB packets P, Q and R sent back to back are
1,032 bytes each with their timestamps. P goes out as a first chunk of 50
bytes and 19 middle chunks of 51, which leaves 13 bytes. The next chunk joins
those 13 bytes to Q's timestamp and first 27 data bytes (``split`` 13,
``count`` 48). Q then takes 19 middle chunks and leaves 28 bytes, which are
joined to R's timestamp and 12 bytes. R has 43 bytes left after its middle
chunks. That leaves no room for another timestamp, so even with a fourth
packet waiting R ends with a last chunk of 43 bytes (a 46-byte slot).

Goodput
~~~~~~~

Payload capacity is 52 bytes a flit with FEC on and 58 with FEC off, and a
slot costs exactly its length because slots run on across flits. A lone 1 KB
packet with FEC on costs a first slot of 52, 19 middle slots of 52 and a last
slot of 3 + 13 = 16 bytes, so 1,056 bytes carry 1,024, which is 97.0%. With
FEC off it is 58 + 17 x 58 + (3 + 7) = 1,054 bytes, or 97.2%. Back to back the
join replaces the last and first slots of two packets with one full slot. The
testbench counts the slots of 40 packets of 1 KB sent back to back, using the
slot lengths above.

.. list-table:: Goodput at the record level, packets back to back
   :header-rows: 1

   * - packet
     - FEC on
     - FEC off
   * - 1,024 bytes
     - 40,960 / 42,214 = 97.0%
     - 40,960 / 42,127 = 97.2%
   * - 4,096 bytes
     - 97.8%
     - 98.0%
   * - 256 bytes
     - 94.0%
     - 94.2%
   * - 64 bytes
     - 83.7%
     - 83.8%

The requirement is 95% for packets of 1 KB and longer. The shorter packets
are listed for reference. The chunker sends one record every cycle in all of
these runs.

Repacking
---------

The output takes each record apart into the bytes that continue the open
packet and the bytes of a packet that starts in it, with the timestamp taken
out, and writes them into its own 128-byte ring. A chunk size of zero in the
record means the full size for its kind and FEC mode. Like the input, it
tracks two packets in the ring.

A beat is sent from the front packet when more than 64 of its bytes are in
(all ``tkeep`` bits set) or when its end has arrived (``tlast``, the low
``count`` bytes kept and the rest of ``tdata`` zero). ``tuser`` carries the
packet's timestamp on every beat. A packet with no data bytes comes out as
one beat with ``tlast`` and ``tkeep`` all zero.

A record from the scheduler first enters a two-record register slice
(``ura_prt_skid``), because the receive queue's SRAM read data arrives about
5 ns into the cycle at the slow corner. The whole-design timing run found the
unpacking and beat logic behind it 0.3 ns too slow for that, so the slice
costs one cycle of receive latency and no throughput. Its ready is a flop
output, and it empties at link-down.

The record of the current cycle counts as being in the ring. The beat takes
its first bytes from the ring at the read pointer and continues with the
unpacked record, shifted up by the ring's fill, so the output register is
loaded in the cycle of the record handshake. The record is still written to
the ring whole, and the read pointer steps over the bytes that left in the
beat. On an idle output the first beat is therefore on ``m_axis_tvalid`` one
cycle after the record that completes it leaves the slice. That is the record
with the end of a short packet, or the one that brings the 65th byte of a
longer one, which is never its first record because a chunk with ``sop``
holds at most 48 data bytes. With the receive path and the slice in front,
the beat is valid 8 cycles after the flit with that record arrives from the
PHY.

.. list-table:: Output pipeline
   :header-rows: 1

   * - cycle (record handshake = 0)
     - register
   * - 0
     - input slice
   * - 1
     - ring write, packet tracking, and the beat from ring and record
   * - 2
     - output register on ``m_axis``

``prt_vc_strm_ready_r6`` is the slice's input ready, a flop output. The
record at the slice output leaves it only when the ring takes or drops it, so
a record that cannot be taken in its cycle stays there, and the slice's ready
drops once its second record is in. A record waits only when the ring has no
room for it or a record that starts a packet finds both packet slots in use.
The check for room counts the bytes that the ring alone is sure to send this
cycle (a full beat, or the last beat of a finished front packet), because a
record can only add to that beat. This keeps the beat that the record itself
completes out of the decision, and a record that starts a third packet is
taken only when the front packet leaves in the same cycle. In the goodput runs of the unit
testbench, with ``m_axis_tready`` always high, the output takes every record
in the cycle it is offered, at all four packet sizes of the table.

A record that continues a packet that is not open can only appear after a
link-down on one side alone, and it is dropped.

Link-down
---------

``lan_all_down`` is sampled every cycle. While it is high, both modules hold
their rings, FIFOs and packet tracking cleared.

At the input, everything that was accepted but not yet taken by the scheduler
is dropped, and ``strm_in_drops`` adds one in the first DOWN cycle if anything
was held. While the link is DOWN, ``tready`` is high and every beat is taken
and discarded, so a source that cannot stall loses nothing but the packets
of the down time. If a packet was open (a beat without ``tlast`` was
accepted), we also discard its beats up to and including ``tlast``, even if
the link comes back before that. A beat accepted in the cycle that the link
goes down is discarded in the same way. ``strm_in_drops`` adds one for each
discarded beat. After DOWN, the next accepted beat always starts a new
packet, with a fresh timestamp.

At the output, records that arrive while the link is DOWN are taken and
dropped. A packet that was open on ``m_axis`` (a beat without ``tlast`` has
been loaded into the output register) is closed with one extra beat: one
zero data byte (``tkeep`` 1), ``tlast`` set and the packet's timestamp on
``tuser``. ``strm_out_trunc`` pulses when that beat is loaded. Buffered bytes
of the open packet are not sent, and packets that had not started on
``m_axis`` are dropped. ``strm_out_drops`` adds one in the first DOWN cycle
if records or bytes were held (the input slice included), and one for each record dropped (taken while
DOWN, or continuing no open packet). A beat already waiting on ``m_axis_tvalid`` stays
there until it is taken, as AXI4-Stream requires, and the closing beat
follows it.

For example, if the link goes down after two full beats of a 300-byte packet
have been sent, the sink sees a third beat with one zero byte and ``tlast``,
a 129-byte packet that is counted as truncated.

Verification
------------

The unit testbench (``dv/unit/strm``) connects the input to the output
through a record queue with random delay, as the scheduler would, and runs
with random backpressure on all three handshakes. Expected packets come from
the testbench's own packet generator, and an independent decoder written from
the slot rules rebuilds packets from the records and checks each one. It runs
with ``make unit UNIT=strm SEED=n`` in about two seconds after the build. Both
FEC modes are run with:

* every packet length from 0 to 138 bytes, with full beats and with random
  ``tkeep`` patterns, including beats with no kept bytes and empty last beats;
* random packets of 1 byte to 4 KB with changing backpressure;
* the goodput and rate runs in the table above, and an input rate run with
  8 kept bytes a beat (one beat accepted every cycle);
* single packets on an idle input with every ``tkeep`` style and the lengths
  around the chunk size limits;
* link-down after every chunk position of a 700-byte packet, counted on the
  input side and on the output side, with the two sides going down up to 3
  cycles apart;
* a reset in mid-traffic, with and without the link down afterwards, and a
  beat offered in the first cycle that the source may drive after reset.

In every run, a first beat that is taken after 8 cycles without beats,
records or link-down, and that holds a kept byte or ``tlast``, must give a
record with ``sop`` at byte 0 in the next cycle.

At the output, a 40-byte and a 200-byte packet on an idle pair must put their
first beat on ``m_axis_tvalid`` one cycle after the handshake of the record
that brings its 65th byte or its end. In the 1 KB and 4 KB goodput runs the
output must take every record in the cycle it is offered.

Around a link-down, a packet may be lost or truncated but never merged,
repeated or reordered, and every packet that was not in flight must arrive
exactly. The checker ``ura_strm_checker`` is bound into both modules. It
checks AXI4-Stream stability on both sides, record stability, quiet outputs
in reset, the chunk size and ``split`` rules at the input, ``tready`` while
the link is down, and at the output the ``tkeep`` rules, zero null bytes and
the packet's timestamp on every beat. The drop counts of
both modules must be nonzero by the end of the run.
