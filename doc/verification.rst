Verification
============

The top-level testbench runs two adapters, A and B, back to back. Each
adapter's transmit lanes feed the other's receive lanes through a channel
model, and each side has its own AXI4 host on the subordinate port, its own
AXI4 memory on the manager port and its own firmware on the APB port. One
transaction-level reference model predicts what every port should see and the
byte image of every slot on the lanes. The model and the tests were written
from the interface specification alone, without reading the RTL, so a
disagreement between the two is settled by the specification.

Testbench structure
-------------------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - component
     - job
   * - ``tb_top``
     - 64 MHz clock, one active-low reset per adapter, the two ``ura_top``
       instances, the test sequences, a cycle watchdog and the final verdict
   * - ``ura_tb_channel``
     - one per direction. Drives ``phy_tx_ready`` at 2.048, 1.024, 0.512 or
       0.256 Gb/s per lane (ready every cycle, or one cycle in 2, 4 or 8) and
       delivers each taken word on its receive lane after a per-lane skew of 0
       to 3 cycles, keeping each lane in order. It can damage words on the
       way (see `Error injection`_) and counts the flits it damaged. All
       damage is off unless a test turns it on. It can also thin
       ``phy_tx_ready`` at random, on top of the rate pattern
   * - ``ura_tb_axi_host``
     - issues reads and writes with random AR, AW and W gaps and random
       RREADY and BREADY stalls, up to 32 of each outstanding. W beats follow
       AW order, and a share of bursts offer their first W beat before their
       AW. It hands every accepted AR, AW and W beat and every R beat and B
       to the model, checks that R and B hold still until taken, that no W
       beat is taken before its AW, and that the subordinate accepts nothing
       while its adapter is in reset
   * - ``ura_tb_axi_mem``
     - answers reads in order per ID with data that is a fixed function of
       side and byte address, with random ARREADY stalls, RVALID gaps and
       start delays. It picks a random ID among the bursts ready to go, so
       bursts of different IDs come back out of issue order. Writes get random
       AWREADY and WREADY stalls, and B responses come back after a random
       delay in any order across IDs. Writes to pages with address bits 47:46
       both set get DECERR, so a write response is seen to travel back
       unchanged, and every read beat is OKAY. A test can also have those
       pages answer reads with DECERR, and pages with bits 47:46 at 01
       answer writes and read beats at address bit 4 with EXOKAY (see
       ``axi_responses``). It
       takes W beats only for an accepted AW and fails a WVALID with no AW
       accepted or on AWVALID
   * - ``ura_tb_stream_src``
     - one per side on ``s_axis``. Sends packets of a set length, either
       dense (every byte lane kept, the last beat packed from byte 0) or
       sparse (a random set of byte lanes per beat, some beats with none, and
       now and then a ``tlast`` beat with no bytes). ``tuser`` carries the
       timestamp on the first beat and random values on the others. A dense
       packet can also be forged, so that its bytes become lane words in the
       flits (see ``notice_payload_all_beats``), and a packet can have no
       kept bytes at all, in one to three beats
   * - ``ura_tb_stream_sink``
     - one per side on ``m_axis``, with random TREADY stalls. Hands every beat
       to the model and checks that a beat holds still until taken
   * - ``ura_tb_msg``
     - one per side on the message ports, with random gaps on ``msg_in`` and
       random stalls on ``msg_out``
   * - ``ura_tb_fw``
     - APB tasks ``apb_read`` and ``apb_write`` and the firmware calls
       ``ura_link_up``, ``ura_link_down``, ``ura_parse_slot`` and
       ``ura_parse_entry`` with the arguments of the C header, plus the
       default parser table and a link state poll. Writes drive
       ``apb_pstrb`` 0xF, but for ``apb_write_strobed``, and every access
       leaves the bus idle for a cycle, but for ``apb_back_to_back``, which
       runs a list of accesses with ``PSEL`` held high
   * - ``ura_tb_phy_mon``
     - one per direction on the transmit lanes, ahead of the channel, so it
       checks what the transmitter sent and never sees the channel's damage.
       It locks onto the first marker beat after the link is ACTIVE, checks
       every later marker (tag, lane number, count, XOR check byte) at its
       fixed beat position, rebuilds flits from the flit beats and hands them
       to the flit checker through the transmitter's lane map at 16, 8 or 4
       lanes. It follows a recovery by locking again on the next marker beat
       (see `Lane tests`_). It also counts flit words that look like marker,
       training, deskew or CONFIG words, per lane
   * - ``ura_tb_pkg``
     - the register map, GF(2^8) arithmetic and the FEC encoder, slot
       encoding from the default layouts, the reference model and the flit
       checker, the lane map of one beat that the channel and the monitor
       share, and the latency probe of the AXI host and memory ports
   * - ``ura_tb_cover``
     - one per side, bound into ``tb_top``. Samples the cover points seen
       from the testbench: flit types sent and received, width, FEC mode
       and lane rate of every DATA flit, and a lane failure during a replay
       (see `Cover points`_)
   * - ``zlib_dpi.c``
     - zlib ``crc32`` through DPI-C, the reference for every flit CRC

Every test starts the same way. Both adapters are reset, the ``ID`` register
is read, the default parser table is programmed on both sides for the FEC mode
in use, both sides call ``ura_link_up(16, 2'b11, SSC3)`` and firmware polls
``LINK_STATUS`` until it reads ACTIVE. A side that is not ACTIVE within 200,000
cycles fails the test. Traffic starts once both monitors have locked onto a
marker.

Reference model
---------------

The model keeps three kinds of expectation, each in the order the
specification guarantees.

.. list-table::
   :header-rows: 1
   :widths: 25 30 45

   * - expectation
     - filled when
     - checked when
   * - read outstanding at a host, per side
     - the host's AR handshake
     - every R beat at that host. The beat must belong to the oldest read of
       its ID, carry OKAY, carry the memory bytes of the far side in its
       active byte lanes, and carry RLAST on exactly the last beat
   * - AR at the far manager, per direction
     - the host's AR handshake
     - every AR handshake at the far memory, in exactly the order the host
       issued them, all ten attributes compared
   * - slot on the lanes, per direction and channel
     - the host's AR, AW and W handshakes, the memory's R and B handshakes and
       the message input's handshake
     - every slot the flit checker parses, byte for byte against the default
       layout encoding of the expected record. Stream slots are checked as
       chunks (see `Stream`_)
   * - write outstanding at a host, per side
     - the host's AW handshake
     - every B at that host. The B must belong to the oldest write of its ID,
       come after that write's last W beat and carry the far memory's
       response
   * - AW and W beat at the far manager, per direction
     - the host's AW and W handshakes
     - every AW and W handshake at the far memory, in host order. A W beat
       must carry the same strobes and last flag, and the same data in every
       strobed byte lane
   * - packet, per direction
     - the stream source's first beat, growing with every beat it sends
     - every chunk slot on the lanes and every beat at the far sink
   * - message, per direction
     - the message input's handshake
     - every ``msg_out`` handshake at the far side, in order

The flit checker parses the slot stream across flits in sequence order. It
skips the credit block of DATA_CREDIT flits, follows slots that straddle two
flits and treats the rest of a payload after a NOP as padding that must be
zero. For every flit it checks the CRC against zlib, the six FEC check bytes
against its own encoder, the flit type, the DATA sequence numbers (0, 1, 2 and
so on from a fresh start) and the ACK field. NULL and NAK flits must carry E
in the sequence field and E mod 64 in the ACK field, E must never move back or
pass the DATA flits the peer has sent, and the ACK field must never move back.
A NAK and the replay after it are legal even on a clean channel, because a
receiver with a full payload FIFO drops and NAKs. A replayed DATA flit must
fall within the last 63 sequence numbers and repeat its first payload byte for
byte, except for the credit block of a DATA_CREDIT flit.

The credit block rule of the specification is checked in two parts. The
checker numbers the new DATA flits since the last block of any flit type.
Replayed flits are not numbered, and only those that carry a block restart the
numbering.

* A new DATA_CREDIT flit numbered 5 or more was opened after the last block
  went out, so that block is the one it was due against. Its counts must differ
  from that block, and up to ``CREDIT_INTERVAL`` one of them must have grown by
  a quarter of its queue depth.
* A new DATA flit numbered k without a block means that no block was due when
  flit k-3 was sent. The freed counts inside the sender are not visible, so we
  take as their lower bound the records its ports have taken from its receive
  queues (AR, AW and W at the manager, R beats at the host), as the model
  counted them when the last beat of flit k-6 left the PHY. At most three
  flits lie between the retry unit and the PHY, so those records were freed
  before flit k-3 was sent. If one count has passed its value in the last block
  by a quarter of the depth, or, for k over ``CREDIT_INTERVAL + 3``, at all,
  the test fails. B, stream and message counts are left out, because their
  ports also complete transfers without the link.

The longest runs of DATA flits without a block, with and without replays, are
printed at the end of every test. They have no bound of their own, since a
one-way stream with an idle return path sends no block at all.

Credit is checked from the wire alone. For each channel the checker counts
the slots sent in one direction and follows the freed counts in the credit
blocks coming back. A freed count must never move back, never pass the slots
sent, and the slots sent less the freed count must never exceed the queue
depth. Exactly-once delivery follows from the ordered queues above. Every
expectation is consumed exactly once, and at the end of a test every queue
must be empty and ``IRQ_STATUS.PROTOCOL_ERROR`` clear on both sides.

The error counters are cleared at every link-up and read at the end of a
test. On a clean channel ``CRC_ERR``, ``FEC_UNCORR``, the three
``FEC_CORR_WAY`` counters, ``PROTOCOL_ERRORS`` and ``RECOVERIES`` must read
zero. Tests that damage flits allow the first five, but ``PROTOCOL_ERRORS`` and
``RECOVERIES`` must still read zero. All sixteen counters are printed, so the
NAKs and replays caused by a full payload FIFO can be seen in the log.

Every test with a recovery allows the first five as well, on a clean channel
too. The side still ACTIVE takes the training words of its recovering peer
for flits until its next marker beat, drops them as damaged and counts them,
and some of them even count as corrected. For example, ``table_write_recovery``
seed 1, whose four recoveries are all asked for by firmware, ends with
``FEC_UNCORR`` 228 and 61 way corrections on side A and 156 and 34 on side B.
The interface specification does not say whether such beats count, so no
test holds them to zero.

The FEC encoder solves for the two check symbols of each way directly. With A
and B the sums of the data symbols and of the data symbols times alpha^j, the
check symbols at positions p and p+1 are c(p+1) = (A + B alpha^-p) / (1 +
alpha) and c(p) = A + c(p+1). At start-up the model checks that zlib gives
0x35A36DFD for 54 zero bytes and that its encoder leaves zero syndromes on
random flits.

Error injection
---------------

The channel follows the marker framing of the words it takes, exactly as the
monitor does, so it knows where every flit starts and can read its header
before damaging it. Any of these can be combined.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - kind
     - behaviour
   * - random bit errors
     - every bit of every lane word, spares and marker beats included, is
       flipped independently at the set rate (1e-5 unless the test sets
       another). The distance to the next error is drawn from the geometric
       distribution, so a low rate costs almost nothing per beat
   * - bursts
     - a run of inverted words on one lane
   * - aimed errors
     - up to three independent settings, each inverting chosen flit bytes of
       flits of chosen types (NULL, DATA and DATA_CREDIT, NAK), optionally
       only with a given sequence field, after skipping a number of matches,
       one match in every n, up to a count
   * - stuck lanes
     - a lane that carries one fixed word
   * - dead lanes
     - a lane whose valid stays low, so its words never arrive
   * - lane failure
     - a lane becomes stuck or dead now or at a chosen cycle
   * - aimed word error
     - one bit flipped in the first word on a chosen lane whose masked bits
       match a value, in any link state (training, deskew and CONFIG words,
       the first marker)
   * - lane damage
     - one bit flipped in the word of every flit that uses a chosen transmit
       lane, so each such flit has one correctable symbol
   * - lane reversal
     - transmit lane l arrives on receive lane 17-l

A flit counts as damaged when any of its bytes differs on arrival. For each
damaged flit the channel records the type, the sequence field and the damaged
symbols, and with FEC on sorts it as correctable (at most one damaged symbol
in every way) or not. Note that inverting a single byte damages one symbol,
which FEC corrects, so an aimed error that must cause a drop hits two or more
symbols of one way. The tests use bytes 20, 23 and 26 (three symbols of way 2)
or the CRC bytes 54 to 57 (54 and 57 are both in way 0).

Errors are turned on only after both monitors have locked, because a bit
error in the first marker beat after CONFIG takes the link down (see the lanes
unit notes).

In ``ber_1e5`` a damaged flit counts as corrected without replay unless the
receiver dropped it. The receiver counts every drop for a failed FEC way or
CRC in ``FEC_UNCORR`` or ``CRC_ERR``, and each such drop costs a NAK and a
replay, so the metric is the damaged flits less those two counters over the
damaged flits. NAKs for a full payload FIFO are left out of it, because they
occur on a clean channel too. The test also checks that the counted
corrections lie between the damaged ways of correctable flits and all ways
with a single damaged symbol, and that the drops are at least the flits the
channel made uncorrectable.

Stream
------

A packet's chunk bytes are its 8-byte timestamp followed by its kept bytes in
order. The flit checker reads the length of a last or full-control chunk from
its count once its first three bytes have arrived, then hands every stream slot
to the model. The model checks the slot header against the default layout
(``sop`` alone in a first chunk, ``eop`` and a count of 1 to 49 or 55 in a last
chunk, a count of 1 to 48 or 54 and a ``split`` inside the chunk in a
full-control chunk, the byte 56 field zero), the slot length against the
count, and every chunk byte against the packet. A packet must end exactly
where an ``eop`` or a ``split`` says, a new packet may start only where no
packet is open, and its timestamp must lie wholly inside the chunk. Which
chunk kind the input picks for a given packet depends on timing, so the model
accepts any kind that follows these rules.

At the sink every beat must carry the packet's timestamp in ``tuser``, every
beat but the last must keep all 64 bytes, the last must keep bytes packed from
byte 0, and the bytes must match the packet. ``tlast`` must come exactly after
the packet's last byte, except for a packet that was in flight when the link
went DOWN, which may end early.

Reset and link DOWN with every port busy
----------------------------------------

When a side is reset or the link goes DOWN, every expectation in flight
becomes optional. A read or write outstanding at a host may then complete
normally or with SLVERR, and an OKAY response more than two cycles after its
side's firmware has read DOWN fails the test. Reads must stay SLVERR once one
beat was. Packets and messages in flight may be lost, and a packet open at the
sink may end early with ``tlast``. Transfers a side accepts while its link is
known to be DOWN must complete with SLVERR (AXI) or never arrive (stream and
messages). At the far memory a W beat with all strobes clear is accepted in
place of an expected beat once the link is lost, and after one such beat every
later beat of that burst must have its strobes clear too. The memory keeps
checking that an AW on AWVALID stays until it is taken.

The drop counters ``STRM_IN_DROPS``, ``STRM_OUT_DROPS``, ``STRM_TRUNC`` and
``MSG_DROPS`` are not part of the common end check. ``csr_counters`` and
``reset_first_cycle`` clear them and expect exact values, and the other tests
do not read them.

Reset
-----

In ``reset_mid_traffic`` one adapter, chosen at random, is reset together
with its own host and memory while reads flow both ways. Reads outstanding at
the other side, and reads it accepts before its link is up again, may then
complete with OKAY and correct data or with SLVERR. Once a read has had an
SLVERR beat, all its later beats must be SLVERR. An OKAY beat more than two
cycles after firmware has read DOWN fails the test, and at least one
outstanding read must see SLVERR. The reset side's host puts a
read on ARVALID for the first cycle after reset ends. Its link is DOWN, so
that read must complete with SLVERR on every beat. After the surviving side
has drained and reads DOWN with ``IRQ_STATUS.LINK_DOWN`` set, both sides are
brought up again and traffic is checked as in the other tests.

Dense and sequenced format sets
-------------------------------

``tb_top`` has a ``FORMAT`` parameter that it passes to both adapters, and a
second build with ``-GFORMAT=1`` runs the same tests with the dense set (the
gate runs only the tests of ``dv/tests/regress_seq.list`` on it). The
firmware then writes the dense entries of the formatter notes over the default
table, and the flit checker turns every expected slot into its dense form
before comparing. The model keeps predicting default slot images, because the
dense layouts carry the same records and stream slots are the same in both
sets. A dense short AR or AW slot (type 12 or 13) is sent only when address
bits 63:32, qos and region are all zero, so random reads reach it rarely.

A third build with ``-GFORMAT=2`` (``make test TEST=name FORMAT=seq``, folder
``build/tb_seq``, or ``build/tb_seq_gate`` for a test of
``dv/tests/regress_seq.list``) runs the sequenced set. Its firmware writes the
sequenced entries of the formatter notes, and the flit checker adds the check
field to every expected AR and AW slot and gives messages their dense form.
The regression runs only the tests in ``dv/tests/regress_seq.list`` on this
build, seeds 1 and 2 of the
read, write, stream, message, bit error and lane-degrade tests and seed 1 of
``latency_all_kinds``. That test holds every set to the same latency targets,
and on this build it fails as a listed known issue.

Formatter and parser testbench
------------------------------

``make unit UNIT=fmtprs`` connects the formatter to the parser the way the
link does, without the retry and lane units in between. It holds one formatter
for each of the three shipped sets and one for each of three random ROM
images, passed in through the ``IMAGE`` parameter. The formatters not under
test are held down. The parser table is written over APB through the register
file, whose link state input the testbench drives.

The random images come from a constant function with its own xorshift
generator, seeded by the testbench parameter ``IMAGE_SEED`` (1, 2 and 3 by
default), so each is a parameter constant. In each FEC half every channel gets
two programs of two to eight words: up to two accumulator words, a start word
of a random type, up to three words writing into the slot, and at most one
branch (a compare-branch or a count branch) at any of those words. A branch
before or at the start word leads to a second start word, a branch after it to
more words into the same slot. Ops, sources, widths, bulk moves and inserts
are random within the slot, the type nibble is left alone, and every slot type
has one random length per FEC mode. Every entry of a channel and kind points
at one of its two programs. The testbench builds the same images again at run
time, checks that they equal the parameters, and reads its model words from
them.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - part
     - job
   * - microcode model
     - runs every record through the programs of the formatter notes, written
       out word by word in the testbench (the AXI and message words that the
       notes give only as layouts are written to match them), or through the
       words of a random image, with its own interpreter of the word fields
       and its own accumulator, which it keeps from record to record. The
       program is entered at the address that the entry table of the notes,
       or of the image, gives for the record kind. Every slot a shipped set
       makes is compared with an encoder of the layout tables before it is
       used
   * - entry check
     - the entry word that the formatter picks in t1 (``entry_fetch``) must
       be at the model's entry point, and for the default and dense sets the
       model must run exactly one word
   * - flit model
     - takes the front flit at random or held rates, raises
       ``rty_fmt_credit_due`` at random and lowers it after a flit with a block
       or while the link is down or requests are off, fills the credit block
       with random bytes and queues the payload for the parser, writing it
       only while ``prs_rty_room_r4`` is high
   * - slot check
     - rebuilds the slot stream from the flits taken and compares every byte
       with the model's slots, in order. Padding after a NOP and payload bytes
       past the payload length must be zero. A block may only come while one
       is due, and at most three flits go out without one after it is raised.
       The count restarts whenever no block is due
   * - record check
     - every parser record is compared with a parser model of the table as
       written (length, channel, eight fields, next state)
   * - table check
     - every write is read back and compared with ``csr_prs_table``. Only
       the entries that differ from the table in place are written, and the
       whole table is read back after the refused writes

Each of the six runs of a shipped set (default, dense and sequenced, FEC on
and off) goes through these steps:

1. The table of the set is written. Writes while the link is in each
   state other than DOWN, and ``PRS_CTRL`` writes with ``LEN_BASE`` 59 to 63,
   must get PSLVERR and change nothing. ``LEN_BASE`` 52 and 58 are taken in
   both FEC modes.
2. 300 random records of every kind, including all four stream chunk kinds
   and counts near the top of their range, with random gaps, take rates,
   parser write rates and credit requests. Every record must come out equal
   to the one that went in.
3. An offset sweep places a full-payload stream chunk, a partial W slot, a B
   slot and a long message slot at every payload offset. Filler slots are
   sent with the take held so that they pack without padding. This puts a
   field insert across the flit boundary (partial W at the last two bytes, B
   at the last byte, the FEC-off chunk tail inserts at offsets 1 to 4).
4. Three random legal tables, 200 records each. Both states get every entry,
   the length may come from the type nibble, fields may be narrowed or
   dropped, and the next state is random, so the state changes on most slots.
5. Four protocol errors: every entry of one channel left invalid, a state 1
   entry left unprogrammed after an AR that sets state 1, a slot type of 14
   or 15 written into a slot start on the way to the parser, and an R entry
   with a length of zero. The records before the bad slot must come out, none
   after it, ``bad_slot`` or ``bad_length`` must pulse once, and
   ``IRQ_STATUS.PROTOCOL_ERROR`` and ``PROTOCOL_ERRORS`` must show it.

A random image gets a table with its slot lengths, a channel for each type
and random fields, some reaching past the slot end, and 800 random records
with random gaps, take rates, parser write rates and credit requests in each
FEC mode. Every slot is compared byte by byte with the model, and every parser
record with the parser model of the table.

Each shipped set and FEC mode must see every record kind that a channel can have:
short and upper AR, AW and message records, W records with all strobes and
strobed ones, the four chunk kinds, and with FEC off the two tail kinds of
52 to 55 bytes.

The testbench prints how often each word operation ran and how many words
each record took. The run fails if a shipped set never runs an operation that
its programs use, or runs one that none of them uses, and if the random images
together never run one of the operations below other than count saturation.
It also fails if the sequenced set or a random image never accepts a record
in the cycle of a taken branch, which is the record that waits in the hold
register.
The formatter unit testbench
also executes 20,000 random legal words against its own model of the word
encoding, where the op, its source and the branch condition are drawn at
random with equal chances and every result is checked, but the operations are
not counted.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - operation
     - run by the programs
     - covered in
   * - insert from the record
     - every set
     - ``fmtprs`` and ``fmt``
   * - insert of an immediate
     - dense and sequenced long message
     - ``fmtprs`` and ``fmt``
   * - bulk move
     - every set
     - ``fmtprs`` and ``fmt``
   * - extract, mask, add, insert from the accumulator
     - sequenced address and B programs
     - ``fmtprs`` (sequenced set, random images) and ``fmt``
   * - compare-branch taken and not taken
     - sequenced W and message programs
     - ``fmtprs`` (sequenced set, random images) and ``fmt``
   * - count branch taken and not taken
     - none
     - ``fmtprs`` (random images) and ``fmt``
   * - count saturation
     - stream chunk lengths
     - ``fmt`` random words

No count reaches its saturation value in ``fmtprs``, because the stream
front end never asks for more than a chunk holds.

Seeds 1 to 3 pass in the plain and the instrumented build (``COVERAGE=0``
and ``COVERAGE=1``). Every slot kind of the sweep was placed at every payload
offset in the six runs of the shipped sets, at most three flits went out after
a block was requested and before it came, and 58 (seed 1) and 68 (seed 2)
slots put a field insert across the flit boundary. Each random image ran 800
records in each FEC mode, and together they ran every operation of the table
above except count saturation. The sequenced set took 1,037 branches in seed 1
and accepted 812 records in the cycle of a taken branch, which then waited in
the hold register, and the random images 163, 184 and 60.

The clocked processes of the testbench (dispatch, flit model, link) draw from
their own generators seeded from ``SEED``, so the stimulus does not depend on
the order in which a build runs them at a clock edge. With one shared
generator the instrumented build drew a different test from the plain one for
the same seed. Seeds 1 to 3 print the same results in both builds. A formatter with ``seq_busy`` cut to
``redirect_q && exec_continues`` (mutant M18) fails seed 1 in the sequenced
set, where the checker sees a second slot opened by one record. A formatter
whose dense short AR program was moved one address down behind an empty word
sends the same slots after one more word. With it, seed 1 failed on the entry
check alone (this probe was run before the sequenced set was added).

Lane tests
----------

The lane tests bring the link up themselves with ``ura_link_up(lanes,
spare_mask, fec)`` on both sides, as firmware would, and then fail lanes
under read traffic in both directions. A failed lane is a transmit lane whose
word the channel replaces with a fixed word (zero or random) or whose valid it
holds low, now or from a chosen cycle on. The reference model and the flit
checker stay as they are through a recovery, so every read must still
complete with OKAY and the right data, every AR must reach the far memory
once and in order, and every replayed flit must repeat its first payload.

The monitor and the channel need the transmitter's lane map to rebuild flits.
The interface specification gives it only for 16 lanes with no repair, so the
tests use the map of the lanes unit notes (Repair and degrade), which reads as
follows.

* The usable lanes are the good transmit lanes 0 to 15 and the enabled spares
  (lane 16 for ``SPARE_MASK`` bit 0, lane 17 for bit 1), in ascending order.
* The width is 16 when there are at least 16 usable lanes and the cap allows
  it, else 8 when there are at least 8, else 4 when there are at least 4. With
  fewer than 4 the direction goes to DOWN.
* Logical lane ``k`` is the ``k``-th usable lane.
* Lane reversal happens in the channel, after the transmitter, so it does not
  change the map. A failed transmit lane ``t`` is receive lane ``17 - t``
  when the channel reverses.

A new map takes effect at the first marker beat after the transmitter has
left the flit framing. The monitor sees the transmitter leave when a beat
carries training, deskew or CONFIG words with good check bytes on at least 16
of the 18 lanes, or when the marker position holds such words or zero
words. A flit cut short by the recovery is not checked, because the receiver
never takes it and it is replayed after the recovery. In tests outside this
group, a transmitter leaving the framing fails the test. Both directions must
leave the framing and lock again for each lane event, both sides must read
ACTIVE, and then ``LINK_STATUS`` must show the expected ``TX_WIDTH``,
``RX_WIDTH`` and ``RX_REVERSED`` and ``LANE_GOOD`` must show exactly the
failed lanes, in receive lane numbers. ``RECOVERIES`` must equal the number of
lane events on both sides, ``IRQ_STATUS.RECOVERY`` must be set and
``IRQ_STATUS.LINK_DOWN`` clear. The test then clears ``RECOVERIES``, since the
common end check wants it zero.

Spare lanes that are not in use must carry zero words in flit beats. The
specification asks the same of lanes 0 to 15 that are not in use at 8 or 4
lanes, but the monitor does not check them. ``ura_lan_checker`` asserts that
every lane out of use carries a zero word after each flit load.

.. list-table::
   :header-rows: 1
   :widths: 22 58 20

   * - test
     - what it checks
     - status
   * - ``degrade_16_to_8``
     - spares enabled, three lanes fail one at a time in each direction under
       traffic: two repairs onto the spares, then 8 lanes
     - passes
   * - ``degrade_8_to_4``
     - no spares, one failure (8 lanes) and then eight lanes at once (4 lanes)
       in each direction under traffic
     - passes
   * - ``repair_one_spare``
     - one spare enabled at random, one failure per direction, 16 lanes kept
     - passes
   * - ``repair_two_spares``
     - two failures per direction, one at a time, 16 lanes kept
     - passes
   * - ``fail_no_spare``
     - no spares, one failure per direction degrades it to 8 lanes
     - passes
   * - ``reversal``
     - both directions reversed, then each alone, then both at 8 lanes, with
       ``RX_REVERSED`` checked on both sides
     - passes
   * - ``reversal_repair``
     - both directions reversed, repairs in both, including transmit lane 0,
       which arrives next to the spares
     - passes
   * - ``skew_each_lane``
     - 3 cycles of skew on each of the 18 lanes in turn with the others at 0,
       and the reverse, at 16, 8 and 4 lanes
     - passes
   * - ``lane_fail_mid_replay``
     - ``MARKER_INTERVAL`` 8, ``MARKER_ERR_LIMIT`` 1, A->B at one ready in 8.
       A DATA flit and its first NAK are lost, and a lane fails while A
       replays the window. The last DATA flit before the recovery must be a
       replay short of the window end, and flits sent before must be sent
       again at 8 lanes after it (up to three attempts to place the failure)
     - passes
   * - ``recovery_full_queues``
     - host A stalls RREADY and memory A stalls ARREADY until side A's R and
       AR receive queues hold 64 and 16 records (counted from the wire), then
       a lane fails in each direction in turn
     - passes
   * - ``fec_change_active``
     - ``ura_link_up`` with FEC off at side A while ACTIVE with FEC on and
       reads in flight. Both sides must reach DOWN without the training
       timeout (``TRAIN_TIMEOUT`` 40,000), every read must complete, and the
       link then comes up with FEC off, latched, and carries traffic
     - passes
   * - ``tx_ready_throttle``
     - ready one cycle in 8, 4 and 2 and at random, with different patterns
       per direction, at 16, 8 and 4 lanes
     - passes
   * - ``bringup_ber``
     - 50 bring-ups with random errors at 1e-5 on every lane, each reaching
       ACTIVE at 16 lanes with every lane good and no return to DOWN
     - passes
   * - ``bringup_bit_errors``
     - the training and deskew word kinds and every distinct CONFIG word seen
       on one lane in a clean bring-up, and the first marker, each hit by one
       bit error in its own bring-up, which must reach ACTIVE at 16 lanes
       without DOWN
     - passes
   * - ``lane_corr_physical``
     - both directions reversed and a spare in use after a repair. Bit errors
       on transmit lane 16 and then on a random lane in use must move only
       ``LANE_CORR[17 - t]`` at the receiver, by exactly the damaged flits
     - passes
   * - ``peer_down_below_4``
     - no spares, A->B goes to 8 and then 4 lanes, then the last 4 fail with
       reads outstanding at both hosts. Both ``LINK_DOWN`` interrupts must
       rise within two marker periods of each other, and both hosts must see
       SLVERR
     - passes
   * - ``ber_marker_window``
     - 200,000 cycles of traffic at each width with random errors at 1e-5 on
       every lane, no recovery, every lane good, and some marker check
       failures counted
     - passes
   * - ``notice_payload_all_beats``
     - a 60,000-byte dense packet whose bytes put link-down notice words into
       flit words 1 to 12 (in rounds 2 and 3 a training word on one of
       them), each naming its own lane with a beat count one up in every
       flit. The receiving side starts a recovery while it flows, by a
       link-up request just after its own marker beat (rounds 1 and 2) or by
       a dead lane (round 3), three rounds each way. Neither side may read
       DOWN, and every transfer must be delivered. The firmware polls
       ``LINK_STATUS`` with 4 idle cycles between reads, so that the link-up
       request and the state waits get the APB port
     - passes on seeds 1 and 2, about 4 seconds each
   * - ``recovery_single_replay``
     - ``MARKER_INTERVAL`` 8, ``ACK_TIMEOUT`` 300, 0.256 Gb/s, reads both
       ways. An A->B lane dies with DATA flits unacknowledged. A must count
       one replay (beyond those its NAKs explain) and the A->B lanes must
       carry one, and neither side may count an ACK timeout. The test fails
       as a stimulus fault if A's ACK-less time is not over ``ACK_TIMEOUT``
       or its part outside training is not under it (512 ACK-less cycles,
       128 of them outside training, on seeds 1 and 2)
     - passes
   * - ``recovery_one_replay``
     - ``MARKER_INTERVAL`` 8, ``ACK_TIMEOUT`` 100, 0.512 Gb/s, R data A->B.
       B asks for a recovery with ``ura_link_up`` while A streams to it. A
       must count exactly one replay and the A->B lanes must carry exactly
       one, B may count at most one, and neither side may count an ACK
       timeout. The test fails as a stimulus fault unless the recovery takes
       more than twice ``ACK_TIMEOUT``
     - passes
   * - ``notice_lookalike_payload``
     - dense packets both ways whose chunks put training words on lanes 1
       to 3 and link-down notice words on lanes 4 to 12, with beat counts
       stepping by one from flit to flit. Each side in turn asks for a
       recovery while they flow, six rounds at 2.048, 1.024 and 0.512 Gb/s.
       Every recovery must end ACTIVE with no DOWN, and both monitors must
       have seen the forged training words on lanes 1 to 3
     - passes
   * - ``lane_dies_lock_wait``
     - ``MARKER_INTERVAL`` 32, ``TRAIN_TIMEOUT`` 20,000, every kind of
       traffic both ways at full rate, both spares enabled. One side asks
       for a recovery, and once the other reads RECOVERY and every live
       lane in ``LANE_LOCKED``, one of its receive lanes in use dies 12 to
       70 cycles after the request, while it still waits on the locked set.
       The lane is stuck at zero with valid high in one round each way, then
       silent with valid low in one round each way. Every recovery must end
       ACTIVE with no interrupt from ``LINK_DOWN`` or ``TRAIN_TIMEOUT``
       (both enabled), the first CONFIG record the receiver sends must offer
       exactly the live lanes, and the lane must be out of ``LANE_GOOD`` with
       a spare in its place at 16 lanes. No SLVERR, truncated or dropped
       packet or dropped message is allowed. The round fails as a stimulus
       fault if the receiver had sent its locked bit before the lane died
     - passes on seeds 1 and 2, about 1 s of CPU time each. Before a lane
       that stops delivering left the locked set, the dead lane stayed in
       it and both seeds went DOWN on the training timeout, 20,000 cycles
       after the request
   * - ``lane_dies_deskew``
     - the same, with the lane dying as the peer's transmitter sends its
       first deskew word, so that the lane takes no part in the receiving
       side's alignment. The round fails as a stimulus fault if the
       receiving side sends its first deskew words more than 8 cycles after
       the death (the lane could then unlock before DESKEW) or CONFIG words
       within 8 cycles of it. A lane that dies after alignment is not
       tested here. At full rate the receiving side often leaves DESKEW
       fewer than 8 words after its alignment, before a dead lane can
       unlock, so the outcome would depend on timing
     - passes on seeds 1 and 2, about 1 s of CPU time each. Before a lane
       that stops delivering left the set in DESKEW, both seeds stayed in
       DESKEW until the training timeout, 20,000 cycles after the request
   * - ``late_lane_reduced_rate``
     - ``MARKER_INTERVAL`` 64, a beat every 4 cycles, receive lane l skewed
       by l mod 4 cycles in both directions. The first 40 training words of
       lane 3 each way arrive with a beat count bit flipped, so lane 3 locks
       about 40 beats after the others, with no spare enabled. Then the same
       with the first 60 words of lane 5 and both spares. Each side must
       send its locked bit no earlier than ``MARKER_INTERVAL`` + 63 beats
       (508 cycles) after the testbench saw the late lane take its fourth
       good training word in a row, and the link must come up at 16 lanes
       with every lane in ``LANE_GOOD``
     - passes on seeds 1 and 2, with the locked bit 520 cycles after lane 3
       locked and 522 after lane 5. Before the wait was counted in beats,
       both sides sent it 136 cycles after their other lanes locked and
       before lane 3 locked, and came up at 8 lanes with ``LANE_GOOD``
       0x3FFF7
   * - ``payload_training_reduced_rate``
     - ``MARKER_INTERVAL`` drawn from 132 to 252, a beat every 4 cycles, the
       skew above, FEC on, 16 lanes. A dense packet whose chunks put
       training words with the locked bit set on lanes 1 to 3 and notice
       words on lanes 4 to 12, beat counts one apart from flit to flit, and
       the receiving side asks for a recovery one beat after its own marker
       beat, so the sender stays ACTIVE until its next marker beat and
       forges until its window of unacknowledged flits is full. Each side in
       turn, until the sender has stayed ACTIVE for at
       least half a marker period after a request and forged at least 32
       beats in that time (up to three rounds per side).
       Every recovery must end ACTIVE with no DOWN and no ``LINK_DOWN`` or
       ``TRAIN_TIMEOUT`` interrupt, and every packet must arrive intact
     - passes on seeds 1 and 2 (``MARKER_INTERVAL`` 172 and 232), each
       sender staying ACTIVE 175 and 235 beats after the request and forging
       62 of them, as many as its window of 63 unacknowledged flits allows.
       Before the wait was counted in beats, side B went DOWN in the first
       round of both seeds
   * - ``config_stuck_bringup``
     - ``MARKER_INTERVAL`` 32, ``TRAIN_TIMEOUT`` 20,000, 16 lanes, both
       spares, FEC on, the channel straight or reversed by the seed. In a
       fresh bring-up, once the receiving side sends CONFIG, the peer lane
       on its receive lane 0 repeats the CONFIG word it carries (part 1 to
       6 of the first pass, drawn by the seed) with valid high at every
       beat. One round toward each side. Both sides must reach ACTIVE with
       no DOWN and no ``LINK_DOWN`` or ``TRAIN_TIMEOUT`` interrupt, the
       stuck lane must show marker errors and leave ``LANE_GOOD`` at 16
       lanes, and traffic must then run clean. The round fails as a
       stimulus fault unless the stuck word is a good CONFIG word held from
       the next beat for at least 16 beats
     - passes on seeds 1 and 2. Before CONFIG parts were read only from
       lanes whose parts follow, seed 1 went DOWN on the training timeout
       (stuck part 3)
   * - ``config_stuck_recovery``
     - the same stick in CONFIG of a recovery that the peer asks for just
       after its own marker beat, with reads, writes, stream packets and
       messages running both ways (43 to 92 AXI transfers outstanding at the
       request). Every transfer must complete with OKAY and every packet and
       message arrive once, in order
     - passes on seeds 1 and 2. Before the mend seed 1 went DOWN on the
       training timeout, 20,000 cycles after leaving ACTIVE
   * - ``config_stuck_deskew``
     - seven damaged deskew words on one lane make the peer align late, and
       the lane sticks at the peer's first or second CONFIG word while the
       receiving side is still sending aligned deskew words. The receiving
       side leaves DESKEW 4 to 5 cycles after the first stuck copy, before 8
       stuck words can unlock the lane, so the lane is repaired from ACTIVE.
       The lanes unit testbench checks the drop in DESKEW itself
     - passes on seeds 1 and 2. Before the mend seed 1 went DOWN on the
       training timeout (stuck part 0)
   * - ``config_stuck_variants``
     - seven bring-ups with a stuck CONFIG word on the first record pass:
       the lowest read lane at part 0 with each direction at a beat every 2
       or 4 cycles and ``phy_tx_ready`` at 50 to 90%, the lowest read lane
       at part 7 with 8 lanes asked for, a middle lane with ``SPARE_MASK``
       0, a spare in use, both directions at once, one flipped bit in a
       CONFIG word of the lowest read lane with no stuck lane, and a
       reversed channel whose lowest read lane is an unused spare. Each
       round checks ACTIVE with no DOWN, the recovery count (none for the
       flipped bit and the unused spare), the widths and ``LANE_GOOD``
       against the lane map rule, then traffic
     - passes on seeds 1 and 2 at up to 141 us simulated. Before the mend
       the rounds with the lowest read lane stuck went DOWN on the training
       timeout

The peer bound in ``peer_down_below_4`` is two marker periods plus 64 cycles
between the two ``LINK_DOWN`` interrupts. It is looser than the bound the
interface specification gives for a training peer (``MARKER_INTERVAL`` + 3
beats plus 4 cycles after the first notice word of its third lane), which the
lanes unit testbench checks.

The interface specification gives the rules these tests check. No
flit payload may take a link DOWN. The ACK timer is held outside ACTIVE, so a
recovery causes exactly one replay, from the E the peer sends in CONFIG. A
flit that the decoder flags counts in ``FEC_UNCORR`` only, and ``CRC_ERR``
counts only flits whose decode passed (or FEC off) and whose CRC failed. The
notice test forges payload from the word format and the timing that the lanes
unit notes give, and measures how many forged beats the receiver met while it
recovered, so a stimulus that misses its window fails.

Assertions
----------

Every unit has a checker module in ``dv/sva`` that ends with a ``bind``
statement, so the checker is placed inside every instance of the unit it
checks. The unit testbenches list their own checkers in their ``tb.f``, and
the top-level file list ``dv/tb/tb.f`` lists all thirteen, so every top-level
test runs with every checker in both adapters (for example
``tb_top.dut_a.u_rty.u_rty_checker.a_replay_port``).

The retry and scheduler unit testbenches and the two top-level builds of the
dense format set (``tb_dense`` and the gate's ``tb_dense_gate``) are built
with ``URA_SRAM_MACROS`` and the SRAM models of ``dv/sram``, so they run the
RAM wrappers as they are synthesized, with every macro input copied on the
falling clock edge. The default and sequenced builds, the coverage build and
the other unit testbenches use the wrappers' behavioural arrays, so both forms
of the wrappers run in every gate.

A failing assertion prints its hierarchical name and the time, and the
simulation stops with an error, which the regression script counts as a
failure. To see every failure of a run, add ``+verilator+error+limit+1000``
to the simulator arguments.

.. list-table::
   :header-rows: 1
   :widths: 24 20 56

   * - checker
     - bound into
     - what it checks
   * - ``ura_ports_checker``
     - ``ura_ports``
     - AXI4 R and B held until taken, RLAST on the burst length of the AR,
       at most 32 reads and 32 writes outstanding on each side, AR and AW
       taken while a slot is free, no W beat before its AW, the port records
       to the scheduler held until taken, no ready towards the scheduler
       while the link is down, APB without wait states, the parser table
       unchanged and its writes refused while the link is not DOWN, messages
       held until taken, and every port quiet in reset and in the first
       cycle after it
   * - ``ura_strm_checker``
     - ``ura_prt_strm_in``, ``ura_prt_strm_out``
     - AXI4-Stream beats and stream records held until taken, chunk sizes
       within the slot kinds of the FEC mode, beats taken while the link is
       down, and contiguous TKEEP with only a last beat short on the output
   * - ``ura_vc_checker``
     - ``ura_vc``
     - credit conservation per channel against the peer depth loaded at
       CONFIG, no dispatch without credit or while the link is down, an offer
       withdrawn only at DOWN or CONFIG, no write to a full receive queue,
       per-channel order in both directions against shadow queues, and
       while a response channel is eligible at most the request weight in
       request grants and at most the request, stream and message weights
       together in other grants before a response grant
   * - ``ura_vc_ram_queue_checker``
     - ``ura_vc_ram_queue``
     - no read and write of one SRAM address in one cycle, reads only of
       written entries and writes only over read ones, the count equal to
       the SRAM entries plus the holding slots, the SRAM used only behind
       full holding slots, reads in flight equal to the holding slots still
       empty and returning in order, and the head offered whenever the queue
       holds a record
   * - ``ura_fmt_checker``
     - ``ura_fmt``
     - at most two records in flight and one slot per program, one-word
       stream programs, the front flit kept until the retry unit takes it,
       the credit block reserved only when a flit is opened and left zero,
       the packing window within three flits, a zero tail with FEC on, a
       window cleared by DOWN and no microcode ROM overrun
   * - ``ura_rty_checker``
     - ``ura_rty``
     - at most 63 flits unacknowledged, the oldest pointer never past the
       next sequence number, the expected sequence number stepping only on an
       accepted flit, no write to the parser without room, a take only while
       the lanes unit is ready, one port of the replay buffer per cycle, the
       replay state rules, every DATA flit sent inside the window, a replay
       that starts at a NAK's E or, on a timeout, at O and counts up from
       there, and an accept only of flit E
   * - ``ura_lan_checker``
     - ``ura_lan``
     - legal link state steps and status flags, the restart pulse only in
       CONFIG, the peer values only on the step from CONFIG to ACTIVE, the
       flit register handshake, marker words
       and their period, unused lanes at zero, a width of 4, 8 or 16 lanes,
       receive framing and no deskew FIFO overflow
   * - ``ura_itg_checker``
     - ``ura_itg_rx``
     - the composite GF(2^8) logarithm of each FEC way against a direct
       one, the two-stage valid pipeline and its clear at DOWN, results and
       events that agree, and no FEC event with FEC off
   * - ``ura_prs_checker``
     - ``ura_prs``
     - the payload FIFO (no write while full, count, head order, clear at
       DOWN, two tagged payloads leaving in order with their data, the head
       credit flag taken ahead), one framing outcome per slot, padding that
       ends the flit, a NOP at the slot position only at a flit start, and
       a halt after a protocol error
   * - ``ura_fifo_checker``
     - ``ura_fifo``
     - occupancy within the depth, ready and valid from the count, the count
       following pushes, pops and clear, and two tagged entries leaving in
       order with their data
   * - ``ura_strm_ring_checker``
     - ``ura_prt_strm_ring``
     - every byte read back equal to the byte last written at its ring
       position, so no write lands outside its own bytes
   * - ``ura_prt_skid_checker``
     - ``ura_prt_skid``
     - records leaving in the order they were taken and each exactly once,
       against a two-entry reference queue, the output held until taken, the
       count equal to the reference and at most 2, the ready low when full
       and in the first cycle after reset, and a flush that empties the slice
       and drops a record taken in its cycle, keeping a waiting output record
       when ``FLUSH_MAIN`` is clear
   * - ``ura_prt_track_checker``
     - ``ura_prt_track``
     - the count and stale flag against a reference list of outstanding
       bursts in allocation order, no allocation into a full table, every
       beat taken by the oldest burst of its ID with the right last and stale
       flags, and drain offers only of stale oldest bursts whose W burst is
       complete (``WAIT_W``), started bursts first, with the right last flag.
       With ``WAIT_W`` it also checks the open W burst count given at
       allocation, that a W completion comes only with a burst open, and that
       no write retires with its W burst open

Every assertion of the unit testbenches also runs at the top level, and none
is left out. One rule needed care there. The scheduler gates its receive
valids with ``lan_all_down``, so a stream record waiting at the output may
vanish in the first cycle of DOWN, and the record hold rule of
``ura_strm_checker`` accepts that. The stand-in scheduler of the stream
unit testbench drops its record one cycle after DOWN instead, so only the
top level (``csr_counters``) shows the case.

The checkers cost simulation time. Built at ``-O1`` and run at the same time
on the same machine, ``ber_1e5`` took 32.8 s of CPU time with the checkers
and 23.3 s without, and ``stream_goodput_8`` took 39.2 s and 25.3 s (seed 1
in both). Turning off only the property evaluation with
``+verilator+noassert`` saves about a tenth of the CPU time, so most of the
cost is in the counters and queues the checkers keep beside their properties,
which run either way.

Formal proofs
-------------

A few rules are proved with SymbiYosys rather than sampled by tests. Each
proof has its own folder ``dv/formal/<name>`` with a small harness and a
``<name>.sby`` file whose paths are relative to that folder. ``make formal``
runs ``dv/formal/run.py``, which starts one ``sby`` process per task of every
``dv/formal/*/*.sby``, from the folder of the file, as many at a time as the
machine has cores unless ``--jobs`` says otherwise. The work folders go to
``build/formal``, and a task's folder is removed before it runs, so a status
left by an earlier run is never read. The runner prints one line per task
with its status, mode, depth, engine, wall time and CPU time (the time of the
``sby`` process and every solver below it), then the totals. It fails unless every task ends in PASS with a zero
return code. A missing ``sby`` or ``yosys``, an ``sby`` error or crash, a
missing status file, a time-out (one hour per task) and an UNKNOWN status all
count as failures. CI runs ``make formal`` after the tests, beside ``make mutants``.

Yosys reads the harnesses with ``read_slang``, which takes immediate
assertions and a clocked ``assert property`` of one expression only. The
harnesses therefore use immediate assertions, on registers they keep
themselves where a rule looks back a cycle. Every harness holds reset in the
first cycle and keeps it out of reset afterwards. In prove mode the solver
checks the base case from reset and then a k-induction step from any state
that meets every assertion, so each harness also asserts the invariants on
internal state that the step needs, and these are proved along with the rest.
The same rules are written as concurrent assertions in the bound checkers
(see Assertions), where they run in the unit and top-level testbenches.

Every task runs a single engine, so its result does not depend on which
solver finishes first, and no task reads another task's folder, so the order
of the tasks does not matter either. Fourteen of the fifteen tasks close by
k-induction, and the retry ``reach`` task is a cover run.

The parser FIFO, stream ring and M25 scripts map the storage arrays to flops
(``memory_map``) before the solver sees them, so the solver works on bit
vectors instead of arrays with many write ports. Run side by side on the same
loaded machine, this cut the CPU time of ``prs_fifo`` from 129 to 69 seconds
and of ``strm_ring_chunk16`` from over a minute to 5 seconds.

.. list-table::
   :header-rows: 1
   :widths: 18 46 36

   * - task
     - proves
     - leaves out
   * - ``fifo_depth2``, ``fifo_depth5``, ``fifo_depth8``
     - ``ura_fifo`` at depths 2, 5 and 8 with 8-bit data: order, no loss,
       no duplicate, data intact, count, ready and valid
     - other depths and widths, liveness
   * - ``prs_fifo``
     - ``ura_prs_fifo`` as built (eight 465-bit entries): the same, with two
       pops a cycle, the head credit flag taken ahead, the presence flags and
       the strip selects
     - the framer's pop rule, which is assumed
   * - ``strm_ring_chunk128``, ``strm_ring_out128``
     - ``ura_prt_strm_ring`` as built (128 bytes) in the chunker's and the
       output path's shape: a read returns, in every lane, the byte last
       written at the ring position that lane reads
     - the users' pointers and their rule
   * - ``strm_ring_chunk16``, ``strm_ring_out16``
     - ``ura_prt_strm_ring`` as a 16-byte ring of the same two shapes under
       a model user: every byte is read back in order, once and intact
     - the built size, the real users' pointer rule
   * - ``prs_table``
     - ``ura_prt_regs`` as built: no table change outside DOWN, PSLVERR for
       such a write, ``LEN_BASE`` at most 58, no valid entry of channel 7, a
       marker interval never zero
     - the link state itself, the parser's copy of the table
   * - ``prs_m25``
     - ``ura_prs`` as built against its M25 copy: equal state and outputs in
       every cycle, and the framer invariants
     - inputs the lanes unit never gives (see Mutant M25)
   * - ``rty_link_prove``, ``rty_link_progress``, ``rty_link_reach``
     - two ``ura_rty`` units back to back (see Formal proofs of retry and
       credits)
     - as listed there
   * - ``vc_credit_credit``
     - two ``ura_vc`` units, credit conservation (same section)
     - as listed there
   * - ``vc_credit_service``
     - response service under the weighted round robin (same section)
     - as listed there

The table below is one run of ``make formal``, which passed all fifteen tasks
in 417 seconds of wall time and 930 seconds of CPU time. It ran eight tasks
at a time on a shared 8-core machine that was also running synthesis, layout
and simulation builds, with a load average near 20. The ``prs_m25`` miter is
the longest task, so more jobs shorten the wall time only down to about its
length. CPU time varies with the load of the machine. The miter took 5.7
minutes of CPU time here, and 6.2 and 7.1 minutes in earlier runs of the same
files.

.. list-table::
   :header-rows: 1

   * - task
     - engine
     - method
     - wall
     - CPU
   * - ``fifo_depth2``, ``fifo_depth5``, ``fifo_depth8``
     - smtbmc bitwuzla
     - induction, depth 2
     - 2 to 3 s each
     - 1 s each
   * - ``prs_fifo``
     - smtbmc bitwuzla
     - induction, depth 1
     - 92 s
     - 54 s
   * - ``strm_ring_chunk128``
     - smtbmc bitwuzla
     - induction, depth 1
     - 116 s
     - 79 s
   * - ``strm_ring_out128``
     - smtbmc bitwuzla
     - induction, depth 1
     - 101 s
     - 62 s
   * - ``strm_ring_chunk16``, ``strm_ring_out16``
     - smtbmc bitwuzla
     - induction, depth 1
     - 6 to 7 s each
     - 3 s each
   * - ``prs_table``
     - smtbmc bitwuzla
     - induction, depth 1
     - 33 s
     - 16 s
   * - ``prs_m25``
     - smtbmc bitwuzla
     - induction, depth 1
     - 417 s
     - 339 s
   * - ``rty_link_prove``
     - smtbmc yices
     - induction, depth 4
     - 24 s
     - 12 s
   * - ``rty_link_progress``
     - smtbmc yices
     - induction, depth 22
     - 28 s
     - 16 s
   * - ``rty_link_reach``
     - smtbmc yices
     - cover, depth 20
     - 10 s
     - 5 s
   * - ``vc_credit_credit``
     - smtbmc bitwuzla
     - induction, depth 2
     - 227 s
     - 166 s
   * - ``vc_credit_service``
     - smtbmc bitwuzla
     - induction, depth 4
     - 231 s
     - 170 s

FIFOs
~~~~~

The FIFO proofs use two tagged entries. The solver may tag any push, and
then any later push, and the harness counts the entries ahead of each tag.
The tagged entry must leave at the pop that brings its count to zero, with
the data it was pushed with, and the second must not leave before the first.
Because the solver picks both the pushes and the data, a FIFO that loses,
duplicates, reorders or corrupts an entry fails one of these checks. The
harness also asserts that a tagged entry is still counted in the
occupancy, that the count stays within the depth, that ready, valid and room
follow the count, and that the count follows pushes, pops and clear. For the
induction the harness asserts that the storage at the tag's place holds the
tag's data and that the pointers agree with the count.

The parser payload FIFO pops up to two entries a cycle, so a tag with one
entry ahead must show as the next flit, and the head credit flag formed ahead
(``head_credit_next``) must equal the credit flag of the following head. The registered presence
flags of the head and next entries must follow the count, and every credit
strip select must equal the credit flag of a present next entry. The
pop count is assumed to follow the framer's rule (at most two, and never more
than the count). That rule is not proved here. It is checked in simulation by
``ura_prs_checker``.

The stream byte ring is built with 128 bytes, written 72 and read 57 bytes at
a time in the chunker and written 57 and read 64 in the output path. It keeps
no pointers, so its harnesses drive the pointers themselves. Two proofs cover
it.

The built-size proof (``ura_prt_strm_ring_byte_formal``, tasks ``chunk128``
and ``out128``) tracks one byte. The solver picks a ring position in the
first cycle and keeps it, and the harness holds the byte last written there.
Pointers, counts and data are free in every cycle, with no rule on how they
move. Whenever a read covers the tracked position, the lane that the read
pointer gives for it must carry the held byte. Because the position and the
byte are both free, this covers every position and every value, so the ring
behaves as a byte memory written and read in rotated windows. The harness
also asserts that the ring byte at the position equals the held byte, and with
that the step closes at depth 1. The earlier form of the proof, with two
tagged bytes and the user's fill level, was stopped undecided after 6.5
minutes at this size. A second harness that kept all 128 bytes beside the
ring and compared them position by position also closed at depth 1 in the
chunker's shape, but took 143 seconds of CPU time against 104 for the tracked
byte, run at about the same time on the same loaded machine, so it was not
kept.

The small-ring proof (``ura_prt_strm_ring_formal``, tasks ``chunk16`` and
``out16``) adds a model user on a 16-byte ring, set by the ``BUF_BYTES``
parameter, written 9 and read 7 bytes at a time or written 7 and read 8. The
user writes at a write pointer and reads from a read pointer, and it never
writes over a byte that has not been read. Two tagged bytes must come out in
order, once each and intact, as in the FIFO proofs. This shows that plain byte
pointers over the ring give a byte FIFO. At 128 bytes only the ring itself is
proved, and the FIFO order there rests on the 16-byte proof and on the
pointers being plain byte counts whatever the ring's size.

As a check of the built-size harness, two altered copies of the ring were run
as bounded proofs in the chunker's shape. A copy whose read lane 40 reads the
position of lane 41 failed at step 2. A copy that writes one byte past the
count failed at step 3. The copies are not kept. Whether the chunker and the
output path keep the user rule is not proved. ``ura_strm_ring_checker`` checks
in simulation that every byte read back is the byte last written at its ring
position.

The common FIFO runs with 8-bit data. It never looks at its data, so the
width does not change the control that the proof covers. Liveness is left
out of all three proofs: a held entry leaves only when its consumer pops it.

Parser table
~~~~~~~~~~~~

The rule that no table write takes effect while the link is not DOWN lives
in the register file (``ura_prt_regs``), because ``ura_prt_table`` has no
link state. With every register file input free, the proof shows that a
cycle whose ``LINK_STATUS.STATE`` is not DOWN leaves ``csr_prs_table``
unchanged in the next cycle, that a table write in such a cycle gets
PSLVERR, that no entry ever holds a ``LEN_BASE`` over 58 and no valid entry
holds ``CHAN`` 7, and that the marker interval is never zero. It does not
cover the link state itself, nor the parser's local copy of the framing
fields, which follows the table one cycle later.

Mutant M25
~~~~~~~~~~

Mutant M25 drops the start flag update when the framer meets a NOP slot at
the slot position (``frame_update_r5 = 1'b0`` in the NOP branch of
``ura_prs``). The proof in ``dv/formal/prs_m25`` shows that it is
equivalent to the design. A NOP is met at the slot position only while
``frame_start_r5`` is already set, because inside a flit the head payload is
present and a slot starts at the slot position: the framer looks past every
slot it takes for padding and pops the payload when padding follows. So the
mutated assignment would write the value the flag already holds.

The harness runs the original parser and its mutated copy side by side with
shared inputs and asserts that both hold equal registers (FIFO entries, count,
presence flags and strip selects, framing state, slot position copies, FEC
and table copies) and equal outputs in every cycle. It also asserts the
invariant above on the original, with the relations the induction step needs:
the FIFO's presence flags and strip selects follow its count, the slot
position lies inside the payload of the FEC mode in use, its copies agree, and
a cycle of DOWN leaves the framer at a flit start with an empty FIFO. The
proof closes by k-induction of depth 1 with bitwuzla. The FIFO storage is
mapped to flops (``memory_map``) before the solver sees it, so the equal-state
assertions compare bit vectors rather than arrays. An earlier induction on the
miter, without the mapping and before the presence flags and strip selects
were compared, was stopped undecided after 14 minutes, and that version of
the proof used a bounded miter of depth 4 and a separate induction on the
original parser instead. The induction on the miter covers both. With yices
the mapped induction step had not finished after 30 minutes and was stopped.

The proof assumes what the lanes unit guarantees: reset in the first cycle
with the link DOWN, and a FEC mode that changes only in the cycle after a
cycle of ``lan_all_down``. The table, the payloads and ``lan_all_down`` are
free. The FIFO entries have no reset, so the copies start with equal but
unknown entries. The mutated copy is made at run time by
``dv/mutants/apply.py`` from the row of ``dv/mutants/mutants.tsv``, so the
proof follows the source as it changes. The invariant is also asserted in
``ura_prs_checker``.


Test plan
---------

.. list-table::
   :header-rows: 1
   :widths: 22 58 20

   * - test
     - what it checks
     - status
   * - ``read_single``
     - one 16-byte read from each side, the whole path once
     - passes
   * - ``read_burst_lengths``
     - INCR reads of every length 1 to 256 from A with random sizes, random
       lengths from B
     - passes
   * - ``read_burst_types``
     - FIXED, INCR and WRAP at every size up to 16 bytes, every legal WRAP
       length, unaligned INCR and FIXED starts, both sides
     - passes
   * - ``read_many_ids``
     - 600 reads over all 256 IDs and over 4 IDs, memory delays that reorder
       IDs, same-ID order
     - passes
   * - ``read_random_backpressure``
     - 400 reads from each side with random AR gaps, RREADY stalls, ARREADY
       stalls, RVALID gaps and memory delays
     - passes
   * - ``read_both_directions``
     - 600 reads in each direction at once with light backpressure
     - passes
   * - ``lane_rates``
     - link brought up at a random rate, then traffic at each of the four lane
       rates in turn
     - passes
   * - ``lane_skew``
     - random skew of 0 to 3 cycles per lane, then 3 cycles on each of the 18
       lanes in turn with a link-down and link-up around each
     - passes
   * - ``reset_mid_traffic``
     - reset of one adapter with its host and memory in mid-traffic, SLVERR at
       the peer, a read in the first cycle after reset, traffic after link-up
     - passes
   * - ``latency``
     - idle link, FEC on, 16 lanes, markers running. Cycles from
       ``s_axi_arvalid`` to the first PHY word of the flit carrying the AR
       (target 6) and from the last-arriving lane word of that flit to the
       peer's ``m_axi_arvalid`` (target 8), in both directions
     - passes, 5 and 7 cycles (6 at a marker beat)
   * - ``ber_1e5``
     - reads both ways at 16 lanes with FEC on and random bit errors at 1e-5 on
       every lane, until over 1,000 flits are damaged. Prints the share of
       damaged flits corrected without a NAK or replay (target 99%) and checks
       the FEC and drop counters against the channel's own count
     - passes, 100.00% of 1,109 (seed 1) and of 1,105 (seed 2) damaged
       flits
   * - ``fec_off_reads``
     - link-up with FEC off (58-byte payload, CRC at bytes 60 to 63) and a
       random ``CREDIT_INTERVAL`` of 4 to 31, reads both ways, then through
       DOWN to FEC on and back to FEC off
     - passes
   * - ``nak_oldest_wrap``
     - an A->B DATA flit and B's first NAK for it are lost, so A fills its
       window of 63 unacknowledged flits across sequence number 255. B's
       repeated NAK names A's oldest unacknowledged flit with exactly 63
       unacknowledged, and A replays the window
     - passes
   * - ``corrupt_null_nak``
     - NULL and NAK flits damaged beyond correction (three symbols of one way,
       or the CRC bytes) in both directions, with DATA losses to cause NAKs
     - passes
   * - ``replay_timeout``
     - one DATA flit lost on an idle link, every NAK for it lost and
       ``ACK_TIMEOUT`` at 300. The ACK timer replays the flit, six times on
       alternating sides
     - passes
   * - ``nak_during_replay``
     - as ``nak_oldest_wrap``, and the first replay of the sixth flit is lost
       too. B's second NAK restarts the replay before it reaches the end of
       the window
     - passes
   * - ``ack_wrap_one_way``
     - design review row 1. Over 300 DATA flits A->B with only NULL flits
       coming back, then a reverse burst whose oldest flit is lost twice and
       whose second flit loses its first replay
     - passes
   * - ``fresh_start_reset``
     - the fresh-start counterexamples of the retry notes: A reset alone after
       B took DATA 0, and B reset alone while A replays a lost DATA 0. Then a
       link-down and straight link-up on one side, and a reset in
       mid-traffic. After each, the first DATA flit both ways is new data
       numbered 0 and no old request reaches a memory
     - passes
   * - ``marker_lookalike``
     - reads of data made of marker, training, deskew and CONFIG words with
       good check bytes (a marker naming its own lane), in rounds at lane
       rates of 2.048, 0.512 and 1.024 Gb/s, until every kind has been on
       every lane whose word lies wholly in the payload (lanes 1 to 12 with
       FEC on) in both directions. The link must stay ACTIVE with no marker
       error, drop or recovery
     - passes, complete after 2 rounds
   * - ``writes_random``
     - 300 random writes from each side (every burst type, lengths to 32
       beats, sizes to 16 bytes, full and random strobes) and eight 256-beat
       bursts, with random gaps and stalls on AW, W, B and at the memory and
       a share of W beats offered before their AW. Then short writes over
       256 IDs with slow responses, where each host must reach 32 writes
       outstanding
     - passes
   * - ``writes_narrow_strobes``
     - FIXED, INCR and WRAP writes at every size up to 16 bytes with random
       strobes inside the active byte lanes (all-clear beats included), and
       150 more narrow writes per side
     - passes
   * - ``reads_writes_both_ways``
     - 300 reads and 300 writes from each side at once with backpressure
     - passes
   * - ``stream_random``
     - 260 packets of 1 to 3,000 bytes each way with sparse ``tkeep``, null
       beats and empty ``tlast`` beats, source gaps and sink stalls, then 80
       dense packets
     - passes
   * - ``messages``
     - 800 messages each way with random gaps and stalls, then without
     - passes
   * - ``all_traffic``
     - reads, writes, packets and messages both ways at once with
       backpressure on every channel
     - passes
   * - ``reset_each_side_all_traffic``
     - each adapter reset alone in mid-traffic of every kind with its own
       host, memory, stream and message models, three times (a random side,
       then A, then B). The reset side offers AR, AW with its first W beat,
       a packet and a message in the first cycle after reset, and all must
       complete with SLVERR or be dropped. The peer must drain with SLVERR,
       read DOWN with ``IRQ_STATUS.LINK_DOWN`` set and leave no packet open
       at its sink. Traffic of every kind after link-up
     - passes
   * - ``down_all_ports``
     - ``ura_link_down`` on one side while reads and writes are outstanding
       at both hosts and both sinks are inside a packet, three rounds. Every
       outstanding transaction completes, with SLVERR after DOWN on all read
       beats, open packets end with ``tlast``, and transfers offered while
       DOWN complete with SLVERR or are dropped. Traffic after link-up
     - passes
   * - ``write_orphan_down``
     - 64- to 256-beat writes with the far memory holding AWREADY and WREADY
       low most of the time, and the link taken DOWN while each memory is
       inside a burst and has an AW on AWVALID, three rounds. The AW must stay
       until taken, every started burst must be finished with beats whose
       strobes are all clear, and writes after link-up must land correctly
     - passes
   * - ``stream_goodput_16``, ``stream_goodput_8``, ``stream_goodput_4``
     - dense back-to-back packets of 64, 256, 1,024 and 4,096 bytes at one
       width, 2.048 and 0.512 Gb/s, FEC on and off, one direction and both.
       Goodput is the sink's bytes over 600 flit times after 200 flit times
       of warm-up, against the payload capacity of 52 or 58 bytes times the
       flit rate of the lane ready strobe (marker beats count as capacity).
       Fails if a figure for 1 KB or longer is below 95%
     - passes
   * - ``latency_all_kinds``
     - idle link, FEC on, 16 lanes, markers running. AR, R, AW, W, B, a
       40-byte packet and a message in both directions, from the near port's
       valid to the first PHY word of the flit carrying the slot (target 6)
       and from the last-arriving lane word of that flit to the far port's
       valid (target 8), four probes timed at a marker beat. Then an AR and a
       message offered 0 to 3 cycles apart at 1.024 and 0.512 Gb/s until four
       pairs have shared a flit, for the receive latency of a second slot
       (target 8). Then lone ARs and messages at a beat every 2, 4 and 8
       cycles, half just after a marker beat and half just before one, against
       the bounds of the interface specification. Every figure is printed as
       a ``METRIC`` line, and the test then fails on the largest miss, the
       first one found on a tie
     - default and dense builds pass, every kind 5 cycles to the PHY (6 at a
       marker beat), stream 8 from it behind the stream output's input slice
       and every other kind 7, the second slot 8. The sequenced build fails,
       a known issue, with AR and AW 9 cycles to the PHY
   * - ``csr_access``
     - every register against its reset value on both adapters, unmapped
       addresses answered with PSLVERR with the link DOWN and ACTIVE,
       writable fields read back, writes to read-only registers completed
       without PSLVERR and ignored, parser table writes refused with PSLVERR
       while the link is ACTIVE, while one side trains alone (TRAIN) or past
       the slot limit, and ``IRQ_STATUS`` write-one-to-clear with ``irq``
       following status and enable
     - passes
   * - ``csr_counters``
     - exact counts of corrected symbols per way and per physical lane,
       NAKs and replays from errors the channel injects, the stream and
       message drop counters around a DOWN, and a protocol error with its
       interrupt. Each lost flit counts in exactly one of ``FEC_UNCORR`` and
       ``CRC_ERR``: a way flagged by the decoder (S0 zero with S1 nonzero,
       and three symbols whose error location lies past the way) in
       ``FEC_UNCORR`` alone, and a CRC failure behind a clean decode (four
       symbols of way 0 with zero syndromes, also with one other way corrected)
       or with FEC off in ``CRC_ERR``
       alone
     - passes
   * - ``reset_first_cycle``
     - each adapter held in reset with a transfer offered on every port
       (every ready and valid low, ``irq`` low, PHY words zero), then an AXI
       read and write, a packet, a message and an APB read in the first cycle
       after reset, and traffic after link-up
     - passes
   * - ``soak_mixed``
     - reads, writes, packets with random ``tkeep`` and messages both ways
       with backpressure, bit errors at 1e-5 and short bursts, and four
       rounds each of a lane failure (repaired or degraded), a DOWN from a
       random side and a reset of a random side, in random order, ending
       drained and ACTIVE with every counter checked
     - passes
   * - ``latency_reduced_rates``
     - idle link, FEC on, 16 lanes, at 1.024, 0.512 and 0.256 Gb/s per lane
       (a beat every D = 2, 4 and 8 cycles). Twelve AR and message probes
       per rate in both directions, half of them offered just before a
       marker beat, each at a random phase of the ready strobe. The PHY
       monitor keeps the cycles of its last marker beats, so a record whose
       flit met a marker beat on the way is held to 6 + 3 (D - 1) cycles to
       the PHY and any other to 6 + 2 (D - 1). Every record must arrive
       within 8 + (D - 1) from the PHY. A rate that never gives both cases
       fails as a stimulus fault
     - passes
   * - ``responses_past_requests``
     - memory A holds ARREADY and AWREADY low, so host B's reads and writes
       fill side A's AR, AW and W queues and wait at side B with no credit.
       Host A's 300 reads and 150 writes to memory B must then complete
       within 200,000 cycles, and host B's requests must still be blocked at
       the end, because R and B responses never wait behind requests
     - passes on seeds 1 and 2, about 3,000 cycles for host A's traffic with
       16 AR, 16 AW and 64 W records of side B held at side A
   * - ``requests_while_training``
     - side A is brought up alone and trains with side B DOWN, while host A
       offers 40 reads and 20 writes. After 3,000 cycles side A must still be
       in TRAIN, have accepted at least one read and one write and completed
       none. Side B then comes up, with the flit checkers running from the
       first marker, and every request must complete with OKAY and the right
       data
     - passes on seeds 1 and 2, with 4 reads and 4 writes accepted and held
       while side A trained
   * - ``table_write_recovery``
     - each side in turn asks for a recovery under reads at 0.512 Gb/s, four
       rounds. Both sides poll ``LINK_STATUS`` and try two parser table
       writes whenever they read a state other than ACTIVE. Every write must
       get PSLVERR and leave its entry unchanged, and both sides must have
       tried in RECOVERY. Reads after the recovery must still parse
     - passes on seeds 1 and 2, with 68 to 120 refused writes begun in
       RECOVERY, 6 to 8 in DESKEW and 16 to 18 in CONFIG on each side
   * - ``forged_lock_recovery``
     - a 60,000-byte dense packet whose chunks put training words with the
       locked bit set into the flit words of chosen lanes, each naming its
       own lane with a beat count one up on every beat: lanes 1 to 4, 1 to 8
       and 1 to 12 of a 16-lane link, and lanes 1 to 4 of an 8-lane link
       (the lanes whose flit words lie wholly in the payload with FEC on in
       every beat). The receiving side asks for a recovery at one of eight
       beat offsets after its own marker beat, so the sender stays ACTIVE for
       about 30 to 250 beats, from either side in turn. Every recovery must
       end ACTIVE on both sides with no DOWN, at the full width with every
       lane good, and every transfer must be delivered. ``+FORGE_CONFIG``
       (0 to 3) and ``+FORGE_OFFSET`` pick a single case
     - passes on seeds 1 and 2, every case recovering at full width. Before
       the lanes unit held every lane set for a marker interval plus 64
       beats (design review row 43), the 8-lane cases failed: the receiver
       set its locked bit 67 cycles after its first training word and went
       to DESKEW while the sender was still ACTIVE, so the sender met deskew
       words at its marker beat and went DOWN, or, with the request at beat
       184, both sides waited in DESKEW and RECOVERY for the training
       timeout. On the 16-lane link the sender forged at most 41 beats in a
       row, which its window of 63 unacknowledged flits limits, so those
       cases recovered even then. ``+FORGE_UNLOCKED`` clears the locked bit
       in the forged words, and
       ``+FORGE_TRACE`` prints each change of the word kind on both
       transmitters
   * - ``all_ready_stall``
     - every kind of traffic both ways, five rounds in which all fourteen
       readies the testbench drives (RREADY, BREADY, the far memory's
       ARREADY, AWREADY and WREADY, TREADY and ``msg_out_ready`` on both
       sides) go low together for 1,500 to 5,000 cycles and come back one at
       a time in random order, with the PHY ready thinned in every other
       round. In the second and fourth rounds a random side asks for a
       recovery while everything is stalled. The W, stream and message
       receive queues must each have been full in one direction at least
       once
     - passes on seeds 1 and 2
   * - ``credit_weight_bounds``
     - a link-up for each ``CREDIT_INTERVAL`` of 0, 1, 2 and 31 in random
       order and a random FEC mode, every kind of traffic both ways and then
       R data one way, with the flit checker holding every DATA flit to the
       credit block rule of that interval. ``VC_WEIGHT`` is written with its
       corner values (0x0000, 0xFFFF, one VC at 15) and random ones on a
       random side during traffic, and every write is read back
     - passes on seeds 1 and 2
   * - ``retry_timer_bounds``
     - ``ACK_TIMEOUT`` and ``NAK_TIMEOUT`` at (1, 0), (0, 1), (2, 0), (0, 2),
       (3, 1) and (1, 1) in a random rotation and then at 65,535 both.
       Reads, writes and messages both ways with random bit errors at 2e-5,
       every 13th and 17th DATA flit lost and, but for the last setting,
       every second NAK lost. Each short setting meets a recovery asked for
       by a random side in mid-traffic. Every transfer must be delivered,
       each side must send NAKs, and a timer set to 0 must count no timeout
     - passes on seeds 1 and 2. With ``ACK_TIMEOUT`` 1 each side counts over 1,000 ACK timeouts in one setting
   * - ``down_in_recovery``
     - every kind of traffic both ways at 2.048, 1.024 or 0.512 Gb/s, a
       recovery started by a link-up request or a lane failure, and
       ``ura_link_down`` on a random side at the first poll with a side out
       of ACTIVE, with both out, or with one in DESKEW or CONFIG, six rounds
       with ``TRAIN_TIMEOUT`` 20,000. In every second round that side is
       reset instead, with its own ports, as in
       ``reset_each_side_all_traffic``. Both sides must reach DOWN with
       ``IRQ_STATUS.LINK_DOWN`` set (the peer only, after a reset), every
       outstanding transfer must complete as in ``down_all_ports``, and the
       link must come up again and carry traffic. At least half of the
       requests must meet a side out of ACTIVE
     - passes on seeds 1 and 2, 29 and 46 s of CPU time, most of it spent waiting for the training timeout of the side left training
   * - ``down_write_held``
     - link ACTIVE, 16 lanes, FEC on. The far memory holds the B response of
       one write of ID 224, AWLEN 0 to 3, while 33 to 63 later writes of
       other IDs are answered and taken, then ``ura_link_down`` on a random
       side with that write alone outstanding, six rounds alternating the
       host. The held write must get one SLVERR while the memory still holds
       its B, and no B before. Writes taken while DOWN, two of ID 224, get
       SLVERR. After link-up four writes of ID 224 and others must complete
       with OKAY and their data reach the far memory. Every write is answered
       exactly once and in issue order per ID (half the later writes go to
       pages answered DECERR, so a swap within an ID shows)
     - passes on seeds 1 and 2
   * - ``down_writes_full``
     - 16 lanes, FEC on, ``MARKER_INTERVAL`` 32. Each host holds BREADY low
       and offers single-beat INCR writes (AW with its W beat, IDs 0 to 5)
       until 32 are outstanding, the 33rd waits on AWVALID and the far
       memory has taken the 32 and answered with OKAY. ``ura_link_down`` on
       a random side; each side, from 0 to 12 cycles after it reads DOWN,
       holds BREADY high and offers 40 to 120 more such writes back to back.
       Every write must get exactly one B, in per-ID order, none for a write
       not issued, and SLVERR, except the B already on BVALID at the
       request, which AXI holds as it is. After the next link-up 32 writes
       are held again and must complete with OKAY, and 40 writes of every
       burst type must land at the far memory. Runs on the dense and
       sequenced builds too
     - passes on seeds 1 and 2 in the three builds, under 1 s of CPU time
   * - ``down_writes_recovery``
     - as ``down_writes_full``, with ``TRAIN_TIMEOUT`` 20,000 and three
       rounds. In each, with 32 writes held and the 33rd on AWVALID, a
       recovery is started by a link-up request or a lane failure, and
       ``ura_link_down`` on a random side meets it at the first poll with a
       side out of ACTIVE, with both out, or with one in DESKEW or CONFIG,
       one round each in random order (a recovery that ends first is
       followed by another). Both sides must then read
       ``IRQ_STATUS.LINK_DOWN``, and writes must work after the next link-up
     - passes on seeds 1 and 2, 5 to 9 s of CPU time (more when a side
       left training waits for the timeout)
   * - ``marker_interval_bounds``
     - ``MARKER_INTERVAL`` 4 at 16 and at 4 lanes (a marker beat after every
       flit), and a write of 1023, which must read back as 1020, at 16 lanes.
       Each with every kind of traffic both ways at a random lane rate and a
       lane failure repaired onto a spare under it
     - passes on seeds 1 and 2
   * - ``width_cap_change``
     - both channels reversed or not at random, every kind of traffic both
       ways at a random lane rate, FEC on and then off. One side writes a
       new ``WIDTH_CAP`` and ``SPARE_MASK`` into ``LINK_CTRL`` without
       ``UP`` and the other calls ``ura_link_up`` with them: 8, 4 and 16
       lanes, then a lane repaired onto a spare, the spares taken away (that
       direction goes to 8 lanes) and given back. Each recovery must end with
       the widths and ``LANE_GOOD`` of the new fields, and ``IRQ_STATUS``
       with ``LINK_UP`` and ``RECOVERY`` and without ``LINK_DOWN``
     - passes on seeds 1 and 2
   * - ``csr_byte_strobes``
     - APB writes with random ``apb_pstrb``: every read-write register and
       parser table word must keep its unstrobed bytes (a ``WIDTH_CAP`` of 3
       reads back 2), avoiding values that a refusal rule would meet in the
       written data or in the merged value. ``UP`` and ``DOWN`` outside the
       strobes do nothing, a link-up with strobes 0x1 keeps FEC on from
       byte 1, a counter write clears with any strobes (0 included), and
       ``IRQ_STATUS`` clears only in a strobed byte
     - passes on seeds 1 and 2
   * - ``stream_chunk_bounds``
     - back-to-back packets both ways at every chunk limit of the FEC mode:
       packets with no kept bytes (one to three beats), a short packet in
       one full-control chunk, a tail that can or cannot be joined, and a
       first chunk with zero to three middle chunks and a tail, each -2 to
       +2 bytes around the limit, dense or sparse. FEC on and off, at 2.048
       and 0.512 Gb/s, with and without source gaps and sink stalls
     - passes on seeds 1 and 2
   * - ``axi_responses``
     - reads and writes both ways with the far memories answering DECERR
       for pages with address bits 47:46 at 11 and EXOKAY on beats with
       address bit 4 set in pages at 01 (writes there get EXOKAY). Every R
       beat and B must carry the memory's response, and both codes must come
       back in R and in B
     - passes on seeds 1 and 2
   * - ``traffic_while_training``
     - side A trains alone for 3,000 cycles with side B DOWN while its host,
       stream source and message source offer 20 reads, 10 writes, 6 packets
       and 24 messages. The link is not DOWN, so the drop counters must stay
       at zero and, once side B comes up, every transfer must arrive
     - passes on seeds 1 and 2. On seed 1 side A took 4 messages and 15 stream beats while it trained, and they arrived
   * - ``train_timeout_bounds``
     - side A comes up alone with ``TRAIN_TIMEOUT`` 0 (still in TRAIN after
       30,000 cycles), 1 and 2,000 (DOWN no earlier than the timeout and
       within two marker periods after it). A timed-out bring-up sets
       ``IRQ_STATUS.TRAIN_TIMEOUT`` and leaves ``LINK_DOWN`` clear. Then both
       sides come up and carry traffic
     - passes on seeds 1 and 2, DOWN 17 cycles after the link-up request with ``TRAIN_TIMEOUT`` 1 and 2,008 with 2,000
   * - ``marker_err_limit``
     - ``MARKER_INTERVAL`` 16, ``MARKER_ERR_LIMIT`` L of 1 to 4, idle link.
       One bit of the check byte flipped in exactly L marker words, spaced
       three marker periods apart, on a lane in use each way must count L in
       ``LANE_MARKER_ERR`` and leave every lane good with no recovery. Then
       2L + 2 failures in a row on spare lane 17, not in use, must clear its
       ``LANE_GOOD`` bit on both sides with no recovery, and the link must
       carry traffic
     - passes on seeds 1 and 2
   * - ``csr_back_to_back``
     - 40 bursts of 2 to 12 APB accesses per side with ``PSEL`` held high
       from each access phase to the next setup phase, a quarter of the
       writes with random strobes: ID, an unmapped address (PSLVERR, reads
       zero), counters, read-write registers and parser table words, each
       read checked against a shadow of the writes before it. First with the
       link DOWN, then ACTIVE under reads both ways, where parser table
       writes must get PSLVERR, only registers that leave the link alone are
       written, and the link must stay ACTIVE
     - passes on seeds 1 and 2
   * - ``latency_stream_second_slot``
     - idle link, FEC on, 16 lanes, a beat every second or fourth cycle. A
       message or an AR and 0 to 3 cycles later a 16-byte packet, behind two
       AW records that hold the lanes unit, until eight full-control chunks
       have shared a flit behind the other slot. Reports the cycles from the
       last lane word of that flit on the PHY to ``m_axis_tvalid``, with no
       target, since the latency target covers a lone transfer only
     - passes on seeds 1 and 2, 9 cycles for each of the 8 chunks (7 for the slot ahead of it)

The status column gives the result of the last run of each test. The gate
(``make test``) runs every top-level test once, on its first listed seed, and
``make regress`` runs every seed of ``dv/tests/regress.list``. The README says
which of the two was run on this tree.
With the parser finishing a flit in the same cycle as its last slot when NOP
padding follows, a clean channel shows no payload FIFO drops or sequence gaps
in ``read_many_ids`` and ``read_both_directions`` (``FIFO_DROPS`` and
``SEQ_GAPS`` both 0 on seed 1).

Running a test
--------------

One test is built and run from the repository root with a test name and a
seed, for example::

    make test TEST=read_burst_types SEED=3 BUILD=build/verif

The last line of the output is ``TEST <name> SEED <n> PASSED`` or ``TEST
<name> SEED <n> FAILED: <reason>``, and a failure ends the simulation with
``$fatal``. The reason names the side, the flit, the byte, the expected value
and the value seen. ``make test`` without ``TEST`` is the gate. It runs every
unit testbench and every test of ``dv/tests/regress.list`` once on the
default build, and the tests of ``dv/tests/regress_seq.list`` once on the
dense and sequenced gate builds. ``make regress`` runs every listed seed,
``dv/tests/regress.list`` on the default and dense builds and
``dv/tests/regress_seq.list`` on the sequenced build. The latency and
``ber_1e5`` tests also print ``METRIC`` lines that the regression script
collects. A test that fails and is not yet fixed stays in the list and gets a
line in ``dv/tests/known_issues.list`` (the test name, the seed or ``*``,
optionally the build ``default``, ``dense`` or ``seq``, a quoted signature
that its failure line must match, and the reason), so the regression reports
it as known without failing.

The gate, ``make regress`` and ``make coverage`` hand their testbench builds
to ``dv/run_regress.py``, which starts them all at once and starts the runs of
each testbench as soon as it is built. Builds and runs share ``JOBS`` slots
(``nproc`` by default) through make's jobserver, where a C++ compile, a
Verilator run and a test each hold one slot. A build that fails is reported
with its log, and each of its runs is reported as a failure without being
run. A run may take 600 s of CPU time (``--timeout``), and a wall-clock
backstop of four times that ends a run that stops using the CPU. The limit is
on CPU time because a loaded machine stretched the longest run past an older
600 s wall-clock limit. Either time-out fails the run.

Formal proofs of retry and credits
----------------------------------

Two SymbiYosys proofs cover the retry protocol and the credit loop. Each sits
in its own folder under ``dv/formal`` with a ``.sby`` file and a harness, and
``sby -f <name>.sby`` runs every task of it. Yosys reads the harness through
``read_slang``, which takes only immediate assertions, so the harness states
each property as an immediate assertion. The retry and scheduler checkers in
``dv/sva`` carry the unit-level part of the same properties as concurrent
SVA for the simulations.

The retry proof (``dv/formal/rty_link``) puts two retry units back to back.
They run at a reduced size: 3-bit sequence numbers and a replay buffer of 4
entries, so at most 3 flits are unacknowledged. These sizes keep the three
relations listed in the retry notes (the window is one less than the ACK
modulus, the buffer has as many entries as the ACK modulus, and twice the
window fits in the sequence space), which is what the rules depend on. Unit A
sends DATA and DATA_CREDIT flits, and unit B returns NULL and NAK flits only.
Each direction is an in-order queue of two flits. A flit may be lost when it
enters, is marked bad when it leaves (a bad flit carries arbitrary bits) and
may wait any number of cycles. The lanes take flits at random, B's parser has
room at random, and the formatter offers flits at random and holds an offer
until it is taken. In the safety task ``ACK_TIMEOUT``, ``NAK_TIMEOUT`` and
``CREDIT_INTERVAL`` are free inputs held stable from the first cycle on, so
every value, 0 included, is covered. Note that a harness register that only
holds its value is not a symbolic constant here: Yosys turns it into an
undefined constant and folds the logic it feeds, which had removed the ACK
timer from an earlier version of this proof. Payload byte 7 of every flit carries a tag, the count of flits A has
taken mod 256, so order and exactly-once delivery are checked with one
counter on each side.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - property
     - statement
   * - delivery
     - the k-th flit B accepts carries tag k, so flits arrive in order,
       none twice and none skipped
   * - window
     - at most 3 flits are unacknowledged, and new data is taken only below 3
   * - sent flits
     - every DATA flit sent is new flit N or one of the 3 below it, and its
       sequence number matches its tag
   * - NAK replay
     - a good NAK whose E lies in ``[O, N)`` starts a replay at E in the
       same cycle, and a NAK naming N starts none
   * - timeout replay
     - a replay started without a NAK starts at O
   * - replay order
     - the first replayed flit after a start carries the start's sequence
       number and the following ones count up from it
   * - replay buffer port
     - the request register never holds a write and a read together, and a
       read reaches the RAM only after the write of the entry it names
   * - progress
     - once the channel stops failing, B accepts a flit within 20 cycles
       whenever A holds one that B has not accepted, and a formatter offer is
       taken within 20 cycles

The safety task (``prove``) is a k-induction of depth 4. The ``reach`` task (cover, depth 20) shows that the proof is not
vacuous: a bad flit at B, a lost flit, a full channel, a pending NAK at B,
replays started by a NAK and by the ACK timer, a replayed flit on the wire
and a third delivery are all reached. As a check of the harness, a copy of
the retry unit that also accepts flit E-1 fails the delivery property at
step 6 of a bounded run (the copy is not kept). It needs strengthening invariants, which are asserted and proven
with the rest: the tags agree with N and E, E lies in ``[O, N]``, every flit
in flight carries the tag count at its send (within the window for DATA and
ordered along each queue), every replay buffer entry in the window or still
to be replayed holds its own flit, and the held replay flit is the one just
below the read pointer. The progress task (``progress``) fixes
``ACK_TIMEOUT`` at 6 and ``NAK_TIMEOUT`` at 3. After the channel turns calm,
no flit is lost or bad, each flit leaves its queue in the next cycle, the
lanes are always ready and B's parser always has room. The task takes the
safety properties as assumptions, since the safety task proves them, and
closes by k-induction of depth 22. The bound of 20 cycles is
a proven bound, not the smallest one. A bound of 12 was not inductive at depth
14 and was not pursued.

The retry proof leaves out recovery and link DOWN (``lan_rty_peer_valid`` and
``lan_all_down`` stay low), DATA from B to A (so duplicates and gaps are
judged at B only), the FEC payload mask, the contents of credit blocks, the
full sizes, which rest on the three relations, and channels deeper than two
flits. The progress bound holds for the two fixed timeouts and the calm
channel above and says nothing about other values. By reasoning alone, a
``NAK_TIMEOUT`` of 1 or 2 cycles on a short link could repeat a NAK, and so
restart the replay, before the first replayed flit goes out. That case was
not run.

The credit proof (``dv/formal/vc_credit``) connects two scheduler and credit
units at the full default sizes (queue depths of 16 and 64, 8-bit counts).
Unit A sends records and unit B receives them. The record path from A's
dispatch to B's parser is a count per channel, and any channel that holds a
record may deliver next, which covers every order the real link can give.
Credit blocks carry B's freed counts back through an in-order queue of two
blocks that may lose or delay them. The link goes DOWN and through the CONFIG
of a fresh start at any time, and the VC weights are symbolic constants. Task
``credit`` proves, for every channel, that A's credit plus the records in
flight plus the records in B's queue plus the records B has freed but A has
not yet credited equals B's queue depth, that no record is written into a
full receive queue, and that ``queue_overflow`` and ``credit_overflow`` never
pulse. Task ``service`` proves that while a response channel holds a record
and a credit, the request VC takes at most its weight (0 counts as 1) in
grants, and all other VCs together at most the sum of the request, stream and
message weights, before a response channel is granted. Both count grants, not
cycles, because the formatter can hold the scheduler back for any time.

The ``credit`` task closes by k-induction of depth 2 with the bitwuzla
solver, at the full default sizes and with all seven channels. The same
harness under yices had not finished its induction step after 9 minutes, so
bitwuzla is the only change between the two. The harness holds the strengthening invariants the step needs: queue
occupancy against pointers, the one-hot arbitration state, a held grant that
stays eligible, ingress FIFO counts, link phases, ordered credit blocks, and
the relation between A's sent count, A's applied freed count, the records in
flight, B's queue and B's freed count.

The ``service`` task closes by k-induction at depth 4. Its invariants bound
the grants still owed to each VC by that VC's weight, and they are summed in
full integer width, because a 6-bit sum wrapped and let the induction step
start from a state with more grants owed than the weight allows. The task
also asserts the credit properties, because without them the step finds a
credit count that wraps and drops a held channel's credit.

.. list-table::
   :header-rows: 1

   * - run
     - sizes
     - engine
     - method
     - wall / CPU
     - result
   * - ``rty_link.sby prove``
     - 3-bit sequence, 4 entries, 2-flit channels
     - smtbmc yices
     - k-induction, depth 4
     - 24 s / 12 s
     - pass
   * - ``rty_link.sby progress``
     - as above, timeouts 6 and 3
     - smtbmc yices
     - k-induction, depth 22, safety assumed
     - 28 s / 16 s
     - pass
   * - ``rty_link.sby reach``
     - as above
     - smtbmc yices
     - cover, depth 20
     - 10 s / 5 s
     - pass, every cover reached
   * - ``vc_credit.sby credit``
     - default depths, seven channels
     - smtbmc bitwuzla
     - k-induction, depth 2
     - 227 s / 166 s
     - pass
   * - ``vc_credit.sby service``
     - default depths, seven channels
     - smtbmc bitwuzla
     - k-induction, depth 4
     - 231 s / 170 s
     - pass

The times are those of the ``make formal`` run in Formal proofs, with eight
tasks at a time on a loaded machine.

Coverage
--------

Code coverage and the cover points of the test plan are collected by
``make coverage`` in builds of their own. The default top-level testbench
(``build/cov/tb``) and every unit testbench (``build/cov/unit``) are built with
Verilator's ``--coverage-line`` and ``--coverage-user``, and the target runs
every unit testbench on seed 1 and every test of ``dv/tests/regress.list``
once, on its first listed seed. Line coverage counts statement blocks, and it
also counts both arms of every ``if`` and every ``case`` item, which we report
as branches. Every run writes its own data file into ``build/coverage/data``
(named after the test and seed, or ``unit_<unit>`` and the seed), and the
folder is cleared before the runs. The plain builds of ``make test`` write no
coverage data. The dense and sequenced builds are not instrumented, because
they run the same tests on the same RTL with other ROM contents and table
entries.

``make coverage`` then merges the files with ``verilator_coverage --write``,
writes annotated sources to ``build/coverage/annotate`` and the report to
``build/coverage/report.txt``, and lists every code point never hit in
``build/coverage/missed.txt``. Only files under ``rtl/`` count. A point in a
module that is instantiated more than once, or that runs in a unit testbench
and at the top level, counts as hit when any instance hits it. Files directly
in ``rtl/`` are reported as ``top``. In the same way a cover point counts over
every parameter set of its module, which Verilator names apart (the receive
lane checker of each of the 18 lanes, for example).

The target is 90% of the line points and 90% of the branch points, per unit
folder and in total. ``make coverage`` fails when a figure is under target,
when a cover point of ``dv/coverage/cover_points.txt`` was never hit or has no
data, when a cover point in the data is missing from that list, when a line of
the data or of the exclusion file cannot be parsed, when an exclusion matches
no point, and when a unit has no data.

Instrumentation costs simulation time. Seed 1 of four tests was run one
after the other on the plain and on the instrumented default build, on the
same machine, with this CPU time. The plain build was made from the
testbench before ``ura_tb_cover`` was added, so its cost is in the figures.

.. list-table::
   :header-rows: 1
   :widths: 30 20 25 25

   * - test
     - plain
     - instrumented
     - ratio
   * - ``read_single``
     - 0.16 s
     - 0.59 s
     - 3.7 (start-up)
   * - ``latency``
     - 2.18 s
     - 3.37 s
     - 1.55
   * - ``messages``
     - 0.53 s
     - 1.10 s
     - 2.1
   * - ``csr_counters``
     - 2.68 s
     - 4.26 s
     - 1.59

The longer tests take about 1.6 times as long instrumented. The coverage step
of CI runs the unit testbenches and the default top-level tests a second time
on the instrumented builds, so it costs about 1.6 times that part of
``make test``.

Exclusions
~~~~~~~~~~

Exclusions are kept in ``dv/coverage/exclusions.txt``, one per line, as the
file, a line or a range of lines, the point type (``line``, ``branch`` or
``all``) and the reason. An exclusion is allowed only where no legal test can
reach the code, for example the default arm of a case that names every value,
or a branch that only a reset reaches. A figure under target is never a
reason. Code that can be reached gets a test, and code that is dead is
reported to the designer of the unit to be removed. The report fails when an
excluded point was hit, because the hit shows that the reason is wrong.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - lines
     - reason
   * - ``rtl/itg/ura_gf_pkg.sv`` 155 to 177
     - ``ura_gf_mul`` and ``ura_gf_alpha_pow`` build the matrices of
       ``ura_itg_pkg`` at elaboration
   * - ``rtl/fmt/ura_fmt_rom_pkg.sv`` 151 to 497
     - the word builders and ``fmt_rom_word`` are called only by
       ``fmt_image_build``
   * - ``rtl/fmt/ura_fmt_rom_pkg.sv`` 538 to 615
     - ``fmt_entry`` and ``fmt_image_build`` build the ``FMT_IMAGE_``
       parameters at elaboration
   * - ``rtl/fmt/ura_fmt_rom_pkg.sv`` 643 to 720
     - ``fmt_bulk_max``, ``fmt_rom_faults`` and ``fmt_rom_bounds`` feed only
       the ``ROM_FAULTS`` and ``BOUNDS`` parameters of ``ura_fmt``
   * - ``rtl/fmt/ura_fmt_rom_pkg.sv`` 749 to 772
     - ``fmt_entry_table`` and ``fmt_strm_one_word`` feed only the ``ENTRY``
       and ``STRM_ONE_WORD`` parameters of ``ura_fmt``
   * - ``rtl/ports/ura_prt_regs.sv`` 153
     - default arm of the register read case, which ``ctrl_hit`` limits to
       the 14 words the case names
   * - ``rtl/ports/ura_prt_strm_chunk.sv`` 193
     - default arm of the emit case, reached only by ``STRM_CHUNK_NONE``, for
       which ``rec_valid`` and so ``emit`` are low

The ROM functions that a simulation does call stay in the figures. They are
``fmt_chunk``, ``fmt_fetch`` with ``fmt_len_max`` and ``fmt_count_max``,
``fmt_count`` and ``fmt_lens`` from ``ura_fmt``, and ``fmt_image`` from the
``fmt`` unit testbench, which returns the prebuilt images.

Cover points
~~~~~~~~~~~~

Cover points on signals inside a unit are written in the unit's bound
checker in ``dv/sva``, so they count in the unit testbench as well as at the
top level. Those that need both adapters or the channel settings are in
``dv/tb/ura_tb_cover.sv``, which is bound into ``tb_top`` once per side.
Covergroups use plain crosses only, because Verilator ignores ``binsof``.
Verilator names the bins of an array bin such as ``kind[]`` by their index
from 0, not by value, so our covergroups give every value a bin of its own
name. A covergroup name stands for all its bins.

.. list-table::
   :header-rows: 1
   :widths: 32 18 50

   * - cover point
     - placed in
     - event
   * - ``cg_flit_sent``, ``cg_flit_received``
     - ``ura_tb_cover``
     - NULL, DATA, DATA_CREDIT and NAK flits sent by the retry unit and
       received good by it, on each side
   * - ``cg_link_mode``
     - ``ura_tb_cover``
     - DATA flits sent at 16, 8 and 4 lanes with FEC on and off, at 2.048 and
       0.512 Gb/s per lane (the channel's ready divider 1 and 4), crossed
   * - ``ura_tb_cover.c_replay_restart_8_lanes``
     - ``ura_tb_cover``
     - the link leaves ACTIVE for RECOVERY while the side replays, and its
       next replay starts in ACTIVE at 8 lanes
   * - ``ura_rty_checker.c_nak_oldest_wrap_full``
     - ``ura_rty_checker``
     - a NAK that names the oldest unacknowledged flit with 63 unacknowledged
       and the window wrapping past 255
   * - ``ura_rty_checker.c_replay_from_last_sent``
     - ``ura_rty_checker``
     - a replay that starts from the flit sent in the cycle before, whose
       replay copy is still in the request register
   * - ``ura_itg_checker.c_s0_nonzero_s1_zero``
     - ``ura_itg_checker``
     - a way with S0 nonzero and S1 zero, FEC on
   * - ``ura_itg_checker.c_k_beyond_way``
     - ``ura_itg_checker``
     - both syndromes nonzero and k = log S1 - log S0 mod 255 at or past the
       way's symbol count, FEC on
   * - ``ura_itg_checker.c_composite_a_zero``, ``c_composite_b_zero``
     - ``ura_itg_checker``
     - a nonzero syndrome whose composite pair a + alpha*b has a = 0, and one
       with b = 0
   * - ``ura_fmt_checker.c_insert_crosses_flit``
     - ``ura_fmt_checker``
     - an insert whose bits lie on both sides of the flit boundary of a
       straddling slot
   * - ``cg_fmt_slot_offset``
     - ``ura_fmt_checker``
     - slots placed first in a flit, in the middle, ending exactly at the
       flit end, and straddling into the next flit. Slot types 1 to 6 and 9
       to 13 are crossed with all four, the first and middle chunks (one
       payload long) with first and straddling only. Only slots of the three
       shipped ROM images reach a bin
   * - ``cg_fmt_credit_place``
     - ``ura_fmt_checker``
     - a credit block placed at the start of a fresh flit, in the flit the
       slot opens, in the gap of a straddling slot, before a slot moved to
       the next flit, or left for a later slot
   * - ``cg_prs_entry``
     - ``ura_prs_checker``
     - slots taken with each table entry, parser state 0 and 1 crossed with
       slot types 1 to 13
   * - ``ura_lan_checker.c_repair_one_spare``, ``c_repair_two_spares``
     - ``ura_lan_checker``
     - ACTIVE at 16 lanes with one spare in the transmit map, and with both
   * - ``ura_lan_checker.c_down_request``, ``c_down_protocol_error``, ``c_down_train_timeout``, ``c_down_fec_mismatch``, ``c_down_fec_change``, ``c_down_too_few_lanes``, ``c_down_peer_notice``, ``c_down_link_lost``
     - ``ura_lan_checker``
     - each cause of a step to DOWN: firmware request, protocol error,
       training timeout, FEC mode mismatch in CONFIG, link-up with another
       FEC mode, fewer than 4 good lanes, the peer's notice while training,
       and markers lost in ACTIVE
   * - ``cg_error_counter``
     - ``ura_ports_checker``
     - an increment of every error counter: CRC_ERR, FEC_UNCORR, the three
       FEC_CORR_WAY, NAK_SENT, NAK_RCVD, REPLAYS, ACK_TIMEOUTS, SEQ_GAPS,
       DUP_DROPS, FIFO_DROPS, PROTOCOL_ERRORS, RECOVERIES, the 18 LANE_CORR
       and 18 LANE_MARKER_ERR, and the four stream and message drop counters

Figures
~~~~~~~

The figures below come from the ``make coverage`` step of one ``.ci/run`` on
commit ``efe21af``: its own instrumented builds, every unit testbench on
seed 1 and every default-build test of ``dv/tests/regress.list`` once. Every
unit meets the target and every cover point of ``dv/coverage/cover_points.txt``
was hit. That run stopped on one problem, the new cover point
``ura_rty_checker.c_replay_from_last_sent`` (hit 3 times in the retry unit
testbench and 3 times at the top level), which was not yet in the list. With
it listed, ``dv/coverage/report.py`` passes on the same data.
``ura_top.sv`` holds only connections and continuous assignments, so it has
no points.

The covergroup ``cg_fmt_slot_offset`` has 67 bins. Its first form had 69,
two of which were never hit, ``kind[6]_x_ends`` and ``kind[11]_x_ends``.
They were first read as a B slot and a joined stream slot ending at a flit
end. But ``kind[]`` held the types 1 to 13, and Verilator numbers such bins
from 0, so they were a first stream chunk (type 7) and a short AR slot of
the dense set (type 12) ending exactly at a flit end. A first chunk cannot be
placed there, because the first and middle chunks are exactly one payload
long (see Packing window in the formatter notes). The random ROM images of
the formatter and parser testbench hit such bins all the same, because they
can give any slot type any length. The covergroup was changed as follows.

* Every slot kind has a bin of its own name (``b``, ``strm_join``,
  ``ar_short`` and so on).
* The two payload-long chunks are crossed with first and straddling only,
  in ``x_payload_offset``.
* Only the slots of the three shipped ROM images reach a bin. The checker
  gets this as a constant input from its ``bind``, not as a parameter,
  because Verilator renames a checker module that has more than one
  parameter value and the cover point names would change with it. A random
  image samples kind 0 and an offset class outside every bin. Leaving its
  sample out altogether was tried first, and the never-sampled covergroup
  instances then reported counts of several billion. A small test case
  showed the same with Verilator 5.052 for any covergroup whose sample call
  is constant-false, so the counts of a covergroup instance that never
  samples are not to be trusted.

The ``fmt`` unit testbench places the short address slots of the dense set
at every payload offset in both FEC modes, so every bin is hit in
``make unit UNIT=fmt SEED=1`` alone.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - unit
     - line points hit
     - branch points hit
   * - ``ports``
     - 100.00% (184/184)
     - 100.00% (220/220)
   * - ``vc``
     - 100.00% (58/58)
     - 100.00% (76/76)
   * - ``fmt``
     - 96.39% (80/83)
     - 99.18% (121/122)
   * - ``prs``
     - 100.00% (49/49)
     - 100.00% (48/48)
   * - ``itg``
     - 100.00% (21/21)
     - 100.00% (18/18)
   * - ``rty``
     - 100.00% (54/54)
     - 96.00% (48/50)
   * - ``lan``
     - 100.00% (162/162)
     - 100.00% (160/160)
   * - ``common``
     - 100.00% (9/9)
     - 100.00% (20/20)
   * - ``top``
     - no points
     - no points
   * - ``total``
     - 99.52% (617/620)
     - 99.58% (711/714)

The points never hit are three lines and a branch of ``fmt_image`` and
``fmt_count_max`` in ``rtl/fmt/ura_fmt_rom_pkg.sv`` and two ``else`` arms of
``rtl/rty/ura_rty.sv``, where the NAK and ACK timers stop at their largest
value (lines 464 and 540 today). They have not been looked into.
A later coverage step, in the CI run on ``d175c15`` that the README reports,
gave 99.36% of lines and 99.58% of branches in total, lowest the formatter
(96.39% of lines) and retry (96.00% of branches), with every cover point hit.
Its per-unit figures are not kept here. No coverage figure here includes
the RTL changes after that commit, the RAM wrappers' falling-edge copies among
them.
