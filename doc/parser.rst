Receive parser
==============

The parser turns the slot byte stream of received DATA and DATA_CREDIT flits back into records for the receive queues.
The retry unit writes the payload of every accepted flit into an eight-entry payload FIFO at the end of r4.
In r5 we frame one slot, look it up in the 32-entry table and extract its eight fields, and the record leaves on ``prs_vc_valid_r6``.
Nothing about slot layouts is built into the RTL apart from the slot type nibble, the NOP code and the credit block size.

The unit is ``ura_prs`` with four submodules: ``ura_prs_fifo`` (payload FIFO), ``ura_prs_window`` (the byte shifter that moves the slot to bit 0), ``ura_prs_field`` (one field extractor, eight copies) and ``ura_prs_shift`` (the narrow shifter used by the extractors and by the length field).
Private sizes, the FIFO entry type and the two halves of a table entry are in ``ura_prs_pkg``.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - meaning
   * - ``rty_prs_valid_r4``
     - in
     - write one payload into the FIFO, allowed only while ``prs_rty_room_r4`` is high
   * - ``rty_prs_payload_r4``
     - in
     - flit payload, payload byte p in bits [8p+7:8p], credit block included
   * - ``rty_prs_credit_r4``
     - in
     - the payload starts with a credit block
   * - ``prs_rty_room_r4``
     - out
     - the FIFO has a free entry, from registered state only
   * - ``prs_vc_valid_r6``
     - out
     - one record, at most one per cycle
   * - ``prs_vc_chan_r6``
     - out
     - channel from the table entry
   * - ``prs_vc_rec_r6``
     - out
     - record image, field k in lane k
   * - ``csr_prs_table``
     - in
     - the 32 table entries, static while the link is up
   * - ``lan_all_fec_mode``
     - in
     - payload length, 52 bytes with FEC on and 58 with FEC off
   * - ``lan_all_down``
     - in
     - clears the FIFO, framing position, state bit and error halt
   * - ``prs_csr_evt``
     - out
     - ``bad_slot`` and ``bad_length`` pulses

Payload FIFO
------------

The FIFO holds eight payloads of 464 bits plus the credit flag, in flops (3,720 bits).
Room is simply "fewer than eight entries" at the start of the cycle, so the retry unit can use it in r4 without a path through the parser.
A full FIFO makes the retry unit drop and NAK the flit, and go-back-N brings it back later.
The FIFO shows its two oldest entries (head and next) and can pop zero, one or two entries a cycle.

The entries shift toward entry 0 on a pop, and a write lands at the first free entry after the pop, so head and next are always entries 0 and 1.
The framer therefore reads them straight from flops.
Reading them through pointers instead would take two 8-to-1 multiplexers of 465-bit words, and each pointer flop would drive about 1,000 select inputs.
Each entry now has three candidates formed from registered state and the write (stay, move up by one, move up by two), and the pop count, which is the last thing the framer decides, only selects among them.
The FIFO also registers, for the following cycle, whether a head and a next payload are present and the strip select of the next payload (its credit flag while it is present).
The strip select is kept in 29 copies, one per two bytes of the next payload, so the framer never reads the count or the credit flag of entry 1 across a wide fanout.

Framing
-------

The framer keeps a byte position inside the head payload (the slot position) and a start flag.
The start flag means "at the first slot byte of the head payload", which is byte 7 when the head carries a credit block and byte 0 otherwise.
The flit after a finished one may not have arrived yet, so its credit flag may be unknown when the position is written.
While the start flag is set we therefore write the position every cycle from the credit flag of whatever will be the head in the next cycle, which the FIFO forms from the pop count and the write (``head_credit_next``).
A payload that lands in an empty FIFO thus brings its own first slot byte with it, and the position register is right in the cycle the payload can first be framed.

Every cycle the head payload (its first 52 or 58 bytes) is joined with the next payload, less its credit block, and shifted down to the slot position.
This window of up to 116 bytes holds the current slot at bit 0, and a slot is at most one payload long, so it always fits.
The slot type is the low nibble of window byte 0, but we pick it from the head payload with a separate one-hot AND-OR over the 58 possible start bytes, because the slot always starts in the head and the table lookup should not wait for the wide shifter.

.. list-table::
   :header-rows: 1

   * - case
     - action
   * - slot ends inside the head payload and a slot follows
     - record, position moves on by the slot length
   * - slot ends inside the head payload and a NOP follows
     - record, pop the head, start flag set
   * - slot ends exactly at the end of the head payload
     - record, pop the head, start flag set
   * - slot runs into the next payload, which is in the FIFO, and a slot follows
     - record, pop the head, position is the remainder counted from the next payload's slot start
   * - slot runs into the next payload, which is in the FIFO, and a NOP follows
     - record, pop both, start flag set
   * - slot ends exactly at the end of the next payload
     - record, pop both, start flag set
   * - slot runs into the next payload, which has not arrived
     - wait
   * - type 0 (NOP) at the start of the slot area
     - no record, pop the head, start flag set

The transmitter hands over a flit with whatever it holds and pads the rest with NOP, so at full rate most flits carry one slot, or the tail of one slot and the head of the next, followed by padding.
We therefore look at the byte just past the slot end in the same cycle.
If its type nibble is 0, the slot finishes its flit, and a flit with one slot and padding costs exactly one cycle.
For example, with FEC on a B slot at payload byte 7 of a flit with a credit block is followed by a NOP at byte 9, so the framer sends the B record, pops the head and starts at the following payload, all in one cycle.
A NOP seen at the slot position itself only happens at the start of a slot area (a DATA_CREDIT flit that carries nothing but its credit block), and it still costs a cycle.

A NOP is handled without the table, so entries 0 and 16 are never read.
The state bit starts at 0 and takes the entry's ``NEXT_STATE`` after every slot that produces a record.
NOP slots and errors leave it unchanged.

Before the next payload arrives, the part of the window past the head payload holds an old FIFO entry.
We therefore trust a slot length taken from a length field only when that field lies inside the head payload or the next payload is present.
Otherwise stale bytes could frame a slot at the wrong length or raise a false error.

Table lookup and fields
-----------------------

The table index is ``{state, slot type}``.
We decode it to one of 32 hit lines and read the entry as an AND-OR of the entries, in two halves.
The framing half (``VALID``, ``NEXT_STATE``, ``LEN_BASE``, ``LEN_WIDTH`` and ``LEN_OFFSET``, 20 bits per entry) comes from a copy of the table in local flops, and the layout half (``CHAN`` and the eight field descriptors) straight from ``csr_prs_table``.
Firmware can write the table only while the link is DOWN, so the copy, one cycle behind, is exact whenever slots arrive.
The slot length is ``LEN_BASE`` plus, when ``LEN_WIDTH`` is nonzero, the ``LEN_WIDTH``-bit value at slot bit ``LEN_OFFSET``.
Field k is the ``WIDTH_M1 + 1`` bits at slot bit ``OFFSET``, zero-extended into lane k of the record image, and a field with ``EN`` clear gives a zero lane.
A field may run past the end of its slot, as in the stream last-chunk layout, and every bit past the slot end reads as zero.
That keeps the record independent of what follows the slot and of whether the next flit has arrived.

Each extractor is a nine-stage shifter that shifts by the high offset bit first and keeps only the bits a 64-bit result can still reach, so it needs about 1,100 two-input muxes instead of a full 575-bit barrel shifter.
The same shifter, seven bits wide, reads the length field.

Example entry
~~~~~~~~~~~~~

Take the stream last chunk with FEC on, entry 9 (state 0, slot type 9) of the default table.

.. list-table::
   :header-rows: 1

   * - entry field
     - value
   * - ``VALID``, ``CHAN``, ``NEXT_STATE``
     - 1, STRM (5), 0
   * - ``LEN_BASE``, ``LEN_WIDTH``, ``LEN_OFFSET``
     - 3, 6, 14
   * - field 7
     - ``EN`` 1, ``OFFSET`` 4, ``WIDTH_M1`` 15
   * - field k for k = 0 to 6
     - ``EN`` 1, ``OFFSET`` 24 + 64k, ``WIDTH_M1`` 63

Suppose a chunk with 20 data bytes starts at payload byte 45 of a flit, and the flit behind it carries a credit block.
Slot bits 19 to 14 hold the count, 20, so the slot is 3 + 20 = 23 bytes long.
Seven bytes are in the first flit (payload bytes 45 to 51), so the framer waits for the second flit, pops the first one and continues at payload byte 7 + 16 = 23 of the second.
Lane 7 receives slot bits 4 to 19 (count in bits 15:10 and the ``eop`` flag in bit 9).
Lanes 0 and 1 receive chunk bytes 0 to 15 from slot bits 24 to 151.
Lane 2 starts at slot bit 152, but the slot ends at bit 184, so only its low 32 bits (chunk bytes 16 to 19) are filled.
Lanes 3 to 6 are zero.

Protocol errors
---------------

.. list-table::
   :header-rows: 1

   * - slot
     - event
   * - entry with ``VALID`` clear
     - ``bad_slot``
   * - length of zero
     - ``bad_length``
   * - length over one payload (52 or 58 bytes)
     - ``bad_length``
   * - slot that would reach a third flit (for example a full-payload slot starting in the last six bytes of a flit followed by one with a credit block)
     - ``bad_length``

A legal formatter never sends the last case, because a slot that would run past the flit after a credit block is moved to start after that block.
After an error the event pulses once, no record is sent for the slot, and the parser stops framing.
The FIFO then fills and the retry unit NAKs further flits until ``lan_all_down`` clears the parser.

Timing
------

A payload written at the end of r4 is framed in the next cycle, so the first slot of a flit is valid at the receive queue in r6 and the second in the cycle after (7 and 8 cycles from the PHY).
The parser frames one slot a cycle, and the padding behind a slot costs no extra cycle, so it keeps up with one flit a cycle as long as the flits hold at most one slot each on average.
Only slots that arrive faster than one a cycle fill the FIFO, and the retry unit then drops and NAKs flits as described above.

The framing loop (slot position, window, type, table entry, length field, fit checks, pop count and back to the FIFO and the position registers) is the longest path.
We start the loop at flops placed close to their loads wherever the fanout is large.

* The slot position is held in flops, written with the framing decision (see Framing), and it is copied: one binary copy for the arithmetic, one select copy per group of four output bytes of every window shifter stage (124 copies), and two one-hot copies of 58 bits for the type nibble of the framing and of the field lookup.
  No select copy drives more than 32 multiplexers, so none needs a buffer tree.
  The copies carry the ``keep`` attribute, and each select copy and FEC copy sits in its own ``always_ff``, because Yosys merges register bits with the same input otherwise, even inside one kept block.
* ``lan_all_fec_mode`` is copied into one flop for the arithmetic and one per four joined bytes that depend on it (16 copies).
* The framing half of the table is read from the local copy, so the loop no longer starts 30% into the cycle at ``csr_prs_table``.
* The head room, the room in both payloads and the position after the length base are formed from registered state and the table entry while the length field is still being shifted out, so only a 7-bit compare and a small adder follow the length field.
* The padding lookahead flags every window byte whose type nibble is 0 and shifts the flags by ``LEN_BASE`` while the length field is being shifted out, so only a 128:1 bit select by the length field joins the loop.
* The FIFO selects precomputed entry contents, counts, presence flags, strip selects and the next head credit flag by the pop count, and it has no read pointers.

The next payload's credit block is removed with a 2:1 mux per byte, not a shifter, and each pair of bytes takes its select from its own strip copy.
The field masks use the same split as the length, so the slot end is added to a precomputed ``8 * LEN_BASE - OFFSET`` per field.
None of this adds a cycle, so the latency above is unchanged.

The unit is synthesized on its own with ``make -C syn synth TOP=ura_prs`` (see the synthesis notes).
Before the slot position moved into flops the unit missed 64 MHz at the slow corner by 7.6 ns as synthesized and met it with 2.1 ns after repair buffering, and every worst path started at the start flag, whose select fanned out to 772 loads through the window and type multiplexers.
With the position copies, the FEC mode copies, the local framing table and the registered FIFO presence flags and strip selects, ``make -C syn synth TOP=ura_prs`` at ``5a4dd49`` gives 116,014 cells, 5,178 registers and 1,610,000 um2.
The unit meets 64 MHz at the slow corner as synthesized, with 4.244 ns of slack, and with 4.735 ns after repair buffering.
The worst path runs from ``csr_prs_table`` (30% input delay) through a field descriptor and its extractor into ``prs_vc_rec_r6``, 22 logic levels deep.
The framing loop, from a one-hot position copy back to the position registers, has 5.27 ns after buffering.
Before the FIFO registered its presence flags and strip selects, the unit missed 64 MHz by 11.0 ns as synthesized, and every one of the ten worst paths started at the credit flag of FIFO entry 1, which drove 929 loads.

Verification
------------

The unit testbench (``dv/unit/prs``) runs the default table for both FEC modes and random legal tables with random field offsets and widths, lengths from fields and state changes.
Its encoder builds slots from the table definition, packs them into flits with credit blocks, straddling and NOP padding at random, and writes them at random rates while obeying the room flag.
Expected records come from a bit-level reference extraction of the encoded slot.
It also checks the 2 and 3 cycle latency from the write to the first and second record, link down and reset in mid-traffic with a write in the first cycle after each, and the four error cases followed by a full FIFO and no further records.
A throughput case writes one flit a cycle for both FEC modes, each flit holding one slot of a default kind, or a stream last chunk followed by a slot that straddles into the next flit, and then NOP padding.
Every record must arrive one cycle after the previous one or two cycles after the write of the flit it ends in, whichever is later, and the FIFO must never fill.
The run fails if straddling, a double pop, a NOP at a slot area start, a slot finished by the padding behind it, a full FIFO, waiting for the next flit or a length field was never exercised.
``ura_prs_checker`` is bound to ``ura_prs`` and checks the FIFO handshake and occupancy, one framing outcome per cycle, that a slot followed by padding pops its payload and sets the start flag, the halt after an error and that the state bit changes only on a framed slot.
It also checks that every register copy of the slot position and of the FEC mode agrees with the original, and that at a flit start with a payload present the position is the first slot byte of the head.
