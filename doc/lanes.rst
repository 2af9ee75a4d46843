Lanes
=====

The lanes unit owns the link state, the 18 physical lanes in each direction and everything between a flit and the lane words.
It trains the lanes, aligns them, swaps a CONFIG record with the peer and then stripes flits over 16 lanes with a marker beat at fixed beat positions.
Each side runs its own state machine, and the two sides keep in step only through the words they send each other, so there is no sideband.

The unit is split into ``ura_lan_ctrl`` (link state and CONFIG), ``ura_lan_tx`` (flit register, PHY output register and word generation), ``ura_lan_rx`` (alignment, framing, marker check and destripe) and 18 copies of ``ura_lan_rx_lane`` (lane input register, training lock and deskew FIFO).
Lane word formats and the CONFIG record are defined in ``ura_lan_pkg``.

Link states
-----------

After reset the link is DOWN.
A rising edge of ``csr_all_cfg.link_up_req`` starts TRAIN, so firmware has to write the request again after a failed attempt.
While ``link_down_req`` is set the link stays DOWN.

.. list-table::
   :header-rows: 1

   * - state
     - transmit lanes
     - leaves for
     - when
   * - DOWN
     - zero
     - TRAIN
     - rising ``link_up_req`` with ``link_down_req`` clear
   * - TRAIN
     - training words
     - DESKEW
     - the 16 data lanes are locked and a peer word says the peer is locked too
   * - DESKEW
     - deskew words
     - CONFIG
     - our lanes are aligned and the peer reports aligned, or already sends CONFIG
   * - CONFIG
     - CONFIG words
     - ACTIVE
     - we hold the peer record and the peer reports holding ours, or its first marker arrives
   * - ACTIVE
     - markers and flits
     - DOWN
     - see below
   * - RECOVERY
     - not built
     - not built
     - not built

Every state but DOWN goes to DOWN on ``link_down_req``, on ``prt_lan_fatal``, and on a CONFIG record whose FEC mode differs from ours.
TRAIN, DESKEW and CONFIG go to DOWN when ``csr_all_cfg.train_timeout`` cycles pass without reaching ACTIVE (a value of 0 turns the timeout off).
ACTIVE goes to DOWN when three or more lanes of one marker beat carry no marker (a wrong tag, lane number or marker count).
That is how a side learns that its peer went DOWN or was reset, because the peer then sends zero or training words where markers should be.
A wrong check byte alone does not count, because at a bit error rate of 1e-5 about 8% of lanes see one in every 256-beat marker period.
Until repair is built, losing three lanes cannot be handled any other way.

A side that leaves DOWN sets its fresh-start flag and latches ``csr_all_cfg.fec_mode`` into ``lan_all_fec_mode``.
One cycle after CONFIG ends we pulse ``lan_rty_peer_valid`` with the peer E on ``lan_rty_peer_expected``, and, if either side set the fresh-start flag, ``lan_vc_peer_valid`` with the peer queue depths on ``lan_vc_peer_depth``.
Recovery is not built yet, so every CONFIG follows DOWN and both pulses come on every link-up.

The handshakes are safe because each side only moves on when the peer has shown it has moved as far.
For example, side A leaves TRAIN when it sees B's locked bit, and from then on A sends deskew words.
B is locked already, sees A's deskew words on its locked lanes and leaves TRAIN as well, even if it never saw A's locked bit.
DESKEW and CONFIG end the same way, with CONFIG words and the first marker playing the part of the next state's words.

Lane words
----------

Every lane word is 32 bits.
Bits 31:24 hold a tag byte that tells the word kinds apart, and bits 7:0 hold a check byte.
A flit beat carries flit words and has no tag, so the receiver decides from the beat position alone whether a beat is a marker or a flit (see Striping and markers below).
In DOWN every transmit lane sends zero.

.. list-table::
   :header-rows: 1

   * - word
     - bits 31:24
     - bits 23:19
     - bits 18:16
     - bits 15:8
     - bits 7:0
     - sent
   * - training
     - ``8'hB5``
     - transmit lane
     - {locked, 2'b00}
     - beat count
     - CRC-8
     - TRAIN, all 18 lanes
   * - deskew
     - ``8'h96``
     - transmit lane
     - {aligned, 2'b00}
     - beat count
     - CRC-8
     - DESKEW, all 18 lanes
   * - CONFIG
     - ``8'hC3``
     - record bits
     - record bits
     - record bits
     - CRC-8
     - CONFIG, all 18 lanes
   * - marker
     - ``8'h4D``
     - transmit lane
     - ``3'b000``
     - marker count
     - XOR check
     - ACTIVE, all 18 lanes at marker beats
   * - flit
     - flit data
     - flit data
     - flit data
     - flit data
     - flit data
     - ACTIVE, data lanes at flit beats (spare lanes send zero)

The transmit lane is the physical lane number (0 to 17) of the transmitter.
The beat count is an 8-bit count that goes up by one on every beat the transmitter sends (every cycle with ``phy_tx_ready`` high) and wraps.
It is the same on all lanes of one beat, and the receiver uses it to line the lanes up.
The locked bit is set once this side's receiver has locked all 16 data lanes, and the aligned bit once this side's receiver has aligned them.

The CRC-8 of training, deskew and CONFIG words uses the polynomial x^8+x^2+x+1 with a zero initial value and no reflection, taken over bits 31:8 most significant bit first.
As an example, the training word of lane 0 with the locked bit clear and beat count 0 is ``32'hB500_002A``.

A marker word carries the marker count, which is 0 on the first marker after CONFIG and goes up by one at every marker beat.
Its check byte is the XOR of all bytes of all words sent on that lane since the previous marker.
The first marker after CONFIG has nothing before it, so its check byte is 0.
Spare lanes send zero at flit beats, so their markers also carry a check of 0.

A CONFIG word on logical lane l carries bits [16l+15:16l] of the CONFIG record in its bits 23:8.
Lanes 16 and 17 carry record bits that are always zero.
The record is laid out as follows, and every bit not listed is zero.

.. list-table::
   :header-rows: 1

   * - record bits
     - field
   * - 7:0
     - E, the next sequence number this side's receiver expects (``rty_lan_rx_expected``)
   * - 8
     - FEC mode latched at the last fresh start (1 for SSC3)
   * - 9
     - fresh start, set by a side that left DOWN
   * - 10
     - peer record received
   * - 33:16
     - receive good-lane mask, bit k for receive physical lane k
   * - 8c+55:8c+48
     - receive queue depth of channel c (``vc_lan_own_depth``), c = 0 to 6 in channel order

The receiver takes a CONFIG record only from a beat where all 16 data lanes carry a CONFIG word with a good CRC-8.

Training and lock
-----------------

In TRAIN every lane sends training words with its own physical lane number.
A receive lane locks after 4 good training words in a row, where good means the right tag, a correct CRC-8, the same lane number each time and a beat count one higher than the word before.
The lane number must be k or 17-k on receive lane k.
The first gives a straight lane and the second a reversed one (receive lane k carrying transmit lane 17-k).
The receiver is locked once all 16 data lanes are locked in one orientation (lanes 0 to 15 straight, or lanes 17 to 2 reversed) and 32 more cycles have passed.
The wait lets the spares, which may trail by the lane skew, join the good-lane mask.
The mask and the orientation are frozen when TRAIN ends and shown in ``lan_csr_status``.

Deskew
------

Each receive lane has its own 8-word deskew FIFO, written from the lane input register from DESKEW on.
An empty FIFO shows the input register as its head, so the lane that arrives last adds no cycle.
To align, we take the beat count c of the first deskew word at the head of the reference lane (the lane carrying logical lane 0) and set the target to c+4.
Every good lane then drops words until its head is a deskew word with the target count and holds there.
When all good lanes hold, that beat is the first aligned beat, and from then on one beat is read from all good lanes together whenever every one of them has a word.
With up to 3 cycles of skew, no lane is more than 3 beats ahead of the reference lane, so the target is still to come on every lane, and a holding lane never has more than 4 words queued.
If a holding lane reaches 6 words anyway, we drop the target and start again.

The aligned read and the logical-to-physical lane map are registered together, giving ``lan_itg_flit_r2`` two cycles after the word of the last lane is on ``phy_rx_data`` (r0 to r2).

Striping and markers
--------------------

At 16 lanes flit word j (bits [32j+31:32j]) goes to logical lane j, and logical lane l is physical transmit lane l.
On the receive side, logical lane l is read from physical lane l, or from lane 17-l when the channel is reversed.

In ACTIVE the transmitter sends a marker beat on all 18 lanes right after its last CONFIG beat, then ``marker_interval`` flit beats, then a marker, and so on.
Beats are counted on ``phy_tx_ready``, so at lower lane rates the pattern is the same in beats and longer in cycles.
For example, with ``marker_interval`` at 4 the beats after CONFIG are M F F F F M F F F F M.

The flit register holds one flit from retry (registered at the end of t3) and feeds the PHY output register (end of t4).
``lan_rty_ready_t3`` is high in ACTIVE whenever the flit register is empty or moves to the output register in this cycle, so at full rate a flit taken in cycle t reaches ``phy_tx_data`` in cycle t+2, or t+3 if a marker beat comes first.
Retry must then drive ``rty_lan_valid_t3``.
Note that ``lan_rty_ready_t3`` depends on ``phy_tx_ready`` through a few gates, so the PHY strobe must come from a register.

The receiver starts counting aligned beats at the first beat after CONFIG whose good lanes all carry the marker tag, and after that it finds markers by count alone.
Flit beats are never inspected for tags, so no payload can be taken for a marker.
At each marker beat every good lane is checked for the marker tag, its expected lane number, the marker count and the XOR check, and each lane that fails pulses its bit of ``lan_csr_evt.marker_err``.

Status and events
-----------------

.. list-table::
   :header-rows: 1

   * - ``lan_csr_status`` field
     - value
   * - state
     - link state of this side
   * - tx_width, rx_width
     - always 16 lanes for now
   * - fec_mode
     - FEC mode latched at the last fresh start
   * - rx_good_lanes
     - receive lanes locked in the chosen orientation, frozen at the end of TRAIN
   * - rx_locked_lanes
     - receive lanes locked in either orientation
   * - rx_reversed
     - the receive channel is reversed

.. list-table::
   :header-rows: 1

   * - ``lan_csr_evt`` pulse
     - cause
   * - trained
     - CONFIG ended and the link went ACTIVE
   * - down
     - the link went to DOWN from any other state
   * - train_timeout
     - the training timeout expired (``down`` pulses as well)
   * - marker_err
     - one bit per receive lane, a failed marker check
   * - recovery
     - never set for now

Not built yet
-------------

The following is not built yet.

* RECOVERY, lane failure detection against ``marker_err_limit``, spare repair and degrade to 8 and 4 lanes.
  The state encoding already has RECOVERY, the transmit and receive lane maps are arrays, and the peer good-lane mask is kept from CONFIG.
* CONFIG at 8 and 4 lanes, which needs the record spread over more than one beat.
* ``width_cap`` and ``spare_mask`` are not used. Both spares are trained and checked whenever they lock.
* ``rty_lan_peer_ok`` is not used, because it only matters for recovery.
* The first marker after CONFIG is found only when every good lane carries the marker tag.
  A bit error in that one beat makes the receiver start counting at the second marker, which then fails on every lane and takes the link DOWN, so firmware has to bring it up again.

Verification
------------

The unit testbench (``make unit UNIT=lan``) runs two lanes units back to back through a channel model with per-lane skew of 0 to 3 cycles and optional reversal in each direction, at all four lane rates.
Simple retry models send random flits, a share of them filled with words that look like markers, training or CONFIG words.
A PHY monitor decodes every transmitted beat from the word formats in this document and checks every marker and flit beat.
At full rate it also checks the flit latency on both sides (two cycles from ``lan_rty_ready_t3`` to ``phy_tx_data``, and two cycles from the last lane word on ``phy_rx_data`` to ``lan_itg_valid_r2``).
The testbench checks link-up, the CONFIG values and pulses, in-order delivery of every flit, a single bit error on a spare lane giving exactly one marker error, the training timeout, a FEC mode mismatch and link-down by request or by ``prt_lan_fatal`` in mid-traffic.
Assertions in ``ura_lan_checker`` cover the legal state transitions, the flit register handshake, marker beat positions and deskew FIFO overflow.
The testbench passes on seeds 1 to 300.
The unit has not yet run in the top-level testbench, and it has not been through synthesis timing.
