# Uranophane-D2D

Uranophane-D2D is a symmetric die-to-die link adapter written in SystemVerilog.
Two copies connect a radar front-end chiplet and a processor die over 16 data
lanes and 2 spare lanes in each direction, and carry AXI4, AXI4-Stream and
message traffic in 64-byte flits with CRC-32, three-way byte-correcting FEC and
go-back-N replay. It runs on one 64 MHz clock and targets IHP SG13G2.

This is not release 1.0 yet: most units have not been laid out (see Known
issues).

```
        radar front-end chiplet                   processor die

   APB  AXI4 sub, mgr  stream  msg         APB  AXI4 sub, mgr  stream  msg
    |         |          |      |           |         |          |      |
 +--v---------v----------v------v--+     +--v---------v----------v------v--+
 |           ura_top (A)           |====>|           ura_top (B)           |
 |                                 |<====|                                 |
 +---------------------------------+     +---------------------------------+
           16 data and 2 spare lanes of 32-bit words each way

 Inside each ura_top:

    APB      AXI4 sub    AXI4 mgr    AXI4-Stream in/out    msg in/out
     |          |           |                |                  |
 +---v----------v-----------v----------------v------------------v---+
 | ura_ports   register file, AXI subordinate and manager,          |
 |             stream input and output, message ports               |
 +---------------+--------------------------------^-----------------+
                 | records, 7 channels            | records
 +---------------v--------------------------------+-----------------+
 | ura_vc      VC scheduler, credit, receive queues                 |
 |             [SRAM: W, R and STRM queues, 25 x 2P 64x32]          |
 +---------------+--------------------------------^-----------------+
                 | one record a cycle             | one record a cycle
 +---------------v---------------+  +-------------+-----------------+
 | ura_fmt  256-word microcode   |  | ura_prs  payload FIFO,        |
 |          ROM, packing window  |  |          32-entry table,      |
 |                               |  |          8 field extractors   |
 +---------------+---------------+  +-------------^-----------------+
                 | payloads                       | payloads
 +---------------v--------------------------------+-----------------+
 | ura_rty     sequence numbers, ACK/NAK, credit blocks, replay     |
 |             [SRAM: replay buffer, 8 x 1P 64x64]                  |
 +---------------+--------------------------------^-----------------+
 | ura_itg     CRC-32 and FEC encode, FEC decode and CRC check      |
 +---------------+--------------------------------^-----------------+
 | ura_lan     training, markers, deskew, lane map and striping,    |
 |             repair and degrade, lane health                      |
 +---------------+--------------------------------^-----------------+
                 | phy_tx_data, 18 x 32           | phy_rx_data, 18 x 32
                 v  to the peer                   |  from the peer
```

## Features

- AXI4 subordinate and manager with every burst type, narrow transfers and
  strobes, 32 reads and 32 writes outstanding, and SLVERR completion at link
  DOWN.
- AXI4-Stream input (tkeep compaction, chunking, timestamp) and output (input
  register slice, repacking, truncation at DOWN), and the 64-bit message port
  both ways.
- The APB register file with counters, drop counters, per-physical-lane
  correction counts, interrupts and the parser table, and the C header
  `sw/ura_regs.h`. `LINK_DOWN` is raised by every DOWN of a link that had come
  up, a restart in a recovery included. Writes that would stall the link (a
  valid parser entry of channel 7, a marker interval below 4) get PSLVERR.
- The VC scheduler with weighted round robin, absolute credit accounting and
  receive queues, of which the W, R and stream queues are in SRAM macros.
- The microcoded formatter, whose ROM image is a parameter (`IMAGE` of
  `ura_fmt`, `FMT_IMAGE` of `ura_top`, with `FORMAT` picking a shipped set).
  Three sets ship, each with its own top-level build: the default and the
  bit-dense set, whose programs are one word each, and a sequenced set whose
  programs take up to five words with compare-branches and accumulator
  arithmetic.
- The table-driven parser: a shifting payload FIFO that registers the
  presence and credit-strip selects of its head and next payloads, a framer
  with local copies of the slot position and framing fields, and eight field
  extractors.
- CRC-32, FEC encoding and a composite-field FEC decoder that corrects one
  symbol per way.
- Go-back-N retry with piggybacked ACKs, NAKs, ACK timeouts held outside
  ACTIVE, and a replay buffer in SRAM macros behind a request register.
- Training that survives single bit errors, deskew of up to 3 cycles, CONFIG
  exchange, markers at fixed beat positions, lane reversal, spare repair,
  degrade to 8 and 4 lanes under traffic, recovery, and a link-down notice
  that no payload can imitate. A set of locked lanes is acted on only after
  it has held for a marker interval plus 64 beats, counted in the peer's
  beats and in our own, so payload forging training words cannot end a
  recovery at any lane rate. A locked lane that stops delivering training or
  deskew words leaves the set in TRAIN, RECOVERY and DESKEW, and CONFIG parts
  are read only from lanes whose parts follow each other, so a lane that dies
  or sticks while the link trains is repaired or degraded as in ACTIVE.
- Idle NULL flits that give way to the next flit, so a lone record meets its
  latency bound at every lane rate.
- SRAM macro inputs launched from a falling-edge copy in the RAM wrappers, for
  the macros' hold time.
- Verification: two adapters back to back through a channel model with
  per-lane skew, lane rates from 0.256 to 2.048 Gb/s, bit errors and stuck,
  dead and reversed lanes, with a reference model written from the
  specification that checks every transaction and every flit byte on the
  lanes. Every bound checker of `dv/sva` runs in both adapters and in the unit
  testbenches. CI runs line, branch and cover-point coverage
  (`make coverage`), SymbiYosys proofs of the FIFOs, the parser table guard,
  the retry link, the credit loop, the stream ring at its built 128 bytes and
  mutant M25 (`make formal`), and 30 mutants (`make mutants`).
- Synthesis of every unit and of the whole design on IHP SG13G2, and
  gate-level checks of the whole netlist (reset to known outputs, and a
  top-level test with every unit a netlist).

## Using it

| command | what it does |
| --- | --- |
| `make test` | the gate, run by CI: every unit testbench and field check on one seed, every top-level test once on the default build, and the format tests of `dv/tests/regress_seq.list` once each on the dense and sequenced builds, which hold only those tests |
| `make test TEST=read_single SEED=1` | one top-level test (`FORMAT=dense` or `FORMAT=seq` for the other format sets) |
| `make regress` | the whole regression, run before landing and not in CI: every unit testbench on seeds 1 and 2, `dv/tests/regress.list` on the default and dense builds and `dv/tests/regress_seq.list` on the sequenced build, with every listed seed |
| `make unit UNIT=itg` | one unit testbench |
| `make coverage` | builds its own instrumented unit and default top-level testbenches in `build/cov`, runs every unit testbench and every default-build test once on them, and checks 90% of the RTL's lines and branches per unit and every cover point of the test plan |
| `make formal` | the SymbiYosys proofs in `dv/formal` |
| `make mutants` | the 30 mutation runs (deliberate test bugs, each in a copy of the tree) |
| `make lint` | Verilator `-Wall` and slang on the behavioural and the SRAM-macro build |
| `make elab` | Yosys elaboration: no latch, loop, undriven or multiply driven net |
| `make synth` | Yosys synthesis and pre-placement timing on IHP SG13G2 through OpenROAD-flow-scripts, of the whole design or of one unit (`make -C syn synth TOP=ura_prs`); not run in CI |
| `make pnr TOP=ura_rty` | layout of one unit or sub-module on IHP SG13G2 in `build/pnr/<module>`; `make pnr` runs the unit list in turn; not run in CI |
| `make gls`, `make gls-x` | a top-level test on the synthesized netlist (`GLS_UNITS="ura_itg ura_rty"` for those units as netlists from `make -C syn netlist TOP=<unit>`, the rest RTL), and the Icarus check that the netlist leaves reset with every control output known; not run in CI |
| `make model` | the Murphi protocol models (needs `rumur`; not run in CI) |

The tools used are Verilator 5.052 with `verilator_coverage`, slang, Yosys
with `read_slang`, SymbiYosys with yices and bitwuzla, Icarus Verilog for the
gate-level reset check, Python 3 with the `galois` package, and zlib for the
CRC reference. `.ci/run` installs the packages and runs lint, elab, test,
coverage, formal and mutants, printing the wall and CPU time of each step.

## Documents

- `doc/interface.rst`: ports, flits, slots, lanes, link states, registers,
  latency targets.
- `doc/design_review.rst`: faults found in the plan and in code reviews,
  their fixes and tests.
- Unit notes: `doc/ports.rst`, `doc/scheduler.rst`, `doc/formatter.rst`,
  `doc/parser.rst`, `doc/integrity.rst`, `doc/retry.rst`, `doc/lanes.rst`,
  `doc/stream.rst`.
- `doc/verification.rst`: the test plan, the reference model, coverage and
  the formal proofs.
- `doc/synthesis.rst`: synthesis, timing, layout and gate-level checks.
- `sw/ura_regs.h`: register map and firmware calls.

## Measured results

| figure | target | measured | make target |
| --- | --- | --- | --- |
| idle-link latency, AR valid to PHY, FEC on, 16 lanes, 2.048 Gb/s per lane | at most 6 cycles | 5 cycles (6 when a marker beat is due) | `make test TEST=latency SEED=1` |
| idle-link latency, PHY to ARVALID | at most 8 cycles | 7 cycles | `make test TEST=latency SEED=1` |
| idle-link latency, every record kind, 2.048 Gb/s per lane, default and dense sets | at most 6 and 8 cycles | at most 6 to the PHY and 8 from it, the second slot of a flit included; stream 8 from the PHY behind its register slice, every other kind 7 | `make test TEST=latency_all_kinds SEED=1` |
| PHY to `m_axis_tvalid` of a stream chunk behind another slot in its flit, a beat every 2 or 4 cycles (reported only) | none | 9 cycles for every one of 8 chunks, seeds 1 and 2 | `make test TEST=latency_stream_second_slot SEED=1` |
| idle-link latency of a lone AR or message at a beat interval of D = 2, 4, 8 cycles (1.024, 0.512, 0.256 Gb/s per lane), default and dense sets | 6 + 2 x (D - 1) to the PHY (8, 12, 20), or 6 + 3 x (D - 1) when a marker beat is taken on the way (9, 15, 27); 8 + (D - 1) from it | default set, seeds 1 and 2: without a marker beat at most 7, 11 and 19 cycles, with one at most 8, 15 and 27; dense set: at most 6, 10 and 14, with a marker beat 6, 14 and 22; 7 from the PHY in both | `make test TEST=latency_reduced_rates SEED=1`, `make test TEST=latency_all_kinds SEED=1 FORMAT=dense` |
| idle-link latency, every record kind and a lone AR or message at D = 2, 4, 8, sequenced format set | at most 6 cycles to the PHY and 8 from it at 2.048 Gb/s; 6 + 2 x (D - 1) to the PHY (8, 12, 20), or 6 + 3 x (D - 1) when a marker beat is taken on the way (9, 15, 27); 8 + (D - 1) from it | missed, a listed known issue; seeds 1 and 2 alike: to the PHY at 2.048 Gb/s AR and AW 9 cycles, W with a strobe clear 8, message with data bits 63:32 set 7, R and B 6, stream 5; a lone AR at D = 2, 4 and 8 at most 10, 14 and 22 over the test's probes, and 10, 14 and 30 with a marker beat (the formatter rule allows up to 12, 16 and 24, or 13, 19 and 31); lone messages within bounds; from the PHY 7, stream and second slot 8 | `make test TEST=latency_all_kinds SEED=1 FORMAT=seq` |
| damaged flits corrected without replay at a bit error rate of 1e-5 | at least 99% | 100.00% of 1,109 (seed 1) and of 1,105 (seed 2) in the default build; in the dense build, before the lanes lock hold and the stream slice, 100.00% of 1,108 and 99.82% of 1,105; none lost, duplicated or reordered | `make test TEST=ber_1e5 SEED=1` |
| stream goodput, 1 KB and 4 KB packets, 0.512 and 2.048 Gb/s, FEC on and off, one way and both ways, 16 / 8 / 4 lanes | at least 95% of payload capacity | 95.8% to 97.7% / 95.8% to 97.8% / 95.6% to 97.7% over every configuration, default and dense builds | `make test TEST=stream_goodput_16 SEED=1` (`_8`, `_4`) |
| stream goodput, 64 and 256-byte packets (reported only) | none | from 81.8% (64 bytes) to about 94% (256 bytes) | `make test TEST=stream_goodput_16 SEED=1` |
| regression, the gate | every test passes or is a listed known issue | 119 runs: 118 passed and `latency_all_kinds` on the sequenced build failed as its listed known issue; every unit testbench and the field check on seed 1, every top-level test once on the default build and the format tests on the dense (SRAM macro models) and sequenced builds; 350 s wall and 2,255 s CPU with the builds, in a `.ci/run` from a fresh clone with an empty HOME on `587c45e` | `make test` |
| regression, every seed on the three full builds | every test passes or is a listed known issue | on `a31b656` (the RTL of this tree): 340 runs, 338 passed, `latency_all_kinds` on the sequenced build failed as its listed known issue, and `py_check_gf` failed for a missing Python package on this machine and passed when run again with it; 17 min 39 s wall on 4 jobs beside a whole-design synthesis. The later output-register case of the ports unit testbench and the tracker checker's split of its W burst assertions passed on seeds 1 and 2 of `make unit UNIT=ports` | `make regress` |
| line and branch coverage of `rtl/`, per unit, and the cover points of the test plan | at least 90%, every cover point hit | every unit at or above 90%: total 99.38% of lines and 99.59% of branches, lowest the formatter (96.39% of lines) and retry (96.00% of branches), the lanes 100% of both; all 31 cover points and their bins hit. Measured in the `.ci/run` on `587c45e` (96 runs) | `make coverage` |
| formal proofs | every proof passes, bounded ones with their depth | 15 tasks, all passed in one run: 14 by k-induction (the M25 miter, the credit response service and the stream ring at its built 128 bytes among them) and the retry cover task at depth 20; 175 s wall and 499 s CPU in the `.ci/run` on `587c45e`, beside the mutants | `make formal` |
| mutants (deliberate test bugs, each applied to a copy) | 30 one-line faults, each killed, proved equivalent or waived (at most two) | 30 rows: 27 killed by their tests, 3 proved equivalent (M21 and M29 with eqy, M25 by `make formal`), none waived, in the `.ci/run` on `587c45e`; M07, M11 and M12 left with their lines in the scheduler and retry SRAM changes, and M34 to M36 were drawn in their place | `make mutants` |
| setup slack at 64 MHz, slow corner, before placement, each unit alone with repair buffering | no negative slack | no failing path in any unit: worst +1.70 ns (`ura_itg`), tightest `ura_ports` at +1.134 ns; hold before repair -0.274 ns and -0.241 ns at the SRAM pins of `ura_rty` and `ura_vc`, at least +0.012 ns elsewhere (see the synthesis notes) | `make -C syn synth TOP=ura_itg` (and each unit) |
| setup slack of the whole design, before placement | no negative slack | on `a31b656`, the RTL of this tree: 748,048 cells, no failing path after buffering, worst +1.048 ns from `s_axis_tkeep` into the stream input FIFOs (20 levels), every unit at +1.04 ns or more, worst data hold +0.077 ns at the fast corner and `rst_n` removal +0.254 ns; 31 min wall | `make synth` |
| layout, `ura_rty` | every net routed, no DRC, no negative slack at both corners | missed after two attempts on the request-register RTL, before the falling-edge launch of the SRAM inputs. The first stopped in detailed routing with 850 violations, nearly all beside the IO pins, which were then spread over two layers per edge. The second had a global route with no overflow but was still repairing hold at the SRAM `A_DIN` pins after global routing, at -0.288 ns after 200 passes, when it was stopped; no DRC count, unrouted nets or extracted slack exist | `make pnr TOP=ura_rty` |
| layout, `ura_lan_rx_lane` (one of the 18 receive lanes of `ura_lan`) | every net routed, no DRC, no negative slack at both corners | met on `57fb064` (the lanes RTL with the CONFIG part-follow rule): 2,273 cells, data setup +4.596 ns slow and +5.578 ns fast, data hold +0.480 ns slow and +0.198 ns fast, `rst_n` recovery +9.064 and +10.212 ns and removal +0.723 and +0.272 ns, no DRC or antenna violation, no unrouted net | `make pnr TOP=ura_lan_rx_lane` |
| layout, `ura_lan_tx` | every net routed, no DRC, no negative slack at both corners | not finished: on `e2a42ee`, after global routing 18,713 instances, setup +2.647 ns and hold +0.206 ns with no overflow; stopped in detailed routing at 10,667 violations after the third iteration, when work stopped | `make pnr TOP=ura_lan_tx` |
| layout, `ura_lan_health` | every net routed, no DRC, no negative slack at both corners | met on `7858bb2` (RTL unchanged since `e2a42ee`): 6,928 cells, data setup +4.505 ns slow and +8.321 ns fast, data hold +0.471 ns slow and +0.196 ns fast, `rst_n` recovery +7.508 and +9.644 ns and removal +0.703 and +0.259 ns, no DRC or antenna violation, no unrouted net | `make pnr TOP=ura_lan_health` |
| gate-level reset check of the whole-design netlist | every control output known after reset | 7,164 checks from X in Icarus over 398 cycles, none unknown, on the netlist of `a31b656` (the RTL of this tree), and the same build fails as it must without reset (`+no_reset`, 6,368 unknown); earlier also on the seven unit netlists and on `ura_rty` alone | `make gls-x` |
| gate-level test of the whole-design netlist | the whole netlist passes one top-level test | `read_single` seed 1 passes on the `ura_top` netlist of `a31b656` (the RTL of this tree), every unit a netlist in both adapters, with each unit netlist's cells mapped to their functions by Yosys before Verilator (8 min 6 s wall with the seven libraries on 6 jobs). Earlier, each unit netlist alone passed in place of its RTL | `make gls` |
| Murphi models | no error | `rty_link` 5.3 M states, `rty_pipe` 288 k states with the replay buffer's request and skid registers, no error | `make model` |
| CI run (lint, elab, test, coverage, formal, mutants) | at most 30 minutes on 8 cores, under 100 minutes on 2 | one `.ci/run` from a fresh clone with an empty HOME on `587c45e`, passed in 19 min 4 s wall on an 8-core machine, with the Icarus reset check running beside it for 2 minutes: lint 15 s wall and 33 s CPU, elab 17 and 20, test 350 and 2,255, coverage 485 and 2,652, formal and mutants side by side 273 and 1,980. The two-core estimate (the sum over steps of the larger of wall time and CPU time / 2) is 58 minutes | `.ci/run` |

## Known issues

Features and checks not finished:

- Layout. `make pnr` lays out one module at a time with the SRAM power grid,
  from the module list in `syn/Makefile`: `ura_rty`, `ura_itg`, `ura_fmt`
  and `ura_vc` whole, and the largest sub-modules of `ura_prs`, `ura_lan`
  and `ura_ports`. `ura_lan_rx_lane` and `ura_lan_health` met every target,
  with the data paths and the `rst_n` recovery and removal checks reported
  apart. `ura_rty` missed after two attempts, before the falling-edge launch
  of the SRAM inputs (see the table). `ura_lan_tx` was still in detailed
  routing (10,667 violations after the third iteration) when work stopped, so
  it has no result yet. `ura_prs_fifo`, `ura_itg`, `ura_fmt`, `ura_vc` and the
  `ura_ports` sub-modules have not been started.
- Every figure of the table that names a commit before `068d51e` predates
  the lanes lock watch (a lane that stops delivering words leaves the set
  while the link trains, the lock wait in beats, CONFIG read from any good
  lane), and one before `71a9525` predates the falling-edge copies of the
  SRAM macro inputs too. The falling-edge copies exist only in the SRAM-macro
  build, which `make lint`, the retry and scheduler unit testbenches and the
  dense top-level builds use.

Targets missed:

- The sequenced format set misses the idle-link latency bound to the PHY,
  because most of its programs take more than one formatter cycle: AR and AW
  take 9 cycles against 6 at 2.048 Gb/s, and a lone AR takes at most 12, 16
  and 24 cycles at a beat every 2, 4 and 8 cycles against 8, 12 and 20, or
  13, 19 and 31 against 9, 15 and 27 when a marker beat is taken on the way
  (`make test TEST=latency_all_kinds SEED=1 FORMAT=seq`, listed in
  `dv/tests/known_issues.list`). The default and dense sets meet it.

Known weaknesses:

- On an idle link two slots no longer share a flit, because an idle NULL
  gives way to a lone slot's flit at once. Slots still pack under load.
- A link-down notice is believed only after `MARKER_INTERVAL` + 4 words in a
  row, so a peer goes DOWN about one marker period later (up to 2,091 cycles
  at 0.256 Gb/s with an interval of 256). Both sides must use the same
  `MARKER_INTERVAL`.
- A receiver acts on a set of locked lanes only after it has held for
  `MARKER_INTERVAL` + 64 beats, so that payload forging training words cannot
  end a recovery or take the link DOWN. Every bring-up and recovery takes
  about one marker period longer for it, and a receiver left with fewer than
  4 lanes goes DOWN that much later. The wait also counts our own transmit
  beats, for directions at different lane rates, which no test runs.
- At the top level a lane stuck at a CONFIG word in DESKEW is repaired from
  ACTIVE, because the receiving side leaves DESKEW before 8 stuck words can
  unlock it (`config_stuck_deskew`). The drop in DESKEW itself is tested only
  in the lanes unit testbench.
- The top-level testbench's word log, lookalike count and protocol-beat check
  know a CONFIG word only by the tag byte of part 3, so `bringup_bit_errors`
  damages only part 3. The lanes unit testbench damages every part.
- A peer taken DOWN and straight back up while we are in DESKEW or CONFIG is
  not noticed, and both sides go DOWN at the training timeout. No test aims a
  lane change at the last cycles of TRAIN, drops a lane after alignment in
  DESKEW, or takes a side DOWN for too few lanes in DESKEW. Only the bound
  checkers' assertions watch these cases, and the test plan has no cover point
  for them.
- A lone stream record reaches `m_axis_tvalid` 8 cycles after the PHY, at the
  bound, because of the stream output's register slice. A stream chunk that
  shares a flit behind another slot, which the latency target does not
  cover, takes 9 (`make test TEST=latency_stream_second_slot SEED=1`).
- A side's ACK timer still runs while it stays ACTIVE after its peer has
  left, for up to one marker period, so `ACK_TIMEOUT` must be longer than
  that to keep one replay per recovery.
- The RAM wrappers copy every SRAM macro input on the falling clock edge
  (design review row 44), which took the macro pins' hold slack before
  layout from -0.274 ns to a pass in `make synth`. No layout has run with it
  yet, and the copies rely on a clock duty cycle close to 50%.
- The error counters move during a recovery on a clean channel: the side
  still ACTIVE decodes its peer's training words as flits until its next
  marker beat (for example `FEC_UNCORR` 228 on one side after four recoveries
  in `table_write_recovery`). The interface counts those beats, so the error
  counters give a line error rate only when read across ACTIVE periods.
- Stream packets of 256 bytes reach about 94% of payload capacity (the
  target applies from 1 KB).
- `ber_marker_window` is the longest gate run, about 180 s of CPU time.
  The regression's limit of a run is now 600 s of CPU time (with a
  wall-clock backstop four times as long), because under the old 600 s
  wall-clock limit that test timed out twice in `make regress` on a loaded
  machine and passed when run again alone.

`dv/tests/known_issues.list` holds the failures listed above. A test listed
there is reported as KNOWN only when it fails with its listed failure line.
