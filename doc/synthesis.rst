Synthesis and timing
====================

We synthesize the whole of ``ura_top`` with the stock OpenROAD flow on IHP
SG13G2 and time the netlist with OpenSTA before placement. The run stops after
synthesis, so the numbers below carry no wire delay, no clock tree and no
placement-driven sizing. They show which paths are deep and which nets are
wide, not whether the block closes timing after layout.

Running it
----------

From the repository root::

   make -C syn synth
   make -C syn synth RTL_REV=HEAD
   make -C syn synth TOP=ura_prs

The first copies the working tree's ``rtl/`` into a scratch folder and
synthesizes that copy, so edits made during the run cannot mix two versions of
a file into one netlist. The second takes the RTL of a commit instead, which is
what we use when the working tree is in the middle of an edit. The run on
``a31b656`` took 31 minutes, and one on ``57fb064`` took 89 on a machine at a
load of 5 to 15, of which the Yosys step took 74 on one core (ABC 47 of them)
with at most 3.2 GB. The third
synthesizes one unit on its own, read from ``rtl/common/common.f`` and the
unit's own file list, with the same configuration and constraints. Every port
of the unit then gets the 30% input or output delay, which is stricter than the
unit sees inside ``ura_top`` wherever a port is driven by a flop.

.. list-table::
   :header-rows: 1
   :widths: 20 30 50

   * - variable
     - default
     - meaning
   * - ``TOP``
     - ``ura_top``
     - module to synthesize, ``ura_top`` or one unit (``ura_prs``)
   * - ``SYN_BUILD``
     - ``build/syn/$(TOP)``
     - flow work folder (results, logs, reports)
   * - ``SNAPSHOT``
     - ``/tmp/ura_syn_snapshot_$(TOP)``
     - scratch copy of ``rtl/``
   * - ``RTL_REV``
     - empty
     - commit to synthesize instead of the working tree
   * - ``FLOW_HOME``, ``PDK_ROOT``
     - ``/opt/orfs/flow``, ``/opt/pdk``
     - OpenROAD-flow-scripts and the PDK
   * - ``NUM_CORES``
     - ``nproc``
     - threads given to the flow

Reports are written to ``build/syn/ura_top/reports/ihp-sg13g2/ura_top/base``, and
likewise for a unit.
``sta_summary.txt`` holds the tables of this page. ``synth_stat.txt`` is the
Yosys cell count per unit, the ``*_setup_slow.rpt`` and ``*_hold_fast.rpt``
files hold the full path reports, and ``sta_*_paths.txt`` lists every pin of
the ten worst paths.

Flow settings
-------------

There is one ``syn/config.mk`` and one ``syn/constraint.sdc`` for the whole
design. The top module is ``ura_top`` and the file list is ``rtl/ura_top.f``,
read with ``URA_SRAM_MACROS`` defined so that the RAM wrappers instantiate
``RM_IHPSG13_1P_64x64_c2_bm_bist`` and ``RM_IHPSG13_2P_64x32_c2``. Their LEF,
GDS and Liberty views come from the PDK's ``sg13g2_sram`` library.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - setting
     - value
     - reason
   * - ``SYNTH_HDL_FRONTEND``
     - ``slang``
     - reads the packages and packed structs of the RTL as written
   * - ``SYNTH_ARGS``
     - ``-noabc -noshare``
     - the generic pass otherwise maps adders to ripple chains before the
       speed script sees them. The SAT-based sharing pass is off because it
       ran for 55 minutes (19 minutes of CPU time) on the whole design at
       commit ``05ad41e`` without finishing
   * - ``SYNTH_KEEP_MODULES``
     - the seven unit modules
     - cells and slack can be reported per unit, at the cost of optimization
       across unit ports
   * - ``SYNTH_CANONICALIZE_TCL``
     - ``syn/canonicalize.tcl``
     - slang names each unit module after its instance (``ura_vc$ura_top.u_vc``),
       so the script renames them to be kept by name. It also handles the
       microcode ROM (below)
   * - ``CORNERS``
     - ``slow fast``
     - setup at 1.08 V and 125 C, hold at 1.32 V
   * - ``HOLD_SLACK_MARGIN``
     - 0.2
     - margin for the hold repair of the later layout steps
   * - ``TMPDIR``
     - ``/tmp``
     - Yosys abc hangs when the temporary path is long

The flow refuses any inferred memory over 4,096 bits, and we keep that limit.
The formatter microcode ROM (``FMT_ROM`` in ``ura_fmt_rom_pkg``, 256 words of
107 bits at the measured commit) is a constant table that the architecture
wants as logic, but Yosys would infer it as a 27,392-bit ROM and the run would
stop. ``syn/canonicalize.tcl`` therefore expands the indexed selects of
``ura_fmt`` into multiplexers (``bmuxmap``) before synthesis, so the ROM is
never formed and its constants fold into logic. Every other array is still
checked. The largest one left is the parser payload FIFO (8 words of 465 bits,
3,720 bits).

Constraints
-----------

One clock ``clk`` is defined on port ``clk`` at 15.625 ns (64 MHz). Every other
input has an input delay and every output an output delay of at most 30% of
the period (4.688 ns) and at least 0 ns. This is the specification's
assumption that the logic outside the block uses at most 30% of the cycle on
each side. Ports have no driving cell and no load, so their transitions are
ideal.

``rst_n`` keeps these input delays and its recovery and removal checks. It is
asserted asynchronously, but we assume it is released in step with ``clk``
outside the block. No path is declared false.

Timing method
-------------

``syn/sta.tcl`` reads the synthesized database with the slow and fast Liberty
files and the SDC, with an ideal clock and no parasitics. It times the netlist
twice:

* as synthesized, where register outputs with a large fanout are unbuffered;
* after ``repair_design -pre_placement`` with a fanout limit of 16, which
  buffers those nets as the first repair of a layout run would. It does not
  size cells for timing.

The second pass is the estimate the units should be measured against. The
first shows the nets that need buffering or duplicated registers. Setup is
checked at the slow corner and hold at the fast corner. The slack of a unit is
the worst slack of the data endpoints it captures, and ``io`` stands for output
ports. Recovery checks at the ``RESET_B`` pins are listed on their own.

Results
-------

Measured by ``make synth`` on ``e1a5eed``, the RTL of this release before the
register file and stream output changes of rows 39 to 42 of the design
review. The run took 86 minutes on 8 cores (71 in Yosys) and at most 3.1 GB.
Cell counts and areas are from Yosys with the typical library, and the area
includes the SRAM macros.

.. list-table::
   :header-rows: 1
   :widths: 14 12 14 12 10 19 19

   * - unit
     - cells
     - area (um2)
     - registers
     - macros
     - WNS as synthesized (ns)
     - WNS buffered (ns)
   * - ``ura_ports``
     - 296,522
     - 3,750,000
     - 22,157
     - 0
     - -60.292
     - -0.319
   * - ``ura_vc``
     - 86,086
     - 2,560,000
     - 9,325
     - 25
     - -47.028
     - 9.705
   * - ``ura_fmt``
     - 62,342
     - 701,000
     - 2,629
     - 0
     - -99.257
     - 6.036
   * - ``ura_prs``
     - 117,728
     - 1,660,000
     - 5,178
     - 0
     - -46.680
     - 4.820
   * - ``ura_itg``
     - 53,616
     - 644,000
     - 1,126
     - 0
     - -39.170
     - 5.642
   * - ``ura_rty``
     - 7,159
     - 523,000
     - 1,096
     - 8
     - -44.246
     - 8.479
   * - ``ura_lan``
     - 115,909
     - 1,610,000
     - 10,141
     - 0
     - -55.015
     - 4.931
   * - output ports
     -
     -
     -
     -
     - -42.509
     - 4.772
   * - ``ura_top``
     - 739,362
     - 11,500,000
     - 51,652
     - 33
     - -99.257
     - -0.319

As synthesized, the worst paths start at registers with thousands of loads
(the lanes link state into the formatter and the ports, a lanes deskew
count), which is a missing buffer tree. After buffering, one group of paths
fails, by 0.319 ns on 31 endpoints: the read data of the stream receive
queue's SRAM (``u_vc/g_rx[5]``), valid 5.1 ns into the cycle at the slow
corner, runs 5 cells through the queue's output select and then about 85
cells (21 logic levels) through the stream output's unpacking and beat logic
into ``m_axis_tuser`` and its neighbours. Neither unit sees this path alone,
because each gets a 30% budget at the port between them. The stream output
now registers every record in a slice first (design review row 42), which
ends the SRAM path at the slice and starts the beat logic at a flop.

``make synth`` on ``51d9349``, which has that slice and the register file
changes but not the lanes lock hold (one more AND term in the lock flop's
input), gave 739,970 cells and no failing path after buffering. The worst
path is now from ``s_axis_tkeep`` into the stream input's FIFOs, +0.684 ns
over 22 logic levels, then ``m_axis_tready`` into the stream output,
+2.286 ns. As buffered, ``ura_ports`` is at +0.684 ns, ``ura_vc`` +9.705,
``ura_fmt`` +5.705, ``ura_prs`` +4.820, ``ura_itg`` +5.642, ``ura_rty``
+8.479, ``ura_lan`` +4.931 and the output ports +4.805. Hold is as before,
-0.274 ns at the retry unit's SRAM data pins. The run took 86 minutes.

The worst data hold slack at the fast corner is -0.274 ns, at the ``A_DIN``
pins of the retry unit's SRAM macros, before and after buffering. Those pins
are driven by flops, so the hold buffers the layout adds sit on
flop-to-macro nets with plenty of setup slack. The ``rst_n`` removal slack is
+0.184 ns after buffering. The deepest input-to-output paths after buffering
are from ``apb_pstrb`` and ``apb_pwdata`` to ``apb_pslverr`` (+5.03 ns and
+5.08 ns) and from ``apb_paddr`` (+4.77 ns). The deepest input-to-register
paths are from ``s_axis_tkeep`` into the stream segment FIFO (+0.907 ns, 25
levels) and from ``m_axis_tready`` into the stream output (+2.349 ns).

Units on their own
------------------

Each unit was synthesized alone by ``make -C syn synth TOP=<unit>`` on the
commits named in the table, one unit after another on a machine that was also
running simulation builds. The RTL of ``ura_rty`` and ``ura_vc`` is that of the
request registers in front of their SRAM macros (see the retry and scheduler
notes), and every other unit is unchanged since. Every port of a unit alone
gets the 30% input or output delay. Hold is the worst data or macro pin at the
fast corner before any hold repair, from ``syn/sta.tcl``, which reports the
``rst_n`` removal checks apart.

.. list-table::
   :header-rows: 1
   :widths: 12 10 12 10 8 14 14 12 8

   * - unit
     - cells
     - area (um2)
     - registers
     - macros
     - WNS as synthesized (ns)
     - WNS buffered (ns)
     - hold (ns)
     - commit
   * - ``ura_ports``
     - 296,543
     - 3,720,000
     - 22,157
     - 0
     - -49.164
     - 1.134
     - 0.021
     - ``efe21af``
   * - ``ura_vc``
     - 86,252
     - 2,550,000
     - 9,325
     - 25
     - 2.559
     - 2.754
     - -0.241
     - ``f8c7d97``
   * - ``ura_fmt``
     - 63,026
     - 721,000
     - 2,629
     - 0
     - -58.978
     - 3.613
     - 0.012
     - ``5a4dd49``
   * - ``ura_prs``
     - 116,014
     - 1,610,000
     - 5,178
     - 0
     - 4.244
     - 4.735
     - 0.021
     - ``5a4dd49``
   * - ``ura_itg``
     - 53,319
     - 659,000
     - 1,126
     - 0
     - 0.884
     - 1.701
     - 0.028
     - ``5a4dd49``
   * - ``ura_rty``
     - 7,383
     - 524,000
     - 1,096
     - 8
     - 3.761
     - 3.695
     - -0.274
     - ``fe86e77``
   * - ``ura_lan``
     - 116,308
     - 1,610,000
     - 10,130
     - 0
     - -21.753
     - 5.796
     - 0.021
     - ``5a4dd49``

No path fails after buffering, so no RTL change was needed for timing. Three
units fail as synthesized, each from registers with a large fanout that
synthesis leaves unbuffered: ``hold_valid_q`` of the formatter's sequencer
(-58.978 ns into ``exec_rec_q``), ``u_tx.tx_hold_valid_t4`` of the lanes
transmit side (-21.753 ns into its check and output registers) and the read
pointer of the stream input's segment FIFO in the ports (-49.164 ns into the
chunker). Buffering takes them to 3.613, 5.796 and 1.134 ns. The ports are
now the tightest unit. Their worst paths run from ``s_axis_tkeep`` (with the
30% input delay) through the compaction network into the stream input's
record and segment FIFOs, 81 cells and 28 levels deep, and from
``vc_prt_strm_rec_r6`` into the stream output's fill count (1.138 ns). The
``LANE_CORR`` population counts, which failed at -12.678 ns as chained adds,
are no longer among the ten worst paths. The parser now meets timing as synthesized. Its
worst path runs from ``csr_prs_table`` (with the 30% input delay) through a
field descriptor into ``prs_vc_rec_r6``, 49 cells and 22 levels deep, and the
framing loop from ``slot_frame_hot_r5`` has 5.27 ns of slack buffered. In the
integrity unit the deepest path is the syndrome and composite-field log from
``lan_itg_flit_r2`` into ``u_rx.syndrome_r3``, 70 cells and 31 levels deep with
1.70 ns of slack buffered. Inside ``ura_top`` that input comes from a flop of
the lanes unit, not through the 4.69 ns input delay, so it has about that
much more.

The two negative hold figures are at SRAM macro pins, from runs before the
RAM wrappers launched every macro input from a falling-edge copy (design
review row 44), which gives each pin half a cycle of hold. In those runs both
units drove every macro address, data and enable pin from a rising-edge flop,
with about 14 ns of setup slack. In ``ura_rty`` ``A_WEN`` and ``A_REN`` pass one gate of the RAM
wrapper whose inputs are flops, and the 38 data pins of the padding and the
unused ACK field are tied off. The request and skid registers hold 965 of its
1,096 flops. ``lan_all_active`` now reaches only ``rty_fmt_take_t3`` and
``rty_lan_valid_t3``.

The five largest sub-modules of each unit, by their own cells, come from
``make -C syn submodules TOP=<unit>``, a Yosys synthesis to generic gates with
the hierarchy kept. Those counts are gates, not library cells, so they rank
the sub-modules but do not add up to the table above.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - unit
     - largest sub-modules (generic gates)
   * - ``ura_ports``
     - not measured, the generic synthesis of the ports had not finished after 90 minutes on the shared machine
   * - ``ura_vc``
     - each flop receive queue FIFO of AR and AW (``g_rx[0]``, ``g_rx[1]``) 4,091, the SRAM queue of the stream channel (``g_rx[5]``) 3,990, the message queue FIFO (``g_rx[6]``) 2,626, the stream ingress FIFO (``g_tx[5]``) 1,433
   * - ``ura_fmt``
     - ``u_pack`` 21,758, ``u_slot`` 15,518 (the only two)
   * - ``ura_prs``
     - ``u_fifo`` 23,839, ``u_window`` 4,103, each ``g_field[i].u_field.u_shift`` 1,128
   * - ``ura_itg``
     - ``u_rx`` 12,639, ``u_enc`` 11,394, each of the six ``u_rx.g_syndrome[i]`` logs 253
   * - ``ura_rty``
     - only the RAM wrapper ``u_replay_ram`` (10 gates) around the eight macros
   * - ``ura_lan``
     - ``u_rx`` 23,901, ``u_tx`` 16,619, ``u_rx.u_health`` 5,129, each of the 18 ``u_rx.g_lane[i].u_rx_lane`` about 1,290

Earlier runs
------------

Four earlier whole-design runs on later RTL than ``c60ca77`` wrote no
netlist. A run on ``05ad41e`` stopped after 55 minutes in the Yosys sharing
pass, which is now turned off (``-noshare``). Two later runs were stopped
before they wrote a netlist, one inside ABC and one killed for memory, and a
run on ``efe21af`` on a machine shared with simulation and layout runs was
still in technology mapping after an hour. The run above is the first on the
released RTL.

Layout
------

The whole design is far past the size that the flow routes as one block in
the time we have, so we lay it out unit by unit. Each run places and routes one
module on its own, with its own SRAM macros where it has them, from the same
configuration and constraints as synthesis. A unit of up to about 80,000 cells
is laid out whole. A larger unit (``ura_prs``, ``ura_lan``, ``ura_ports``) is
laid out as its largest sub-modules, each under that size (see `Modules laid
out`_). From the repository root::

   make pnr TOP=ura_rty
   make pnr
   make pnr TOP=ura_rty PNR_STEP=place

The first lays out one module in ``build/pnr/ura_rty``. Any module of the file
lists can be named, and the file list that holds it is read behind
``rtl/common/common.f``. A sub-module laid out alone keeps its default
parameters, which may differ from those it gets inside its unit. The second
lays out every module of ``PNR_MODULES`` in ``syn/Makefile`` in turn, smallest
first, with the ports sub-modules last because they have no cell count. The
third stops after placement, which takes about 6 minutes on ``ura_rty`` and is
what we use to check pins and cell density before a full run. ``make -C syn pnr-resume TOP=ura_rty`` continues a run from its last
finished step. Each run ends with ``syn/pnr_report.py``, which reads the
flow's reports and prints the cells, macros, area, utilization, router DRC and
antenna counts and unrouted nets of the module, and at each corner the worst
setup and hold slack of the data paths and the worst recovery and removal
slack of the ``rst_n`` checks, each with its endpoint. It fails when a report
or a figure is missing or cannot be read, or when a module misses its targets
(a negative slack of any of the four checks, a DRC or antenna violation or an
unrouted net).

The slack comes from ``syn/pnr_corners.tcl`` after the final extraction. It
asks OpenSTA for the worst path of every path group at each corner, sorted by
slack, and splits them by endpoint as ``syn/sta.tcl`` does, from the same
``syn/worst_paths.tcl``: a ``RESET_B`` pin is a recovery (setup) or removal
(hold) check, anything else is a data path. Note that without
``-sort_by_slack`` the paths come in path group order with the asynchronous
group first, so the first path is a ``RESET_B`` check whatever the data slack.

Every port of a unit gets the 30% input or output delay of the SDC, which is
stricter than the unit sees inside ``ura_top`` wherever a port is driven by a
flop, and a path that runs from an input port straight to an output port has
only 40% of the cycle.

Layout settings
~~~~~~~~~~~~~~~

``syn/pnr.mk`` reads ``syn/config.mk`` and adds the layout settings, so there
is one configuration for every run.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - setting
     - value
     - reason
   * - ``CORE_UTILIZATION``
     - 35
     - counts the macros as well, so a unit with SRAMs gets a larger core
   * - ``PLACE_DENSITY``
     - 0.60
     - leaves room for hold buffers and keeps the router out of congestion
   * - ``MACRO_PLACEMENT_TCL``
     - ``syn/macro_place.tcl``
     - the macro placer found no tiling for the 785 um wide SRAMs
   * - ``PDN_TCL``
     - ``syn/pdn.tcl``
     - platform grid plus the SRAM straps (below)
   * - ``IO_PLACER_H``, ``IO_PLACER_V``
     - Metal3 and Metal5, Metal2 and Metal4
     - two pin layers on every edge (below)
   * - ``PRE_IO_PLACEMENT_TCL``
     - ``syn/io_place.tcl``
     - IO pins away from the SRAM columns and spread along the free edges,
       and a keep-out band along the pin edges (below)
   * - ``POST_PDN_TCL``
     - ``syn/pdn_check.tcl``
     - ``check_power_grid`` on ``VDD`` and ``VSS``, which the flow leaves out
   * - ``PRE_CTS_TCL``, ``PRE_GLOBAL_ROUTE_TCL``
     - ``syn/repair.tcl``
     - raises the cap on repair buffers to 60% of the instances (below)
   * - ``HOLD_SLACK_MARGIN``
     - 0.2
     - hold is repaired to 0.2 ns so that it survives extraction
   * - ``SETUP_SLACK_MARGIN``, ``TNS_END_PERCENT``
     - 0, 100
     - setup repair goes on to the last failing endpoint
   * - ``USE_FILL``
     - 0
     - metal density fill changes no timing and is left out
   * - ``POST_FINAL_REPORT_TCL``
     - ``syn/pnr_corners.tcl``
     - worst setup, hold, recovery and removal slack at each corner after
       extraction, and the count of unrouted nets

Every SRAM has all its signal pins on its lower edge, and nothing routes across
a macro below Metal5. ``syn/macro_place.tcl`` therefore stacks the macros in
columns from the lower left corner of the core, all in the same orientation,
and shares the spare height of a column out between the channels under the
macros, with at least 40 um per channel (68 um on ``ura_rty``). Because a pin
on the edges beside the macro field could reach the logic only through those
channels, ``syn/io_place.tcl`` keeps the IO pins off the left edge and off the
top and bottom edges up to 40 um past the macros. Without it, 1,466 of the
2,212 pins of ``ura_rty`` (before its request register) were placed beside the
macros. A unit without macros
uses all four edges.

``ura_rty`` has 2,211 ports and ``ura_itg`` 2,076, and the pin placer puts each
pin as close to its logic as the slots allow. With one layer per edge at
single-track spacing, the fifth ``ura_rty`` run got 1,505 pins on every Metal3
track of the right edge from y = 225 um to 951 um, and the detailed router
could not clear the shorts between them (see `Layout results`_). The pins now go on two layers per
edge, Metal3 and Metal5 on the left and right edges and Metal2 and Metal4 on
the top and bottom. ``syn/io_place.tcl`` sets the spacing on each layer to the
widest of 2, 3 or 4 tracks that still leaves about a quarter of the slots free,
so the pins spread along the free edges with at least one free track between
two pins of a layer. If the placer finds no room at that spacing it is retried
one track narrower. The script also puts a placement blockage 20 um wide along
every pin edge inside the core, so the pin wires can fan out and change layer
before they meet the first cells.

The SRAM macros bring ``VDD!``, ``VDDARRAY!`` and ``VSS!`` up as vertical
Metal4 bars. ``VDD!`` covers the lower 60% of the macro and ``VDDARRAY!`` the
upper part, and both join ``VDD``. The core grid is the platform's (Metal1
rails, TopMetal1 and TopMetal2 straps and ring). Over each macro ``syn/pdn.tcl``
adds Metal5 straps, 2 um wide at a 10 um pitch, so that every bar of either
supply is crossed by several straps of its net. The straps connect down to
Metal4 and up to the TopMetal1 straps of the core grid. On ``ura_rty`` the check
reports every shape of ``VDD`` and ``VSS`` connected, with about 3,300 Metal4 to
Metal5 vias on ``VDD`` and 3,800 on ``VSS`` over the eight macros.

The SRAM data and address pins need about 0.4 ns of hold at the fast corner,
and a unit drives most of them from input ports whose minimum delay is zero.
On ``ura_rty`` that was 1,226 failing hold endpoints after the clock tree, down
to -1.09 ns, and the repair stopped at the default cap of 20% of the instance
count with -0.73 ns left. ``syn/repair.tcl`` raises the cap to 60%. No timing
exception was added.

Modules laid out
~~~~~~~~~~~~~~~~

The cell counts of the units are those of `Units on their own`_. A sub-module
has no library-cell count of its own yet, so we estimate it from its generic
gates in ``make -C syn submodules TOP=<unit>`` (including its own
sub-modules) times the unit's ratio of library cells to generic gates, which
is 2.06 for ``ura_prs`` and 1.65 for ``ura_lan``.

.. list-table::
   :header-rows: 1
   :widths: 12 12 38 38

   * - unit
     - cells
     - laid out
     - not laid out
   * - ``ura_rty``
     - 7,383
     - whole, with its 8 macros
     -
   * - ``ura_itg``
     - 53,319
     - whole
     -
   * - ``ura_fmt``
     - 63,026
     - whole
     -
   * - ``ura_vc``
     - 86,252
     - whole, with its 25 macros
     -
   * - ``ura_prs``
     - 116,014
     - ``ura_prs_fifo`` (about 49,000 cells)
     - the unit's own logic (about 29,000), the window shift
       ``ura_prs_window`` (about 8,500), the eight ``ura_prs_field``
       extractors (about 3,400 each) and the length field shift
   * - ``ura_lan``
     - 116,308
     - ``ura_lan_tx`` (about 29,000), ``ura_lan_health`` (about 8,500) and
       ``ura_lan_rx_lane`` (about 2,100, one of 18)
     - the own logic of ``ura_lan_rx`` (about 39,000), its ``ura_lan_map``
       and ``ura_lan_ctrl``
   * - ``ura_ports``
     - 296,543
     - ``ura_prt_strm_out``, ``ura_prt_mgr_read``, ``ura_prt_sub_read``,
       ``ura_prt_sub_write``, ``ura_prt_mgr_write``, ``ura_prt_regs`` and
       ``ura_prt_strm_in``, cell counts not measured
     - the unit's own logic and ``ura_prt_msg`` (two 64-bit register slices)

We take ``ura_vc`` whole although it is 8% over 80,000 cells. Its sub-modules
are queues of at most 4,200 generic gates each, whose default parameters (8
bits wide) match none of their instances, and the unit's own logic (4,260
generic gates) is larger than any of them. ``ura_lan_rx`` is about 87,000
cells by the estimate above, over the limit, so its health monitor and one
receive lane stand in for it. The window shift and the field extractors of the parser are
purely combinational and have no clock port. Laid out alone, every path in
them would run from port to port within 40% of the cycle, which they never see
between the parser's flops, so they are not in the list.

The generic synthesis of the ports never finished, so their sub-modules were
chosen from an elaboration of ``ura_ports`` with Yosys, run by hand
(``read_slang`` with the hierarchy kept, ``proc``, ``stat -width``), which takes
20 seconds. The unit has no logic of its own outside its eight sub-modules.
Summing the flop bits and the widths of the other word-level cells gives the
table below. These are not gates, and a rotator or a wide multiplexer becomes
many more gates than its width, but every sub-module except the message front
end is of the same order, about 30,000 to 46,000 bits against 279,000 for the
unit. Scaled to the unit's 296,543 cells, each would be about 32,500 to
49,000 cells. Each one must still be counted by ``make -C syn netlist TOP=<module>``
before its layout, and one over 80,000 cells must be split further. None was
counted, because the layout runs held the cores during the time we had.

.. list-table::
   :header-rows: 1
   :widths: 30 20 20 30

   * - sub-module
     - flop bits
     - other cell bits
     - instance
   * - ``ura_prt_strm_in``
     - 5,734
     - 40,124
     - ``u_strm_in``
   * - ``ura_prt_regs``
     - 6,967
     - 35,385
     - ``u_regs``
   * - ``ura_prt_mgr_write``
     - 1,867
     - 38,628
     - ``u_mgr_write``
   * - ``ura_prt_sub_write``
     - 1,617
     - 38,663
     - ``u_sub_write``
   * - ``ura_prt_sub_read``
     - 1,522
     - 38,005
     - ``u_sub_read``
   * - ``ura_prt_mgr_read``
     - 1,519
     - 37,854
     - ``u_mgr_read``
   * - ``ura_prt_strm_out``
     - 1,286
     - 29,331
     - ``u_strm_out``
   * - ``ura_prt_msg``
     - 262
     - 440
     - ``u_msg``

Layout results
~~~~~~~~~~~~~~

``ura_rty`` was run four times, all from the same RTL commit. The first run
stopped in macro placement, where the macro placer found no tiling. The second
stacked the macros with 40 um channels. Its clock tree step stopped at the
repair buffer cap, and after ``syn/repair.tcl`` was added it was resumed, but
the global router had not converged after about 30 minutes of congestion
iterations and the run was stopped. The third spread the channels and was
stopped in global placement when we found most of the pins beside the macro
field. The fourth keeps the pins away from the macros, and its global route
had no overflow on any layer (Metal3 at 32% usage, the highest).

.. list-table::
   :header-rows: 1
   :widths: 30 18 52

   * - ``make pnr TOP=ura_rty``, fourth run
     - step
     - figure
   * - cells
     - synthesis
     - 4,384 standard cells and 8 SRAM macros, 448,000 um2 with the macros
   * - core
     - floorplan
     - 1,129 um square, 2,210 pins, 36% utilization with the macros
   * - power grid
     - floorplan
     - every ``VDD`` and ``VSS`` shape connected
   * - cells after repair
     - clock tree
     - 8,969, with 1,846 hold buffers, 39% utilization
   * - worst setup slack
     - clock tree
     - 0.098 ns (``lan_all_active`` to ``rty_itg_flit_t3``, input to output)
   * - worst hold slack
     - clock tree
     - 0.202 ns
   * - design rule checks
     - clock tree
     - 8 nets over their maximum capacitance, 1 over the fanout limit
   * - worst setup slack
     - global route, after repair
     - 0.017 ns, 43 endpoints repaired
   * - worst hold slack
     - global route, during repair
     - -0.137 ns after 250 repair passes, from -0.42 ns on 490 endpoints
       (SRAM data pins again)

The tightest setup paths of ``ura_rty`` ran from an input port through the
unit to an output port, such as ``lan_all_active`` to ``rty_itg_flit_t3``,
which leaves 6.25 ns for the logic and wires of the unit between the two 30%
budgets. After the clock tree that path held four hold delay cells (2.6 ns),
put there for the hold checks of the SRAM inputs that shared its nets, and
only 7 logic levels. The runs above are of the RTL before the replay buffer
request register. Since then no input port reaches a macro pin and
``lan_all_active`` no longer reaches ``rty_itg_flit_t3``.

The fifth run, by ``make pnr TOP=ura_rty``, is the first on the request-register
RTL, 7,383 cells and the eight macros. After the clock tree the worst setup
slack was +0.31 ns at the slow corner with no failing endpoint, and the hold
repair found 1,622 endpoints to fix and added 2,411 hold buffers, most of them
on the flop-to-macro nets. The global route had no overflow on any layer
(13.9% of the routing resources used), but the repair after global routing
stopped on a router error (GRT-0183, heap underflow during 3D maze routing on
one net). The run was resumed from the clock tree with
``SKIP_INCREMENTAL_REPAIR=1``, which leaves out that repair. In detailed
routing the violations fell from 17,328 after the first iteration to 1,345
after the twelfth, at about 3 minutes an iteration, and that routing was
stopped in the thirteenth.

The report of the eleventh iteration lists 1,607 violations, 1,296 shorts and
311 spacing violations on Metal2 to Metal5. Of these, 1,570 lie at
x = 1,225 um or more, in the last 16 um of the core and the 18 um between the core and the
right die edge, mostly between y = 350 um and 850 um. Their nets are port nets
such as ``rty_prs_payload_r4`` and ``itg_rty_flit_r4``. That edge held 1,505
pins on every Metal3 track from y = 225 um to 951 um, while the placed cells
kept away from it (108 of 10,859 within 41 um of the core edge, most of the
logic between x = 800 um and 1,100 um). The router therefore had no free track
beside a pin to leave it. The new pin placement above is the fix.

``make pnr TOP=ura_rty PNR_STEP=place`` with the new pin placement put the
pins 3 tracks apart on each layer (3,064 slots for 2,211 pins). The 1,530 pins
of the right edge now cover y = 2 um to 1,152 um, 1.44 um apart on each of the
two layers. No cell was placed in the keep-out band. The wire length after
detailed placement grew by 12% (1.18 m against 1.05 m), and the worst setup
slack estimate after detailed placement is 1.53 ns (1.62 ns in the fifth run).

The flow's ``place`` target on ``syn/pnr.mk`` with ``TOP=ura_itg``, which has no
macros, placed its 2,076 pins 4 tracks apart on all four edges (6,272 slots),
again with no cell in the band. Its worst setup slack estimate after
detailed placement is -0.47 ns on 16 endpoints, all on the encoder path from
``rty_itg_flit_t3`` to ``itg_lan_flit_t3``, which is combinational and so has
6.25 ns between the two 30% budgets. That path has 10 logic levels (9 XNOR
gates and a multiplexer), and its first gates are of the smallest size, with
slews of up to 1.6 ns. A ``repair_timing -setup`` on that placement, run by
hand in OpenROAD with placement parasitics (the clock tree step of a full run
does the same repair), took it to +0.005 ns with 16 buffers and one resized
cell. The margin is thin, so this is the path to watch in the ``ura_itg``
run.

The detailed routing of the fifth run was started again from its global route
at 07:27 UTC with the old pins, in a separate clone. It repeated the earlier
pass exactly, 17,328 violations after the first iteration and 1,345 after the
twelfth, and went on down to 850 after the sixteenth, at about 3 minutes an
iteration once the machine was less loaded. Of those 850, 824 still lay at
x = 1,225 um or more, beside the pins. It was stopped there, which ends the
first attempt on the request-register RTL.

The second attempt, ``make pnr TOP=ura_rty`` on the final RTL with the new
pin placement, started at 09:32 UTC. Its core is 1,222 um square at 36%
utilization with the macros. After the clock tree the hold repair added 971
buffers and ended at +0.200 ns with no setup violation. The global route had
no overflow on any layer (Metal3 at 33% usage, 15% in all, 1.63 m of wire).
The repair after global routing then found 25 setup endpoints, which it
fixed, and 624 hold endpoints, down to -0.806 ns, all at the ``A_DIN`` pins of
the replay buffer macros. Why hold got that much worse with the global route
parasitics was not analysed. After 200 passes, each with an incremental route
and placement, the worst hold slack was -0.288 ns (a total of -46.4 ns), about
an hour into the step, when these notes were written. The run had not reached detailed routing, so there
is no DRC count, unrouted net count or slack after extraction. This is the
second attempt allowed for the module, so its miss is listed with these
figures. The RAM wrappers now launch every macro input from a falling-edge
copy, which gives each pin half a cycle of hold and of setup (design review
row 44). No layout of ``ura_rty`` or ``ura_vc`` has run with it yet.

``ura_lan_tx`` was laid out from the RTL of ``e2a42ee``. ``ura_lan_health``
was laid out by ``make pnr TOP=ura_lan_health`` on ``7858bb2``, where its RTL
is still that of ``e2a42ee``, with 3 cores in 24 minutes. ``ura_lan_rx_lane``
was laid out by ``make pnr TOP=ura_lan_rx_lane`` on ``57fb064``, which has the
lock watch of the receive lane and its CONFIG part tracker, with 8 cores at a
load of about 10 in 17 minutes. The detailed router of ``ura_lan_health`` left
one antenna violation on one net, which the flow's antenna repair and reroute
cleared in four rounds with 4 diodes.

The earlier runs of these two modules, on ``e2a42ee``, were read by the corner
report before it sorted by slack, so their setup and hold figures were the
recovery and removal slack of the ``RESET_B`` pins. The ``ura_lan_health`` run
above has the same 6,928 cells and repeats those four figures exactly as its
recovery and removal slack, with less data slack beside them. Its data slack
also agrees with the worst setup and hold slack in the flow's own
``6_report.json``.

.. list-table::
   :header-rows: 1
   :widths: 16 30 54

   * - module
     - make target
     - result
   * - ``ura_rty``
     - ``make pnr TOP=ura_rty``
     - missed after two attempts: the first stopped in detailed routing with
       850 violations beside the old pins, the second was still in the hold
       repair after global routing at -0.288 ns (SRAM ``A_DIN`` pins), with
       no overflow in the global route
   * - ``ura_lan_rx_lane``
     - ``make pnr TOP=ura_lan_rx_lane``
     - met on ``57fb064``: 2,273 cells, 42% utilization, no DRC or antenna
       violation, no unrouted net, slack below
   * - ``ura_lan_health``
     - ``make pnr TOP=ura_lan_health``
     - met on ``7858bb2``: 6,928 cells, 44% utilization, no DRC or antenna
       violation, no unrouted net, slack below
   * - ``ura_lan_tx``
     - ``make pnr TOP=ura_lan_tx``
     - not finished: after global routing 18,713 instances, worst setup
       +2.647 ns and hold +0.206 ns; stopped in detailed routing at 10,667
       violations after the third iteration, when work stopped
   * - ``ura_prs_fifo``, ``ura_itg``, ``ura_fmt``, ``ura_vc`` and the
       ``ura_ports`` sub-modules
     - ``make pnr TOP=<module>``
     - not run, because one layout runs at a time

The slack after the final extraction, from ``syn/pnr_report.py``, is in ns.

.. list-table::
   :header-rows: 1
   :widths: 20 10 14 14 14 14 14

   * - module
     - corner
     - setup
     - hold
     - recovery
     - removal
     - commit
   * - ``ura_lan_rx_lane``
     - slow
     - +4.596
     - +0.480
     - +9.064
     - +0.723
     - ``57fb064``
   * - ``ura_lan_rx_lane``
     - fast
     - +5.578
     - +0.198
     - +10.212
     - +0.272
     - ``57fb064``
   * - ``ura_lan_health``
     - slow
     - +4.505
     - +0.471
     - +7.508
     - +0.703
     - ``7858bb2``
   * - ``ura_lan_health``
     - fast
     - +8.321
     - +0.196
     - +9.644
     - +0.259
     - ``7858bb2``

The worst setup path of ``ura_lan_rx_lane`` ends at its ``fifo_overflow``
output, inside the 30% output delay of the SDC, and that of ``ura_lan_health``
at ``fresh_seen_q[8]``. The worst hold endpoints are a data pin of the lane
FIFO (``fifo_mem_q[7][8]``) and ``missing_run_q[2]``, at the fast corner
about at the 0.2 ns margin of the hold repair.

Gate-level checks
-----------------

Two targets simulate a synthesized netlist, outside CI. Both take the cell
models from the PDK's ``sg13g2_stdcell`` Verilog folder and the SRAM models
from ``dv/sram``. The cell models are copied into ``build/gls`` without their
specify blocks, because their flops read delayed copies of the clock, data and
reset that only the timing checks drive, and Icarus leaves those nets floating.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - target
     - what it runs
   * - ``make gls``
     - the top-level testbench (``GLS_TEST``, default ``read_single``) with
       both adapters built from the ``ura_top`` netlist of ``make synth``
       (``GLS_NETLIST``)
   * - ``make gls GLS_UNITS="ura_itg ura_rty"``
     - the same, with only the listed units taken from their own netlists
       (``make -C syn netlist TOP=<unit>``) and the rest of both adapters
       from the RTL
   * - ``make gls-x``
     - Icarus Verilog reset check of the ``ura_top`` netlist (below)
   * - ``make gls-x GLS_UNITS="<the seven units>"``
     - the same check on the RTL of ``ura_top`` around the seven unit
       netlists
   * - ``make gls-x GLS_UNITS=ura_rty``
     - the same check on a ``ura_rty`` netlist alone

``GLS_UNIT=ura_rty`` is still accepted for one unit. The seven units are
``ura_ports ura_vc ura_fmt ura_prs ura_itg ura_rty ura_lan``, the modules that
``make synth`` keeps. With all of them from their own netlists around the RTL
of ``ura_top``, which only wires them, both adapters are netlists throughout,
so the units can be checked before the whole-design run has finished. Note
that these netlists are not the same cells as the units inside the ``ura_top``
netlist, because a unit run gives every port the 30% input or output delay.

The testbench reads only the packages of the RTL. The checkers bound into the
RTL are left out, except those of the units that stay RTL. The testbench cover
module reads RTL signals of the retry and lane units and is always left out.
The netlist has no ``FORMAT`` parameter, so it runs in the default format, and
a test of the dense or sequenced format does not apply.

Building a netlist model
~~~~~~~~~~~~~~~~~~~~~~~~

Each unit netlist is turned into a Verilator library (``--lib-create``) of its
own in ``build/gls/unit/<unit>``, or in ``build/gls/top_lib/<unit>`` for the
units of the ``ura_top`` netlist, which is first split into one file per
module. Both adapters share the library, and every later build that lists the
unit reuses it. The testbench build reads only a small wrapper per unit. The
C++ of the netlists and the testbench is compiled at ``-O0``
(``GLS_OPT_CFLAGS``), because a gate-level test runs for microseconds and the
compile dominates.

Before Verilator reads a unit netlist, Yosys replaces every cell by its
function. It reads the cell models below, flattens the netlist into them,
drops the nets that only connect two others, and writes ``<unit>_gates.v``
next to the library. Verilator then sees assignments and flop processes in one
module instead of cell instances. Every cell becomes the gates or the process
of its model, except the buffers, which become plain connections (142,700 of
the 301,000 cells of ``ura_ports`` are ``sg13g2_buf_1``).

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - cells
     - model read by Yosys
   * - every cell whose PDK model is built from Verilog gate primitives
     - the PDK model, without its specify block
       (``build/gls/sg13g2_stdcell_verilator.v``)
   * - ``sg13g2_mux2_1``, ``sg13g2_mux2_2``, ``sg13g2_mux4_1``
     - the cell function of the typical-corner Liberty file
   * - ``sg13g2_dfrbp_1``, ``_2`` and ``sg13g2_dfrbpq_1``, ``_2``
     - the edge-triggered models of ``dv/gls/sg13g2_flops_verilator.v``
   * - any other cell, and the SRAM macros
     - none, they stay instances of the PDK model and of ``dv/sram``

The PDK models of the muxes are UDP tables, which Yosys cannot read. The
Liberty function and the table give the same output whenever the inputs are 0
or 1, and Verilator models no other values. The current netlists hold no cell
of the last row except the SRAM macros. The clean-up after flattening removes
exactly two cells per flop, the inverters of ``RESET_B`` that the flop model's
reset condition leaves unused. The log (``gates.log``) gives the count, and for
``ura_ports`` it was 46,202 for 23,101 flops.

Verilator evaluates the PDK's ``ihp_dff_r`` primitive after the flops that feed
it have taken the clock edge, so a value can pass two flops in one cycle. An
eight-flop shift register of ``sg13g2_dfrbpq_1`` cells lost its data after the
first flop in this way, and with the PDK models the ``ura_lan`` netlist locked
its receive lanes 31 cycles before the RTL did in
``make gls GLS_UNITS=ura_lan``, after which ``read_single`` failed at beat 533.
That is why the flops take their own models. Icarus keeps the PDK models, so
the reset check of ``make gls-x`` still starts every flop at X.

We map the cells in Yosys because Verilator's module inlining, which puts every
cell instance into the unit module, takes time that grows much faster than the
number of instances. We measured it with ``verilator --stats`` on flat netlists
made of copies of the ``ura_lan_rx_lane`` netlist, by hand and outside the make
targets:

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - netlist
     - inlining
     - whole verilation
   * - 12,200 cells
     - 1 s
     - 13 s
   * - 48,600 cells
     - 26 s
     - 84 s
   * - 97,300 cells
     - 267 s
     - 392 s
   * - 97,300 cells, all but the muxes mapped by Yosys
     - 33 s
     - 97 s

The ``ura_ports`` netlist, with 301,000 cells, had not finished verilating
after 40 minutes with the cells as instances. Its 33,500 muxes alone, left as
instances after the other cells were mapped, kept the inliner busy for over 10
minutes at 6.7 GB before we stopped it. Three other ways did not help:

* Grouping the cells into sub-modules of 4,000 (Yosys ``submod``) left the
  inlining of the 97,300 cells at 344 s. Marking those sub-modules
  ``no_inline`` cut it to 114 s, still far more than with the mapped cells.
* ``-fno-inline`` keeps every cell a module of its own, and the scope and link
  passes then took 150 s on the 48,600 cells.
* Verilator's hierarchical mode (``hier_block`` for each unit) does the split
  into libraries inside one run, but its first pass elaborates the whole design
  and stays in memory while the units are verilated. On the seven unit
  netlists it held 8 GB, and the run was stopped.

Verilator joins the C++ into one file per build job unless
``--output-groups 0`` is given. One such file of the ``ura_prs`` netlist held
3.5 GB in the compiler for over 12 minutes, so the library builds turn
grouping off.

Reset check
~~~~~~~~~~~

``make gls-x`` starts every flop and every SRAM word at X, holds ``rst_n`` low
for 8 cycles, releases it and clocks 400 cycles at 64 MHz. All inputs are held
at zero and all ready inputs at one. From the second cycle after release it
checks before every rising edge that every valid, ready and interrupt output,
``apb_pslverr`` and all 576 bits of ``phy_tx_data`` are 0 or 1. Data outputs
may carry X from unwritten SRAM words and are only listed. The ``ura_rty``
variant checks the valid, credit and event outputs of the unit, its receive
sequence number and its credit block in the same way, with the lanes active.
With ``+no_reset`` the testbench never asserts ``rst_n``, and the check must
fail. We use it to show that X reaches the checked outputs at all.

Icarus cannot evaluate the formatter image function of ``ura_fmt_rom_pkg``, so
for the seven-unit form the RTL of ``ura_top`` is copied into ``build/gls``
without its format parameters, which the netlist of ``ura_fmt`` does not have
either.

Gate-level results
~~~~~~~~~~~~~~~~~~

The runs below map the cells in Yosys as described in `Building a netlist
model`_. The ``ura_ports`` and ``ura_rty`` netlists come from
``make -C syn netlist TOP=<unit>`` on commit ``4ec78a3``. Times are wall clock
on the shared machine, at a load of 13 to 22 on 8 cores, and memory is the
largest single process. The whole-design rows ran on ``a31b656``, the reset
check beside a CI run, and their memory was not recorded. Every run is seed 1
unless the table says otherwise.

.. list-table::
   :header-rows: 1
   :widths: 28 24 28 20

   * - target
     - netlist
     - result
     - time, memory
   * - ``make gls GLS_UNITS=ura_ports``, ``read_single``
     - ``ura_ports`` (301,000 cells), both adapters
     - pass, also on seeds 2 and 3
     - 11 min 0 s with the library, 3.5 GB
   * - ``make gls GLS_UNITS=ura_rty``, ``read_single``
     - ``ura_rty`` (7,400 cells), both adapters
     - pass
     - 4 min 28 s with the library, 2.0 GB
   * - ``make gls-x``
     - ``ura_top`` of ``a31b656`` (748,048 cells), Icarus, cells not mapped
     - pass, 7,164 checks over 398 cycles, none unknown
     - 1 min 51 s
   * - the same with ``+no_reset``
     - ``ura_top`` of ``a31b656``
     - fails as it must, 6,368 of 7,164 checks unknown
     - run only
   * - ``make gls``, ``read_single``
     - ``ura_top`` of ``a31b656``, both adapters, every unit mapped
     - pass
     - 8 min 6 s wall with the seven libraries on six jobs

The library build of ``ura_ports`` took 7 min 9 s. Yosys took 1 min 56 s and
3.4 GB, and Verilator 5 min 4 s and 2.2 GB, of which 38 s went to
elaboration, 2 min 16 s to the conversion and 1 min 57 s to compiling 109 C++
files (68 MB) on two jobs. The testbench build that links the library took
3 min 51 s and 1.6 GB. The ``ura_rty`` library took 4 s in Yosys and 23 s in
Verilator.

Earlier runs kept the cells as instances. Their ``ura_top`` netlist is the
one of the whole-design run on commit ``e1a5eed``, copied into
``build/syn/ura_top`` (88 MB of Verilog, about 739,000 cell instances). The
unit netlists of ``ura_fmt``, ``ura_itg``, ``ura_prs`` and ``ura_ports`` come
from unit runs on RTL that is unchanged at that commit, and those of
``ura_rty``, ``ura_lan`` and ``ura_vc`` from ``make -C syn netlist TOP=<unit>``
on that commit. None of them has the register file, stream output or lanes
lock changes that came after it (design review rows 39 to 43). The Icarus
reset check reads the netlist as it is, so its rows do not depend on the
mapping.

.. list-table::
   :header-rows: 1
   :widths: 28 24 28 20

   * - target
     - netlist
     - result
     - time, memory
   * - ``make gls-x``
     - ``ura_top``
     - pass, 7,164 checks over 398 cycles, none unknown
     - 4 min 17 s, 6.1 GB
   * - the same with ``+no_reset``
     - ``ura_top``
     - fails as it must, 6,368 of 7,164 checks unknown
     - run 2 min 12 s, 2.1 GB
   * - ``make gls-x GLS_UNITS="<the seven units>"``
     - seven unit netlists, ``ura_top`` RTL
     - pass, 7,164 checks over 398 cycles, none unknown
     - 6 min 0 s, 6.0 GB
   * - the same with ``+no_reset``
     - seven unit netlists, ``ura_top`` RTL
     - fails as it must, 6,368 of 7,164 checks unknown
     - run 2 min 27 s, 2.1 GB
   * - ``make gls-x GLS_UNITS=ura_rty``
     - ``ura_rty``
     - pass, 3,980 checks over 398 cycles, none unknown
     - 4 s, 0.1 GB
   * - the same with ``+no_reset``
     - ``ura_rty``
     - fails as it must, 1,194 of 3,980 checks unknown
     - 4 s, 0.1 GB
   * - ``make gls GLS_UNITS=ura_rty``, ``read_single``
     - ``ura_rty``, both adapters
     - pass
     - 4 min 26 s with the library, 2.0 GB
   * - ``make gls GLS_UNITS=ura_vc``, ``read_single``
     - ``ura_vc``, both adapters
     - pass
     - 7 min 43 s with the library, 1.9 GB
   * - ``make gls GLS_UNITS=ura_itg``, ``read_single``
     - ``ura_itg``, both adapters
     - pass
     - 5 min 25 s with the library, 1.8 GB
   * - ``make gls GLS_UNITS=ura_fmt``, ``read_single``
     - ``ura_fmt``, both adapters
     - pass
     - 8 min 44 s with the library, 2.0 GB
   * - ``make gls GLS_UNITS=ura_lan``, ``read_single``
     - ``ura_lan``, both adapters
     - pass, also on seeds 2 and 3
     - 15 min 48 s with the library
   * - ``make gls GLS_UNITS=ura_prs``, ``read_single``
     - ``ura_prs``, both adapters
     - pass
     - 15 min 29 s with the library, 1.9 GB
   * - ``make gls GLS_UNITS="ura_vc ura_fmt ura_itg ura_rty ura_lan"``,
       ``read_single``
     - five unit netlists, ``ura_prs``, ``ura_ports`` and ``ura_top`` RTL
     - pass
     - 2 min 55 s with the libraries, 1.6 GB
   * - ``make gls GLS_UNITS="<the seven units>"``, ``make gls``
     - seven unit netlists, ``ura_top``
     - not run with the cells as instances, because the ``ura_ports``
       library did not build
     -

Every ``make gls`` result above is with the edge-triggered flop models of
`Building a netlist model`_. Runs made before those models, with the PDK
flop primitive, had ``ura_lan`` failing ``read_single`` at beat 533 of the
B-to-A direction, where its receiver locked 31 cycles early. The same netlist
under Icarus with the PDK models locks in the same cycle as the RTL, and so
does the Verilator library with the new models, so that failure was the
simulator's and not the netlist's. The passes of the other units from those
runs are superseded by the table above.

The libraries are built once per netlist, before the testbench.

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - unit netlist
     - cells
     - library build
   * - ``ura_rty``
     - 7,400
     - 40 s
   * - ``ura_itg``, ``ura_fmt``
     - 53,000, 63,000
     - about 12 minutes each, 1.2 GB
   * - ``ura_vc``
     - 86,000
     - about 8 minutes, 1.7 GB
   * - ``ura_prs``
     - 116,000
     - 16 min and 2.4 GB to verilate, then 28 min on one job to compile
   * - ``ura_lan``
     - 116,000
     - 12 min to verilate, 15 min 48 s in all with the testbench
   * - ``ura_ports``
     - 297,000
     - stopped after 40 minutes of verilation at 2.5 GB

In every reset run the data outputs ``s_axi_rdata``, ``m_axi_wdata``,
``m_axis_tdata``, ``msg_out_data`` and ``apb_prdata`` still held X bits at the
end. They are not checked. ``apb_prdata`` is the read data register of the
register block, which has no reset and is loaded at each APB setup, so it
holds X until the first access.

The ``ura_ports`` row of the last table is the run that led to the cell
mapping. ``read_single`` is the only test that ran on any netlist.

What was not run
----------------

The whole design was last synthesized by ``make synth`` on ``a31b656``, the
RTL of this tree. It has 748,048 cells, 53,851 flops and 33 macros, and after
repair buffering no path fails. The worst is +1.048 ns from ``s_axis_tkeep``
into the stream input FIFOs (20 levels), then ``m_axis_tready`` into the
stream output at +2.193 ns. As buffered, ``ura_ports`` is at +1.048 ns,
``ura_vc`` +6.772, ``ura_fmt`` +6.133, ``ura_prs`` +4.820, ``ura_itg``
+5.642, ``ura_rty`` +6.788, ``ura_lan`` +4.729 and the output ports +4.632.
The inputs of the CONFIG part tracker have +6.550 ns from ``phy_rx_data``.
The worst data hold slack at the fast corner is +0.077 ns (a flop of a lanes
receive lane), so the SRAM pins do not fail hold before layout.
The ``rst_n`` removal slack is +0.254 ns and its recovery slack +2.926 ns.
The reset check (``make gls-x``) and ``read_single`` with every unit a
netlist in both adapters (``make gls``) passed on that netlist.
``ura_lan_rx_lane`` and ``ura_lan_health`` met every target with the data
paths and the ``rst_n`` checks read apart (see `Layout results`_).
``ura_rty`` missed after two attempts, before the falling-edge launch of the
SRAM inputs. ``ura_lan_tx`` was stopped in detailed routing before it
finished. ``ura_prs_fifo``,
``ura_itg``, ``ura_fmt``, ``ura_vc`` and the ``ura_ports`` sub-modules were not
started, because one layout runs at a time. There was no typical corner, no
IR drop analysis beyond the flow's own report, no metal fill, and no DRC or
LVS in KLayout.

The gate-level runs that were not done are listed at the end of `Gate-level
checks`_.
