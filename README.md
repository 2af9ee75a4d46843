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

Two adapters carry AXI4 reads in both directions through a channel model
with per-lane skew and lane rates from 0.256 to 2.048 Gb/s, and a reference
model written from the specification checks every transaction and every flit
byte on the lanes. What works today:

- all seven units at their final boundaries, with the final top-level ports;
- AXI4 subordinate and manager read and write paths with bursts, IDs, 32
  transactions outstanding each way and SLVERR completion at link DOWN (writes
  are tested in the ports unit testbench only);
- the APB register file, parser table, counters, interrupt and the C header
  `sw/ura_regs.h`;
- the VC scheduler with weighted round robin, absolute credit accounting and
  receive queues in SRAM macros behind the RAM wrapper;
- the microcoded formatter with one-word default programs for every record
  kind in both FEC modes, and a second, bit-dense format set (unit level);
- the table-driven parser with a payload FIFO, framer and eight extractors;
- CRC-32, FEC encoding and the composite-field FEC decoder that corrects one
  symbol per way;
- go-back-N retry with piggybacked ACKs, NAKs, ACK timeouts and a replay
  buffer in SRAM macros;
- training, deskew of up to 3 cycles, CONFIG exchange, markers at fixed beat
  positions and striping at 16 lanes; lane health, recovery, spare repair and
  degrade to 8 and 4 lanes, tested in the lanes unit testbench only;
- AXI4-Stream input and output front ends (compaction, chunking, repacking),
  tested in their own testbench and not yet connected to the top level.

The message front end is connected to the top-level ports but not yet tested.
The block is not yet complete: see Known issues.

## Using it

| command | what it does |
| --- | --- |
| `make test` | unit testbenches, field checks and the top-level regression |
| `make test TEST=read_single SEED=1` | one top-level test |
| `make unit UNIT=itg` | one unit testbench |
| `make lint` | Verilator `-Wall` and slang on the behavioural and the SRAM-macro build |
| `make elab` | Yosys elaboration: no latch, loop, undriven or multiply driven net |
| `make synth` | Yosys synthesis and pre-placement timing on IHP SG13G2 through OpenROAD-flow-scripts (not run in CI, about 20 minutes) |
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
| damaged flits corrected without replay at a bit error rate of 1e-5 | at least 99% | 100.00% of 1,106 (seed 1), 99.91% of 1,107 (seed 2), none lost, duplicated or reordered | `make test TEST=ber_1e5 SEED=1` |
| stream goodput, 1 KB packets | at least 95% | not measured at the top level (stream ports not connected) | none yet |
| setup slack at 64 MHz, slow corner, before placement | no negative slack | +1.38 ns after fanout buffering (-36 ns as synthesized, from unbuffered fanout in the parser) | `make synth` |
| cells, whole design | none given | 468,771 cells, 8.31 mm2 including 33 SRAM macros | `make synth` |
| Murphi models | no error | `rty_link` 5.3 M states, `rty_pipe` 259 k states, no error | `make model` |
| mutants | 30 one-line faults, each killed, proved equivalent or waived (at most two) | 27 killed by their unit testbenches, 2 proved equivalent with eqy (`dv/mutants/eqy.py`), 1 waived with its reason (`dv/mutants/waived.txt`) | `make mutants` |

The synthesis figures come from a commit before the last formatter, parser
and lanes changes. Placement, routing, the fast-corner hold check after
placement and the gate-level simulation (`make pnr`) have not been run.

## Known issues

Features not built yet:

- The AXI4-Stream front ends are built and tested in their own testbench but
  not connected to the top-level ports (`s_axis_tready` and `m_axis_tvalid`
  are held low), so no stream goodput has been measured.
- No top-level test carries AXI writes, messages or stream traffic yet.
- No top-level test fails a lane, repairs onto a spare or degrades the width;
  these are tested in the lanes unit testbench only.
- The dense format set runs in the formatter unit testbench only.
- Messages and stream data dropped at link DOWN are not counted in a register.
- `LANE_CORR` counts logical lanes at 16 lanes, not physical lanes after
  repair or reversal.
- Coverage, formal proofs and `make pnr` are not set up.

Known weaknesses:

- With a credit block due every 16 flits (the reset value of
  `CREDIT_INTERVAL`), back-to-back full stream chunks wait one cycle when a
  block is reserved, and that flit carries only the block. The formatter
  unit testbench measures 0.943 to 0.945 records per cycle in that case, which
  would put stream goodput below 95%.
- Stream packets of 256 bytes reach about 94% of slot capacity (the target
  applies from 1 KB).
- A bit error in the first marker after CONFIG takes the link DOWN, and
  firmware must bring it up again.
- When a receiver drops below 4 good lanes, its peer reaches DOWN only through
  its training timeout.
- The path from `phy_tx_ready` through lanes, retry and the formatter's packing
  window is combinational and is the worst path after buffering, so the PHY
  must drive `phy_tx_ready` from a register.

Failing tests: none (`dv/tests/known_issues.list` is empty).
