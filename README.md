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
- the microcoded formatter, whose ROM image is a parameter (`IMAGE` of
  `ura_fmt`, `FMT_IMAGE` of `ura_top`, with `FORMAT` picking a shipped set).
  Three sets ship: the default set and a bit-dense set, whose programs are
  one word each, and a sequenced set whose programs take up to five words
  with compare-branches and accumulator arithmetic. Each set has its own
  top-level build;
- the table-driven parser with a shifting payload FIFO that registers the
  presence and credit-strip selects of its head and next payloads, a framer
  with local copies of the slot position and framing fields, and eight
  extractors;
- CRC-32, FEC encoding and the composite-field FEC decoder that corrects one
  symbol per way;
- go-back-N retry with piggybacked ACKs, NAKs, ACK timeouts held outside
  ACTIVE, and a replay buffer in SRAM macros;
- training with bring-up through single bit errors, deskew of up to 3 cycles,
  CONFIG exchange, markers at fixed beat positions, lane reversal, spare
  repair, degrade to 8 and 4 lanes under traffic, recovery, and a link-down
  notice that no payload can imitate;
- idle NULL flits that give way to the next flit, so a lone record meets its
  latency bound at every lane rate;
- every bound assertion checker of `dv/sva` in both adapters of the
  top-level testbench, as well as in the unit testbenches;
- line, branch and cover-point coverage of the regression (`make coverage`),
  SymbiYosys proofs of the FIFOs, the parser table guard, the retry link and
  the credit loop (`make formal`), and 30 mutants (`make mutants`), all in CI.

This is not yet a release: timing of the current RTL and the layout are not
done. See Known issues.

## Using it

| command | what it does |
| --- | --- |
| `make test` | unit testbenches, field checks and the top-level regression on the default, dense and sequenced builds, writing coverage data |
| `make test TEST=read_single SEED=1` | one top-level test (`FORMAT=dense` or `FORMAT=seq` for the other format sets) |
| `make unit UNIT=itg` | one unit testbench |
| `make coverage` | merges the coverage data of the last `make test` and checks 90% of the RTL's lines and branches per unit and every cover point of the test plan |
| `make formal` | the SymbiYosys proofs in `dv/formal` |
| `make mutants` | the 30 mutation runs (deliberate test bugs, each in a copy of the tree) |
| `make lint` | Verilator `-Wall` and slang on the behavioural and the SRAM-macro build |
| `make elab` | Yosys elaboration: no latch, loop, undriven or multiply driven net |
| `make synth` | Yosys synthesis and pre-placement timing on IHP SG13G2 through OpenROAD-flow-scripts, of the whole design or of one unit (`make -C syn synth TOP=ura_prs`); not run in CI |
| `make pnr TOP=ura_rty` | layout of one unit or sub-module on IHP SG13G2 in `build/pnr/<module>`; `make pnr` runs the unit list in turn; not run in CI |
| `make gls`, `make gls-x` | a top-level test on the synthesized netlist (`GLS_UNIT=ura_rty` for one unit as a netlist), and the Icarus check that the netlist leaves reset with every control output known; not run in CI |
| `make model` | the Murphi protocol models (needs `rumur`; not run in CI) |

The tools used are Verilator 5.052 with `verilator_coverage`, slang, Yosys
with `read_slang`, SymbiYosys with yices and bitwuzla, Icarus Verilog for the
gate-level reset check, Python 3 with the `galois` package, and zlib for the
CRC reference. `.ci/run` installs the packages and runs lint, elab, test,
coverage, formal and mutants.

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

RESULTS_TABLE

## Known issues

KNOWN_ISSUES

Failing tests are listed with their reasons in `dv/tests/known_issues.list`
and reported as KNOWN by `make test`.
