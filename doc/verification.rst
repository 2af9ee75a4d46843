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
       to 3 cycles, keeping each lane in order. It also has settings for
       random bit errors, bursts of inverted words, stuck lanes and reversed
       lanes, which the present tests leave off
   * - ``ura_tb_axi_host``
     - issues reads with random AR gaps and random RREADY stalls, hands every
       accepted AR and every R beat to the model, and checks that the
       subordinate accepts nothing while its adapter is in reset
   * - ``ura_tb_axi_mem``
     - answers reads in order per ID with data that is a fixed function of
       side and byte address, with random ARREADY stalls, RVALID gaps and
       start delays. It picks a random ID among the bursts ready to go, so
       bursts of different IDs come back out of issue order
   * - ``ura_tb_fw``
     - APB tasks ``apb_read`` and ``apb_write`` and the firmware calls
       ``ura_link_up``, ``ura_link_down``, ``ura_parse_slot`` and
       ``ura_parse_entry`` with the arguments of the C header, plus the
       default parser table and a link state poll
   * - ``ura_tb_phy_mon``
     - one per direction on the transmit lanes. It locks onto the first
       marker beat after the link is ACTIVE, checks every later marker (tag,
       lane number, count, XOR check byte) at its fixed beat position,
       rebuilds flits from the flit beats and hands them to the flit checker
   * - ``ura_tb_pkg``
     - the register map, GF(2^8) arithmetic and the FEC encoder, slot
       encoding from the default layouts, the reference model and the flit
       checker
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
     - the host's AR handshake (AR slots) or the memory's R handshake (R slots)
     - every slot the flit checker parses, byte for byte against the default
       layout encoding of the expected record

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
byte, except for the credit block of a DATA_CREDIT flit. More than
``CREDIT_INTERVAL`` DATA flits since the last credit block fail the test.

Credit is checked from the wire alone. For each channel the checker counts
the slots sent in one direction and follows the freed counts in the credit
blocks coming back. A freed count must never move back, never pass the slots
sent, and the slots sent less the freed count must never exceed the queue
depth. Exactly-once delivery follows from the ordered queues above. Every
expectation is consumed exactly once, and at the end of a test every queue
must be empty and ``IRQ_STATUS.PROTOCOL_ERROR`` clear on both sides.

The error counters are cleared at every link-up and read at the end of a
test. On the clean channel of the present tests ``CRC_ERR``, ``FEC_UNCORR``,
the three ``FEC_CORR_WAY`` counters, ``PROTOCOL_ERRORS`` and ``RECOVERIES``
must read zero. All sixteen counters are printed, so the NAKs and replays
caused by a full payload FIFO can be seen in the log.

The FEC encoder solves for the two check symbols of each way directly. With A
and B the sums of the data symbols and of the data symbols times alpha^j, the
check symbols at positions p and p+1 are c(p+1) = (A + B alpha^-p) / (1 +
alpha) and c(p) = A + c(p+1). At start-up the model checks that zlib gives
0x35A36DFD for 54 zero bytes and that its encoder leaves zero syndromes on
random flits.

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
     - fails, credit interval
   * - ``read_burst_types``
     - FIXED, INCR and WRAP at every size up to 16 bytes, every legal WRAP
       length, unaligned INCR and FIXED starts, both sides
     - fails, credit interval
   * - ``read_many_ids``
     - 600 reads over all 256 IDs and over 4 IDs, memory delays that reorder
       IDs, same-ID order
     - passes
   * - ``read_random_backpressure``
     - 400 reads from each side with random AR gaps, RREADY stalls, ARREADY
       stalls, RVALID gaps and memory delays
     - seed 1 fails, credit interval
   * - ``read_both_directions``
     - 600 reads in each direction at once with light backpressure
     - passes
   * - ``lane_rates``
     - link brought up at a random rate, then traffic at each of the four lane
       rates in turn
     - fails, credit interval
   * - ``lane_skew``
     - random skew of 0 to 3 cycles per lane, then 3 cycles on each of the 18
       lanes in turn with a link-down and link-up around each
     - fails, credit interval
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

The status column gives the result of the last run of ``dv/tests/regress.list``.
Every failure so far is the same check. Soon after a link-up, one side sends
17 DATA flits in a row with no credit block in them or in any flit between
them, where ``CREDIT_INTERVAL`` (16 after reset) allows at most 16. In
``read_burst_lengths`` with seed 1, for example, B sends DATA flits 0 to 16
right after a NULL flit.
The flit checker accepts a different limit with ``+CHECK_CREDIT_INTERVAL=n``,
which is meant for looking past this failure while it is open. With a limit
of 17, every test in the list passed, and so did every random test on seeds 3
to 14. The regression never sets it.

On a clean channel a full payload FIFO still causes NAKs and replays (for
example ``FIFO_DROPS`` 29 and ``SEQ_GAPS`` 340 on one side of
``read_many_ids``). The specification allows this, so the tests pass, but it
costs link throughput.

Running a test
--------------

One test is built and run from the repository root with a test name and a
seed, for example::

    make test TEST=read_burst_types SEED=3 BUILD=build/verif

The last line of the output is ``TEST <name> SEED <n> PASSED`` or ``TEST
<name> SEED <n> FAILED: <reason>``, and a failure ends the simulation with
``$fatal``. The reason names the side, the flit, the byte, the expected value
and the value seen. ``make test`` without ``TEST`` runs the list in
``dv/tests/regress.list``, which holds a few seeds of every test. The latency
test also prints ``METRIC`` lines that the regression script collects.
