Formatter
=========

The formatter turns one dispatched record a cycle into a slot in the payload
byte stream. A small sequencer runs microcode from a 256-word ROM, and every
word drives a field unit and a bulk mover that write the slot straight into a
window of three flit payloads. The retry unit takes the front flit of the window
whenever it has a flit slot to fill.

The ROM image is a parameter of ``ura_fmt``, so a new flit format needs new
microcode and a matching parser table, and no RTL change. An image
(``fmt_image_t`` in the ROM package) holds the 256 words and the entry address
of every FEC mode, channel and record kind. Three images are built into the
RTL. The default set writes the slot layouts of the interface specification,
the dense set writes shorter layouts for some AXI and message records, and the
sequenced set writes the default records over programs of several words and
branches. The ``FORMAT`` parameter picks one (``FMT_SET_DEFAULT``, the
default, ``FMT_SET_DENSE`` or ``FMT_SET_SEQ``), and the ``IMAGE`` parameter,
whose default is ``fmt_image(FORMAT)``, takes any other image as a constant.
``ura_top`` passes both on as ``FORMAT`` and ``FMT_IMAGE``. The receiving side
must load the parser table that matches the image.

Pipeline
--------

When ``vc_fmt_valid_t1`` and ``fmt_vc_ready_t1`` are both high, the record and
the first word of its program are registered at the end of t1. The entry point
depends on the channel, ``lan_all_fec_mode`` and the record kind decoded from
the record (see Entry points). Every entry word is kept in a 128-entry constant
table indexed by ``{lan_all_fec_mode, vc_fmt_chan_t1, record kind}``, so a new
record does not go through the ROM read at all. The
record count of the word and the slot and bulk lengths that depend on it are
worked out in the same cycle and registered with the word. For a new record the
count is cut by every entry word in parallel, each word fixed in logic, and the
record kind only selects among the results. In t2 the word executes and the slot
is merged into the window, which is registered at the end of t2. The front
flit is offered on ``fmt_rty_valid_t3`` in the next cycle.

The kind decode shares t1 with the scheduler's grant, so it is kept to
compares of record bits with constants: a zero test on the 6-bit count and
split fields, sop and eop, the upper four count bits against 13, and zero tests
on the 16 strobe bits of a W record and on the 32 upper address and 8 qos and
region bits of an address record. They all run beside each other, and the
channel picks among the results.

The next slot's first word is fetched while the last word of the current one
executes, so one-word programs give one slot a cycle. A word that is not the
last of its program holds ``fmt_vc_ready_t1`` low while the sequencer reads the
following word.

A compare-branch resolves late in t2, after the 512-bit rotator. When it is
taken, the word's bulk move, slot header, slot length and end flag are annulled
and the target word is read from the ROM in the following cycle, which is the
one bubble. A record accepted in the same cycle as the taken branch waits in a
hold register, and dispatch stays stopped until it has been issued. A program
that branches at its entry word therefore costs three dispatch cycles, the
branch word, the bubble and the target word, and its slot reaches the PHY two
cycles later than that of a one-word program. This is why every program of the
default and dense sets picks its slot form through the record kind instead of
a branch.

A taken count branch still runs the accumulator op of its word, because the
accumulator is written whenever a word executes. Only the slot writes are
annulled. The accumulator keeps its value from one program to the next and is
cleared only while the link is down.

Microcode word
--------------

A word is 124 bits wide (``fmt_word_t`` in the ROM package). The field op and
the bulk move of one word act on the same record and slot, and their results
are OR-ed together with the slot header, so a program keeps them apart.

.. list-table::
   :header-rows: 1
   :widths: 16 10 74

   * - field
     - bits
     - meaning
   * - end_prog
     - 123
     - last word of the program
   * - slot_start
     - 122
     - opens the slot: writes the slot header and fixes the slot length
   * - slot_head
     - 121:106
     - header immediate written to slot bits 15:0, the type nibble in bits 3:0
   * - head_ctrl_width
     - 105:101
     - number of record lane 7 bits (0 to 22) written to slot bits 4 up with
       the header
   * - len_base
     - 100:95
     - slot length in bytes
   * - len_add_count
     - 94
     - add the count to the slot length
   * - count_bit
     - 93:85
     - record bit offset of the count field
   * - count_width
     - 84:80
     - count field width in bits (0 to 16)
   * - count_max
     - 79:74
     - the count saturates at this value
   * - count_branch
     - 73
     - branch to ``target`` when the count field is not zero
   * - bulk_len
     - 72:67
     - bulk move length in bytes (0 to 52)
   * - bulk_add_count
     - 66
     - add the count to the bulk move length
   * - bulk_src
     - 65:60
     - first record byte of the bulk move
   * - bulk_dst
     - 59:54
     - first slot byte of the bulk move
   * - op
     - 53:51
     - field op: 0 none, 1 extract, 2 insert, 3 mask, 4 add, 5 compare-branch
   * - src
     - 50:49
     - field source: 0 record, 1 accumulator, 2 immediate
   * - cond
     - 48
     - branch condition: 0 taken if equal, 1 taken if not equal
   * - src_bit
     - 47:39
     - record bit offset of the field (0 to 511)
   * - dst_bit
     - 38:30
     - slot bit offset of an insert
   * - width_m1
     - 29:24
     - field width less one (1 to 64 bits)
   * - imm
     - 23:8
     - immediate, zero-extended to 64 bits
   * - target
     - 7:0
     - branch target address

The field operand is the source value cut to ``width_m1 + 1`` bits. For a record
source it is the field at ``src_bit``. For the accumulator or the immediate it
is their low bits.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - op
     - action
   * - extract
     - accumulator = operand
   * - insert
     - slot bits ``dst_bit`` up are set from the operand
   * - mask
     - accumulator = accumulator AND operand
   * - add
     - accumulator = accumulator + operand (64 bits, wrapping)
   * - compare-branch
     - compares the operand with the immediate cut to the same width and
       branches to ``target`` on the condition

The record and the zero-extended accumulator or immediate share one 512-bit
rotator. The fetch stage folds ``dst_bit - src_bit`` (insert from the record),
``dst_bit`` (insert of a value) or ``-src_bit`` (every other op) into one rotate
amount, so a field lands at its slot bit in a single pass through the rotator.
The bulk mover is a byte rotator of the record by ``bulk_dst - bulk_src`` with a
byte mask, and it runs beside the field unit in the same stage. Everything
written is clipped to the slot length.

The slot header is written only by a start word. It is ``slot_head``, OR-ed
with the low ``head_ctrl_width`` bits of record lane 7 shifted up to slot bit
4. That second part needs no rotator because every stream slot that carries
control bits has them at slot bit 4, taken from lane 7 bit 0. It lets a stream
program keep its field op for chunk bytes. The header immediate also carries
constant bits above the type nibble, as the first chunk does.

The slot length of a start word is ``len_base``, plus the count if
``len_add_count`` is set. Later words of the same program write into the slot
that the start word opened.

The count is the ``count_width``-bit record field at ``count_bit``, saturated at
``count_max`` before it is added to a length. The saturation is what lets the
ROM check bound a slot whose length comes from the record, because a record
field of six bits could otherwise ask for 63 bytes. The count branch tests the
field before saturation and shares ``target`` with the compare-branch. It lets
a word branch while its field op is busy with an insert, and it resolves early
in t2 because the count is registered.

Entry points
------------

The lower half of the ROM holds the programs for FEC on (52-byte payload) and
the upper half those for FEC off (58 bytes). A program and its branch targets
stay in one half. The addresses below are those of the FEC-on half, and the
FEC-off entry is 0x80 higher.

The record kind is decoded from the bits of the channel's own record, as below,
so the image bits above a record never steer its program. Channels not listed
always have kind 0.

.. list-table::
   :header-rows: 1
   :widths: 12 48 40

   * - channel
     - kind
     - record bits
   * - STRM
     - 0 middle
     - no sop, no eop, count 0
   * - STRM
     - 1 first
     - sop, split 0, no eop, count 0
   * - STRM
     - 2, 4 last
     - eop without sop, 4 for a count of 52 to 55
   * - STRM
     - 3, 5 full control
     - any other control bits, 5 for a count of 52 to 55
   * - W
     - 6 strobed
     - any of bits 144:129 (``strb_n``) set
   * - AR, AW
     - 7 upper
     - any of bits 63:32 (upper address) or 100:93 (qos and region) set
   * - MSG
     - 7 upper
     - any of bits 63:32 (data) set
   * - AR, AW, W, MSG
     - 0
     - otherwise

.. list-table::
   :header-rows: 1
   :widths: 30 20 20 30

   * - record
     - default set
     - dense set
     - slot
   * - AR, AW
     - 0x00, 0x01
     - 0x40, 0x48, or 0x00, 0x01 for the upper kind
     - type 1 or 2, or 12 or 13 in the dense set
   * - W
     - 0x02, or 0x10 for the strobed kind
     - 0x50, or 0x10
     - type 3, or type 4 for the strobed kind
   * - R
     - 0x03
     - 0x03
     - type 5
   * - B
     - 0x04
     - 0x04
     - type 6
   * - MSG
     - 0x06
     - 0x60, or 0x61 for the upper kind
     - type 10
   * - stream middle chunk
     - 0x20
     - 0x20
     - type 8
   * - stream first chunk
     - 0x21
     - 0x21
     - type 7
   * - stream last chunk
     - 0x22, or 0x24 with a count of 52 to 55
     - 0x22, or 0x24
     - type 9
   * - stream full-control chunk
     - 0x23, or 0x25 with a count of 52 to 55
     - 0x23, or 0x25
     - type 11

A count of 52 to 55 picks a different program only with FEC off, because with
FEC on a last or full-control chunk never holds more than 49 bytes. The FEC-on
words at 0x24 and 0x25 are unused.

Every program of the default and dense sets is one word, so every record
reaches the front flit in t3 and the PHY five cycles after its protocol
handshake on an idle link. The sequenced set has its own entry points, listed
in its section below.

Stream chunk programs
---------------------

A stream record becomes one of four chunk slots. The kind is decoded from the
control bits in lane 7 of the record (bit 8 sop, bit 9 eop, bits 15:10 count,
bits 21:16 split) while the entry word is picked, so no program branches.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - control bits
     - slot
     - length
   * - no sop, no eop, count 0
     - middle, type 8
     - one payload
   * - sop, split 0, no eop, count 0
     - first, type 7
     - one payload
   * - eop without sop
     - last, type 9
     - 3 + count
   * - any other combination
     - full control, type 11
     - 4 + count

Every chunk kind is one word in both FEC modes, so stream records run at one a
cycle whatever their mix. With FEC on the bulk mover carries all chunk bytes.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - address
     - word (FEC on)
   * - 0x20
     - end_prog, slot_start, head 0x0008, len_base 52, bulk 51 bytes from 0 to 1
   * - 0x21
     - end_prog, slot_start, head 0x1007, len_base 52, bulk 50 bytes from 0 to 2
   * - 0x22
     - end_prog, slot_start, head 0x0009 with 16 control bits, len_base 3 plus
       the count (record bit 458, 6 bits, saturated at 49), bulk of count bytes
       from 0 to 3
   * - 0x23
     - end_prog, slot_start, head 0x000B with 22 control bits, len_base 4 plus
       the count (saturated at 48), bulk of count bytes from 0 to 4

The first chunk writes its control bits as a constant. Lane 7 bits 8:0 of a
first chunk are always 0x100, sop set over an empty chunk byte 56, because the
stream front end leaves every byte past the ones a chunk carries at zero. The
header 0x1007 is that value at slot bit 4 beside type 7.

With FEC off a chunk can carry up to five bytes more than the bulk mover
reaches, and the field op inserts them. The middle chunk inserts chunk bytes 52
to 56 and the first chunk inserts bytes 52 to 55. Last and full-control chunks
of up to 51 bytes need no insert. For counts of 52 to 55 the entry decode picks
a tail program instead. Its length is a constant plus the low two count bits,
which hold the count less 52, and it inserts chunk bytes 52 up to the end of
the payload. For a count below the maximum the insert runs past the slot end
and the clip drops those bits, which are zero in the record anyway.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - address
     - word (FEC off)
   * - 0xA0
     - end_prog, slot_start, head 0x0008, len_base 58, bulk 52 bytes from 0 to
       1, insert record bits 416 to 455 at slot bit 424
   * - 0xA1
     - end_prog, slot_start, head 0x1007, len_base 58, bulk 52 bytes from 0 to
       2, insert record bits 416 to 447 at slot bit 432
   * - 0xA2
     - end_prog, slot_start, head 0x0009 with 16 control bits, len_base 3 plus
       the count (saturated at 52), bulk of count bytes from 0 to 3
   * - 0xA3
     - end_prog, slot_start, head 0x000B with 22 control bits, len_base 4 plus
       the count (saturated at 52), bulk of count bytes from 0 to 4
   * - 0xA4
     - end_prog, slot_start, head 0x0009 with 16 control bits, len_base 55 plus
       the count (record bit 458, 2 bits, saturated at 3), bulk 52 bytes from 0
       to 3, insert record bits 416 to 439 at slot bit 440
   * - 0xA5
     - end_prog, slot_start, head 0x000B with 22 control bits, len_base 56 plus
       the count (2 bits, saturated at 2), bulk 52 bytes from 0 to 4, insert
       record bits 416 to 431 at slot bit 448

Note that the full-control chunk is the common case of the tail programs. When
the front end joins two packets with FEC off it fills the chunk to 54 bytes,
which a word with the control bits in its field op could not carry in one
cycle.

For example, at 16 lanes and 2.048 Gb/s the link takes a flit every cycle. A
1 KB packet sent back to back with others becomes one first or full-control
chunk, about 19 middle chunks and sometimes a last chunk. Every chunk takes
one cycle and one flit, so no NULL flit is sent between the chunks of a
stream.

Example program
---------------

A W record with all strobes set enters at 0x02. The word opens an 18-byte
type 3 slot and moves record bytes 0 to 16 to slot bytes 1 to 17. Because
record byte 16 then holds only the ``last`` bit, the bulk move also writes
``last`` to slot bit 136. A W record with any strobe clear is of the strobed
kind and enters at 0x10 instead, which opens a 19-byte type 4 slot, inserts
record bits 128 to 144 (``{strb_n, last}``) at slot bit 4 and moves the 16 data
bytes to slot bytes 3 to 18. Both take one cycle.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - address
     - word
   * - 0x02
     - end_prog, slot_start, slot_type 3, len_base 18, bulk 17 bytes from 0 to 1
   * - 0x10
     - end_prog, slot_start, slot_type 4, len_base 19, bulk 16 bytes from 0 to
       3, insert record bits 128 to 144 at slot bit 4

Dense format set
----------------

The dense set keeps the default R, B, partial W and stream programs, sends
address records of the upper kind with the default AR and AW words, and changes
the slots below. Slot bit ranges are given as in the interface specification,
and bits not listed are zero.

.. list-table::
   :header-rows: 1
   :widths: 18 10 10 62

   * - slot
     - type
     - length
     - contents
   * - AR, AW short
     - 12, 13
     - 9
     - 4 to 32 attributes bits 28:0 (lane 1), 40 to 71 address bits 31:0
       (lane 0). Sent when address bits 63:32, qos and region are all zero
   * - AR, AW
     - 1, 2
     - 14
     - as in the default set
   * - W all strobes
     - 3
     - 17
     - 4 last (lane 2 bit 0), 8 to 135 data (lanes 0 and 1)
   * - MSG
     - 10
     - 5 or 9
     - 4 to 6 length extension (0 or 4), then 4 or 8 data bytes from bit 8
       (lane 0). The short form is sent when data bits 63:32 are zero

The short and long forms are picked by the record kind, so each is one word.
The W word is the 17-byte slot itself, with its field op inserting ``last``.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - address
     - word
   * - 0x40
     - end_prog, slot_start, slot_type 12, len_base 9, bulk 4 bytes from 0 to 5,
       insert record bits 64 to 92 at slot bit 4 (the AW word at 0x48 has type
       13)
   * - 0x50
     - end_prog, slot_start, slot_type 3, len_base 17, bulk 16 bytes from 0 to
       1, insert record bit 128 at slot bit 4
   * - 0x60
     - end_prog, slot_start, slot_type 10, len_base 5, bulk 4 bytes from 0 to 1
   * - 0x61
     - end_prog, slot_start, slot_type 10, len_base 9, bulk 8 bytes from 0 to 1,
       insert the immediate 4 (3 bits) at slot bit 4

The matching parser table differs from the default one in the entries below.
The stream entries are the default ones for the FEC mode in use.

.. code-block:: c

   ura_parse_slot(URA_SLOT_W_FULL, URA_CHAN_W, 17, 0, 0, 0);
   ura_parse_entry(URA_SLOT_W_FULL, 0, 8, 64);
   ura_parse_entry(URA_SLOT_W_FULL, 1, 72, 64);
   ura_parse_entry(URA_SLOT_W_FULL, 2, 4, 1);

   ura_parse_slot(URA_SLOT_MSG, URA_CHAN_MSG, 5, 4, 3, 0);
   ura_parse_entry(URA_SLOT_MSG, 0, 8, 64);

   ura_parse_slot(12, URA_CHAN_AR, 9, 0, 0, 0);
   ura_parse_entry(12, 0, 40, 32);
   ura_parse_entry(12, 1, 4, 29);

   ura_parse_slot(13, URA_CHAN_AW, 9, 0, 0, 0);
   ura_parse_entry(13, 0, 40, 32);
   ura_parse_entry(13, 1, 4, 29);

The parser reads bits past the end of a slot as zero, so the 64-bit message
field rebuilds the short form with zero upper bits.

Sequenced format set
--------------------

The sequenced set carries the records of the default set, and builds most
slots over several words so that it runs the whole sequencer: multi-word
programs, both outcomes of the compare-branch with the hold register behind a
taken one, every field op, and field inserts written after the slot has been
placed. It is also meant as a worked example for new formats. Stream chunks
use the default programs, so stream records still take one cycle each. The
set misses the idle-link latency bound to the PHY because of its multi-cycle
programs, and its figures are under Latency and throughput in the interface
specification.

.. list-table::
   :header-rows: 1
   :widths: 14 10 10 66

   * - slot
     - type
     - length
     - contents
   * - AR, AW
     - 1, 2
     - 16
     - as in the default set, and a check field at bits 127:112 that holds the
       low byte of address bits 31:0 plus address bits 63:32 (bits 119:112),
       with bits 127:120 zero
   * - W
     - 3, 4
     - 18, 19
     - as in the default set
   * - R, B
     - 5, 6
     - 18, 2
     - as in the default set
   * - MSG
     - 10
     - 5 or 9
     - as in the dense set

The parser does not read the check field. It shows the accumulator arithmetic
on the wire, where the testbenches compare it.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - address
     - word (the same in both halves, FEC-on addresses)
   * - 0x40
     - slot_start, slot_type 1, len_base 16, bulk 8 bytes from 0 to 1, extract
       record bits 31:0
   * - 0x41
     - add record bits 63:32
   * - 0x42
     - insert record bits 64 to 100 at slot bit 72
   * - 0x43
     - mask with the immediate 0x00FF (16 bits)
   * - 0x44
     - end_prog, insert 16 accumulator bits at slot bit 112
   * - 0x48
     - the AW program, as 0x40 to 0x44 with slot_type 2
   * - 0x50
     - end_prog, slot_start, slot_type 3, len_base 18, bulk 17 bytes from 0 to
       1, compare-branch on record bits 144:129 (``strb_n``) against 0, taken
       if not equal, to 0x51
   * - 0x51
     - slot_start, slot_type 4, len_base 19, bulk 16 bytes from 0 to 3
   * - 0x52
     - end_prog, insert record bits 128 to 144 at slot bit 4
   * - 0x54
     - slot_start, slot_type 5, len_base 18, bulk 16 bytes from 0 to 2
   * - 0x55
     - end_prog, insert record bits 128 to 138 at slot bit 4
   * - 0x58
     - extract record bits 9:0, before any slot is open
   * - 0x59
     - end_prog, slot_start, slot_type 6, len_base 2, insert 10 accumulator
       bits at slot bit 4
   * - 0x5C
     - end_prog, slot_start, slot_type 10, len_base 5, bulk 4 bytes from 0 to
       1, compare-branch on record bits 63:32 against 0, taken if not equal, to
       0x5D
   * - 0x5D
     - end_prog, slot_start, slot_type 10, len_base 9, bulk 8 bytes from 0 to
       1, insert the immediate 4 (3 bits) at slot bit 4

Every record kind of a channel enters at the same address, so the W and
message forms are picked by the branch. The dispatch cycles per record are
below. A taken branch costs its own word and a bubble, and a record accepted in
that cycle waits in the hold register.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - record
     - cycles
   * - AR, AW
     - 5
   * - W with all strobes, message with data bits 63:32 zero
     - 1 (branch not taken)
   * - message with data bits 63:32 set
     - 3 (branch taken, bubble, target word)
   * - W with a strobe clear
     - 4 (branch taken, bubble, two target words)
   * - R, B
     - 2
   * - stream chunk
     - 1

The matching parser table differs from the default one in the entries below.

.. code-block:: c

   ura_parse_slot(URA_SLOT_AR, URA_CHAN_AR, 16, 0, 0, 0);
   ura_parse_slot(URA_SLOT_AW, URA_CHAN_AW, 16, 0, 0, 0);

   ura_parse_slot(URA_SLOT_MSG, URA_CHAN_MSG, 5, 4, 3, 0);
   ura_parse_entry(URA_SLOT_MSG, 0, 8, 64);

ROM check
---------

No program may write past one payload. ``ura_fmt`` evaluates its ROM at
elaboration and stops with ``$fatal`` if any word can open a slot of zero length
or longer than its half's payload, write a header past its shortest slot or
take more than 22 control bits, move or insert past the longest slot it can
open (or past the payload, for a word that does not open a slot), move more
than 52 bytes, read past the record, or branch into the other half, or if an
entry address lies in the half of the other FEC mode. Lengths
taken from the record are bounded by the count saturation. Slang and ``verilator --lint-only`` fail
on it, so ``make lint`` fails. The unit testbench also walks every program path
of the three sets from every entry point with its own code and fails on the same
faults, because the simulation build is run with ``-Wno-fatal``. The check
cannot see a later word that writes past the slot its own start word opened,
because it bounds such a word by the payload. That case raises
``rom_overrun`` when it runs.

Packing window
--------------

The window is one byte array of three payloads of length L (52 bytes with FEC
on, 58 with FEC off) and 13 bytes more, the front flit at bytes 0 to L - 1 and
the flits behind it after that. A fill pointer marks the first free byte, and
every byte past it is zero. The flits behind the front are a backlog. On a
saturated link they let a slot straddle around a credit block, so the block
costs its 7 bytes, or at most 13 with padding, and never a flit slot.

A slot is placed at the fill pointer. If the front flit leaves in the same
cycle, everything moves down by L bytes. The one exception is a front flit that
leaves part full. It takes nothing more, and the slot goes to byte 0 of the
next flit, which it opens. A slot that crosses a flit boundary lands in both
flits in the same cycle, and so does a field whose bits cross it.

A slot crosses a boundary only when its last byte lies past it. A slot that
ends exactly at the end of a flit stays in that flit, the fill pointer then
sits on the next flit's byte 0, and the next slot opens that flit (taking the
credit block if one is due). So a slot can be placed first in a flit, inside
it, ending exactly at its end, or straddling into the next one. The first and
middle stream chunks are exactly one payload long in every format set (52 or 58
bytes). Unless such a slot opens its flit, it has at most L - 1 bytes of room
there and straddles. These two chunk kinds are therefore only ever first in a
flit or straddling. Every other slot can be shorter than a payload and can take
all four placements. For example, with FEC on and 50 bytes of a front flit
filled, a 2-byte B slot ends the flit exactly when no take happens in that
cycle.

``fmt_rty_valid_t3`` is high when the window holds at least one byte and no
multi-word program is still writing a slot that starts in the front flit. A
multi-word program may open its slot in a front flit that is already valid,
which then drops ``fmt_rty_valid_t3`` until the program ends. The address, W
partial and R programs of the sequenced set write after their start word, and
so do the random images of the unit testbench. A later word writes at the
slot's own position, around a credit block gap if the start word opened one,
so its field lands in both flits when the slot straddles. When ``rty_fmt_take_t3`` is high with it, the front flit leaves as
it is, its unused tail reading as a NOP slot. A take while valid is low has no
effect. With FEC on, payload bytes 52 to 57 are driven to zero.

Credit blocks
~~~~~~~~~~~~~

A block is reserved in the flit that a slot opens, if ``rty_fmt_credit_due`` is
high in that cycle and no reserved block is still in the window. The flag of
each flit travels with it, and ``fmt_rty_credit_t3`` is the flag of the front
flit. A flit is opened in one of three ways:

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - slot
     - with a block reserved
   * - starts at byte 0 of a flit
     - the slot starts at byte 7
   * - straddles into the flit, and its part there is at most L - 7 bytes
     - the slot keeps its start, and its bytes past the boundary move up by
       7 bytes around the block
   * - straddles into the flit, and its part there is longer than L - 7 bytes
     - the slot starts at byte 7 of the new flit, and the 1 to 6 bytes left at
       the end of the old flit are NOP padding

For example, with FEC on and a backlog of 20 bytes, a 52-byte middle chunk
starts at byte 20 of the second flit in the window. With a block due it puts
32 bytes there and the other 20 at bytes 7 to 26 of the third flit, which
becomes a DATA_CREDIT flit. The backlog is now 27 bytes. At a backlog of 48
bytes the chunk would need 55 bytes of the third flit, so it starts at byte 7
of that flit and 4 bytes of padding end the second flit.

A block is never held back for a slot that does not fit, so once
``rty_fmt_credit_due`` is high the block goes into the next flit opened. While
no block is waiting, the room check below keeps the fill within three flits,
so at most three flits opened earlier are sent ahead of it. The
``a_three_flits_without_block`` assertion in the unit checker holds the RTL to
this, which the interface specification turns into the bound on DATA flits
between blocks. The retry unit lowers ``rty_fmt_credit_due`` only after the
block has been sent, and the rule that one block at a time waits in the window
keeps a flit that is leaving from taking a second one.

Room and hand-over
~~~~~~~~~~~~~~~~~~

``fmt_vc_ready_t1`` is high when the sequencer can take a record next cycle,
that is when no later word of a program is due, no branch target is being read
and the hold register is empty. It comes from registers only. A program starts
only when the window has room for the longest slot it can open. That bound is
found for every ROM address at elaboration by following end flags and branch
targets, and the entry table carries it with each entry word. It is 52 bytes
for every stream program with FEC on. With FEC off it is 55 bytes for a short
last chunk, 56 for a short full-control chunk and 58 for the others, and it is
19 bytes or less for the AXI and message records.

The room is counted from the fill pointer after this cycle's take, plus the
length bound of the slot now executing and 13 bytes for a credit block and its
padding, and it must hold the next slot even if no flit leaves in the next
cycle. A record whose program does not fit waits in the hold register, like one
accepted in the cycle of a taken branch. The 13 spare bytes of the window make
the check exact enough that a record only waits when at least two full flits
are left to send, so a saturated link never sends a flit that is not full,
except for the padding ahead of a block.

Timing
~~~~~~

The take is the last input to arrive, through the retry unit from the PHY
ready. Every window result is therefore computed twice, once for a front flit
that stays and once for one that leaves, and the take only selects. The
placement itself is worked out before the take, in the coordinates of the
window as it stands, with one shifter of the 65-byte slot image (the slot
with room for a block gap) by the fill pointer. The flit that leaves is a
constant shift of the result by L bytes. The room check likewise compares both
outcomes with the fetched bound and picks one. From the take to a register
there are two multiplexer levels in the window (the selection and the register
enable) and, in the sequencer, one multiplexer for the room check and an
AND-OR stage into ``exec_valid_q`` and ``hold_valid_q``. The hold address and the record registers load on the
handshake alone, without waiting for the room check.

Link down and errors
--------------------

While ``lan_all_down`` is high the window, the fill pointer, the credit flags,
the accumulator, the hold register and the sequencer are cleared, and
``fmt_vc_ready_t1`` is low. ``fmt_csr_evt.rom_overrun`` pulses for one cycle if
an executed word opens a slot of zero length or longer than a payload, moves
bytes past its slot, inserts past the longest slot it can open, or the slot
would run past the window.
The ROM check makes this impossible with a correct ROM, and the unit checker
asserts that it never pulses.

Verification
------------

The unit testbench (``make unit UNIT=fmt``) runs one formatter of the default
and one of the dense set, the other held down, through the same sequence in
both FEC modes. It drives random
records of every kind, including all four chunk kinds, with noise in the image
bits above each record, with random gaps, take patterns (every cycle, every
second or fourth cycle, random) and credit requests. It rebuilds the slot
stream from the flits handed over, skipping credit blocks and NOP padding, and
compares it byte by byte with slot images from its own encoder of the layout
tables. Each encoded slot is also parsed with a model of the parser loaded
through the firmware calls above, which must give the slot's length and rebuild
the record (for a stream chunk, the bytes the slot carries). Like the stream
front end, the testbench leaves chunk byte 56 of a first chunk at zero.

Directed cases cover the latency of every kind, checked to the cycle against
the program listings above (one cycle a word, as no default or dense program
branches),
300 cycles of one-word records and one flit a cycle, the longest slot of each chunk kind, a partial W slot
and the short address slots of the dense set at every payload offset, slots running into a credit flit, link down and reset
in mid-traffic with a record in the first cycle after each. The execute stage
is also run alone with 20,000 random legal words against a model of the word
encoding, covering the count extraction, saturation, count branch, slot header
with control bits, and inserts clipped at the slot end.

The multi-word programs, the branches and the hold register are run by the
formatter and parser testbench (``make unit UNIT=fmtprs``), which holds a
formatter of each shipped set and three of random ROM images built at
elaboration. Its random programs take one to eight words with accumulator
words before the slot opens, writes after it, and compare or count branches at
any word, and every slot is compared with the testbench's own microcode model.
The verification notes describe it. The sequenced set also runs top-level
traffic in its own build (``make test TEST=name FORMAT=seq``).

The chunk stream case sends 40 packets' worth of chunk records back to back,
each a first or full-control chunk (one in three a first chunk), 19 middle
chunks and, for about a third of the packets, a last chunk. Counts are random,
with a quarter of them in the top four values, so the FEC-off tail programs
run too. The take runs every cycle. Without credit blocks every record must be
accepted in the cycle it is offered and every flit must carry exactly one
slot. The case is then repeated with a credit block requested after every 16
flits, as the retry unit does at its reset interval, and the records per cycle
are printed but not checked. The unit checker asserts that a stream record
issued straight from dispatch opens and ends its slot in the next cycle.

The saturated stream case sends first and middle chunks only, so every slot is
one payload long and the link, not the formatter, sets the pace. It takes a
flit every cycle, every second or every fourth cycle, which covers the flit
rates of every width at 0.512 and 2.048 Gb/s per lane. With a credit block due
after every 16 flits, every flit handed over must be full. Padding is
accepted only when fewer than 7 bytes of it are followed by a DATA_CREDIT flit
whose first slot would not have fit around the block. The records refused must
not exceed the bytes taken by blocks and padding (plus what the window can hold
at the end of the run) when the take runs every cycle. In every case the testbench also checks that no slot
spans more than two flits and that at most three flits without a block leave
while a block is due.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - run
     - result
   * - unit testbench, seeds 1 to 3
     - pass (seeds 1 and 2 run again after the ROM parameter was added)
   * - formatter and parser testbench with the sequenced set and three random
       images, seeds 1 to 3, plain and instrumented builds
       (``make unit UNIT=fmtprs``)
     - pass, 800 records of each random image in each FEC mode, one to
       seven words a record
   * - ``latency_all_kinds`` seeds 1 and 2 on the sequenced build
       (``make test TEST=latency_all_kinds FORMAT=seq``)
     - fails on the latency bound, a known issue. To the PHY: AR and AW 9
       cycles, partial W 8, message of the upper kind 7, R and B 6, stream 5.
       PHY to valid 7 cycles, 8 for a stream chunk and a second slot of a flit
   * - ``latency_all_kinds`` seed 1 on the default and dense builds, after the
       ROM parameter was added
     - pass, worst 6 cycles to the PHY and 8 from the PHY to valid in both
   * - read, write, stream, message, ``ber_1e5`` and ``degrade_16_to_8``
       top-level tests of ``dv/tests/regress_seq.list``, seeds 1 and 2, on the
       sequenced build
     - pass
   * - chunk stream, take every cycle, no credit blocks, both sets and FEC
       modes
     - 1.000 records a cycle (about 810 records in as many cycles)
   * - chunk stream, credit block every 16 flits
     - 1.000 records a cycle, against 0.943 to 0.945 when a block cost a
       whole flit. Short last and full-control chunks leave the link some
       spare room, so here the blocks cost no record
   * - saturated stream, 800 full chunks, credit block every 16 flits, take
       every cycle, both sets and FEC modes
     - 0.993 records a cycle, 42 blocks and 10 to 15 bytes of padding. Every
       flit full, and the slots fill 99.2% (FEC on) and 99.3% (FEC off) of
       the payload
   * - the same with a take every second or fourth cycle
     - every flit full, slots fill 99.2% and 99.3% of the payload
   * - flits without a block sent while a block was due
     - at most 3
   * - ``verilator --lint-only -Wall`` and slang on the top level
     - no formatter warnings
   * - ROM with a tail program length raised past the payload, or a last
       chunk header wider than its shortest slot
     - lint and slang stop with the ROM check
   * - ROM with the full-control tail header one control bit short, the
       first-chunk constant cleared, the FEC-off middle insert one byte short,
       or the tail decode removed
     - unit testbench fails on slot bytes
   * - ROM with the FEC-on middle chunk made a two-word program
     - unit checker stops the testbench
   * - Yosys generic synthesis of the unit with the FEC mode left as an
       input, ``ltp -noff``
     - 33,100 cells and a longest path of 45 cells (the execute word to the
       window), against 21,995 cells and 47 with the two-flit window. The
       three-flit window and its placement shifter account for the growth
   * - top-level tests ``read_single``, ``read_both_directions``,
       ``read_many_ids``, ``read_burst_lengths``, ``read_burst_types``,
       ``read_random_backpressure``, ``latency``, ``lane_rates``,
       ``fec_off_reads`` and ``reset_mid_traffic``, seed 1
     - pass (these tests carry no stream traffic, which ``stream_random`` and the goodput tests add)
