Integrity
=========

The integrity unit adds the CRC-32 and the FEC check bytes to every flit on
the way out, and corrects and checks every flit on the way in. The flit layout,
the CRC and the FEC code are specified in the interface specification. This
page covers how the unit is built.

Transmit
--------

The transmit side is combinational and sits in t3, between the retry unit's
header multiplexer and the lanes input register. Both the CRC and the check
bytes are linear in the header and payload bits, so every output bit is one
parity over the input, taken with a constant mask. We compute the masks at
elaboration from the CRC polynomial and the field, in ``ura_itg_pkg``.

With FEC on, the check bytes also cover the four CRC bytes. Rather than
feeding the CRC into the check logic, we fold the CRC masks into the check
masks, so a check bit is a single XOR tree over at most 432 bits, about 9
levels of two-input gates. Input bytes past the payload are never read, so
whatever the retry unit leaves there does not reach the output.

In way ``w`` the check symbols are ``p`` and ``p+1`` (``p`` is 20 in way 0 and
19 in ways 1 and 2). Each data symbol ``c_j`` adds ``g_j c_j`` to ``c_(p+1)``
and ``(1 + g_j) c_j`` to ``c_p``, with ``g_j = (alpha^(j-p) + 1) / (alpha + 1)``,
which makes both syndromes zero.

Receive
-------

The receive side is two registered stages, so ``itg_rty_valid_r4`` follows
``lan_itg_valid_r2`` by exactly two cycles. ``lan_all_down`` clears both
valid flops. The flit and syndrome registers are data only and load when their
stage is valid.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - stage
     - work
   * - r2
     - S0 and S1 of each way (XOR trees), the log of all six syndromes, zero
       flags. Registered at the end of r2.
   * - r3
     - error location of each way, correction, CRC over the corrected flit,
       ``ok`` and events. Registered at the end of r3.
   * - r4
     - ``itg_rty_valid_r4``, ``itg_rty_flit_r4``, ``itg_rty_ok_r4`` and
       ``itg_csr_evt`` to the retry unit and the register file

In r3 the location is ``k = log S1 - log S0 mod 255``, an end-around-carry
subtraction. A way with both syndromes nonzero and ``k`` below its length has
symbol ``k`` corrected by adding S0. Exactly one zero syndrome, or ``k`` at or
past the way length, marks the way uncorrectable. ``itg_rty_ok_r4`` is high
when the CRC of the corrected flit matches and no way is uncorrectable. With
FEC off the syndromes are ignored and only the 60-byte CRC is checked. The flit
is passed on in every case, corrected where FEC allowed.

Events
~~~~~~

``itg_csr_evt`` is registered with the r4 outputs and is zero in any cycle
without ``itg_rty_valid_r4``.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - field
     - pulse when
   * - ``corrected[w]``
     - way ``w`` of the flit had one symbol corrected, whatever the CRC then
       says
   * - ``uncorrectable``
     - any way was uncorrectable
   * - ``crc_err``
     - the CRC failed and no way was uncorrectable, so each dropped flit is
       counted once
   * - ``word_corrected[w]``
     - flit word ``w`` (bytes ``4w`` to ``4w+3``, ``w`` from 0 to 15) had at
       least one byte corrected

The unit knows nothing of lanes. The register file maps flit word ``w`` to the
physical receive lane that carried it through ``lan_csr_status.rx_word_lane``,
which follows the width, repair and reversal in use, and counts it in
``LANE_CORR``.

Error location in a composite field
-----------------------------------

Instead of a 256-entry log table, we use the reduced-table method of "A VLSI Architecture for Performing Finite
Field Arithmetic with Reduced Table Lookup" (Hsu, Truong, Reed, Glover),
sections II and III. An element ``x = alpha^m`` of GF(2^8) is written as
``a + alpha b`` with ``a`` and ``b`` in the subfield GF(2^4), and ``m`` is found
from its residues mod 15 and mod 17.

1. ``(a, b) = M^-1 x``, a constant 8 by 8 bit matrix.
2. The norm ``r = x^17 = a^2 + t ab + n b^2`` lies in GF(2^4) and equals
   ``alpha^(17m)``, so a 16-entry table gives ``m mod 15``.
3. ``x^15`` depends only on ``y = a/b``, so a 16-entry table indexed by
   ``y`` gives ``m mod 17``. We form ``y`` with a 16-entry inverse table and a
   GF(2^4) multiplier. For ``b = 0`` the residue is 0, as section II says. For
   ``a = 0`` we get ``y = 0``, and table entry 0 holds 1, which is the value
   section II gives for that case.
4. The Chinese remainder theorem gives
   ``m = 136 m15 + 120 m17 = 8 (17 m15 + 16 m17 - m17) mod 255``. Mod 255,
   times 17 is the residue nibble repeated, times 16 and times 8 are rotations
   and a negation is a complement, so the join is one carry-save layer and one
   end-around-carry adder ("Fast algorithm and VLSI design of finite
   computational structures" (Kao), section 2.3.2). The adder also takes the
   wrapped carry when its sum is all ones, so zero always reads as 8'h00.

The subfield generator differs from the paper. In GF(2^8) on
``x^8+x^7+x^5+x^3+1``, ``alpha^17`` is a root of ``x^4+x+1``, not of
``x^4+x^3+1``. The matrix printed in the paper belongs to
``x^8+x^6+x^5+x^3+1``, for which ``alpha^17`` is a root of ``x^4+x^3+1`` and
the minimal polynomial of ``alpha`` over the subfield is ``x^2+x+beta``. We
keep the FEC field of the interface specification and the subfield on
``x^4+x^3+1``, so we take ``beta = alpha^238 = alpha^-17``, the root of
``x^4+x^3+1`` among the powers of ``alpha^17``. That changes three things:
``M^-1`` is the matrix for this field and basis, the norm has the constants
``t = alpha + alpha^16`` and ``n = alpha^17`` (9 and 12 in the subfield
basis), and the mod-15 table holds ``-log_beta r mod 15``, which is ``m mod
15``. ``dv/py/check_gf.py`` rebuilds all of these with the galois package and
compares them with ``ura_gf_pkg``.

Example
~~~~~~~

Take ``x = 0xDE = alpha^100``. ``M^-1`` gives ``a = 3`` and ``b = 1``. The norm
is ``r = 11`` and the mod-15 table gives 10. The inverse of ``b`` is 1, so
``y = 3`` and the mod-17 table gives 15. The carry-save inputs are 0xAA
(10 repeated), 0xF0 (15 rotated by four) and 0xF0 (15 complemented), whose sum
mod 255 is 140. Rotating by three gives ``8 * 140 mod 255 = 100``, and indeed
``100 mod 15 = 10`` and ``100 mod 17 = 15``.

Resources and timing
--------------------

Yosys, before technology mapping, gives about 26,000 generic cells, nearly
all XOR, and 1,126 flops. The XOR trees are the transmit CRC and check bytes,
the receive syndromes and the two receive CRC trees (one per FEC mode). Each
log unit is about 300 cells, and there are six. The longest path is in r2,
from the flit through the S1 tree and a log unit to the r3 registers, at 40
generic gate levels. The transmit path is 11 levels, including the FEC mode
multiplexer.

Verification
------------

The unit testbench (``make unit UNIT=itg``) checks the encoder against a
model in the testbench with zlib's ``crc32`` through DPI-C, the S0 and S1 of
every encoded flit, all 255 logs against a direct log, and the receive side
against a reference decoder with exact two-cycle latency. Directed cases
cover every single-symbol error value at every position of every way, double
errors in one way, S0 nonzero with S1 zero and the reverse, ``k`` from the way
length to 254 in every way, syndromes with ``a = 0`` or ``b = 0``, CRC failure
with clean syndromes, FEC off, link down and reset in mid-traffic. The bound
checker ``ura_itg_checker`` compares the six logs with a direct log on every
valid flit and checks the valid pipeline and the event rules.

.. list-table::
   :header-rows: 1

   * - run
     - result
   * - ``make unit UNIT=itg``, seeds 1, 2, 3, 5, 7, 11 and 42
     - PASS, about 302,000 checks each, 1.5 s of simulation after a build of
       about 50 s
   * - ``python3 dv/py/check_gf.py`` (galois 0.4.12)
     - PASS
