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
- the microcoded formatter with one-word default programs for every record
  kind in both FEC modes, a three-payload packing window, and a second,
  bit-dense format set that runs the whole top-level regression in its own
  build;
- the table-driven parser with a shifting payload FIFO, framer and eight
  extractors;
- CRC-32, FEC encoding and the composite-field FEC decoder that corrects one
  symbol per way;
- go-back-N retry with piggybacked ACKs, NAKs, ACK timeouts and a replay
  buffer in SRAM macros;
- training with bring-up through single bit errors, deskew of up to 3 cycles,
  CONFIG exchange, markers at fixed beat positions, lane reversal, spare
  repair, degrade to 8 and 4 lanes under traffic, recovery, and a link-down
  notice to the peer.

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
| idle-link latency, every record kind, first and second slot of a flit | at most 6 and 8 cycles | AR, AW, R, B and message 5 cycles to the PHY and 7 from it; W 7 to the PHY; stream 13 to 14 to the PHY and 10 from it (targets missed for W and stream); the second slot of a flit was not measured | `make test TEST=latency_all_kinds SEED=1` |
| damaged flits corrected without replay at a bit error rate of 1e-5 | at least 99% | 99.82% of 1,109 (seed 1), 99.91% of 1,105 (seed 2), none lost, duplicated or reordered | `make test TEST=ber_1e5 SEED=1` |
| stream goodput, 1 KB and 4 KB packets, 16 lanes, 0.512 and 2.048 Gb/s, FEC on and off, one way and both ways | at least 95% of payload capacity | 95.8% to 97.7% over every configuration | `make test TEST=stream_goodput_16 SEED=1` |
| the same at 8 lanes | at least 95% | 95.8% to 97.7% over every configuration (lowest: both ways, 0.512 Gb/s, FEC on, 1 KB) | `make test TEST=stream_goodput_8 SEED=1` |
| the same at 4 lanes | at least 95% | 95.8% to 97.7% over every configuration | `make test TEST=stream_goodput_4 SEED=1` |
| stream goodput, 64 and 256-byte packets (reported only) | none | about 83% and 93 to 94% | `make test TEST=stream_goodput_16 SEED=1` |
| setup slack at 64 MHz, slow corner, before placement, parser alone | no negative slack | -7.61 ns as synthesized, +2.14 ns after fanout buffering (101,411 cells) | `make -C syn synth TOP=ura_prs` |
| setup slack, whole design | no negative slack | not measured on this commit (see Known issues); +1.38 ns after buffering on an earlier commit | `make synth` |
| Murphi models | no error | `rty_link` 5.3 M states, `rty_pipe` 259 k states, no error | `make model` |
| mutants | 30 one-line faults, each killed, proved equivalent or waived (at most two) | 27 rows after three left the table with their lines (M09, M19, M20): 24 killed by their unit testbenches, 2 proved equivalent with eqy (`dv/mutants/eqy.py`), 1 waived with its reason (`dv/mutants/waived.txt`) | `make mutants` |
| CI run (lint, elab, test, mutants) on an 8-core machine | about 10 minutes | not yet measured on an idle machine; a clean run beside other jobs took about 20 minutes to the end of the tests | `.ci/run` |

Placement, routing, the fast-corner hold check after placement and the
gate-level simulation (`make pnr`) have not been run.

## Known issues

Features not built yet:

- Coverage, formal proofs and `make pnr` are not set up.
- The bound assertion checkers run in the unit testbenches only, not in the
  top-level testbench.

Known weaknesses:

- Idle-link latency misses the 6-cycle budget for W (7 cycles to the PHY)
  and for stream chunks (13 to 14 cycles to the PHY and 10 from it), and the
  second slot of a flit was not measured (`latency_all_kinds`).
- After a link DOWN with every port busy, and after a reset of one adapter
  in mid-traffic, a stream sink sees a zero byte where the model expects
  data (`down_all_ports`, `reset_each_side_all_traffic`); not yet settled
  whether the design or the model is wrong.
- The whole design was not synthesized on this commit. A run before the last
  change stopped in Yosys because the stream segment FIFO (8 entries of 585
  bits) was inferred as a memory over the flow's 4,096-bit limit. The FIFO
  now keeps each entry in its own register, and a synthesis of it alone
  infers no memory, but `make synth` has not been run again, so the
  whole-design slack and the depth of the `phy_tx_ready` path are not
  measured.
- The parser misses 64 MHz before repair buffering (-7.61 ns, from the slot
  position decode); it meets it after buffering. Keeping the slot position
  and the framing fields of the table in local flops is the planned fix.
- A NULL flit with a credit block sent just before the lanes unit leaves
  ACTIVE is dropped with the lanes flit registers, while the retry unit
  counts it as sent, so the credit-block rule can be broken once after a
  recovery (`degrade_16_to_8`, seed 1, dense build).
- The dense format set reaches its short AR and AW forms through a
  compare-branch, so an AR can take 9 cycles to the PHY in the dense build.
  The 6-cycle budget is met by the default set.
- If three or more lanes in use stick at zero while fewer than three good
  lanes carry markers, the receiver takes it as the peer going DOWN.
- A payload crafted to look like link-down notice words in the first marker
  period of RECOVERY could take the link DOWN.
- Stream packets of 256 bytes reach about 94% of payload capacity (the target
  applies from 1 KB).

Failing tests are listed with their reasons in `dv/tests/known_issues.list`
and reported as KNOWN by `make test`.
