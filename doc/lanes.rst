Lanes
=====

The lanes unit owns the link state, the 18 physical lanes in each direction and everything between a flit and the lane words.
It trains the lanes, aligns them, swaps a CONFIG record with the peer and then stripes flits over 16, 8 or 4 lanes with a marker beat at fixed beat positions.
The markers also tell us how healthy each lane is, and when a lane in use fails we retrain around it in RECOVERY without losing the link state.
Each side runs its own state machine, and the two sides keep in step only through the words they send each other, so there is no sideband.

The unit is split into ``ura_lan_ctrl`` (link state and CONFIG), ``ura_lan_tx`` (flit register, PHY output register and word generation), ``ura_lan_rx`` (lock, alignment, framing and destripe), ``ura_lan_health`` (marker checks and lane health), ``ura_lan_map`` (the logical-to-physical lane map, one copy in each direction) and 18 copies of ``ura_lan_rx_lane`` (lane input register, training lock and deskew FIFO).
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
     - zero, or notice words (see Link-down notice)
     - TRAIN
     - rising ``link_up_req`` with ``link_down_req`` clear
   * - TRAIN
     - training words
     - DESKEW
     - our receiver is locked (see Training and lock) and a peer word says the peer is locked too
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
     - RECOVERY
     - a lane in use fails, any good lane loses lock, the peer sends training words at a marker beat, or ``link_up_req`` rises with the latched FEC mode
   * - RECOVERY
     - training words
     - DESKEW
     - as for TRAIN

Every state but DOWN goes to DOWN on ``link_down_req``, on ``prt_lan_fatal``, on a CONFIG record whose FEC mode differs from ours, and on a rising ``link_up_req`` whose FEC mode differs from the latched one.
In the last case the side stays in DOWN for one cycle and then starts TRAIN with the new mode, so a replay buffer kept over a recovery is never sent in the other FEC layout.
TRAIN, DESKEW, CONFIG and RECOVERY go to DOWN when ``csr_all_cfg.train_timeout`` cycles pass without reaching ACTIVE (a value of 0 turns the timeout off).
TRAIN and RECOVERY also go to DOWN when the receiver settles on fewer than 4 usable lanes (see Training and lock for how long that takes), and DESKEW does when lanes that stop delivering leave fewer than 4 (see Deskew).
TRAIN, DESKEW, CONFIG and RECOVERY go to DOWN when the peer sends link-down notice words.
ACTIVE goes to DOWN when three or more lanes of one marker beat carry no marker (a wrong tag, lane number or marker count), no good lane carries a marker and fewer than three carry training words, or when three or more carry training words with the fresh-start bit.
A peer that left ACTIVE sends no marker on any lane, and noise cannot forge one with the right lane number and count, so a single good marker is enough to show that the peer is still ACTIVE.
A group of failed lanes beside it is left to the lane health check, whatever those lanes deliver (zero words included), so the link degrades through RECOVERY instead, or goes DOWN with a notice there when fewer than 4 lanes are left.
For example, with 16 lanes stuck at zero and the two spares still good, the receiver marks the 16 lanes failed at the second marker beat, enters RECOVERY, settles on 2 lanes and goes DOWN with a notice.
Only when every good lane fails within one marker period can the receiver not tell this from a peer that went DOWN, and it then goes DOWN at once, without a notice.
That is how a side learns that its peer went DOWN or was reset, because the peer then sends zero words where markers should be, or is already training again after a quick link-down and link-up.
The side then stays in DOWN until firmware brings it up, as after any other link loss.

A side that leaves DOWN sets its fresh-start flag and latches ``csr_all_cfg.fec_mode`` into ``lan_all_fec_mode``.
One cycle after CONFIG ends we pulse ``lan_rty_peer_valid`` with the peer E on ``lan_rty_peer_expected``, and, if either side set the fresh-start flag, ``lan_vc_peer_valid`` with the peer queue depths on ``lan_vc_peer_depth``.
After a recovery only ``lan_rty_peer_valid`` pulses, and the retry unit replays from the peer E.
The flit register takes one flit from retry in the same cycle as the pulse, and retry makes it a NULL that carries the credit block.

The handshakes are safe because each side only moves on when the peer has shown it has moved as far.
For example, side A leaves TRAIN when it sees B's locked bit, and from then on A sends deskew words.
B is locked already, sees A's deskew words on its locked lanes and leaves TRAIN as well, even if it never saw A's locked bit.
DESKEW and CONFIG end the same way, with CONFIG words and the first marker playing the part of the next state's words.

Recovery
--------

RECOVERY keeps the sequence numbers, the replay buffer, the credit counts and every queue, so ``lan_all_down`` stays low and ``lan_all_active`` is low for the whole retrain.
A side enters it for one of three reasons: a lane fails as described in Lane health, firmware writes ``link_up_req`` with the latched FEC mode while ACTIVE, or the peer sends training words without the fresh-start bit at one of our marker beats.
Firmware can use the request to apply a new ``width_cap`` or ``spare_mask`` without going DOWN.
On entry the receiver clears its lane locks and deskew FIFOs at once, while the transmitter first finishes the flit in its flit register and the one in its hold register, with a marker beat between them if one falls due, and then sends training words.
Retry counts every flit it has handed us as sent, its credit block included, so none of them may be dropped.
The drain takes at most 8 flit beats and one marker beat.
The peer sees the training words at its next marker beat, which is at most one marker period away, and follows us into RECOVERY.
Both sides then lock, deskew and swap CONFIG records as in a fresh start, with the new lane maps.
Because the receiver looks for training words only at marker beat positions, flit payload can never start a recovery.
We need training words on at least three lanes of a marker beat, so a single lane stuck at a training word is a lane failure and not a recovery request.

A recovering side that finds the fresh-start flag in the peer record, or whose retry unit reports the peer E outside its window (``rty_lan_peer_ok`` low), must not replay old flits into a restarted peer.
It drives ``lan_all_down`` for one cycle while its state machine stays in CONFIG, sets its own fresh-start flag and carries on as a fresh start.
The check on ``rty_lan_peer_ok`` is made once, one cycle after the first peer record arrives, because the retry window is stable then.
The fresh-start flag is watched until we leave CONFIG, and the peer-seen bit is only set after that first look, so the peer always sees our fresh-start flag no later than our peer-seen bit.
A side that restarts on the peer's fresh-start flag may go ACTIVE on a peer record it received before the restart, without having sent its own fresh-start flag.
That is safe, because the peer has restarted too.

For example, side A starts a recovery and, before B has followed, firmware takes A DOWN and straight up again.
B, already in RECOVERY, locks on A's fresh training words, finds A's fresh-start flag in CONFIG, takes the DOWN actions for one cycle and comes up fresh.
Had B still been ACTIVE, it would have seen zero words or fresh training words at its next marker beat and gone DOWN instead.

Link-down notice
----------------

A side that goes DOWN while it trains, because its receiver settled on fewer than 4 lanes, because the training timeout expired or because the CONFIG records disagree on the FEC mode, tells its peer so.
For the next ``marker_interval`` + 16 beats its transmitter sends notice words on all 18 lanes, and then zero words.
A receive lane has seen the notice after ``marker_interval`` + 4 notice words in a row with its own lane number (k or 17-k, as for training) and beat counts one apart.
A side in TRAIN, DESKEW, CONFIG or RECOVERY goes to DOWN, without a notice of its own, in the cycle after 3 or more lanes have seen it.
In TRAIN and RECOVERY this also needs one of our lanes to have locked on training words since the state began, as a peer that goes DOWN while training has always had our lanes locked first.
The run of a lane starts again at any other word, so a notice from an earlier attempt is forgotten once training words arrive.

The run is longer than a marker interval so that no flit payload can stand for a notice.
A peer that is still ACTIVE sends flits to a side in RECOVERY until its first marker beat after our training words reach it, and the same holds in TRAIN when the peer was still ACTIVE as we left DOWN.
Such a peer puts a marker word on every lane, spares included, after at most ``marker_interval`` flit beats, and a marker word ends every notice run.
So the longest run that flit payload can build on a lane is ``marker_interval`` words, one short of what the receiver needs, whatever the payload holds and whenever it is sent.
Both sides must use the same ``marker_interval``, which the receiver's marker framing needs anyway.
For example, at the reset interval of 256 a lane must see 260 notice words in a row, while a flit stream gives at most 256 between two markers.

The first notice word is on ``phy_tx_data`` at most one beat plus one cycle after the state change.
A training peer is DOWN ``marker_interval`` + 3 beats plus 4 cycles after the first notice word of its third lane reaches ``phy_rx_data``.
With the 3-cycle channel and up to 3 cycles of skew of the unit testbench that is at most ``marker_interval`` + 4 beats plus 11 cycles from the state change, 2,091 cycles at 0.256 Gb/s and the reset interval.
A peer that is still ACTIVE finds notice or zero words at its next marker beat and goes to DOWN there, within one marker period.

A DOWN from ACTIVE, or on ``link_down_req``, ``prt_lan_fatal`` or a received notice, sends no notice.
From ACTIVE the peer sees the markers stop.
After a firmware request the side may be brought up again at once, and a notice would take down a peer that is about to meet the fresh-start flag in CONFIG.

Lane health
-----------

The receiver checks every marker on every good lane, spares included, and keeps a health record per lane.
A lane is marked failed when one of the following happens.

* More than ``csr_all_cfg.marker_err_limit`` marker check failures fall in one window of 64 markers. Windows start at the first marker after CONFIG, and the count restarts at every window. A marker beat that carries the peer's training words on 3 or more lanes (the peer entered RECOVERY) pulses ``marker_err`` on every good lane, but it does not count toward the limit. At a bit error rate of 1e-5 a healthy lane fails about 8% of its checks, about 5 in a window, far below the reset limit of 32.
* Two marker beats in a row carry no marker on the lane (a stuck or dead lane).
* The lane loses lock, which means its deskew FIFO is empty while another good lane holds 6 words. Such a lane holds up every aligned read, so we ask for a recovery even when the lane is out of use.

A failed lane stays failed until the link goes DOWN, so a flaky lane that locks again in RECOVERY is not taken back.
A failed lane that is in use starts RECOVERY. A failed lane out of use (a spare or a lane above the width) is only dropped from the good set.
``lan_csr_status.rx_good_lanes`` shows the lanes that are locked in the chosen orientation and not failed.

Repair and degrade
------------------

Each direction's lane map is set by its receiver.
When the receiver settles in TRAIN or RECOVERY, it turns its good-lane mask into a lane-use mask in the transmitter's lane numbering (mirrored when the channel is reversed), keeps the spares only where ``csr_all_cfg.spare_mask`` enables them, and picks the width.
The width is 16 with 16 or more usable lanes, 8 with 8 or more, 4 with 4 or more, and is then capped by ``csr_all_cfg.width_cap``.
Both the mask and the width go to the peer in CONFIG.

Both ends build the same map from the mask: logical lane l is the l-th usable lane counted from transmit lane 0.
One failed data lane therefore shifts every higher logical lane up by one, and logical lane 15 moves onto spare lane 16.
A second failure uses spare 17 as well. With more failures than enabled spares, the direction runs on the first 8 usable lanes, and then on the first 4.
For example, with both spares enabled and transmit lane 5 failed, logical lanes 0 to 4 stay on lanes 0 to 4 and logical lanes 5 to 15 use lanes 6 to 16.
With no spare enabled the same failure gives 8 lanes on transmit lanes 0 to 4 and 6 to 8.
Lane reversal composes with this, since the receiver reads transmit lane t from receive lane 17-t.
The two directions are independent, so each may run at its own width. ``lan_csr_status`` shows our transmit width (from the peer record) and our receive width.

Lane words
----------

Every lane word is 32 bits.
Bits 31:24 hold a tag byte that tells the word kinds apart, and bits 7:0 hold a check byte.
A flit beat carries flit words and has no tag, so the receiver decides from the beat position alone whether a beat is a marker or a flit (see Striping and markers below).
In DOWN every transmit lane sends zero, apart from the link-down notice.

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
     - {locked, fresh, 1'b0}
     - beat count
     - CRC-8
     - TRAIN and RECOVERY, all 18 lanes
   * - deskew
     - ``8'h96``
     - transmit lane
     - {aligned, 2'b00}
     - beat count
     - CRC-8
     - DESKEW, all 18 lanes
   * - CONFIG
     - ``{5'b11000, part}``
     - record part bits 15:11
     - record part bits 10:8
     - record part bits 7:0
     - CRC-8
     - CONFIG, all 18 lanes
   * - marker
     - ``8'h4D``
     - transmit lane
     - ``3'b000``
     - marker count
     - XOR check
     - ACTIVE, all 18 lanes at marker beats
   * - notice
     - ``8'h2B``
     - transmit lane
     - ``3'b000``
     - beat count
     - CRC-8
     - DOWN, all 18 lanes for ``marker_interval`` + 16 beats after a DOWN reached while training
   * - flit
     - flit data
     - flit data
     - flit data
     - flit data
     - flit data
     - ACTIVE, lanes in use at flit beats (other lanes send zero)

The transmit lane is the physical lane number (0 to 17) of the transmitter.
The beat count is an 8-bit count that goes up by one on every beat the transmitter sends (every cycle with ``phy_tx_ready`` high) and wraps.
It is the same on all lanes of one beat, and the receiver uses it to line the lanes up.
The locked bit is set once this side's receiver is locked, and the aligned bit once it has aligned its good lanes.
The fresh bit of a training word is the fresh-start flag of the sender, so it is clear in RECOVERY.

The CRC-8 of training, deskew, CONFIG and notice words uses the polynomial x^8+x^2+x+1 with a zero initial value and no reflection, taken over bits 31:8 most significant bit first.
As an example, the training word of lane 0 with the locked and fresh bits clear and beat count 0 is ``32'hB500_002A``.

A marker word carries the marker count, which is 0 on the first marker after CONFIG and goes up by one at every marker beat.
Its check byte is the XOR of all bytes of all words sent on that lane since the previous marker.
The first marker after CONFIG has nothing before it, so its check byte is 0.
Lanes out of use send zero at flit beats, so their markers also carry a check of 0.

The CONFIG record is 128 bits, sent as eight 16-bit parts, one part per beat in the order 0 to 7 and then again.
Every lane carries the same word, because the transmitter learns its lane map only from the record it is waiting for.
Parts 1 to 7 come from a copy of the record taken when part 0 is sent, so the parts of one pass always belong together.
The layout is as follows, and every bit not listed is zero.

.. list-table::
   :header-rows: 1

   * - record bits
     - field
   * - 7:0
     - E, the next sequence number this side's receiver expects (``rty_lan_rx_expected``)
   * - 8
     - FEC mode latched at the last fresh start (1 for SSC3)
   * - 9
     - fresh start, set by a side that left DOWN or restarted in CONFIG
   * - 10
     - peer record received
   * - 12:11
     - width the peer must send us, a ``ura_width_e`` coded as ``WIDTH_CAP`` (0 for 16, 1 for 8, 2 for 4 lanes)
   * - 33:16
     - lanes the peer may use, bit t for the peer's transmit lane t
   * - 8c+55:8c+48
     - receive queue depth of channel c (``vc_lan_own_depth``), c = 0 to 6 in channel order

Each receive lane follows the parts of the CONFIG words on it.
A CONFIG word with a good CRC-8 follows when it carries the expected part.
After a CONFIG word the expected part is the next one, with part 0 after part 7, and after a good word of another kind it is part 0.
Every damaged word moves the expected part on by one.
Part 0 also follows while no CONFIG word has come since the last good word of another kind.
For example, after part 3 and a damaged word, part 5 follows, and a damaged first part 0 or a damaged last deskew word costs only itself, while a lane stuck at part 4 gives at most one word that follows.
The receiver takes each CONFIG part from the lowest good lane whose word follows, so neither a dead lane nor one stuck at a CONFIG word can hold up CONFIG, and takes a record once it has parts 0 to 7 in a row.
In the same way the peer's aligned bit is taken from any good lane with a CONFIG word that follows or a deskew word with the aligned flag.
The locked and aligned flags of training and deskew words need no such check, because a lane stuck at one of those words repeats a flag that was true when it was sent, and the lane watch drops it within 9 beats.
We decide whether a word follows as it enters the lane, ahead of the deskew FIFO, and the result travels with the word.

Training and lock
-----------------

In TRAIN and RECOVERY every lane sends training words with its own physical lane number.
A receive lane locks after 4 good training words in a row, where good means the right tag, a correct CRC-8, the same lane number each time and a beat count one higher than the word before.
The lane number must be k or 17-k on receive lane k.
The first gives a straight lane and the second a reversed one (receive lane k carrying transmit lane 17-k).
The orientation with more locked lanes wins, and failed lanes are left out.
The receiver acts on a set of locked lanes only once the set has stayed the same for ``marker_interval`` + 64 beats, counted both in the peer's beats and in the beats we send.
The peer's beats are the words of the lowest lane of the set, because the lanes of one beat can arrive in up to 4 different cycles, and a count of the cycles with any word would run up to four times too fast at lower lane rates.
Our own beats are counted because a peer that is still ACTIVE looks for our training words only at the marker beats of the stream we send, so its tail of flits is bounded in our beats, and the two directions may run at different lane rates.
A beat takes at least one cycle, so the wait is at least 68 cycles at any lane rate.
It is then locked if the set gives at least 4 usable lanes, and otherwise it gives up and goes DOWN.
With no lane locked at all the receiver keeps waiting, as for a peer that has not been brought up yet, and only the training timeout takes it DOWN.
The wait is this long because a peer that is still ACTIVE sends flits for up to one marker period after our training words reach it, and payload made of training words, with the locked bit set, can lock lanes and show the peer as locked in that time.
The margin covers both transmit drains, the four lock words, the channel and the pipeline, so by the end of the wait the peer's own training words have locked the other lanes and changed the set, which starts the wait again.
It also lets lanes that trail by the lane skew, and the spares, join the set.
For example, at the reset interval of 256 and full rate, a receiver is locked, or left with 3 lanes goes DOWN, about 320 cycles after the last lane of its set locked.
The set and the orientation are frozen when TRAIN or RECOVERY ends and shown in ``lan_csr_status``.

A locked lane stays locked only while it keeps delivering training or deskew words, from the word that locked it until DESKEW ends.
A valid word is live when it has the training or deskew tag, a correct CRC-8, the lane number the lane locked on and a beat count one above the word before.
The peer's beat count runs on from TRAIN into DESKEW, so both tags count.
A CONFIG word that follows (see CONFIG record) is live as well, because the peer can reach CONFIG while we are still in DESKEW.
We advance the expected count on every valid word, so a damaged word costs only itself and the next word compares again.
A lane unlocks, and needs four good training words again, in two cases.

* 8 valid words in a row are not live. A stuck lane goes this way within 9 beats, while a working lane at a bit error rate of 1e-5 practically never loses 8 words in a row, and even a lane with one bad word in 4 stays locked, to be failed later by the marker checks in ACTIVE.
* 16 ticks pass with no valid word from the lane, where a tick is a cycle in which any locked lane delivers a word. This catches a silent lane. With up to 3 cycles of skew a working lane sees at most 3 ticks between two of its words, and a lane whose valid sticks high adds at most 8 more before its own bad words take it out.

Consecutive link-down notice words with the lane's own number are neither live nor bad, so a peer that goes DOWN is left to the notice rule (see Link-down notice).
In TRAIN and RECOVERY an unlocked lane changes the set and the wait starts again without it, so a lane that dies in the wait ends the same way as one that dies in ACTIVE, repaired on a spare or at a narrower width.
Lanes that locked on the payload of a peer still in ACTIVE unlock in the same way once the payload stops looking like training words, which only restarts the wait.

Deskew
------

Each receive lane has its own 8-word deskew FIFO, written from the lane input register from DESKEW on.
Its pointers wrap freely, so elaboration stops with an error if ``URA_LAN_FIFO_DEPTH`` is not a power of two.
An empty FIFO shows the input register as its head, so the lane that arrives last adds no cycle.
To align, we take the beat count c of the first deskew word at the head of the reference lane (the receive lane carrying logical lane 0) and set the target to c+4.
Every good lane then drops words until its head is a deskew word with the target count and holds there.
When all good lanes hold, that beat is the first aligned beat, and from then on one beat is read from all good lanes together whenever every one of them has a word.
With up to 3 cycles of skew, no lane is more than 3 beats ahead of the reference lane, so the target is still to come on every lane, and a holding lane never has more than 4 words queued.
If a holding lane reaches 6 words anyway, we flush every deskew FIFO and pick a new target.
A bit error in a target word does this, because its lane then never holds.
The flush matters at full rate, where popping one word a cycle cannot drain a FIFO that is written every cycle.

A lane that unlocks in DESKEW (see Training and lock) leaves the set for good, since only training words can lock it again.
We rebuild the lane-use mask, the width and the lane map from the smaller set, which takes 4 cycles through their registers.
The same rebuild runs on every entry to DESKEW, because a lane that unlocks in the last two cycles of TRAIN or RECOVERY leaves the set after these registers loaded for the last time.
Before we are aligned, every deskew FIFO is kept flushed meanwhile, and then the alignment starts again with a new reference lane and target.
Without this a dead lane would never hold, and the flushes would repeat until the training timeout.
Once we are aligned, the other lanes stay aligned and the reads go on, but we report ourselves aligned only while no rebuild runs, so DESKEW cannot end half-way through one.
A silent lane can run dry and be marked failed by the lost-lock rule of Lane health before it unlocks, and its leaving the set then withdraws the recovery request, because it no longer holds up any read.
With fewer than 4 usable lanes left the side goes DOWN with a notice, as when TRAIN settles on fewer than 4.
The peer is not disturbed, because it learns our lane-use mask only from our CONFIG record.
From CONFIG on the lanes are no longer watched, and a lane that fails then is left to the lane health checks of ACTIVE.

The aligned read and the logical-to-physical lane map are registered together, giving ``lan_itg_flit_r2`` two cycles after the word of the last lane is on ``phy_rx_data`` (r0 to r2).

Striping and markers
--------------------

At width W flit word j (bits [32j+31:32j]) goes to logical lane j mod W in beat j div W, so a flit takes one, two or four beats.
Logical lanes map to physical lanes as described in Repair and degrade, and with no failure at 16 lanes logical lane l is transmit lane l.
The receiver gathers the beats of a flit in its flit register and raises ``lan_itg_valid_r2`` with the last one.

In ACTIVE the transmitter sends a marker beat on all 18 lanes right after its last CONFIG beat, then ``marker_interval`` flit beats, then a marker, and so on.
Beats are counted on ``phy_tx_ready``, so at lower lane rates the pattern is the same in beats and longer in cycles.
For example, with ``marker_interval`` at 4 the beats after CONFIG are M F F F F M F F F F M.
Because ``marker_interval`` is a multiple of 4, a marker never falls inside a flit at any width.

The flit register holds the flit being striped and feeds the PHY output register (end of t4).
In front of it sits a one-flit hold register, and ``lan_rty_ready_t3`` is high in ACTIVE whenever the hold register is empty.
Ready therefore comes from flops alone, and ``phy_tx_ready`` only drives load enables inside the unit, so the port meets its input delay whatever drives it.
A flit taken while the flit register is empty or sends its last beat goes straight into it, otherwise into the hold register, which moves up as soon as the flit register frees.
At full rate and 16 lanes a flit taken in cycle t reaches ``phy_tx_data`` in cycle t+2.
A marker beat holds the flit register for one beat, so the flit taken in the marker cycle waits in the hold register and ready is low in the cycle after.
The flits taken in those two cycles reach ``phy_tx_data`` at t+3, the same single cycle a marker cost without the hold register, so the idle-link latency is unchanged.
At 8 and 4 lanes, and while ``phy_tx_ready`` is low, both registers fill and retry gets one ready cycle per flit sent.
Retry must drive ``rty_lan_valid_t3`` in every ACTIVE cycle, with a NULL flit when it has nothing else.

A NULL that changes nothing in retry is marked with ``rty_lan_idle_t3`` (see the retry notes), and we treat it as filler.
An idle NULL only ever goes into the flit register, never into the hold register.
If the flit register is busy, the idle NULL is dropped, and if the flit register holds an idle NULL of which no beat has gone out yet, the next flit retry offers takes its place.
Without this, a slow lane fills both registers with NULL flits while the link is idle, and a record has to wait behind both of them.
With it, a record on an idle link leaves in the first beat after it reaches the flit register, at any lane rate.
For example, at 0.256 Gb/s (a beat every 8 cycles) a lone record offered in t3 waits at most 8 cycles for the beat that loads the PHY output register and 8 more for the beat that sends it.
The choice between sending and replacing an idle NULL is made by the load enables of the flit register alone, so ``phy_tx_ready`` still reaches no further.

The receiver starts counting aligned beats at the first beat after CONFIG in which more than half of the good lanes carry the marker tag, and after that it finds markers by count alone.
Only CONFIG beats come before it, so payload cannot form that majority, and a bit error in the first marker only costs its lane one marker error.
Flit beats are never inspected for tags, so no payload can be taken for a marker.
At each marker beat every good lane is checked for the marker tag, its expected lane number, the marker count and the XOR check, and each lane that fails pulses its bit of ``lan_csr_evt.marker_err``.
The same beat is checked for training words, which start RECOVERY as described above.

Status and events
-----------------

.. list-table::
   :header-rows: 1

   * - ``lan_csr_status`` field
     - value
   * - state
     - link state of this side
   * - tx_width
     - width we send at, from the peer record
   * - rx_width
     - width we receive at, chosen by our receiver
   * - fec_mode
     - FEC mode latched at the last fresh start
   * - rx_good_lanes
     - receive lanes locked in the chosen orientation and not failed
   * - rx_locked_lanes
     - receive lanes locked in either orientation
   * - rx_reversed
     - the receive channel is reversed
   * - rx_word_lane
     - for each flit word w (0 to 15), the physical receive lane (0 to 17) that carries it under the current receive map, after width, repair and reversal. It changes only while the lanes train

.. list-table::
   :header-rows: 1

   * - ``lan_csr_evt`` pulse
     - cause
   * - trained
     - CONFIG ended and the link went ACTIVE
   * - down
     - the link went to DOWN from any other state, or a recovering side restarted in CONFIG
   * - train_timeout
     - the training timeout expired (``down`` pulses as well)
   * - marker_err
     - one bit per receive lane, a failed marker check
   * - recovery
     - the link went from ACTIVE to RECOVERY

Not built yet
-------------

The following is not built yet.

* Every good lane failing within one marker period looks like a peer that went DOWN, so the link goes DOWN without a notice instead of recovering (see Link states).
* A lane that starts to work again is only taken back after the link has been DOWN.
* A peer that is taken DOWN and straight back up while we are in DESKEW or CONFIG sends training words that our locked lanes accept, so both sides wait for the training timeout.

Verification
------------

The unit testbench (``make unit UNIT=lan``) runs two lanes units back to back through a channel model with per-lane skew of 0 to 3 cycles, optional reversal in each direction, all four lane rates and lane faults (stuck at a word, dead at zero, silent with no valid, noisy at a chosen word error rate).
Simple retry models number their flits, and each receiver accepts only the flit its own E points at, while each transmitter goes back to the E the peer sent in CONFIG, so a flit lost in a recovery comes again and every flit is delivered in order exactly once.
Runs without recovery also fail on any flit that is not the next one.
A PHY monitor decodes every transmitted beat from the word formats in this document, builds each direction's lane map from the lane-use mask its receiver sent, and checks every marker, flit beat and CONFIG record against the faults put on the channel.
At full rate and 16 lanes it also checks the flit latency on both sides (two cycles from ``lan_rty_ready_t3`` to ``phy_tx_data``, and two cycles from the last lane word on ``phy_rx_data`` to ``lan_itg_valid_r2``).

The testbench checks the following.

* Link-up, the CONFIG values and pulses, in-order delivery, single bit errors giving exactly one marker error per lane, the training timeout, a FEC mode mismatch and link-down by request or by ``prt_lan_fatal`` in mid-traffic.
* Lanes failing at a random point of the traffic, repaired with both spares and with one, until the direction drops to 8 lanes, straight and reversed.
* With no spare enabled, 8 lanes, then 4, then DOWN, with lanes out of use failing quietly in between.
* Recovery requested by firmware on either side, a quick link-down and link-up of one side that takes an ACTIVE peer DOWN, the same during a recovery that the peer meets with the restart in CONFIG, a lane failure on top, and a FEC mode change by ``link_up_req`` while ACTIVE that goes DOWN first on both sides.
* A lane over ``marker_err_limit`` within one window being replaced by a spare.
* Flits made of valid training words for every lane never starting a recovery.
* Idle NULLs offered between lone flits at each lane rate at 16 lanes, with every flit received in order exactly once and every lone flit taken by the PHY at most two beats after the flit register took it, or three with a marker beat on the way.
* Flits made of training words on lanes 0 to 3 and notice words on the other data lanes, with beat counts one apart from flit to flit, reaching a side in the marker period after it asked for a recovery, four times at different lane rates and from either side, with no side going DOWN and the recovery completing.
* Bit errors at 1e-5 on every lane of both directions for four windows of 64 markers with no lane marked failed.
* One bit error aimed at each kind of bring-up word (training words with the locked bit clear and set, deskew words with the aligned bit clear and set, each of the eight CONFIG parts on the lane the receiver reads, and the tag of the first marker), each bring-up reaching ACTIVE with no DOWN and no recovery.
* 50 bring-ups with random bit errors at 1e-5 on every lane of both directions, each reaching ACTIVE with all 18 lanes good and 16 lanes wide both ways.
* Random ``phy_tx_ready`` at one beat in 2 to 5 cycles on average, besides the fixed lane-rate patterns, with every flit received in order exactly once.
* At the end of each degrade run, the side that settles on 3 lanes sends the notice and its peer reaches DOWN within the bound of Link-down notice (or one marker period if still ACTIVE), with no training timeout on either side.
* All lanes of one direction but one or two stuck at zero at once, which must go through RECOVERY and then DOWN with a notice, and all 18 stuck at zero, which goes DOWN at once like a peer that went DOWN.
* After every bring-up and recovery, ``rx_word_lane`` against the lane-use mask and width that the receiver sent in CONFIG and the channel reversal.
* The lane that carries logical lane 0 stuck at zero and silent from the moment the receiver enters CONFIG, with the link reaching ACTIVE on the CONFIG words of the other lanes and the marker checks then repairing the lane through RECOVERY, with no DOWN and no training timeout.
* A lane stuck at zero and a silent lane, each killed after it locked in the lock wait of TRAIN, in the lock wait of RECOVERY (with traffic both ways) and in DESKEW before alignment (before any of its deskew words got through), each reaching ACTIVE on the other 17 lanes, 16 wide with a spare, with no DOWN and no training timeout.
* A lane with one bad word in 4 at 0.256 Gb/s, kept over a recovery requested by firmware at the reset marker interval, which must stay in the set.
* A locked lane stuck at a good CONFIG word in DESKEW, at full rate and at a beat every 4 cycles, at part 0 and at another part, which must unlock on its 8th word that does not follow and leave the set.
* The lowest read lane frozen at the first word of part 0, 3 or 7 while the records pass, with the receiver still taking records from the other lanes.
* One damaged CONFIG word at part 3, at part 7 before the wrap and at part 0 at the start of the record, with the lane staying in the set and the next two CONFIG words on it read.
* In every bring-up, the first record taken from the first 8 CONFIG beats, starting at part 0 right after the deskew words.
* At 0.512 Gb/s with receive lane l skewed by l mod 4 cycles and no spare enabled, a lane whose first 40 training words are damaged, which must still join the set for a 16-lane link.
* At the same rate and skew, flits with training words and the locked bit on lanes 1 to 3 and beat counts one apart reaching a side that asked for a recovery right after its peer's marker beat, from either side, with the recovery completing and no side going DOWN.

Assertions in ``ura_lan_checker`` cover the lock watch of every receive lane (it unlocks exactly when the checker's own count of bad words or of quiet ticks reaches its limit), the DESKEW lane set (it never grows and holds only locked lanes) and the receive lane map against the use mask and width it was built from once the DESKEW rebuild is over, the legal state transitions, ``lan_all_down`` staying low in RECOVERY, the restart pulse, the flit and hold register handshake (ready exactly when ACTIVE with the hold register empty, a flit taken in the cycle of the peer E pulse, every flit but an idle NULL kept after it is taken, flits kept only into RECOVERY), marker beat positions, zero words on lanes out of use, the transmit width and deskew FIFO overflow.
The lane checker keeps its own model of the CONFIG part order, against which it checks the follow bit of every word, at the deskew FIFO head and in the record, and that a CONFIG word repeating the one before it is never live.
The testbench was last run on seeds 1 and 2, both passing.
At the top level, ``notice_lookalike_payload`` streams packets whose chunks put training words on lanes 1 to 3 and notice words on lanes 4 to 12 of a 16-lane link with FEC on, in both directions, while each side in turn asks for a recovery, at 2.048, 1.024 and 0.512 Gb/s, and checks that the link recovers every time without going DOWN.
At the top level the lane tests of the verification notes fail, repair, degrade and reverse lanes under traffic.
