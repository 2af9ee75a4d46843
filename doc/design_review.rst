Design review
=============

The architecture was reviewed before design work by reviewers who had only the
requirements and the plan. Each row below is a case they could show failing,
with the fix now in the design and the test or run that covers it. A second
review of the plan added rows 10 to 14, and a code review of the first
complete adapter added rows 15 to 22. A review of the adapter with every front
end wired added rows 23 to 29, and a review of the coverage, formal, mutant
and first layout work added rows 30 to 38. An audit of the documents against
the RTL before release added rows 39 to 41, and the first whole-design
timing run of that RTL added row 42. Row 43 came from a top-level test that
forges locked training words in stream payload, row 44 from the second
``ura_rty`` layout, rows 45 to 49 from lane faults and slow lanes while the
link trains, and row 50 from a lane stuck at a CONFIG word.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - failing case
     - severity
     - fix
     - covering test or run
   * - 1
     - A piggybacked ACK count overflowed, and a running-sum pointer went stale
       across sequence wrap: after 266 NULL flits one side retired 5 flits
       early and could no longer serve a NAK for them.
     - high
     - The ACK field is absolute (E mod 64 in 6 bits), written after the
       replay multiplexer on every flit and taken from any flit that passes
       CRC. At most 63 flits are unacknowledged. There is no second pointer.
     - ``ack_wrap_one_way``, ``nak_oldest_wrap``; the retry unit testbench's one-way phase past sequence wrap; the ``rty_link`` Murphi model (``make model``)
   * - 2
     - The peer could not tell a fresh link-up from recovery, so after a
       one-sided restart old read data could answer a new read with the same
       ID.
     - high
     - CONFIG carries a fresh-start flag. A side in RECOVERY that sees it, or
       a peer E outside its window, takes the DOWN actions first.
     - ``fresh_start_reset``, ``reset_mid_traffic``; the fresh-start counterexample of the ``rty_link`` model
   * - 3
     - Credit returns used the single dispatch slot, so streams in both
       directions settled near 49% of capacity and responses starved behind
       credit slots.
     - high
     - Absolute freed counts travel in a credit block in every NULL and NAK
       flit and in DATA_CREDIT flits, written by the retry unit at send time
       and removed before the parser.
     - every top-level test (the PHY monitor checks every credit block and the bound between blocks); the scheduler unit testbench. Goodput with streams both ways: ``stream_goodput_16``, ``stream_goodput_8``, ``stream_goodput_4``
   * - 4
     - The transmit budget failed for two-word programs, held flits and
       marker collisions, and the second slot of a flit was framed at 9 cycles.
     - high
     - Port input registers feed the scheduler directly, default programs are
       one word, the front flit is handed over at every flit slot, markers
       never delay a flit on an idle link by more than one cycle, and the
       parser frames and extracts in one cycle.
     - ``latency`` (5 cycles to the PHY, 6 when a marker beat falls in the way, 7 from the PHY); second-slot latency in the parser unit testbench
   * - 5
     - A fixed slot length forced a full-size last stream chunk, giving 93.4%
       goodput for 1 KB packets.
     - high
     - A table entry can take the slot length from a slot field, and the bulk
       move length can come from the record.
     - formatter unit testbench (bulk length from the record count) and parser unit testbench (length from a field); ``stream_goodput_16``, ``stream_goodput_8``, ``stream_goodput_4`` (1 KB and longer packets)
   * - 6
     - A FEC-off chunk needed two microcode words, halving goodput.
     - medium
     - Insert takes its source from the accumulator, a record field or an
       immediate, so the chunk is one word.
     - formatter unit testbench (FEC-off middle chunk is one word, one record per cycle); ``stream_goodput_16``, ``stream_goodput_8``, ``stream_goodput_4`` with FEC off
   * - 7
     - A 64-byte slot could span three flits, which neither the packing
       window nor the parser could reach.
     - medium
     - A slot is at most one payload long, table writes over it get PSLVERR,
       and the microcode build checks it.
     - formatter unit testbench (longest slot at every payload offset, ROM length check at elaboration), parser unit testbench (over-long length is a protocol error), ports unit testbench (``PRS_CTRL`` with ``LEN_BASE`` over 58 gets PSLVERR)
   * - 8
     - A link-down in mid-packet merged or split stream packets.
     - medium
     - The stream output closes an open packet with a truncated ``tlast``
       beat, and the stream input discards beats up to the ``tlast`` of a
       packet open at DOWN.
     - stream unit testbench (link DOWN at every chunk position on both sides); ``down_all_ports``
   * - 9
     - The FEC mode could change in RECOVERY over a kept replay buffer, and
       stored flits would be replayed in the wrong layout.
     - medium
     - The FEC mode is latched at a fresh start and changes only through DOWN.
     - lanes unit testbench (link-up with a new FEC mode while ACTIVE goes DOWN first); ``fec_change_active``
   * - 10
     - Write data accepted ahead of its address was orphaned at DOWN, so the
       memory paired it with the next write's address and every later write
       stored the data of the one before.
     - high
     - The manager drives W beats of a burst only once its AW is on AWVALID
       and holds that AW through DOWN until it is accepted. The subordinate
       accepts W beats only after their AW.
     - ``write_orphan_down``
   * - 11
     - Payload that matched a marker or training word was removed by the
       receiver, and each replay repeated the fault, so the link hung.
     - high
     - Markers are sent at fixed beat positions counted from the end of
       CONFIG, between whole flits, and the receiver looks for markers and
       training words only there.
     - ``marker_lookalike``; lanes unit testbench (payload equal to marker, training and CONFIG words)
   * - 12
     - At a bit error rate of 1e-5 about 8% of marker checks fail on a healthy
       lane, so a plain error count marked every lane failed within a
       millisecond and the link went DOWN.
     - high
     - A lane fails only when more than ``MARKER_ERR_LIMIT`` (32) of 64
       consecutive marker checks fail, and the count restarts every window of
       64 markers.
     - lanes unit testbench (long run at 1e-5 on every lane with no lane failed); ``ber_marker_window``
   * - 13
     - One slot per cycle limited 1 KB stream packets to 93.8% goodput,
       because the short last chunk used a whole cycle.
     - high
     - A stream chunk slot with full control (type 11) carries the tail of
       one packet and the head of the next, so chunks stay full while packets
       follow each other.
     - stream unit testbench (1 KB packets back to back need 97.0% of slot capacity with FEC on and 97.2% with FEC off, counted in slot bytes); ``stream_goodput_16``, ``stream_goodput_8``, ``stream_goodput_4``
   * - 14
     - After a reset of one adapter alone, its own AXI memory could return old
       data for a new read, and a cut-off write burst took its last beats from
       the next write.
     - medium
     - The specification requires the logic attached to an adapter's ports to
       be reset with it, and the testbench resets them together.
     - ``reset_mid_traffic`` and ``fresh_start_reset`` reset each adapter together with its host and memory models
   * - 15
     - ``phy_tx_ready`` ran combinationally through the lanes transmit
       logic, the retry multiplexer and the formatter's packing window, so the
       block met its clock only if the PHY drove the port from a register.
     - high
     - A one-flit hold register in front of the lanes flit register makes
       ``lan_rty_ready_t3`` a function of flops only. ``phy_tx_ready`` now
       reaches only the load enables of the lanes transmit registers, and an
       idle link still passes a flit straight into the flit register.
     - ``tx_ready_throttle``; ``latency``; lanes unit testbench (ready at 1 in 2, 4 and 8 cycles and at random, every flit checked once and in order); ``make synth`` lists the worst path from each input: from ``phy_tx_ready`` it is 5 logic levels into the lanes transmit hold register, +8.71 ns at the slow corner
   * - 16
     - With a credit block due every 16 flits, back-to-back full stream chunks
       waited a cycle whenever a block was reserved, and that flit carried only
       the block (0.943 records a cycle), below the 95% goodput target.
     - high
     - The packing window holds three payloads, so a full chunk straddles
       around the 7-byte block instead of waiting. A slot whose part in the
       new flit would run past its end starts after the block, leaving 1 to 6
       bytes of padding. A DATA flit carries a block only when a freed count
       has moved since the last block sent.
     - formatter unit testbench (0.993 records a cycle with blocks due every 16 flits, every flit full); ``stream_goodput_16``, ``stream_goodput_8``, ``stream_goodput_4``
   * - 17
     - One bit error in a training, deskew or CONFIG word, or in the first
       marker after CONFIG, sent the link DOWN. At 1e-5 about one bring-up in
       170 failed.
     - medium
     - Framing starts when more than half of the good lanes show the
       first marker, and a deskew target word that fails its check flushes
       the deskew FIFOs and picks a new target. A lane that keeps failing is
       dropped by the lane health rules.
     - ``bringup_bit_errors``, ``bringup_ber``; lanes unit testbench (one error aimed at each training, deskew and CONFIG word and the first marker, and 50 bring-ups at 1e-5)
   * - 18
     - ``LANE_CORR`` counted flit words, which equal physical lanes only at
       16 lanes without repair or reversal, so after a repair it pointed at
       the wrong wire.
     - low
     - The lanes unit reports the physical receive lane of every flit
       word (``rx_word_lane``), and the register file adds each corrected
       word to the counter of that lane.
     - ``lane_corr_physical``; lanes unit testbench (map checked after every bring-up and recovery); ports unit testbench
   * - 19
     - When a receiver dropped below 4 good lanes, its peer reached DOWN only
       through its own training timeout.
     - medium
     - A side that goes DOWN from a training state sends notice words on
       all 18 lanes for 16 beats. A training peer goes DOWN once 3 lanes see 4
       notices in a row, and an ACTIVE peer at its next marker beat.
     - ``peer_down_below_4``; lanes unit testbench (degrade below 4 lanes, bound checked, neither side times out)
   * - 20
     - A branch of the retry unit's replay state could never be taken, so its
       mutant could only be waived.
     - low
     - The branch is removed. The retry checker asserts its invariant: a
       held flit implies a replay, no new data is taken during a replay, and
       a replay with no flit held has a flit left to read.
     - retry unit testbench with the retry checker (seeds 1 to 40); the mutant row left the table with its line
   * - 21
     - The top-level testbench took 18 minutes to build, nearly all of it one
       C++ function holding every test and every firmware call inlined, so CI
       ran twice as long as it aims to.
     - low
     - Each test runs in its own initial block, firmware calls go to one bus
       process per adapter, Verilator's output is split, and the testbenches
       are compiled at ``-O0``, which measured fastest in total.
     - ``.ci/run`` time in the README
   * - 22
     - The stream chunker and the stream output each had their own copy of
       the byte ring with its write rotator.
     - low
     - One module (``ura_prt_strm_ring``) serves both.
     - stream unit testbench; ``stream_random``
   * - 23
     - Both ROM images held one-word programs only, so multi-word programs,
       the compare-branch, the taken-branch bubble, the hold register under
       a branch and the accumulator ops were run by no test, and a mutant in
       the sequencer could only be waived.
     - medium
     - The ROM image is a parameter of the formatter and of ``ura_top``. A
       third format set (sequenced) builds its slots over several words with
       every field op and both branch outcomes, with a matching parser table,
       and the formatter and parser testbench adds three random images built
       at elaboration from a seed.
     - formatter and parser unit testbench (seeds 1 and 2); the top-level
       list ``dv/tests/regress_seq.list`` on the sequenced build; mutant M18
       killed
   * - 24
     - At 0.512 Gb/s per lane a lone record reached the PHY in 14 to 18
       cycles, because it queued behind idle NULL flits in the lanes flit and
       hold registers.
     - medium
     - The retry unit marks a NULL that repeats the last credit block with no
       DATA since as idle. The lanes unit drops an idle NULL when its flit
       register is busy and lets the next flit take its place before its
       first beat. The targets at a beat interval of D cycles are specified
       as 6 + 2 x (D - 1) to the PHY and 8 + (D - 1) from it.
     - ``latency_all_kinds`` and ``latency_reduced_rates`` (1.024, 0.512 and
       0.256 Gb/s); lanes unit testbench (idle runs)
   * - 25
     - Stream payload built from link-down notice words could take a side
       DOWN in the first marker period after it left ACTIVE.
     - high
     - A lane believes a notice only after ``MARKER_INTERVAL`` + 4 notice
       words in a row, longer than any flit run between two markers, and a
       notice is sent for ``MARKER_INTERVAL`` + 16 beats. Both sides must use
       the same marker interval.
     - ``notice_payload_all_beats``, ``notice_lookalike_payload``; lanes unit
       testbench (forged payload runs)
   * - 26
     - The ACK timer ran through RECOVERY, so a long recovery ended in a
       timeout replay on top of the replay from the peer's E.
     - low
     - The ACK and NAK timers are held at zero outside ACTIVE, and a NAK
       still pending when the link returns is withdrawn, because the E in
       CONFIG asks for the same replay.
     - ``recovery_single_replay``, ``recovery_one_replay``; retry checker
       assertions on both timers
   * - 27
     - The specification did not say whether a write to a read-only register
       gets PSLVERR, or whether a flit dropped by the FEC decoder also counts
       in ``CRC_ERR``.
     - low
     - A write to a read-only register is ignored without PSLVERR. PSLVERR
       answers an unmapped address, a parser table write while the link is
       not DOWN and a ``LEN_BASE`` over 58. A flit flagged by the decoder
       counts in ``FEC_UNCORR`` only, and ``CRC_ERR`` counts flits whose
       decode passed or FEC off. The RTL already behaved this way.
     - ``csr_access``, ``csr_counters`` (also with FEC off)
   * - 28
     - The parser missed 64 MHz before repair buffering, from the payload
       FIFO's next-flit credit flag (929 loads) through the strip select, and
       whole-design synthesis stopped in the Yosys sharing pass after the
       stream-port and ``LANE_CORR`` changes.
     - medium
     - The payload FIFO registers head and next presence and the next
       payload's strip select, one copy per two bytes. Synthesis runs without
       the SAT sharing pass.
     - ``make synth``, ``make -C syn synth TOP=ura_prs``; parser unit
       testbench and parser checker
   * - 29
     - The channel model and the PHY monitor each had their own lane-map code,
       and the AXI host and memory models repeated their latency probe code.
     - low
     - One lane-map function in the testbench package, and one probe class
       for both AXI models.
     - the whole top-level regression
   * - 30
     - The replay buffer SRAM took its address, write data and enables through
       a multiplexer straight from the retry unit's input ports, so the
       macro's 0.4 ns hold requirement fell on port-to-output paths that also
       carry setup-critical logic, and hold repair in the ``ura_rty`` layout
       stopped at -0.137 ns.
     - high
     - Every macro pin comes from a request register. Writes and replay
       reads pass through it in the order they are decided, so there is one
       access a cycle and a read reaches the RAM after the write of its
       entry. A replay flit waits at the RAM output and one more in a skid
       register, so a replay still sends one flit a cycle. The flit is built
       from the offer, so ``lan_all_active`` no longer reaches
       ``rty_itg_flit_t3``. Row 44 later put a falling-edge copy between the
       register and the macro.
     - retry unit testbench seeds 1 and 2; ``rty_link`` prove, progress and
       reach (``make formal``); retry checker ``a_replay_port`` and
       ``a_ram_read_written``; ``latency``, ``latency_all_kinds``,
       ``nak_oldest_wrap``, ``replay_timeout``, ``nak_during_replay``,
       ``lane_fail_mid_replay``, ``ber_1e5``; ``make -C syn synth TOP=ura_rty``
       (every macro pin driven by a flop)
   * - 31
     - The SRAM receive queues wrote the two-port macro straight from the
       parser record, and the read enable followed the port's ready in the
       same cycle, so the macro's hold requirement fell on port-to-macro
       paths.
     - medium
     - A write register one cycle ahead of the macro and a read request
       registered one cycle ahead. Two holding slots, reserved in record
       order by reads and by records written straight in, keep the port
       behaviour and one record a cycle. A read and a write in one cycle
       always name different entries. Row 44 later put a falling-edge copy
       between these registers and the macro.
     - ``ura_vc_ram_queue_checker`` (no collision, live read, head ready);
       ``vc_credit`` credit and service by induction (``make formal``);
       scheduler unit testbench; ``latency_all_kinds``,
       ``stream_goodput_16``; ``make -C syn synth TOP=ura_vc`` (every macro
       pin driven by a flop)
   * - 32
     - ``recovery_single_replay`` and ``recovery_one_replay`` did not reach
       their own preconditions (512 ACK-less cycles against an
       ``ACK_TIMEOUT`` of 600, and a 213-cycle recovery against a bound of
       240), and ``notice_payload_all_beats`` never ended, because its
       back-to-back ``LINK_STATUS`` polls starved the link-up request on the
       same APB port.
     - medium
     - ``ACK_TIMEOUT`` 300 against 512 ACK-less cycles, 384 of them in
       training. 0.512 Gb/s, ``MARKER_INTERVAL`` 8 and ``ACK_TIMEOUT`` 100
       against a 315-cycle recovery. The poll leaves the port free for 4
       cycles between reads. Each test keeps its precondition check.
     - ``recovery_single_replay``, ``recovery_one_replay``,
       ``notice_payload_all_beats``
   * - 33
     - A record offered just before a marker beat took 22 cycles to the PHY
       at D = 8 and 14 at D = 4, over the 6 + 2 x (D - 1) that the test
       applied to every record, although a marker beat is a PHY beat too.
     - low
     - The specification gives 6 + 3 x (D - 1) when a marker beat is taken
       on the way. The PHY monitor keeps the cycles of its marker beats, and
       the test holds each record to the bound of its own case.
     - ``latency_reduced_rates`` (worst with a marker beat 27 at D = 8 and
       15 at D = 4, both at the bound)
   * - 34
     - The formatter and parser testbench failed on seed 2 in the
       instrumented build only. It kept its count of late flits when it
       dropped the credit request itself, and its clocked processes shared
       one random generator, so builds that ordered them differently drew
       different tests.
     - low
     - The credit model owns the request and restarts its count whenever no
       block is due. Each clocked process has its own generator. The model
       clears its accumulators at link-down, as the formatter does. The
       design was not at fault.
     - ``make unit UNIT=fmtprs`` seeds 1 to 3, plain and instrumented, with
       the same output in both
   * - 35
     - ``make coverage`` reported two bins of ``cg_fmt_slot_offset`` never
       hit, read as a B slot and a joined stream slot ending at a flit end.
       Verilator numbers the bins of ``kind[]`` from 0, so they were really a
       first stream chunk, which cannot end a flit, and the dense set's short
       AR slot. The random images of the formatter and parser testbench also
       reached bins that no shipped image can.
     - low
     - Bins named by slot kind. First and middle chunks are one payload long
       in every shipped set, so they are crossed with "first" and "straddles"
       only, with the argument in the formatter notes. Random images sample
       outside every bin. The formatter unit testbench places the dense
       short address slots at every payload offset.
     - ``make unit UNIT=fmt`` (67 of 67 bins on seed 1 alone);
       ``make coverage``
   * - 36
     - CI built the whole regression three times over, with coverage and
       every test compiled into each build (131 MB of C++), and ran two
       seeds on each. It took about 53 minutes on 8 cores and could not
       finish in two hours on a two-core machine. A known issue matched on
       name and seed alone, so a wall-clock time-out passed as the listed
       failure.
     - medium
     - ``make test`` is a one-seed gate whose dense and sequenced builds
       hold only the format tests, and ``make regress`` is the whole
       regression. Plain builds carry no coverage, and ``make coverage`` has
       builds of its own. Code that runs once is compiled at -O0 (84.6 MB of
       C++ in the default build). A known issue must match its failure line.
       Every step takes its parallelism from ``nproc``, and ``.ci/run``
       prints each step's wall and CPU time.
     - ``.ci/run`` (step times in the README)
   * - 37
     - A side in RECOVERY locked one lane on stream payload made of training
       words, sent by a peer still ACTIVE. After the 63-cycle settle it took
       that one lane as all it had, went DOWN and cut an open stream packet
       with its truncation beat, so payload could still take a link DOWN.
     - high
     - A set of fewer than 4 locked lanes must hold for ``MARKER_INTERVAL``
       + 64 beats of its lanes before the receiver goes DOWN. By then the
       peer's own training words have locked the other lanes. A real loss of
       lanes goes DOWN about one marker interval later.
     - ``notice_payload_all_beats`` (rounds 2 and 3), ``peer_down_below_4``,
       ``notice_lookalike_payload``; lanes unit testbench
   * - 38
     - Every timing and area figure described RTL older than the parser,
       stream port, ``LANE_CORR`` and SRAM input changes, because three
       whole-design runs on later RTL stopped, and the timing script's hold
       figure was that of the ``rst_n`` removal checks, which hid the SRAM
       pins' hold.
     - medium
     - Each unit was synthesized on its own on the current RTL, and no path
       fails after buffering. The timing script reports the worst data and
       macro pin hold apart from the reset checks, and a make target ranks
       each unit's sub-modules.
     - ``make -C syn synth TOP=<unit>`` for all seven units,
       ``make -C syn submodules TOP=<unit>``, ``make synth`` (see the
       synthesis notes)
   * - 39
     - A side in RECOVERY that found the peer's fresh-start flag in CONFIG ran
       the DOWN actions, ending its outstanding transfers with SLVERR and
       clearing its queues, but ``IRQ_STATUS.LINK_DOWN`` stayed clear,
       because it was set only when the state went to DOWN from ACTIVE or
       RECOVERY. A DOWN from DESKEW or CONFIG in a recovery was missed the
       same way.
     - medium
     - ``LINK_DOWN`` is set by the lanes unit's DOWN event when the link has
       reached ACTIVE since the last one, so a failed bring-up still leaves
       it clear.
     - ports unit testbench (the link-down interrupt cases, and the event
       in the random interrupt rounds); ``reset_mid_traffic``,
       ``check_recoveries`` of the lane tests
   * - 40
     - A valid parser table entry written with ``CHAN`` 7 was accepted. Its
       slots were framed, their records matched no receive queue and were
       dropped, no credit came back, and the sender's channel stalled with
       the host transaction never completing.
     - low
     - Such a write gets PSLVERR and changes nothing, as a length over one
       payload does.
     - ports unit testbench (refused writes, random writes under the register
       model); ``csr_access``; the ``prs_table`` proof (``make formal``)
       asserts that no valid entry holds channel 7
   * - 41
     - A ``MARKER_INTERVAL`` write below 4 was stored as 0, so every beat was
       a marker and an ACTIVE link carried no flit, holding every transfer
       with no timer to end it.
     - low
     - Such a write gets PSLVERR and changes nothing.
     - ports unit testbench (refused writes); ``csr_access``; the
       ``prs_table`` proof asserts the interval is never zero
   * - 42
     - The first whole-design timing run on the released RTL failed one path
       group by 0.319 ns after buffering (31 endpoints): the stream receive
       queue's SRAM read data, valid about 5.1 ns into the cycle at the slow
       corner, ran through the queue's output select into the stream
       output's unpacking and beat logic (21 logic levels). Each unit alone
       met timing, because the unit runs give every port a 30% budget.
     - medium
     - The stream output registers every record in a two-record slice with
       a flop ready, which empties at link-down. Lone stream records now reach
       ``m_axis_tvalid`` 8 cycles after the PHY, at the bound, and goodput is
       unchanged. The record skid register behind the slice was later
       removed, so a record that the ring cannot take waits at the slice
       output.
     - ``make synth`` on ``e1a5eed`` found the path, and on ``51d9349``
       no path fails (worst +0.684 ns, elsewhere in the stream input).
       ``latency_all_kinds``,
       ``stream_goodput_16``, ``_8``, ``_4``, ``down_all_ports``; stream and
       ports unit testbenches
   * - 43
     - On an 8-lane link, stream payload from a peer still ACTIVE, whose flit
       words 1 to 4 and 9 to 12 were training words with the locked bit set,
       locked lanes 1 to 4 of a recovering receiver. After 63 cycles it took
       that set, saw the peer as locked and went to DESKEW. The peer, which
       had sent no training word, met deskew words at its marker beat and went
       DOWN, or, with the request 184 beats after a marker, both sides waited
       in DESKEW and RECOVERY until the training timeout.
     - high
     - Every lane set, not only one of fewer than 4 lanes, must hold for
       ``MARKER_INTERVAL`` + 64 beats of its lanes before the receiver acts
       on it. By then the peer's own training words have changed the set.
       Each training and recovery takes about one marker period longer. The
       63-cycle settle count, which this hold always outlasts, was then
       removed.
     - ``forged_lock_recovery`` (8 and 16 lanes, every request offset, both
       sides), ``notice_payload_all_beats``, ``peer_down_below_4``; lanes
       unit testbench
   * - 44
     - The SRAM macros need 0.34 to 0.48 ns of hold on their data, address
       and enable pins at the fast corner, and the flow's hold margin adds
       0.2 ns. Driven from rising-edge flops, the retry unit's replay buffer
       pins needed several delay buffers each. In the second ``ura_rty``
       layout the repair after global routing was left at -0.288 ns on the
       ``A_DIN`` pins after 200 passes.
     - medium
     - The RAM wrappers copy every macro input on the falling clock edge, so
       each pin has half a cycle of hold and of setup. The callers drive the
       wrapper from flops, so every request still reaches the macro at the
       same rising edge.
     - retry and scheduler unit testbenches and the dense top-level builds
       on the macro build (their SRAM models behind the wrappers); ``make
       lint`` on the macro build; ``make synth`` on ``71a9525``, worst hold
       +0.065 ns with no SRAM pin failing. No layout has been run with the
       change yet
   * - 45
     - With 18 lanes each way, both spares enabled, ``MARKER_INTERVAL`` 32,
       ``TRAIN_TIMEOUT`` 20,000 and traffic both ways, a receive lane that
       had locked on the peer's training words in RECOVERY went stuck at
       zero, valid still high, inside the lock wait (and, in a second run,
       in DESKEW). The lane stayed locked and in the set, DESKEW flushed and
       retargeted until the timeout, and the link went DOWN with every
       outstanding AXI transfer answered SLVERR.
     - high
     - From lock until DESKEW ends each receive lane checks every valid
       word for the training or deskew tag, CRC-8, its lane number and the
       next beat count (or a CONFIG word that follows, row 50). It unlocks
       after 8 such words in a row fail, or after 16 cycles of the lane set
       with no word from it.
       The lock wait then restarts without the lane. In DESKEW the lane
       leaves the set and the map is rebuilt, and alignment starts again if
       it was not complete, or the side goes DOWN with a notice below 4
       usable lanes. A lane with one bad word in 4 stays locked, as before.
     - lanes unit testbench (``make unit UNIT=lan``, a lane stuck at zero
       and a silent lane in the lock wait of TRAIN and of RECOVERY and in
       DESKEW, and a noisy lane kept over a recovery); ``lane_dies_lock_wait``
       and ``lane_dies_deskew``; ``ura_lan_checker`` lock watch and DESKEW
       set assertions
   * - 46
     - At ``MARKER_INTERVAL`` 64, a beat every 4 cycles and receive lane l
       skewed by l mod 4 cycles, a lane whose first 40 training words were
       damaged was left out (good lanes 0x3FFF7, width 8). At intervals of
       132 to 252 the same rate let payload training words on lanes 1 to 3
       settle the lock wait in about a third of its length, and the side
       went DOWN with 3 lanes. The wait counted every cycle with a word on
       any lane of the set, up to four a beat.
     - high
     - The wait counts the words of the lowest lane of the set, one a beat,
       and must also last as many beats of our own ``phy_tx_ready``, because
       a peer still ACTIVE meets our training words at the marker beats of
       the stream we send. The other figures given in beats (notice length
       and run, marker positions, health windows, transmit drain) already
       count beats or words of one lane.
     - lanes unit testbench (late lane and locked-bit payload at 0.512
       Gb/s with four skew phases); ``late_lane_reduced_rate``,
       ``payload_training_reduced_rate``, ``notice_lookalike_payload``,
       ``forged_lock_recovery``
   * - 47
     - A lane that died after our lanes were aligned, in DESKEW or CONFIG,
       stayed in the set, and when it carried logical lane 0 the peer's
       aligned bit or CONFIG record never arrived and both sides went DOWN on
       the training timeout.
     - medium
     - The lane watch of row 45 runs until DESKEW ends, and a lane dropped
       after alignment leaves the others aligned. The aligned bit is taken
       from any good lane and each CONFIG part from the lowest good lane
       whose CONFIG word follows (row 50). A lane that dies in CONFIG is
       repaired from ACTIVE by the lane health checks.
     - lanes unit testbench (the lane of logical lane 0 stuck at zero and
       silent from CONFIG entry); ``lane_dies_deskew``
   * - 48
     - A lane that unlocked, or locked late, in the last two cycles of TRAIN
       or RECOVERY changed the good set after the lane-use mask, width and
       map had loaded for the last time. The link came up with a map that
       held a lane no marker check looks at and replayed without end, or
       hung in DESKEW when the lane carried logical lane 0.
     - high
     - The 4-cycle rebuild of the use mask, width and map runs on every
       entry to DESKEW, with the deskew FIFOs held clear, and DESKEW cannot
       end while a rebuild runs, so one started by a lane dropped after
       alignment also completes.
     - ``ura_lan_checker`` (the map against its mask and width once the
       rebuild is over) in every lanes unit and top-level run. No test aims
       a lane change at those two cycles
   * - 49
     - A peer taken DOWN and straight back up while we are in DESKEW or
       CONFIG sends training words that our locked lanes accept, and both
       sides wait for the training timeout.
     - low
     - None yet. Training words on 3 or more good lanes after deskew words
       have been seen could be taken as a restart, as at a marker beat in
       ACTIVE, but that is a new cause of DOWN with its own analysis. The
       lanes notes list it under Not built yet.
     - none
   * - 50
     - With 18 lanes, ``MARKER_INTERVAL`` 32, ``SPARE_MASK`` 3 and FEC on,
       the peer lane on our receive lane 0 stuck at the CONFIG word it
       carried while both sides were in CONFIG (part 4, 0xC44040BA). Every
       beat offered that part from the lowest lane with a good CONFIG word,
       the record never assembled, and the side went DOWN at the training
       timeout, after a recovery with its outstanding AXI transfers answered
       SLVERR. A lane stuck at a CONFIG word in DESKEW also stayed locked.
     - high
     - Each receive lane follows the CONFIG parts on its own word stream,
       counting on over damaged words, and only a CONFIG word that follows
       is live in the lane watch or read for the record and the peer's
       aligned bit. A stuck lane is passed over in CONFIG and failed by the
       marker checks in ACTIVE, and one damaged word costs only itself.
     - ``config_stuck_bringup``, ``config_stuck_recovery``,
       ``config_stuck_deskew``, ``config_stuck_variants``; lanes unit
       testbench (stuck CONFIG lanes in DESKEW and CONFIG, damaged CONFIG
       words); ``ura_lan_rx_lane_checker`` CONFIG follow model
