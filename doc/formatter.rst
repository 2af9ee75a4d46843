Formatter
=========

The formatter turns one dispatched record a cycle into a slot in the payload
byte stream. A small sequencer runs microcode from a 256-word ROM, and every
word drives a field unit and a bulk mover that write the slot straight into a
window of two flit payloads. The retry unit takes the front flit of the window
whenever it has a flit slot to fill.

Pipeline
--------

When ``vc_fmt_valid_t1`` and ``fmt_vc_ready_t1`` are both high, the record and
the first word of its program are registered at the end of t1. The entry point
depends only on the channel and ``lan_all_fec_mode``, so the ROM read is a
constant lookup on ``vc_fmt_chan_t1``. In t2 the word executes and the slot is
merged into the window, which is registered at the end of t2. The front flit is
offered on ``fmt_rty_valid_t3`` in the next cycle.

The next slot's first word is fetched while the last word of the current one
executes, so one-word programs give one slot a cycle. A word that is not the
last of its program holds ``fmt_vc_ready_t1`` low while the sequencer reads the
following word.

A compare-branch resolves late in t2, after the 512-bit rotator. When it is
taken, the word's bulk move, type nibble, slot length and end flag are annulled
and the target word is read from the ROM in the following cycle, which is the
one bubble. A record accepted in the same cycle as the taken branch waits in a
hold register, and dispatch stays stopped until it has been issued. A partial
W record therefore costs three dispatch cycles in all: the branch word, the
bubble and the target word.

Microcode word
--------------

A word is 95 bits wide (``fmt_word_t`` in the ROM package). The field op and
the bulk move of one word act on the same record and slot, and their results
are OR-ed together with the type nibble, so a program keeps them apart.

.. list-table::
   :header-rows: 1
   :widths: 16 10 74

   * - field
     - bits
     - meaning
   * - end_prog
     - 94
     - last word of the program
   * - slot_start
     - 93
     - opens the slot: writes the type nibble and fixes the slot length
   * - slot_type
     - 92:89
     - type nibble written to slot bits 3:0
   * - len_base
     - 88:83
     - slot length in bytes
   * - len_add_count
     - 82
     - add the record count to the slot length
   * - count_byte
     - 81:76
     - record byte that holds the count
   * - count_width
     - 75:73
     - count width in bits (0 to 6), taken from the low bits of that byte
   * - bulk_len
     - 72:67
     - bulk move length in bytes (0 to 52)
   * - bulk_add_count
     - 66
     - add the record count to the bulk move length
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

The slot length of a start word is ``len_base``, plus the record count if
``len_add_count`` is set. Later words of the same program write into the slot
that the start word opened.

Entry points
------------

The lower half of the ROM holds the programs for FEC on (52-byte payload) and
the upper half those for FEC off (58 bytes). A program and its branch targets
stay in one half.

.. list-table::
   :header-rows: 1
   :widths: 30 20 20 30

   * - record
     - FEC on
     - FEC off
     - slot
   * - AR, AW
     - 0x00, 0x01
     - 0x80, 0x81
     - type 1, 2, 14 bytes
   * - W
     - 0x02
     - 0x82
     - type 3, 18 bytes, or branch
   * - R
     - 0x03
     - 0x83
     - type 5, 18 bytes
   * - B
     - 0x04
     - 0x84
     - type 6, 2 bytes
   * - MSG
     - 0x06
     - 0x86
     - type 10, 9 bytes
   * - W with partial strobes
     - 0x10
     - 0x90
     - type 4, 19 bytes
   * - stream chunk (reserved)
     - 0x20
     - 0xA0
     - none

The stream entry currently holds a word that ends the program without opening a
slot, so a stream record is consumed and produces nothing. The stream chunk
programs will be placed there.

Example program
---------------

A W record enters at 0x02. The word opens an 18-byte type 3 slot, moves record
bytes 0 to 16 to slot bytes 1 to 17, and compares the 16 inverted strobes at
record bit 129 with zero. With all strobes set the compare falls through, and
because record byte 16 then holds only the ``last`` bit, the bulk move has also
written ``last`` to slot bit 136. With any strobe clear the branch is taken to
0x10, which opens a 19-byte type 4 slot, inserts record bits 128 to 144
(``{strb_n, last}``) at slot bit 4 and moves the 16 data bytes to slot bytes 3
to 18.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - address
     - word
   * - 0x02
     - end_prog, slot_start, slot_type 3, len_base 18, bulk 17 bytes from 0 to
       1, compare-branch on record bits 129 to 144, not equal to 0, target 0x10
   * - 0x10
     - end_prog, slot_start, slot_type 4, len_base 19, bulk 16 bytes from 0 to
       3, insert record bits 128 to 144 at slot bit 4

ROM check
---------

No program may write past one payload. ``ura_fmt`` evaluates the ROM at
elaboration and stops with ``$fatal`` if any word can open a slot of zero length
or longer than its half's payload, move or insert past its slot (or past the
payload, for a word that does not open a slot), read past the record, or
branch into the other half. Slang and ``verilator --lint-only`` fail on it, so
``make lint`` fails. The unit testbench also walks every program path from
every entry point with its own code and fails on the same faults, because the
simulation build is run with ``-Wno-fatal``.

Packing window
--------------

The window is one byte array of two payloads, the front flit at bytes 0 up to
the payload length L and the back flit after it. A fill pointer marks the first
free byte, and every byte past it is zero. A slot is placed at the fill pointer
as it stands after this cycle's take, so a slot executed in the cycle where the
front flit leaves goes to the new front flit. A slot that crosses byte L lands
in both flits in the same cycle, and so does a field whose bits cross it.

``fmt_rty_valid_t3`` is high when the front flit holds at least one slot byte
and no multi-word program is still writing a slot that starts in it. When
``rty_fmt_take_t3`` is high with it, the front flit leaves as it is, its unused
tail reading as a NOP slot, and the back flit moves to the front. A take while
valid is low has no effect. With FEC on, payload bytes 52 to 57 are driven to
zero.

A credit block is reserved where a flit is opened, that is where its first byte
is written, if ``rty_fmt_credit_due`` is high at that moment. The slot then
starts, or continues, at payload byte 7, and ``fmt_rty_credit_t3`` is high when
that flit is at the front. Two conditions are added to avoid wasting space:

- No block is reserved while another reserved block is still in the window,
  including a front flit leaving in the same cycle, because the retry unit
  lowers ``rty_fmt_credit_due`` only after that flit has been sent.
- No block is reserved if the slot being placed would then run past the back
  flit. The block is reserved in a later flit instead.

``fmt_vc_ready_t1`` is high when the sequencer can start a program next cycle
and the window will still have room for the longest slot that any ROM program
can open (19 bytes with the default programs). The room check uses the fill
pointer after this cycle's take, the length bound of the slot now executing and
seven bytes for a possible credit block. All of these come from registers except
the take, which only selects between two precomputed results. With a take in
every cycle and one-word programs the check never fails, so one record is
accepted in every cycle.

Link down and errors
--------------------

While ``lan_all_down`` is high the window, the fill pointer, the credit flags,
the accumulator, the hold register and the sequencer are cleared, and
``fmt_vc_ready_t1`` is low. ``fmt_csr_evt.rom_overrun`` pulses for one cycle if
an executed word writes past its slot or the slot would run past the window.
The ROM check makes this impossible with a correct ROM, and the unit checker
asserts that it never pulses.

Verification
------------

The unit testbench (``make unit UNIT=fmt``) drives random records of every
default kind, with noise in the image bits above each record, with random gaps,
take patterns (every cycle, every second or fourth cycle, random) and credit
requests, in both FEC modes. It rebuilds the slot stream from the flits handed
over, skipping credit blocks and NOP padding, and compares it byte by byte with
slot images from its own encoder of the default layouts. Directed cases cover
the t3 latency of every kind, 300 cycles of one record and one flit a cycle,
a partial W slot at every payload offset (which puts its field insert across the
flit boundary), slots running into a credit flit, link down and reset in
mid-traffic with a record in the first cycle after each. The execute stage is
also run alone with 20,000 random legal words against a model of the word
encoding, which covers the extract, mask, add, accumulator and immediate paths
that the default programs do not use. Multi-word programs that write one slot
over several words are not exercised, because no default program has one.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - run
     - result
   * - unit testbench, seeds 1 to 10
     - pass
   * - ``verilator --lint-only -Wall`` and slang on the top level
     - no formatter warnings
   * - Yosys elaboration check of the unit (latches, loops, drivers)
     - no problems
   * - Yosys generic synthesis of the unit with FEC on, ``ltp``
     - about 15,800 cells, longest path 41 cells (fill pointer through the
       take to the window), 17 cells to ``fmt_vc_ready_t1``
