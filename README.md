# Uranophane-D2D

Uranophane-D2D is a symmetric die-to-die link adapter written in SystemVerilog.
Two copies connect a radar front-end chiplet and a processor die over 16 data
lanes and 2 spare lanes in each direction, and carry AXI4, AXI4-Stream and
message traffic in 64-byte flits with CRC-32, three-way byte-correcting FEC and
go-back-N replay. It runs on one 64 MHz clock and targets IHP SG13G2.

```
          AXI4 sub   AXI4 mgr   stream in/out   messages   APB
             |          |            |             |        |
        +----+----------+------------+-------------+--------+----+
        |                  Ports and CSRs (ura_ports)              |
        +----------------------------+-----------------------------+
             records (7 channels)    |     records (7 channels)
        +----------------------------+-----------------------------+
        |      VC scheduler, credit manager, receive queues (ura_vc) |
        +--------------+----------------------------+--------------+
                       | one record/cycle           ^ one record/cycle
        +--------------v-----------+   +------------+--------------+
        | Formatter (ura_fmt)      |   | Parser (ura_prs)           |
        | 256-word microcode ROM   |   | payload FIFO, 32-entry     |
        | 512-bit shifter, packer  |   | table, 8 field extractors  |
        +--------------+-----------+   +------------^--------------+
                       | payload                    | payload
        +--------------v----------------------------+--------------+
        |  Retry (ura_rty): sequence, ACK/NAK, replay buffer, credit   |
        +--------------+----------------------------^--------------+
        +--------------v----------------------------+--------------+
        |  Integrity (ura_itg): CRC-32, FEC encode / decode           |
        +--------------+----------------------------^--------------+
        +--------------v----------------------------+--------------+
        |  Lanes (ura_lan): training, deskew, markers, striping       |
        +--------------+----------------------------^--------------+
                       |  18 x 32-bit lanes each way |
                      PHY transmit               PHY receive
```

## Status

Two adapters carry AXI4 reads and writes, AXI4-Stream packets and messages in
both directions through a channel model with per-lane skew, lane rates from
0.256 to 2.048 Gb/s, bit errors, stuck, dead and reversed lanes. A reference
model written from the specification checks every transaction and every flit
byte on the lanes. What works today:

- all seven units at their final boundaries, with the final top-level ports,
  and every front end connected;
- AXI4 subordinate and manager with every burst type, narrow transfers and
  strobes, 32 reads and 32 writes outstanding, and SLVERR completion at link
  DOWN;
- AXI4-Stream input (tkeep compaction, chunking, timestamp) and output
  (repacking, truncation at DOWN), and the 64-bit message FIFO both ways;
- the APB register file with counters, drop counters, per-physical-lane
  correction counts, interrupts and the parser table, and the C header
  `sw/ura_regs.h`;
- the VC scheduler with weighted round robin, absolute credit accounting and
  receive queues in SRAM macros behind the RAM wrapper;
- the microcoded formatter, whose entry point is picked by record kind, so
  every program of the default set and of a second, bit-dense format set is
  one word; a three-payload packing window; the dense set runs the whole
  top-level regression in its own build;
- the table-driven parser with a shifting payload FIFO, a framer that keeps
  the slot position and the framing half of the table in local registers,
  and eight extractors;
- CRC-32, FEC encoding and the composite-field FEC decoder that corrects one
  symbol per way;
- go-back-N retry with piggybacked ACKs, NAKs, ACK timeouts and a replay
  buffer in SRAM macros;
- training with bring-up through single bit errors, deskew of up to 3 cycles,
  CONFIG exchange, markers at fixed beat positions, lane reversal, spare
  repair, degrade to 8 and 4 lanes under traffic, recovery, and a link-down
  notice to the peer;
- every bound assertion checker of `dv/sva` in both adapters of the
  top-level testbench, as well as in the unit testbenches.

The block is not yet complete: see Known issues.

## Using it

| command | what it does |
| --- | --- |
| `make test` | unit testbenches, field checks and the top-level regression |
| `make test TEST=read_single SEED=1` | one top-level test (`FORMAT=dense` for the dense format set) |
| `make unit UNIT=itg` | one unit testbench |
| `make lint` | Verilator `-Wall` and slang on the behavioural and the SRAM-macro build |
| `make elab` | Yosys elaboration: no latch, loop, undriven or multiply driven net |
| `make synth` | Yosys synthesis and pre-placement timing on IHP SG13G2 through OpenROAD-flow-scripts, of the whole design or of one unit (`make -C syn synth TOP=ura_prs`); not run in CI |
| `make model` | the Murphi protocol models (needs `rumur`; not run in CI) |
| `make mutants` | the mutation runs of the units listed in `dv/mutants/ci_units.txt` |

The tools used are Verilator 5.052, slang, Yosys with `read_slang`, Python 3
with the `galois` package, and zlib for the CRC reference. `.ci/run` installs
the packages and runs lint, elab and test.

## Documents

- `doc/interface.rst`: ports, flits, slots, lanes, link states, registers.
- `doc/design_review.rst`: faults found in the plan, their fixes and tests.
- Unit notes: `doc/ports.rst`, `doc/scheduler.rst`, `doc/formatter.rst`,
  `doc/parser.rst`, `doc/integrity.rst`, `doc/retry.rst`, `doc/lanes.rst`.
- `doc/verification.rst`: the test plan and the reference model.
- `sw/ura_regs.h`: register map and firmware calls.

## Measured results

| figure | target | measured | make target |
| --- | --- | --- | --- |
| idle-link latency, AR valid to PHY, FEC on, 16 lanes | at most 6 cycles | 5 cycles (6 when a marker beat is due) | `make test TEST=latency SEED=1` |
| idle-link latency, PHY to ARVALID | at most 8 cycles | 7 cycles | `make test TEST=latency SEED=1` |
| idle-link latency, every record kind (AR, AW, W, R, B, stream, message), 2.048 Gb/s per lane, both format sets | at most 6 and 8 cycles | 5 cycles to the PHY (6 when a marker beat is due) and 7 from it for every kind; the second slot of a flit 8 from the PHY (4 shared flits) | `make test TEST=latency_all_kinds SEED=1` |
| the same at 1.024 and 0.512 Gb/s per lane (reported only) | none stated | AR and message 8 to 10 cycles to the PHY at 1.024 Gb/s and 14 to 18 at 0.512 Gb/s, 7 to 8 from it | `make test TEST=latency_all_kinds SEED=1` |
| damaged flits corrected without replay at a bit error rate of 1e-5 | at least 99% | 99.82% of 1,101 (seed 1) and 99.91% of 1,109 (seed 2) in the default build, 100.00% of 1,109 and 1,104 in the dense build, none lost, duplicated or reordered | `make test TEST=ber_1e5 SEED=1` |
| stream goodput, 1 KB and 4 KB packets, 16 lanes, 0.512 and 2.048 Gb/s, FEC on and off, one way and both ways | at least 95% of payload capacity | 95.8% to 97.7% over every configuration | `make test TEST=stream_goodput_16 SEED=1` |
| the same at 8 lanes | at least 95% | 95.8% to 97.8% over every configuration (lowest: both ways, 0.512 Gb/s, FEC on, 1 KB) | `make test TEST=stream_goodput_8 SEED=1` |
| the same at 4 lanes | at least 95% | 95.8% to 97.7% over every configuration | `make test TEST=stream_goodput_4 SEED=1` |
| stream goodput, 64 and 256-byte packets (reported only) | none | 81.8% to 83.7% and 92.7% to 94.0% over the three widths | `make test TEST=stream_goodput_16 SEED=1` |
| setup slack at 64 MHz, slow corner, before placement, parser alone | no negative slack | -11.03 ns as synthesized, +4.26 ns after fanout buffering (126,259 cells); the earlier structure gave -7.61 and +2.14 ns | `make -C syn synth TOP=ura_prs` |
| setup slack, whole design, slow corner, after fanout buffering | no negative slack | -12.68 ns on the commit before this one's parser, stream and counter changes, from one path: the per-lane `LANE_CORR` adds (56 logic levels), since rewritten as a population count per lane and not yet re-synthesized; every other unit +2.84 ns (parser) to +9.34 ns; hold +0.25 ns at the fast corner | `make synth` |
| deepest path from `phy_tx_ready`, same run | registers only | 5 logic levels to the lanes transmit hold register, +8.71 ns | `make synth` |
| Murphi models | no error | `rty_link` 5.3 M states, `rty_pipe` 259 k states, no error | `make model` |
| mutants | 30 one-line faults, each killed, proved equivalent or waived (at most two) | 27 rows after three left the table with their lines (M09, M19, M20): 23 killed by their unit testbenches, 2 proved equivalent with eqy (`dv/mutants/eqy.py`), 2 waived with their reasons (`dv/mutants/waived.txt`) | `make mutants` |
| CI run (lint, elab, test, mutants) on an 8-core machine | about 10 minutes | 1,500 s (25 minutes) for a clean clone with no other jobs running: about 20 minutes to the end of the tests, then 5 for the mutants | `.ci/run` |

Placement, routing, the fast-corner hold check after placement and the
gate-level simulation (`make pnr`) have not been run.

## Known issues

Features not built yet:

- Coverage, formal proofs and `make pnr` are not set up.

Known weaknesses:

- Timing. The whole design has not been synthesized on this commit. The last
  whole-design run, on the commit before the parser, stream and counter
  changes, is in the table above. Its one failing path (the `LANE_CORR`
  adds) has been rewritten but not re-timed. The parser
  alone still misses 64 MHz before repair buffering (-11.03 ns, from the
  payload FIFO's next-flit credit flag through the strip select), and meets
  it after buffering (+4.26 ns). This is the third structure tried, so the
  miss stays listed with that figure. The next step is to register the next
  payload's credit flag and presence in the FIFO, as is done for the head.
- The stream front ends were restructured for latency (one-cycle compaction
  and an idle fast path at the input, the output beat loaded straight from
  the record). A synthesis of the ports unit on that RTL did not finish, so
  their paths from `s_axis_*` and `m_axis_tready` have not been timed.
- Every program of both ROM images is now one word without a branch, so
  the formatter's sequencer for multi-word and branching programs is run by
  no test: the testbenches cannot load another ROM image, and mutant M18 in
  that logic is waived for this reason.
- At 1.024 and 0.512 Gb/s per lane the transmit latency of a lone record
  grows to 8 to 10 and 14 to 18 cycles (`latency_all_kinds`). The 6-cycle
  target is met at 2.048 Gb/s per lane, the rate the budget was planned for.
- A payload crafted to look like link-down notice words in the first marker
  period after a side leaves ACTIVE could take that side DOWN. The exact
  condition is in `doc/lanes.rst`.
- Stream packets of 256 bytes reach about 94% of payload capacity (the target
  applies from 1 KB).

Failing tests are listed with their reasons in `dv/tests/known_issues.list`
and reported as KNOWN by `make test`.
