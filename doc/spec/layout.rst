Layout
======

Each block is placed and routed by the stock OpenROAD-flow-scripts flow on
the ASAP7 platform. The flow starts from the netlist that synthesis wrote
for the block (``doc/spec/synthesis.rst``) and reads the constraint file
that synthesis used, so the clocks, the crossing bounds and the port delays
are the same in both steps. The settings are in ``syn/config.mk``, one
file for every block, and the hooks that it names are in ``syn/pnr/``.

Every unit is laid out on its own at full size. The whole design at full
size has about 1.4 million cells, and its routing would need far more
memory than the layout machine has, so ``ets_top`` is laid out through
routing at a reduced size (2 ports, 256 streams and 2 cross-tap pairs) from
the same configuration and constraint file. The whole at full size is
synthesized and timed by ``make synth``, and was placed once stage by stage
(see Whole design). The layout of a netlist is then checked against its RTL
for equivalence, and the synthesized netlists are simulated at gate level.
The tools that run each step, and their versions, are listed in
``tools/README.rst``.

Running it
----------

``make pnr`` lays out every unit alone at full size, and synthesizes and
lays out the whole design at reduced size. Run ``make synth`` first,
because ``make pnr`` takes the unit netlists from it.

.. list-table::
   :header-rows: 1

   * - Layout
     - Folders
     - Cores
     - Time limit
   * - Each unit at full size
     - ``build/pnr/UNIT``
     - 2, two units at a time
     - 5,400 s
   * - Whole design at reduced size
     - ``build/reduced/syn/ets_top``, ``build/reduced/pnr/ets_top``
     - 4
     - 7,200 s

The whole runs beside two unit layouts, so ``make pnr`` keeps 8 cores
busy. Every layout runs to its end, even when another fails, and a summary
of all of them follows. A layout that runs past its time limit is stopped
and fails.

On the tree as submitted the reduced whole took about 4 minutes of
synthesis and 1,626 s of layout on 4 cores, with a peak of 10.0 GB in
detailed routing. The longest unit layout is that of the statistics unit,
which took 2,219 s on 2 cores at commit 777c471 on a machine of its own,
and on the tree as submitted, beside CI, passed its time limit of 5,400 s
in the final report (see Results). It held up to 8.2 GB. Every other unit
took at most 638 s (``ets_checker``) and 3.2 GB. The whole of ``make pnr``
took 2.0 hours on 8 cores that CI shared.

.. list-table::
   :header-rows: 1

   * - Target
     - What it does
   * - ``make pnr``
     - Every unit at full size and the whole design at reduced size, then
       the summary of every layout
   * - ``make pnr-UNIT``
     - One unit, such as ``make pnr-ets_timebase``, from the netlist in
       ``build/syn/UNIT/``
   * - ``make pnr-whole-reduced``
     - Synthesis and layout of the whole at reduced size
   * - ``make pnr-summary``
     - The summary of the layouts present
   * - ``make pnr-ets_top``
     - The whole at full size, whose routing is not expected to fit the
       machine's memory (see Whole design)
   * - ``make macro-placement``
     - Writes ``syn/pnr/ets_top_macros.tcl`` from the macro placement
       stage of ``make pnr-ets_top``
   * - ``make equiv``, ``make equiv-BLOCK``
     - Equivalence of each synthesized unit netlist with its RTL
   * - ``make equiv-pnr``, ``make equiv-pnr-BLOCK``
     - Equivalence of each laid-out netlist with its RTL
   * - ``make equiv-syn-pnr-BLOCK``
     - Equivalence of the synthesized netlist with the laid-out one
   * - ``make synth-parts-UNIT``, ``make equiv-parts-UNIT``
     - Equivalence of a unit in parts (see Equivalence)
   * - ``make equiv-open-BLOCK``, ``make equiv-open-pnr-BLOCK``,
       ``make equiv-open-syn-pnr-BLOCK``
     - The open sequential check of the same netlists, for a block that
       the equivalence checker leaves without a verdict
   * - ``make gls``
     - Gate-level simulation of the synthesized ``ets_top``
       (``gls-reset-x`` and ``gls-top``)
   * - ``make gls-units``, ``make gls-rx``, ``gls-queue``,
       ``gls-rx-queue``, ``gls-merge``, ``gls-dma``
     - The unit testbenches on their synthesized unit netlists

``make pnr`` does not check equivalence or run the gate-level tests. Run
``make equiv-pnr`` and the gate-level targets for those.

.. list-table:: Variables of ``make pnr-UNIT`` on the make command line
   :header-rows: 1

   * - Variable
     - Default
     - Effect
   * - ``PNR_CORES``
     - 2
     - Cores of one layout
   * - ``PNR_TIME_LIMIT``
     - 5,400 s
     - Time limit of one layout. A layout stopped by it fails
   * - ``PNR_STAGE``
     - ``finish``
     - Stops after a named stage of the flow (see Whole design)
   * - ``PNR_RESUME``
     - empty
     - ``1`` takes a stopped layout up from its last finished stage
   * - ``ETS_SIZE``
     - ``full``
     - ``reduced`` lays out the reduced build, into ``build/reduced/``

Plain ``make pnr`` always runs every layout from its netlist to the end.
A layout fails before the flow starts when the block's netlist is missing,
when its synthesis did not end with exit 0, or when a file of its RTL list
or its constraint file is newer than the netlist. Run ``make synth-UNIT``
again in that case. A layout writes its results, reports and logs into
``build/pnr/BLOCK/``, and the summary reads them again, so ``make
pnr-summary`` can be run at any time. Before you resume a layout, remove
the log of the stage it stopped in, because the flow takes a stage whose
log exists as done.

Settings
--------

.. list-table::
   :header-rows: 1

   * - Setting
     - Value
   * - Platform
     - ``asap7``, regular threshold voltage cells
   * - Corners
     - ``WC`` (slow) and ``BC`` (fast), both with the macro Liberty files.
       Repair aims at setup at ``WC`` and hold at ``BC``, and sign-off times
       both checks at both corners
   * - Core utilization, aspect ratio, margin
     - 40 %, 1, 2 µm
   * - Placement density
     - 0.60
   * - Pins
     - M4 and M5, every second track of the die edge. Every track for
       ``ets_regs`` and ``ets_checker``, and M4 to M7 for ``ets_checker``
       and ``ets_top``
   * - Macro halo
     - 2 µm on each side, and 8 µm on the pin edge of each
       ``fakeregfile_128x64`` (see RAM macros)
   * - Hold repair margin
     - 20 ps on every path into a RAM macro, and 20 ps on every path of
       ``ets_regs``, ``ets_gate_engine``, ``ets_checker``,
       ``ets_port_queue``, ``ets_merge`` and ``ets_timebase``. Sign-off
       times hold against zero
   * - Hold buffers
     - 20 % of the instances in each repair, and in ``ets_regs`` a second
       hold repair after the clock tree with up to 60 %
       (``syn/pnr/hold_buffers.tcl``)
   * - RAM macros
     - ``fakeram7_256x256``, ``fakeram_256x64``, ``fakeregfile_128x64`` and
       ``fakeregfile_32x46``, with their LEF and Liberty views. The LEF view
       of ``fakeregfile_128x64`` is read with its M4 obstruction extended
       to the pin edge (see RAM macros)

Every margin above is a margin of repair only. It makes repair aim past
zero, and every sign-off figure is timed against zero.

Resets
~~~~~~

The resets fan out without buffers until the placed design is resized. The
reset sources (the reset ports of a block and the last stage of every
reset synchronizer in ``ets_top``) are therefore made false paths at the
start of the floorplan and of both global placement steps, and the
exception is removed again at the end of each of those steps
(``syn/pnr/resets_untimed.tcl``, ``syn/pnr/resets_timed.tcl``). Only data
pins are timed before placement, and every step writes the constraints of
synthesis unchanged. From the resize step on, every path is timed.

Port delays from the clock tree
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The port delays of a block count from the clock edge at the clock port, as
synthesis reads them, until the clock tree is built. Before clock tree
synthesis ``syn/pnr/io_reference.tcl`` sets each port delay again, the
minimum and the maximum alike, counted from the clock's arrival at the
register nearest the core center. This applies to every port of every
block, the ports of ``ets_top`` included. The flop on the other side of a
port between units hangs on the same tree in the whole design, and the
flops on the other side of a port of ``ets_top`` (the AXI and AXI4-Lite
interfaces, ``irq``, ``alarm``, ``pps_in``, ``pps_out`` and the PCS that
drives the receive taps) are clocked from the same clock in the chip that
holds the block, balanced with its tree. Counted from the ideal edge, hold
repair at ``BC`` padded every input by the whole insertion delay (about
450 ps at ``WC`` in ``ets_stream_table`` and about 600 ps in the reduced
whole), and the padding then missed setup at ``WC``. The timer gives no
reconvergence credit between the reference register and a register on the
same branch of the tree, so paths through the ports are timed a few tens
of picoseconds pessimistically, at both corners.

Hold margins
~~~~~~~~~~~~

Paths into the RAM macros are repaired for hold 20 ps past zero in every
block (``syn/pnr/macro_hold_margin.tcl``, ``ETS_MACRO_HOLD_MARGIN``). The
macros have one Liberty view for both corners, which asks for 50 ps of
hold at ``BC`` as at ``WC``. Repair times the paths into their pins with
the parasitics of global routing, and the routed statistics unit came out
up to about 12 ps below the slack that repair had left on such paths. The
margin is a hold uncertainty on the macros' clock pins, set before clock
tree synthesis and removed by ``syn/pnr/signoff.tcl`` before the sign-off
figures. A margin on every path of the statistics unit instead padded its
registered output ``win.irq_event``, which then missed setup by 8.5 ps.

Six units repair every path 20 ps past zero (``HOLD_SLACK_MARGIN``),
because detailed routing took the last few picoseconds from paths that
repair to zero had met:

.. list-table::
   :header-rows: 1

   * - Block
     - Miss after repair to zero
   * - ``ets_regs``
     - 4.1 ps on 91 configuration outputs (``cfg.sched``, ``cfg.port``),
       each of which takes several hold buffers
   * - ``ets_gate_engine``
     - 7.2 ps on 13 phase query outputs (``ph.ctl_port``)
   * - ``ets_checker``
     - 3.6 ps on the output ``st.lookup_key[282]``
   * - ``ets_port_queue``
     - 1.5 ps on the output ``mrg.head_line``, which leaves its flop
       through an inverter and an output buffer
   * - ``ets_merge``
     - 0.2 ps on one endpoint
   * - ``ets_timebase``
     - 0.25 ps on two master time outputs (``master.now``), each of which
       leaves its flop through an inverter, an output buffer and a hold
       buffer

In ``ets_regs`` hold repair also stopped at its buffer limit of 20 % of
the instances, after the clock tree (10,568 buffers) and after global
routing (12,689), and the layout missed hold by 46.9 ps on 1,480
endpoints. A second repair after the clock tree with up to 60 % of the
instances (``syn/pnr/hold_buffers.tcl``) mends it. Each of these outputs
leaves a flop and must hold its value 94 ps past the clock of the
reference register.

Pins
~~~~

``ets_regs`` has 6,459 pins, which do not fit every second track of its
die edge at 40 % utilization, so its pins take every track.
``ets_checker`` takes every track of M4 to M7, because every track of M4
and M5 does not hold its pins. ``ets_top`` takes every second track of M4
to M7. With its pins on M4 and M5 alone, global routing of the reduced
whole failed with congestion behind the AXI write data pins (see Whole
design at reduced size).

RAM macros
~~~~~~~~~~

Every RAM macro of the platform has its signal pins on M4 along its left
edge, 0.024 µm long and at a pitch of 0.144 µm, and M4 power stripes
across its whole width. The macros differ in where their M4 obstruction
begins.

.. list-table::
   :header-rows: 1

   * - Macro
     - Size (µm)
     - Signal pins
     - M4 stripes start
     - M4 obstruction starts
   * - ``fakeram7_256x256``
     - 33.25 × 84.0
     - 523
     - 0.048 µm
     - 0 µm (the pin edge)
   * - ``fakeram_256x64``
     - 16.72 × 42.0
     - 139
     - 0.048 µm
     - 0 µm (the pin edge)
   * - ``fakeregfile_32x46``
     - 6.08 × 16.8
     - 152
     - 0.096 µm
     - 0.1 µm
   * - ``fakeregfile_128x64``
     - 8.36 × 33.6
     - 210
     - 0.048 µm
     - 0.1 µm

Only ``fakeregfile_128x64`` leaves M4 open between the end of its pins and
stripes that begin 0.024 µm beyond them. The router then ends some pin
wires a few nanometres past the pin, inside the end-of-line keep-out of M4
towards the stripe. Two settings in ``syn/config.mk`` make the blocks that
hold this macro (``ets_port_queue``, ``ets_xtap``, ``ets_gate_engine`` and
``ets_top``) route clean:

* The layout reads a copy of the abstract whose M4 obstruction starts at
  the pin edge, as that of the ``fakeram7`` macros does. The copy is
  written into the layout's own folder by ``syn/pnr/cover_pin_edge.py``
  when it is missing. It obstructs more than the original, so a layout
  that is clean against the copy is clean against the original as well.
* The macro placer gives each such macro a halo of 8 µm on its pin edge
  (``syn/pnr/macro_pin_halo.tcl``, ``ETS_PIN_HALO``) and the common 2 µm
  on its other sides, so every pin edge faces a channel of at least 10 µm.

With the common settings the detailed routing of ``ets_xtap`` stopped with
7,766 faults after five passes, nearly all of them M4 spacing faults at
the pin edges of these macros. With both settings it routes clean. Neither
setting costs core area, because the core is sized from the utilization of
cells and macros, and the halo takes rows from the cells instead.

Sign-off checks
---------------

After the final report of the flow, ``syn/pnr/signoff.tcl`` writes
``signoff.rpt`` and ``signoff_power.rpt`` into the block's report folder,
and ``syn/pnr/pnr_report.py`` reads them. A layout passes only when every
check below holds.

.. list-table::
   :header-rows: 1

   * - Check
     - The layout passes when
   * - Flow
     - the flow ends with exit 0 within its time limit
   * - Clocks
     - it has exactly the clocks of its constraint file, at the specified
       periods
   * - Timing
     - no clock has negative setup or hold slack, or a failing endpoint, at
       the slow corner (``WC``) or at the fast corner (``BC``), timed with
       propagated clocks on parasitics extracted from the routed wires
   * - Constrained paths
     - every clock has constrained setup and hold paths, a clock reaches
       every register clock pin, and no endpoint is left unconstrained
   * - Ports
     - every data port has a minimum and a maximum delay
   * - Routing
     - every signal net of two or more pins has wires, extraction finds
       that the metal of every net reaches all its pins and touches no
       other net, and the detailed router's report (``5_route_drc.rpt``)
       holds no design rule violation
   * - Antennas
     - ``check_antennas`` reports no net on the final layout
   * - Reports
     - every section of the sign-off report is present once and can be
       read, and the power report has its total

Hold is timed against zero, with no hold margin at the macros. The report
also gives the core area of the floorplan, the utilization (the area of
cells and macros over it, without tap and fill cells), the number of
macros, and the power from ``report_power`` at ``WC`` with the flow's
default activity, since no simulation activity is read.

Results
-------

Units
~~~~~

The units were laid out by ``make pnr`` on the tree as submitted, from the
netlist that ``make synth`` wrote on the same tree, with the settings and
sign-off checks of this chapter. The time base was laid out again by ``make
pnr-ets_timebase`` once its hold repair margin was set (see Hold margins),
and the table gives that layout. Every unit passes. No clock of
these units has a failing endpoint at either corner, no layout has a DRC or
antenna fault, every signal net is routed, every port has a minimum and a
maximum delay, and no register is unclocked and no endpoint unconstrained.

The layout of the statistics unit in that run was stopped by its limit of
5,400 s in the final report, after detailed routing had ended, on a machine
shared with CI. The final report was then run again from the routed layout
by ``make pnr-ets_stats PNR_RESUME=1`` (369 s), and the table gives that
report. ``make pnr-summary`` then passed every unit and the reduced whole.

.. list-table:: Unit layouts on the tree as submitted, measured by ``make pnr``
   :header-rows: 1

   * - Block
     - Setup WNS at WC (ps)
     - Hold WNS at WC (ps)
     - Setup WNS at BC (ps)
     - Hold WNS at BC (ps)
     - Core (µm²)
     - Utilization
     - Macros
     - Power at WC (mW)
     - Run time
     - Result
   * - ``ets_rx_frontend``
     - 1,080.3
     - 57.5
     - 2,163.7
     - 4.5
     - 6,105.5
     - 46.5 %
     - 0
     - 0.77
     - 136 s
     - pass
   * - ``ets_port_cdc``
     - core 191.4, rx 1,259.0
     - core 63.5, rx 53.0
     - core 341.6, rx 1,797.9
     - core 9.7, rx 13.8
     - 11,391.5
     - 44.1 %
     - 0
     - 2.61
     - 159 s
     - pass
   * - ``ets_port_sync``
     - core 173.9, rx 1,713.8
     - core 48.0, rx 54.2
     - core 329.0, rx 1,800.6
     - core 13.2, rx 12.8
     - 4,279.9
     - 43.1 %
     - 0
     - 2.36
     - 89 s
     - pass
   * - ``ets_timebase``
     - 157.8
     - 53.6
     - 322.6
     - 17.2
     - 1,829.1
     - 52.3 %
     - 0
     - 1.62
     - 101 s
     - pass
   * - ``ets_port_queue``
     - 143.8
     - 50.4
     - 309.6
     - 13.2
     - 44,523.1
     - 43.1 %
     - 8
     - 28.90
     - 207 s
     - pass
   * - ``ets_phase``
     - 127.2
     - 34.9
     - 310.3
     - 12.5
     - 7,493.0
     - 43.1 %
     - 0
     - 10.20
     - 157 s
     - pass
   * - ``ets_gate_engine``
     - 56.9
     - 47.5
     - 277.5
     - 17.3
     - 118,229.4
     - 44.7 %
     - 130
     - 423
     - 497 s
     - pass
   * - ``ets_checker``
     - 73.2
     - 39.8
     - 147.7
     - 18.2
     - 65,709.2
     - 46.1 %
     - 12
     - 112
     - 638 s
     - pass
   * - ``ets_stream_table``
     - 141.7
     - 39.8
     - 300.0
     - 6.6
     - 462,760.5
     - 40.5 %
     - 68
     - 116
     - 538 s
     - pass
   * - ``ets_xtap``
     - 116.5
     - 28.4
     - 304.6
     - 13.5
     - 114,362.3
     - 42.2 %
     - 96
     - 323
     - 611 s
     - pass
   * - ``ets_merge``
     - 108.6
     - 51.4
     - 296.2
     - 9.3
     - 56,659.2
     - 43.5 %
     - 6
     - 19.80
     - 318 s
     - pass
   * - ``ets_stats`` (4,096 streams)
     - 35.0
     - 45.7
     - 259.6
     - 16.9
     - 1,482,333.0
     - 40.9 %
     - 207
     - 367.00
     - 5,401 s and 369 s
     - pass
   * - ``ets_dma``
     - 140.0
     - 36.5
     - 314.3
     - 1.5
     - 21,852.2
     - 44.5 %
     - 33
     - 108
     - 213 s
     - pass
   * - ``ets_regs``
     - 94.9
     - 65.4
     - 299.3
     - 16.1
     - 14,126.3
     - 63.8 %
     - 0
     - 11.80
     - 268 s
     - pass


.. list-table:: Worst paths and hold repair of the unit layouts on the tree as submitted, from the flow's final report and log
   :header-rows: 1

   * - Block
     - Worst setup path
     - Worst hold path
     - Hold buffers (clock tree, global routing)
   * - ``ets_gate_engine``
     - ``u_control.u_schedule.switch_close`` to the output
       ``switch_close``
     - ``u_search.placed_wr_offset`` to a macro of ``u_search.u_offset_end``
     - 29,028, 5,932
   * - ``ets_checker``
     - ``settled_n`` to the output ``xtap.settled``
     - the output ``cls[7].start_ready`` from
       ``g_port_if[7].u_inbox.start_ready_n``
     - 14,928, 2,577
   * - ``ets_port_queue``
     - ``offer_head_q`` to the output ``cls.start``
     - ``header_data_q`` to a macro of ``u_buffer``
     - 8,306, 1,213
   * - ``ets_rx_frontend``
     - the input ``slave.now`` to ``end_pending_q``
     - the output ``wr.start`` from ``start_q``
     - 2,737, 194
   * - ``ets_port_cdc``
     - ``core_clk``: ``u_held_sync.data_q`` to the output ``rd.drain_sfd``
     - ``core_clk``: the output ``rd.drain_sfd`` from
       ``u_held_sync.data_q``
     - 1,249, 380
   * - ``ets_timebase``
     - ``epoch`` to the output ``master.now``
     - the output ``master.now`` from ``u_counter.ns``
     - 1,280, 345

The storage path of the crossing runs under the held-data bound of one
core period and meets by 494.3 ps. The worst register-to-register path of
the checker, from ``u_switch.switch_q`` to ``u_switch.item_2``, meets setup
by 233.0 ps.

Whole design at reduced size
----------------------------

The reduced size is the same RTL built with the macro ``ETS_REDUCED``, laid
out with the same ``syn/config.mk`` and ``syn/ets_top.sdc``. The constraint
file counts the receive clock ports of the netlist, so it gives 2 receive
clocks at the reduced size and 8 at the full size. Without the macro the
design is the full-size one.

.. list-table:: Sizes of the whole design
   :header-rows: 1

   * - Parameter
     - Full size
     - Reduced size
   * - Ports (``NUM_PORTS``, ``PORT_W``)
     - 8, 3 bits
     - 2, 1 bit
   * - Streams (``NUM_STREAMS``, ``STREAM_ID_W``)
     - 4,096, 12 bits
     - 256, 12 bits
   * - Cross-tap pairs (``NUM_PAIRS``, ``PAIR_W``)
     - 4, 2 bits
     - 2, 1 bit

Every other size (GCL depth, record buffer and queue, cross-tap ring, FIFO
depths) is that of the full size. The cross-tap matcher takes its timeout
records round robin with a pointer of ``PAIR_W`` bits that wraps by
overflow, so the pair count must be a power of two, and 2 pairs are used
rather than 1.

The records keep their full-size layout. The port field of word 0 is
padded to 3 bits with zeros, so the ring contents that you read are laid
out as at the full size. Stream ids keep their 12 bits, and the stream
table keeps a place for each of the 4,096 ids, so every valid entry has an
id of its own as at the full size. The statistics count streams 0 to 255
and ports 0 and 1 only. A frame whose stream id is 256 or above touches no
stream entry, as for any id at or above STREAMS, and the statistics window
reads 0 for a stream, port or class row that the build does not have. The
register map keeps its addresses and field positions. The register block
decodes only the low bit of a port number, so the registers of ports 2 to
7 alias those of ports 0 and 1, and in the same way a cross-tap pair takes
the low bit of its source and sink fields and a stream key the low bit of
its port field. A register with one bit per port (``PORT_EVENTS``,
``ALARM_STATE``, ``ALARM_CLEAR``) keeps bit p of each field for port p,
and the bits of ports 2 to 7 read 0. A reduced build is for layout and its
checks, not for use.

You build every step at the reduced size by adding ``ETS_SIZE=reduced`` to
the make command. The results then go to ``build/reduced/`` instead of
``build/``.

.. list-table::
   :header-rows: 1

   * - Target
     - What it does
   * - ``make lint-reduced``, ``make elab ETS_SIZE=reduced``
     - Lint of the reduced size with Verilator and slang, and its
       elaboration check
   * - ``make synth-ets_top ETS_SIZE=reduced``
     - Synthesis of the reduced whole
   * - ``make pnr-ets_top ETS_SIZE=reduced``
     - Its layout through routing, with the sign-off checks
   * - ``make equiv-ets_top ETS_SIZE=reduced``,
       ``make equiv-pnr-ets_top ETS_SIZE=reduced``
     - Equivalence of the synthesized and the routed netlist with the
       reduced RTL
   * - ``make smoke ETS_SIZE=reduced``, ``make test-top-reduced``
     - Top-level tests on the reduced RTL
   * - ``make gls-reset-x ETS_SIZE=reduced``, ``make gls-top ETS_SIZE=reduced``
     - Gate-level runs on the synthesized reduced netlist

Lint at the reduced size waives width and unused-bit warnings, which come
from the register fields and record pads listed above. Lint of the full
size is unchanged.

The reduced whole was synthesized and laid out on the tree as submitted by
``make pnr-whole-reduced``, the part of ``make pnr`` that builds it, from a
netlist of 592,643 cells, 179,337 registers and 176 macros built for the
full period (``doc/spec/synthesis.rst``, Whole design at reduced size). It
passes.

.. list-table:: Reduced whole on the tree as submitted, measured by ``make pnr-whole-reduced``
   :header-rows: 1

   * - Clock
     - Setup WNS at WC (ps)
     - Hold WNS at WC (ps)
     - Setup WNS at BC (ps)
     - Hold WNS at BC (ps)
   * - ``core_clk``
     - 69.4
     - 11.7
     - 814.1
     - 9.2
   * - ``rx_clk_0``
     - 518.0
     - 55.3
     - 862.3
     - 22.9
   * - ``rx_clk_1``
     - 543.4
     - 56.3
     - 881.5
     - 23.6

No clock has a failing endpoint or negative total slack. The router
reports 0 DRC faults (53,376 violations after its first pass) and
``check_antennas`` 0 antenna faults. Every one of the 702,013 signal nets
is routed, every one of the 951 ports has a minimum and a maximum delay,
and no register is unclocked and no endpoint unconstrained. The core is
603,528.5 µm² at 41.4 % utilization, with 676,165 instances, 176 macros
and 648 mW at ``WC``. The worst setup path of ``core_clk`` runs inside the
phase unit, from ``u_phase.u_recip.half_carry`` to ``estimate``. The
latest path under the held-data bound, from the start FIFO storage of
port 1's crossing to ``u_queue.u_losses.owed_q``, meets by 909.2 ps. Hold
repair inserted 7,595 buffers after the clock tree and 3,611 after global
routing. Global routing left its tightest area at 137 % of what detailed
routing can fill, with 0.2 % of the die above 100 %. The flow's final
report times hold into the macros against the margin, and there gives
-7.3 ps from ``g_port[1].u_queue.header_data_q`` to a macro of its record
buffer, which is 12.7 ps against zero.

.. list-table:: Stages of the reduced whole on the tree as submitted, from the flow's log
   :header-rows: 1

   * - Stage
     - Wall time
     - Peak memory
   * - Floorplan, macro placement, tap cells, power grid
     - 91 s, 33 s, 3 s, 8 s
     - 3.9 GB
   * - Global placement without pins, pin placement, global placement
     - 44 s, 4 s, 181 s
     - 5.6 GB
   * - Resize, detailed placement
     - 34 s, 59 s
     - 4.3 GB
   * - Clock tree, with repair of setup and hold
     - 197 s
     - 7.1 GB
   * - Global routing, with repair of setup and hold
     - 204 s
     - 7.8 GB
   * - Detailed routing
     - 452 s
     - 10.0 GB
   * - Fill, GDS merge, final report
     - 13 s, 106 s, 94 s
     - 8.6 GB

With its pins on M4 and M5 alone, as in every block but the checker, the
same netlist failed on the same tree. Global routing ended with congestion
after 1,291 s of layout, with an overflow of 8,732 tracks on 5,395 gcell
edges, its tightest area at 151 % of what detailed routing can fill and
0.4 % of the die above 100 %. Nearly all of the 6,314 congested gcells lay
within 80 µm of the right edge of the core, between y = 300 µm and y =
550 µm, where the nets of the AXI write data and receive data ports and of
the core clock tree cross. Its pins now take M4 to M7 (see Pins).

Whole design
------------

``ets_top`` at full size (4,096 streams, every RAM macro) was placed from
the netlist of ``make synth-ets_top SYN_PIN_TREES=8`` at commit 3885dce,
with 1,307,928 cells, 367,254 registers and 616 macros. The layout reads
the same ``syn/config.mk`` and ``syn/ets_top.sdc`` as every other block,
and was stopped after detailed placement, so there is no timing of the
whole after a clock tree or at ``BC``. Its routing is not expected to fit
the machine. Scaled by cell count from the unit layouts, the peak memory of
global routing would be about 92 GB and that of detailed routing 33 GB to
70 GB, against 23 GB on the machine. These are estimates, not
measurements, and the memory of the flow need not grow in proportion to
the cells.

You can run the layout of the whole one stage at a time, so that the
memory and time of each stage can be read from its own log. The first call
starts from the netlist, and each later call adds ``PNR_RESUME=1``. The
``do-`` goals of the flow run one step without checking the steps before
it. The table gives the stages of the run at commit 3885dce, each with 2
cores.

.. list-table:: Stages of ``ets_top`` at full size, measured by ``make pnr-ets_top PNR_STAGE=...`` at commit 3885dce
   :header-rows: 1

   * - Stage
     - ``PNR_STAGE``
     - Wall time
     - Peak memory
   * - Netlist read into the database
     - ``do-1_synth`` (without ``PNR_RESUME``)
     - 17 s
     - 2.1 GB
   * - Floorplan
     - ``do-2_1_floorplan``
     - 337 s
     - 7.5 GB
   * - Macro placement
     - ``do-2_2_floorplan_macro``
     - 314 s
     - 4.5 GB
   * - Tap cells
     - ``do-2_3_floorplan_tapcell``
     - 12 s
     - 1.6 GB
   * - Power grid
     - ``"do-2_4_floorplan_pdn do-2_floorplan do-2_floorplan.sdc"``
     - 205 s
     - 4.4 GB
   * - Global placement without pins
     - ``do-3_1_place_gp_skip_io``
     - 172 s
     - 2.8 GB
   * - Pin placement
     - ``do-3_2_place_iop``
     - 27 s
     - 2.8 GB
   * - Global placement with pins
     - ``do-3_3_place_gp``
     - 345 s
     - 7.3 GB
   * - Resize
     - ``do-3_4_place_resized``
     - 412 s
     - 8.2 GB
   * - Detailed placement
     - ``"do-3_5_place_dp do-3_place do-3_place.sdc"``
     - 446 s
     - 8.4 GB
   * - Clock tree, global routing, detailed routing
     - ``do-cts``, ``do-5_1_grt``, ``do-5_2_route``
     - not run
     - not run

Global placement with pins ran without its timing and routability modes
(``GPL_TIMING_DRIVEN=0`` and ``GPL_ROUTABILITY_DRIVEN=0`` on the command
line of the stage) and without the placer's looks at the global routes
(``tools/README.rst``). With the timing mode it passed 10 GB, and each look
at the routes held about 9.5 GB and took the overflow back up, so the
placement is for wire length alone. It reached an overflow of 0.0996 after
149 iterations, with 25.4 m of wire by half perimeter.

.. list-table:: Figures of the stages at commit 3885dce
   :header-rows: 1

   * - Stage
     - Result
   * - Floorplan
     - Die 1,685.2 µm by 1,685.2 µm, 40 % utilization (1,132,748 µm² of
       cells and macros). Its repair, with ideal clocks and wire load
       models, left every clock met (least period 1,874.6 ps on
       ``core_clk``). Hold at ``BC`` with ideal clocks misses by 60.2 ps at
       the ``irq`` output after 1,245 hold buffers
   * - Macro placement
     - All 616 macros placed, 258 of them with the 8 µm halo on their pin
       edge. The placer warns that about 1,717 wires more than the channels
       between the macros hold must pass between them, which global
       routing, not run, would have tested
   * - Tap cells
     - 107,344 tap cells and 37,666 end caps
   * - Power grid
     - The grid generator reported 1,000 vias that it removed between M2
       and M5 and 1,000 places where it inserted no via between M4 and M5,
       and then stopped reporting them. Two pieces of the VDD rail on M2,
       each 3.5 µm long near (649 µm, 614 µm), lost every via above them,
       so cells on them may have no supply. Two slivers of rows with 4
       cells, which no strap reaches, were removed
   * - Resize
     - 88,233 slew and 27,352 capacitance violations found, 185,109
       buffers inserted in 79,760 nets and 28,403 cells resized (1,907,018
       instances after it)
   * - Detailed placement
     - No placement violation, 28.05 m of wire by half perimeter

The macro locations are kept in ``syn/pnr/ets_top_macros.tcl``, which
``make macro-placement`` writes from the macro placement stage. It holds
one ``place_macro`` command per macro, is not read by the flow, and holds
the placement of commit 3885dce.

Setup after detailed placement
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

After detailed placement of ``ets_top``, ``syn/pnr/placed_paths.tcl``
times setup at ``WC`` with placement wires and ideal clocks, and writes
four reports into the layout's report folder. ``placed_clocks.rpt`` gives
the worst slack of each clock and its failing endpoints,
``placed_paths.tsv`` the worst path into each of the latest endpoints of
every clock (up to 20,000 a clock) with the unit at each end,
``placed_units.rpt`` those endpoints grouped by clock, start unit and end
unit, and ``placed_worst.rpt`` the three worst paths of each clock in full.
A report that cannot be written leaves a ``FAIL`` line in
``placed_clocks.rpt`` and does not stop the stage.

The flow repairs setup only from the clock tree on, so these figures come
after the resizer's repair of slew, capacitance and fan-out and before any
repair of setup.

.. list-table:: Setup at ``WC`` after detailed placement, at commit 3885dce
   :header-rows: 1

   * - Clock
     - Period (ns)
     - Worst slack (ps)
     - Failing endpoints
     - Least period (ns)
   * - ``core_clk``
     - 1.876
     - -3,459
     - 20,000 or more (the report stops at 20,000)
     - 5.335
   * - ``rx_clk_0``
     - 6.4
     - -39
     - 2
     - 6.439
   * - ``rx_clk_2``
     - 6.4
     - -25
     - 20
     - 6.425
   * - ``rx_clk_6``
     - 6.4
     - -128
     - 68
     - 6.528
   * - ``rx_clk_1``, ``rx_clk_3`` to ``rx_clk_5``, ``rx_clk_7``
     - 6.4
     - +17 (``rx_clk_7``) to +706
     - 0
     - 6.383 (``rx_clk_7``) and less

The total negative slack over every clock is -38,263 ns. The receive
clocks miss only inside the front end, from ``u_decode.word`` to the start
and pending registers of the same port. The core paths between units are
grouped below by the unit of their start and end register. Each endpoint
is counted once, by its worst path, among the 20,000 latest endpoints of
``core_clk``, so a group with few endpoints may have more behind a worse
path inside a unit.

.. list-table:: Core paths between units after detailed placement, at commit 3885dce
   :header-rows: 1

   * - Start unit
     - End unit
     - Worst slack (ps)
     - Endpoints
     - Worst path
   * - Port queue
     - Merge
     - -3,459
     - 582
     - ``g_port[2].u_queue.pop_lines_q`` to ``u_merge.u_read.issue_addr``
   * - Core reset tree
     - Port queue
     - -2,642
     - 3,308
     - ``u_core_reset_tree.branch_stage[24]`` to
       ``g_port[4].u_queue.u_losses.drops_queue_valid``
   * - Register block
     - Stream table
     - -1,947
     - 38
     - ``u_regs.u_window.read_offset_q`` to
       ``u_stream.u_regwin.win.read_data``
   * - Register block
     - Cross-tap matcher
     - -1,783
     - 31
     - ``u_regs.u_window.read_offset_q`` to ``u_xtap.u_regs.win.read_data``
   * - Checker
     - Cross-tap matcher
     - -1,647
     - 11,069
     - ``u_checker.u_arbiter.take_port`` to ``u_xtap.xtap.end_block``
   * - Register block
     - Gate engine
     - -1,469
     - 411
     - ``u_regs.u_file.gcl_index_q`` to the write address of the list RAM
       (``u_gate.u_list``)
   * - Register block
     - Statistics
     - -1,454
     - 34
     - ``u_regs.u_window.read_offset_q`` to
       ``u_stats.u_window.win.read_data``
   * - Port queue
     - Gate engine
     - -1,249
     - 273
     - ``g_port[4].u_queue.u_control.state_q`` to
       ``u_gate.u_control.u_schedule.oper_cycle``
   * - Time base
     - Gate engine
     - -1,017
     - 5
     - ``u_timebase.u_counter.frac`` to
       ``u_gate.u_control.u_schedule.past_at_pulse``
   * - Top ports
     - Register block
     - -992
     - 3
     - ``s_axil_rready`` to ``u_regs.u_axil.s_axil_rdata``
   * - Core reset tree
     - Statistics
     - -925
     - 1
     - ``u_core_reset_tree.branch_stage[7]`` to ``u_stats.value``

Paths inside one unit miss by as much: the port queue by -1,980 ps, the
statistics by -1,950 ps, the stream table by -1,651 ps, the checker by
-1,568 ps, the merge by -1,511 ps, the cross-tap matcher by -1,193 ps and
the register block by -1,058 ps. The worst path is mostly wire. Of its
5.3 ns the register and its logic cells take 1.45 ns, and 59 buffers that
the resizer put on long wires take 3.85 ns, 14 of them in a row behind
``pop_lines_q``. The placement for wire length alone left the ends of such
nets far apart among the 616 macros, and the timing mode of global
placement, which would pull them together, did not fit in the memory.
Whether setup repair and a timing-driven placement close the gap is not
known, because neither has run on the whole at full size.

Equivalence
-----------

The equivalence checker compares each netlist with a reference written
from the RTL of its block, with the macros compared at their pins.
Registers are matched freely, and an unknown value of the reference must
be matched for every value it can take, which is stricter than treating it
as a don't-care. For the two-clock units (``ets_port_cdc``,
``ets_port_sync``) and ``ets_top`` the check of glitches and clock
crossings is off, so the crossings are not checked here. A result other
than equivalent is not a pass. A check that runs out of its budget, or
that finds no relation between the registers, gives no verdict.

.. list-table:: Variables on the make command line
   :header-rows: 1

   * - Variable
     - Default
     - Effect
   * - ``EQ_BUDGET``
     - 900 s
     - Time budget of one check
   * - ``EQ_THREADS``
     - 2
     - Threads of one check
   * - ``EQ_HINTS``
     - ``1``
     - Reads the inner stages of synthesis as hints. ``EQ_HINTS=`` checks
       without them
   * - ``EQ_RESET``, ``EQ_RESET_CYCLES``
     - none, 2
     - Holds the named active-low reset for that many cycles and compares
       from the end of the reset on
   * - ``EQ_GOLDEN_X``
     - ``free``
     - ``dont_care`` lets an unknown value of the reference take any value
       that serves the netlist

The hints lead the checker from the registers of the RTL to those that
synthesis merged, dropped or recoded. They guide the search only, and
nothing in them is taken as proved. A block synthesized without them is
checked without hints, and the check says so.

Two settings give a weaker claim than the default check, and neither is
counted as a pass of a block. With the reset held, the designs are
compared only from the end of that reset, so the pass says nothing about a
netlist that is never reset. With ``EQ_GOLDEN_X=dont_care`` the netlist may
give any value where the RTL gives x, and the result line says so. Both
are used to find out what stops a check.

A flat netlist that gives no verdict can be proved in two other ways.
``make equiv-syn-pnr-BLOCK`` checks the synthesized netlist against the
laid-out one as the reference, in the same one-way sense as a check
against the RTL, so a pass of it and of ``make equiv-pnr-BLOCK`` together
prove the synthesized netlist against the RTL. ``make synth-parts-UNIT``
synthesizes each part named in ``EQ_PARTS_UNIT`` of ``syn/units.mk`` as a
top of its own, with the unit's constraints and with the other named parts
inside it as black boxes, and then the rest of the unit with every part as
a black box. ``make equiv-parts-UNIT`` checks each of these netlists
against a reference written with the same black boxes, whose pins are
compared as those of a macro are, and passes only if every check passes.
A part is synthesized with its default parameters, and the check of the
rest names each black box by the values that the unit gives it, which you
can read in the comments of ``build/eq/parts_UNIT/rest/in/ref.v.boxes``.
These must equal the defaults. Such a pass proves the netlists of these
runs, which together make up the unit. It does not prove the flat netlist,
because synthesis optimizes across the borders of the parts there.

Results of the checks
~~~~~~~~~~~~~~~~~~~~~

The five units whose RTL changed last (time base, port synchronizer, gate
engine, checker and cross-tap matcher) were checked on the tree as
submitted, by ``make equiv-pnr-UNIT`` and ``make equiv-syn-pnr-UNIT`` on
the netlists of ``make synth`` and ``make pnr``, with the default budget
of 900 s (3,600 s for the checker). A synthesized netlist that is
equivalent to its laid-out netlist is proved through it. The flat check of
their synthesized netlists against the RTL was not run on that tree. The
other units keep the checks of the trees named in the table. The RTL of
the phase unit, merge and DMA writer has changed since their checks, and
the shared package since those of the stream table, register block and
statistics unit.

.. list-table:: Latest check of each block, with hints and x matched strictly
   :header-rows: 1

   * - Block
     - Synthesized netlist
     - Laid-out netlist
     - Tree
   * - ``ets_rx_frontend``
     - equivalent (45 s)
     - equivalent (42 s)
     - d26a2aa
   * - ``ets_port_cdc``
     - equivalent (11 s)
     - equivalent (15 s)
     - d26a2aa
   * - ``ets_port_sync``
     - equivalent to the laid-out netlist (1 s), so proved through it
     - equivalent (10 s)
     - the tree as submitted
   * - ``ets_timebase``
     - equivalent to the laid-out netlist (1 s), so proved through it
     - equivalent (4 s)
     - the tree as submitted
   * - ``ets_port_queue``
     - equivalent (15 s)
     - equivalent (27 s)
     - d26a2aa
   * - ``ets_phase``
     - equivalent (26 s)
     - equivalent (26 s)
     - 1cc8220, before release 1.0
   * - ``ets_gate_engine``
     - equivalent to the laid-out netlist (19 s), so proved through it. The
       flat check gave no verdict, budget spent (895 s), on the netlist of
       its last change before the merge at commit eb28520
     - equivalent (77 s)
     - the tree as submitted
   * - ``ets_checker``
     - equivalent to the laid-out netlist (9 s), so proved through it. The
       parts were equivalent on the netlists of its last change before the
       merge at commit 4ce2731
     - equivalent (``EQ_BUDGET=3600``, 911 s)
     - the tree as submitted
   * - ``ets_stream_table``
     - equivalent (33 s)
     - equivalent (28 s)
     - 1704357
   * - ``ets_xtap``
     - equivalent to the laid-out netlist (21 s), so proved through it.
       The flat check gave no verdict at release 1.0 (3,049 s, budget
       3,600 s), and the parts were equivalent there (4 s to 778 s)
     - equivalent (114 s)
     - the tree as submitted
   * - ``ets_merge``
     - no verdict, no relation found between the registers (1,127 s,
       release 1.0). With the reset held, no verdict, budget spent
       (2,395 s, commit 0123cde)
     - no verdict, no relation found between the registers (1,121 s)
     - release 1.0, and 0123cde where named
   * - ``ets_stats``
     - equivalent (44 s)
     - equivalent (77 s)
     - d2e5e31
   * - ``ets_dma``
     - no verdict, no relation found between the registers (1,269 s,
       budget 1,800 s). Equivalent to the laid-out netlist (21 s), so
       proved through it
     - equivalent (58 s)
     - release 1.0
   * - ``ets_regs``
     - equivalent (20 s)
     - equivalent (20 s)
     - 1704357
   * - ``ets_top``, reduced size
     - not checked at d26a2aa. No verdict on earlier trees
       (``EQ_BUDGET=2400``)
     - no verdict, budget spent (``EQ_BUDGET=1800``, 1,800 s)
     - d26a2aa
   * - ``ets_top``, full size
     - not checked
     - not laid out
     -

The parts of ``ets_checker`` are ``ets_checker_first``,
``ets_checker_stream`` and ``ets_checker_end``, and the black boxes of its
rest take ``PHASE_LATENCY`` 9 and ``GATE_LATENCY`` 14, the defaults with
which the parts were synthesized. The parts of ``ets_xtap`` are
``ets_xtap_kept``, ``ets_xtap_index``, ``ets_xtap_bounds`` and
``ets_xtap_attach`` inside ``ets_xtap_pair``, and the rest is ``ets_xtap``
with ``ets_xtap_regs`` and the four pairs as black boxes. Checked whole,
``ets_xtap_pair`` gave no answer within 1,200 s.

Why some checks find no relation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Three units read an array through an index that can point past the
array's end in a state that the reset rules out. The reference writes such
a read as x, and synthesis warns of each one.

.. list-table:: Reads past an array's end that the reference writes as x
   :header-rows: 1

   * - Unit
     - Read
   * - ``ets_merge``
     - ``window`` (six entries) in ``ets_record_fifo``, and the row data of
       a one-row macro in ``ets_ram_sp``
   * - ``ets_dma``, ``ets_gate_engine``
     - The row data of a one-row macro in ``ets_ram_1r1w``, whose row
       register has no reset

With the x taken as don't care, the synthesized DMA writer (65 s), gate
engine (39 s) and merge (101 s) and the laid-out merge (221 s) are
equivalent without the reset. The laid-out DMA writer and gate engine are
equivalent with the x matched strictly. For these units the x therefore
keeps the search from finding the relation between the registers, but it
was not shown to make the netlists differ, and for the merge it was not
found out whether the x can reach a port from a power-up state. No check
found a difference. A check of the merge with the full claim needs its RTL
without these reads, for example with the window index kept in range and
the row select of a one-row macro removed.

Open sequential check
~~~~~~~~~~~~~~~~~~~~~

Where the checker gives no verdict, the open tools can stand in. ``make
equiv-open-BLOCK`` and ``make equiv-open-pnr-BLOCK`` compare the
synthesized or laid-out netlist with the reference that the checker reads,
which ``make equiv-ref-BLOCK`` writes, and ``make
equiv-open-syn-pnr-BLOCK`` compares the synthesized netlist with the
laid-out one. ``scripts/equiv_open.sh`` builds a miter of the two designs
in Yosys and proves its output zero with ABC's ``dprove``, which runs
bounded model checking, induction over matched signals and property
directed reachability in turn.

.. list-table::
   :header-rows: 1

   * - Setting
     - Value
   * - Start
     - Every register of both designs at zero. A netlist register whose cell
       stores the complement of its input starts at one, which stands for
       the zero of the RTL
   * - Reset
     - None by default. ``EQ_OPEN_RESET=rst_n`` holds it for
       ``EQ_OPEN_RESET_CYCLES`` cycles (2) and compares from then on
   * - Unknown values of the reference
     - A free input in every cycle, which the netlist must match
   * - Macros
     - Cut at their pins. Their outputs are inputs that both designs share,
       and their inputs are compared
   * - Clocks
     - One. A block with two clocks is refused
   * - Time limit
     - ``EQ_OPEN_TIME``, 1,800 s by default

A pass proves the two designs alike from the all-zero start only, so it is
a weaker claim than a pass of the checker. A run that reaches its time
limit, or that ends undecided, has no verdict.

.. list-table:: Open sequential check on the release 1.0 tree
   :header-rows: 1

   * - Block
     - Netlists
     - Make target
     - Result
   * - ``ets_regs``
     - Synthesized against the reference
     - ``make equiv-open-ets_regs EQ_OPEN_TIME=1500``
     - no verdict, time limit reached (1,500 s)
   * - ``ets_regs``
     - Synthesized against laid-out
     - ``make equiv-open-syn-pnr-ets_regs EQ_OPEN_TIME=900``
     - equivalent from the all-zero start (716 s, of which 302 s proof)
   * - ``ets_timebase``
     - Synthesized against the reference
     - ``make equiv-open-ets_timebase EQ_OPEN_TIME=600``
     - the designs differ in the first cycle after the start
   * - ``ets_timebase``
     - Synthesized against the reference, reset held
     - ``make equiv-open-ets_timebase EQ_OPEN_TIME=600 EQ_OPEN_RESET=rst_n``
     - no verdict, undecided (319 s)

The checker proves the same ``ets_timebase`` netlist equivalent, so the
difference from the all-zero start is not a fault of the netlist. The
all-zero start of the reference is not a start of the netlist, likely
because synthesis replaces registers whose value after reset never changes
by that value. Against the reference the open check therefore needs the
reset, and with it the proof did not finish on the smallest unit tried.
The open check proved no netlist that the checker had not.

Gate-level simulation
---------------------

Netlists are simulated with the ASAP7 cell models of the platform, without
their timing checks, and with the project's own models of the RAM macros.
A netlist has no start values, so every register starts unknown, and only
the resets make it known. The top-level testbench on a netlist defines
``ETS_GLS``, which leaves out the crossing faults that force signals
inside the RTL, so a test that arms such a fault fails on a netlist.

Netlist of the whole
~~~~~~~~~~~~~~~~~~~~

``make gls-reset-x`` (``dv/gls/tb_reset_x.sv``) holds every reset for 40
core cycles, then checks every control output (``pps_out``, ``irq``,
``alarm``, the AXI4-Lite ready and valid outputs, ``m_axi_awvalid``,
``m_axi_wvalid``, ``m_axi_bready``) in each of 200 core cycles. ``make
gls-top`` runs top-level tests (``GLS_TESTS``, by default ``smoke`` and
``one_port``) on the netlist.

No gate-level run was made on the tree as submitted. The runs below were
made on the netlists of earlier trees, each named in the table.

.. list-table:: Gate-level runs of the synthesized ``ets_top``
   :header-rows: 1

   * - Run
     - Netlist
     - Result
   * - ``make gls-reset-x``
     - full size, ``make synth-ets_top SYN_PIN_TREES=8`` at commit 3885dce
       (1,307,928 cells)
     - pass, every control output known in the 200 cycles (46 s, 2.5 GB)
   * - ``make gls-top``, ``smoke`` on seed 1
     - the same
     - not finished. It passed its first register checks in 216 s, in
       which it reached 0.13 % of the simulated time of the RTL run, so it
       would have needed about 45 hours
   * - ``make gls-reset-x ETS_SIZE=reduced``
     - reduced size, ``make synth-ets_top ETS_SIZE=reduced`` at commit
       d26a2aa (578,657 cells)
     - pass, every control output known in the 200 cycles
   * - ``make gls-top ETS_SIZE=reduced``, ``smoke`` on seed 1
     - the same
     - pass, 4 checks: the ID read in the first cycle after the core
       reset, the scratch register, port 0 locked, and 9 records that match
       the model with no frame unaccounted (108 s)
   * - ``make gls-top ETS_SIZE=reduced``, ``one_port`` on seed 1
     - the same
     - pass, 2 checks: port 0 locked, and 36 records that match the model
       with no frame unaccounted (125 s)

Unit netlists
~~~~~~~~~~~~~

Because the full-size netlist cannot run a top-level test in reasonable
time, the unit testbenches of the receive front end, port crossing, port
queue, merge and DMA writer also run on their synthesized unit netlists.
The port crossing and the port queue share one testbench, so ``gls-queue``
runs both netlists together, and ``gls-rx-queue`` runs the front end,
crossing and queue testbench on all three. A missing unit netlist is
synthesized first. After an RTL change you must run ``make synth-UNIT``
again yourself, because the runs do not rebuild a netlist that exists.

Synthesis flattens each interface port into one port per modport member
and each array or struct into one vector. ``dv/gls/gls_wrap.py`` writes a
wrapper with the RTL module's name, parameters and ports around the
renamed netlist, so each testbench instantiates the netlist unchanged. The
wrapper also does the following:

* It stops the run when a parameter differs from its default, because the
  netlist was built at the defaults.
* It passes every output to the testbench 10 ps after the netlist drives
  it. The cell models switch a register in zero time, where an RTL register
  switches in the nonblocking region, so without the delay a testbench that
  samples an output at a clock edge could see the value after the edge.
* It checks the control outputs (every one-bit output and the outputs named
  state, status or ``*_free``) at each clock edge once every reset input is
  high, and fails the run on an unknown bit. The beat markers ``first`` and
  ``last`` of a record port are checked only while its ``valid`` is high.

The netlist build of each testbench is the RTL build with ``ETS_GLS``
defined, the file list in ``dv/gls/``, no bound checker modules and no
random start state. Each testbench also passes on the RTL with
``ETS_GLS`` defined, which shows that the port equivalents below hold
there.

.. list-table:: Unit testbenches on their netlists, seed 1
   :header-rows: 1

   * - Testbench
     - Netlists
     - Result
     - Tree
   * - ``make gls-rx``
     - ``ets_rx_frontend``, 17,814 cells
     - pass, 38,760 checks, 5 control outputs known at 71,112 edges (1 s)
     - d559427
   * - ``make gls-queue``
     - ``ets_port_cdc``, 28,890 cells, and ``ets_port_queue``, 40,063
       cells
     - pass, 38,900 checks, 13 and 19 control outputs known at every edge
       after reset (41 s)
     - 132f2b6
   * - ``make gls-rx-queue``
     - ``ets_rx_frontend``, ``ets_port_cdc`` and ``ets_port_queue``
     - pass, 3,021 checks, every control output known at every edge after
       reset (5 s)
     - 132f2b6
   * - ``make gls-merge``
     - ``ets_merge``, 47,203 cells
     - pass, 126 checks, 27 control outputs known at 40,163 edges (8 s)
     - release 1.0
   * - ``make gls-dma``
     - ``ets_dma``, 40,392 cells
     - pass, 73 checks, 9 control outputs known at 51,295 edges (10 s)
     - release 1.0

In each run every control output was unknown just after time zero, except
three of the nine of ``ets_dma``, so the registers did start unknown. The
merge's ``capture.last`` and ``violation.last`` are unknown after reset
while ``valid`` is low.

Checks in the netlist build
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every bound checker module is left out, because it binds into RTL
internals. A check that reads a signal inside the block reads a port
equivalent instead where the specification gives one, or is left out.

.. list-table::
   :header-rows: 1

   * - Testbench
     - RTL build
     - Netlist build
   * - rx, rx-queue
     - Port 5, and port 3
     - Port 0, the port that synthesis builds
   * - rx
     - The drop counter is forced near its top at the first drop of the
       ``saturate`` case, and the drops field must then read all ones
     - Left out, because the netlist keeps no counter to force. The case
       runs with the ordinary check of the drops field
   * - queue
     - Record queue fill (``record_count_q``)
     - Start tokens popped while the port is up, less merge pops and
       aborts, counted from zero whenever the port is down and empty
   * - queue
     - Both start offers held (``offer_count_q`` = 2)
     - A start offer waits, and the queue takes no start token that the
       crossing shows
   * - queue
     - Records offered to the merge, and records owed an end descriptor
     - ``mrg.head_valid``
   * - queue
     - One start token discarded with its end still to come, and no record
       owed
     - The start FIFO is empty and the queue holds no record
   * - queue
     - Crossing lost, and the crossing's drain closed
     - ``rd.rx_reset``, and a ``rd.drain_close`` pulse seen since the
       crossing was last ready
   * - queue
     - No started record and an idle payload engine when the crossing
       returns, header writes meeting a pending payload line, and the SFD
       drop count held on the receive side over a reset
     - Left out, because none has a port equivalent. The drops behind the
       last one are still checked in the next record
   * - merge
     - Violation FIFO of 16 units, filled by 20 records
     - The default of 256 units, filled by 136 records, with the waits
       around it scaled to the count
   * - merge
     - Picks counted at the pick handshake
     - Counted by ``xtap.emit_valid``, which follows each pick (shown only)
   * - merge
     - The cycle of the step record's write into the capture FIFO
     - Taken as the cycle before ``time_in.step_record_pending`` falls,
       which the specification gives. The check that the flag falls in the
       cycle after the write is therefore left out
   * - merge
     - No pop to any port in reset, read at the record reader
     - Read at the port pops
   * - dma
     - Violation slots held
     - Counted from the write address of each violation burst to its
       response. A slot taken before its address is accepted is not seen
   * - dma
     - The ring's half-beat position, which sizes one record of
       ``ring_wrap``
     - Bit 5 of the ring's head, which equals the write position once the
       ring is idle
   * - dma
     - The capture ring enabled
     - ``capture.stopped`` low, because a ring that is not enabled reports
       stopped

Not run again
-------------

The final runs on the tree as submitted were ``make synth``, ``make pnr``,
the layouts of the time base and the reduced whole after their settings
changed, and the equivalence checks of the five units named under Results
of the checks. These figures above were not measured again on that tree:

* The layout of ``ets_top`` at full size, placed only at commit 3885dce,
  with its stages, its setup after detailed placement and the estimate of
  its routing memory. It has not been routed, and neither of its netlists
  was checked for equivalence.
* The reduced whole's equivalence. Its synthesized netlist was not
  checked on the tree as submitted, and its routed netlist gave no verdict
  at commit d26a2aa (``EQ_BUDGET=1800``).
* The equivalence checks of the nine other units, on the trees named in
  the table (the receive front end, port crossing and port queue at
  commit d26a2aa, the phase unit at commit 1cc8220, the stream table and
  register block at commit 1704357, the statistics unit at commit
  d2e5e31, and the merge and DMA writer on the release 1.0 tree, the merge
  also at commit 0123cde). The RTL of the phase unit, merge and DMA
  writer, and the shared package, have changed since some of these checks.
* The flat checks of the synthesized gate engine, checker and cross-tap
  matcher against the RTL, and the checks in parts of the checker and the
  cross-tap matcher, on the trees named in the table.
* The checks with the x taken as don't care, and the open sequential
  check, on the release 1.0 tree.
* Every gate-level run, on the netlists named under Gate-level
  simulation: the full size at commit 3885dce, the reduced size at commit
  d26a2aa, ``make gls-rx`` at commit d559427, ``make gls-queue`` and
  ``make gls-rx-queue`` at commit 132f2b6, and ``make gls-merge`` and
  ``make gls-dma`` on the release 1.0 tree.
* The misses given as reasons for the settings under Port delays from the
  clock tree, Hold margins, Pins and RAM macros. Each was measured before
  its setting was made, on trees from before release 1.0 up to commit
  777c471, except those of the time base and the reduced whole, which were
  measured on the tree as submitted.
