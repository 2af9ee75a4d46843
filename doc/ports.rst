Ports and registers
===================

The ports unit turns protocol transfers into the packed records that the VC
scheduler carries, and turns received records back into protocol transfers.
It also holds the APB register file, the parser table, the event counters and
the interrupt. Every AXI channel passes through a two-entry register slice in
each direction, so the AXI valids and readies depend only on flops and on the
link state, and a channel still moves one transfer per cycle.

Every ready of the unit is low while ``rst_n`` is low and in the first cycle
after it is released. A transfer offered in that first cycle waits one cycle
and is then taken. An APB access whose setup phase falls in the first cycle
completes normally, because PREADY is only looked at in the access phase.

AXI4 subordinate, read path
---------------------------

An AR accepted on ``s_axi_ar*`` is registered into ``prt_vc_ar_rec_t1``
(``ura_addr_rec_t``) and offered to the scheduler one cycle later. Address,
ID, length, size, burst and the other attributes are passed on unchanged. The
R records that come back on ``vc_prt_r_*_r6`` are registered into the R
output, so RVALID rises in r7. The far manager issues each AR as it arrived
and every channel is kept in order, so we never reorder R beats. Beats of
different IDs may arrive interleaved, exactly as the far memory returned them.

A read counts as outstanding from its AR handshake to the handshake of its
RLAST beat. At 32 outstanding reads ARREADY is held low.

We also keep every outstanding read in a small table, chained per ID in
arrival order, with the number of beats it still owes. The table is what lets
us finish reads ourselves when the link fails.

.. list-table:: Subordinate behaviour by link state
   :header-rows: 1

   * - Link state
     - AR channel
     - R channel
   * - ACTIVE
     - accepted while fewer than 32 reads are outstanding
     - beats from the scheduler, passed on
   * - TRAIN, DESKEW, CONFIG, RECOVERY
     - accepted and held in the input register by the scheduler's flow control
     - beats from the scheduler, passed on
   * - DOWN (``lan_all_down`` high)
     - accepted while fewer than 32 reads are outstanding, never sent to the scheduler
     - every outstanding read is finished locally

When ``lan_all_down`` rises, every read outstanding at that moment, and every
read accepted while it stays high, is finished with SLVERR on each of its
remaining beats and RLAST on its last beat. The R data of these beats is zero.
A beat already on RVALID when the link goes down is still delivered as it is.
A beat waiting behind it in the output register slice is turned into an
SLVERR beat with zero data.
A burst that had delivered some beats before the link went down is finished
before any other burst is started, so the host sees no extra interleaving.
Reads finished this way keep their place in the per-ID order, and R records
that arrive after the link comes back wait until every SLVERR beat has been
sent, so a new read never overtakes an old one with the same ID.

For example, with a 4-beat read of ID 5 that has delivered 1 beat and a
1-beat read of ID 5 behind it, a link-down produces 3 SLVERR beats of ID 5
(RLAST on the third) followed by 1 SLVERR beat of ID 5 with RLAST.

AXI4 manager, read path
-----------------------

AR records from ``vc_prt_ar_*_r6`` go out on ``m_axi_ar*`` through an output
register, and R beats from memory are registered into ``prt_vc_r_rec_t1``
(``ura_r_rec_t``) with their ID, data, response and RLAST unchanged. RREADY
does not depend on the beat, because the record is checked after the
register.

At most 32 bursts are outstanding toward memory, counting those still in the
output register. When the link goes down, every burst already issued to memory
and the burst waiting on ARVALID at that moment belong to the old link. ARVALID
stays asserted until memory takes that AR, because AXI does not allow it to be
withdrawn. Records not yet on ARVALID are discarded. The beats of old bursts
are taken from memory and dropped, so none of them reaches the scheduler, even
after the link is up again.

AXI4 subordinate, write path
----------------------------

AW and W are registered into ``prt_vc_aw_rec_t1`` and ``prt_vc_w_rec_t1`` in
the same way as AR. The W record carries the inverted strobes
(``strb_n = ~WSTRB``), so a full-strobe beat has ``strb_n`` zero. A W beat is
accepted only in a cycle after its AW has been accepted, never in the same
cycle and never ahead of it, and W bursts follow AW order as AXI4 requires.
B records from ``vc_prt_b_*_r6`` go out on ``s_axi_b*`` through an output
register. A write counts as outstanding from its AW handshake to its B
handshake, and at 32 outstanding writes AWREADY is held low.

When ``lan_all_down`` rises, every outstanding write, and every write accepted
while it stays high, is finished with an SLVERR response. A response already
on BVALID is still delivered as it is, and one waiting behind it in the output
register slice is turned into SLVERR. We keep taking the
W beats those writes still owe and drop them, also after the link is up
again. A write waits for the W bursts still open ahead of it, its own
included. The table loads that number when the AW is taken and counts it down
as W bursts complete in AW order, and the SLVERR response is sent once it
reaches zero. Like the read path, B records from the scheduler wait until
every old write has its response, so per-ID order holds.

AXI4 manager, write path
------------------------

AW records go to ``m_axi_aw*`` through an output register, at most 32 writes
outstanding toward memory. W records go to ``m_axi_w*`` through their own
output register, and a W beat is loaded only when the AW of its burst has
already appeared on AWVALID, so WVALID never runs ahead of its AW. WLAST is
rebuilt from the AW length, so memory always sees well-formed bursts. B
responses are registered into ``prt_vc_b_rec_t1``.

When the link goes down, the AW on AWVALID stays there until memory takes it,
and AW records not yet on AWVALID are discarded. Every burst whose AW has
appeared on AWVALID is completed. Beats already loaded go out as they are and
the remaining beats carry zero data and a zero strobe, with WLAST on the last.
The B responses of all these writes are taken from memory and dropped.

For example, a 4-beat write whose first 2 beats were loaded when the link went
down reaches memory as 2 data beats and 2 null-strobe beats, and its B
response never reaches the scheduler.

Stream and message ports
------------------------

The stream input and output are ``ura_prt_strm_in`` and ``ura_prt_strm_out``,
described in the stream front-end notes. They sit between ``s_axis`` /
``m_axis`` and the stream records, take the FEC mode from ``lan_all_fec_mode``
for their chunk sizes, and report their drops to the register file.

The message input is a two-entry register slice from ``msg_in`` to
``prt_vc_msg_rec_t1``, and the output is another from ``vc_prt_msg_rec_r6`` to
``msg_out``, so a message is on ``prt_vc_msg_valid_t1`` one cycle after its
handshake and on ``msg_out_valid`` one cycle after its record. The depth of
the message FIFO in each direction is the 16-entry receive queue of the far
side plus these slices. When ``lan_all_down`` is high, the input slice is
emptied, and ``msg_in_ready`` stays high so that messages offered while the
link is down are taken and dropped. The output slice keeps the message on
``msg_out_valid`` until it is taken and drops the one behind it.

Every lost message adds one to MSG_DROPS. At most three are lost in a cycle
(two in the input slice, or one there and one taken, and one behind
``msg_out``).

Register file
-------------

The register file is an APB4 completer with zero wait states. PREADY is high
in every access phase, and PSLVERR is asserted for an unmapped address, for
the refused table writes described below and for a MARKER_INTERVAL write whose
value, after merging the byte strobes, is below 4, which would leave no flit
beat between markers. The address and read data are sampled in the setup
phase. Byte strobes are honoured, so a partial write
merges the strobed bytes into the current value. Writes to read-only
registers other than the counters are ignored without an error. PPROT is not
used.

The register map itself is given in interface.rst. The notes below cover how
the register file is built and the cases the map leaves open.

Each register layout of the map is a packed struct in ``ura_ports_pkg``,
named after the register (``ura_link_ctrl_reg_t``, ``ura_prs_ctrl_reg_t`` and
so on), with the map's field names and with the reserved bits named by their
positions. Registers that share a layout share a struct, for example
``ura_irq_reg_t`` for IRQ_STATUS and IRQ_ENABLE. The union ``ura_reg_word_t``
lays every struct over one 32-bit word, and the register file and the parser
table reach fields only through it, so a field is placed in one spot.
``sw/ura_regs.h`` is written by hand and must be kept in step with these
structs.

Link control
~~~~~~~~~~~~

Writing 1 to UP or DOWN sends a one-cycle pulse on ``csr_all_cfg.link_up_req``
or ``link_down_req`` in the cycle after the write, and both bits read as 0. A
write with both bits set sends only the DOWN pulse. The other LINK_CTRL fields and the timer registers drive ``csr_all_cfg``
directly. WIDTH_CAP codes 0, 1 and 2 mean 16, 8 and 4 lanes. The unused code 3
is stored as 2, so a read returns 2. LINK_STATUS, LANE_GOOD and LANE_LOCKED
show ``lan_csr_status`` as it is.

Interrupts
~~~~~~~~~~

A status bit is set one or two cycles after its cause and stays set until
firmware writes 1 to it. A cause in the same cycle as the clearing write wins.
``irq`` is the OR of IRQ_STATUS AND IRQ_ENABLE, a level.

.. list-table:: Interrupt causes
   :header-rows: 1

   * - Bit
     - Set by
   * - PROTOCOL_ERROR
     - ``prs_csr_evt.bad_slot``, ``bad_length``, ``vc_csr_evt.queue_overflow`` or ``credit_overflow``
   * - LINK_DOWN
     - ``lan_csr_evt.down`` after the state last reached ACTIVE, which covers a
       DOWN from ACTIVE or from a recovery and a recovery restarted as a fresh
       start, but not a failed bring-up
   * - LINK_UP
     - ``lan_csr_status.state`` changing to ACTIVE from any other state
   * - RECOVERY
     - ``lan_csr_evt.recovery``
   * - TRAIN_TIMEOUT
     - ``lan_csr_evt.train_timeout``

Every cycle with at least one protocol-error event also produces a one-cycle
pulse on ``prt_lan_fatal``, which takes the link down. The pulse follows the
event by one cycle.

Counters
~~~~~~~~

The counters are 32 bits wide and wrap. Each event bit adds one, so two
protocol-error events in the same cycle add two to PROTOCOL_ERRORS. Events are
registered before they are counted, so a read sees an event two cycles after
its pulse. A write of any value clears a counter. An event pulsed in the
access cycle of that write is lost, and one pulsed in the setup cycle is
counted after the clear.

.. list-table:: Link counters
   :header-rows: 1

   * - Offset
     - Name
     - Event
   * - 0x040
     - FLITS_SENT
     - ``rty_csr_evt.flit_sent``
   * - 0x044
     - FLITS_RCVD
     - ``rty_csr_evt.flit_rcvd``
   * - 0x048
     - CRC_ERR
     - ``itg_csr_evt.crc_err``
   * - 0x04C
     - FEC_UNCORR
     - ``itg_csr_evt.uncorrectable``
   * - 0x050, 0x054, 0x058
     - FEC_CORR_WAY0, 1, 2
     - ``itg_csr_evt.corrected[w]``
   * - 0x05C
     - NAK_SENT
     - ``rty_csr_evt.nak_sent``
   * - 0x060
     - NAK_RCVD
     - ``rty_csr_evt.nak_rcvd``
   * - 0x064
     - REPLAYS
     - ``rty_csr_evt.replay``
   * - 0x068
     - ACK_TIMEOUTS
     - ``rty_csr_evt.ack_timeout``
   * - 0x06C
     - SEQ_GAPS
     - ``rty_csr_evt.seq_gap``
   * - 0x070
     - DUP_DROPS
     - ``rty_csr_evt.dup_drop``
   * - 0x074
     - FIFO_DROPS
     - ``rty_csr_evt.fifo_drop``
   * - 0x078
     - PROTOCOL_ERRORS
     - the four protocol-error events
   * - 0x07C
     - RECOVERIES
     - ``lan_csr_evt.recovery``

LANE_CORR[l] adds one for each bit of ``itg_csr_evt.word_corrected`` whose
flit word ``lan_csr_status.rx_word_lane`` places on physical lane ``l``. The
map is registered with the event, and the adds are wide enough for all 16
words on one lane. LANE_MARKER_ERR[l] counts ``lan_csr_evt.marker_err[l]``.

.. list-table:: Port drop counters
   :header-rows: 1

   * - Offset
     - Name
     - Event
   * - 0x110
     - STRM_IN_DROPS
     - ``strm_in_drops`` of the stream input, up to 2 a cycle
   * - 0x114
     - STRM_OUT_DROPS
     - ``strm_out_drops`` of the stream output, up to 2 a cycle
   * - 0x118
     - STRM_TRUNC
     - ``strm_out_trunc``
   * - 0x11C
     - MSG_DROPS
     - messages lost by the message slices, up to 3 a cycle

Parser table
~~~~~~~~~~~~

The 32 entries are indexed by {state, slot type} and reset to zero, so every
entry starts invalid. The whole table is exported on ``csr_prs_table`` as
flops. A table write is refused with PSLVERR, and changes nothing, while
``lan_csr_status.state`` is not DOWN. A PRS_CTRL write whose LEN_BASE (after
merging the byte strobes) is over 58, or that sets VALID with CHAN 7, is
refused the same way. A slot of channel 7 would match no receive queue, so its
credit would never come back. Table reads are always allowed.

Firmware uses the calls in ``sw/ura_regs.h``, and the testbench has tasks of
the same names and arguments. For example,
``ura_parse_entry(4, 2, 96, 40)`` writes 0x8027_0060 to PRS_FIELD[4][2], and
``ura_link_up(16, 3, URA_FEC_SSC3)`` writes 0x0000_0131 to LINK_CTRL.
``ura_link_down()`` reads LINK_CTRL and writes it back with DOWN set.

Verification
------------

The unit testbench (``make unit UNIT=ports SEED=n``) checks the register file
against its own model of the map. It covers reset values, byte strobes, W1C,
counter clears with events in the setup and access cycles, PSLVERR cases,
table writes in every link state, the configuration and table outputs, the
request and fatal pulses and the interrupt level. On
the AXI side it runs a host, a scheduler model and a memory with random
backpressure and interleaved IDs, for reads and writes on both sides. It
fills all 32 read and all 32 write slots, takes the link down with reads and
writes outstanding and while an AR and an AW wait on the manager, resets the
unit in mid-traffic and offers an AR and an APB read in the first cycle after
reset. One case holds back the scheduler's response to a single write while
40 later writes of other IDs complete, more than the table holds, then takes
the link down. The held write and the writes taken while down must each get
exactly one SLVERR response, and scheduler responses must flow again once the
link is back. Another case holds RREADY and BREADY low with two scheduler
records in each output register as the link goes down, and checks that the
records on RVALID and BVALID leave unchanged while the ones behind them and
every beat and response still owed come out as SLVERR (R beats with zero data,
ID and RLAST kept), and that reads and writes complete with OKAY once the link
is back.
W beats are offered before their AW to check that they wait.
Bursts use every type with legal lengths (a WRAP burst has 2, 4, 8 or 16
beats, and a few INCR bursts have 256) and sizes from 1 to 16 bytes with
random strobes.
Messages run in both directions with link-downs, and the testbench checks
that the words arrive in order, that a gap follows only a link-down and that
MSG_DROPS equals the messages lost. The bound
checker ``ura_ports_checker`` adds the handshake stability, RLAST count,
outstanding bounds, W-after-AW, APB and message stability assertions, and
checks that every ready and valid is low in reset and in the first cycle
after it. ``ura_strm_checker`` is bound into the stream front ends as well.
The register slices and the outstanding transaction trackers have their own
checkers. ``ura_prt_skid_checker`` runs a two-entry reference queue beside
every slice, so a record that is lost, doubled or overtaken, a ready high
while the slice is full or in the first cycle after reset, and a flush that
keeps the wrong record all fail at once. ``ura_prt_track_checker`` keeps its
own list of outstanding bursts and checks every beat lookup and every drain
offer of the tracker against it. It also asserts that the owner never
allocates into a full tracker, because the tracker has no ready and would
drop the burst.

