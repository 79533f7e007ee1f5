Layout
======

Each block is placed and routed by the stock OpenROAD-flow-scripts flow on
the ASAP7 platform. The flow starts from the netlist that synthesis wrote
for the block (``make synth-BLOCK``) and reads the constraint file that
synthesis used, so the clocks, the crossing bounds and the port delays are
the same in both steps. The settings are in ``syn/config.mk``, one file for
every block, and the hooks that it names are in ``syn/pnr/``. The tools
that run each step and their versions are listed in ``tools/README.rst``.

Running it
----------

.. list-table::
   :header-rows: 1

   * - Target
     - What it does
   * - ``make pnr``
     - Every unit, two at a time, each under ``nice`` and a time limit
       (``PNR_TIME_LIMIT``, 3,600 s by default), then the summary
   * - ``make pnr-BLOCK``
     - One block, such as ``make pnr-ets_timebase`` or ``make pnr-ets_top``,
       from the netlist in ``build/syn/BLOCK/``
   * - ``make pnr-summary``
     - The summary of the layouts present
   * - ``make equiv``, ``make equiv-BLOCK``
     - Equivalence of each synthesized unit netlist with its RTL
   * - ``make equiv-pnr``, ``make equiv-pnr-BLOCK``
     - Equivalence of each laid-out netlist with its RTL
   * - ``make gls``
     - Gate-level simulation of the synthesized ``ets_top``
       (``gls-reset-x`` and ``gls-top``)
   * - ``make gls-units``, ``make gls-rx``, ``gls-queue``, ``gls-merge``,
       ``gls-dma``
     - The unit testbenches on their synthesized unit netlists

You must synthesize a block before you lay it out. A layout writes its
results, reports and logs into ``build/pnr/BLOCK/``, and the summary reads
them again, so ``make pnr-summary`` can be run at any time.

Settings
--------

.. list-table::
   :header-rows: 1

   * - Setting
     - Value
   * - Platform
     - ``asap7``, regular threshold voltage cells
   * - Corners
     - ``WC`` (slow) for setup, ``BC`` (fast) for hold, both with the macro
       Liberty files
   * - Core utilization, aspect ratio, margin
     - 40 %, 1, 2 µm
   * - Placement density
     - 0.60
   * - Pins
     - Every second routing track of the die edge, and every track for
       ``ets_regs``, whose 6,459 pins do not fit every second track at 40 %
       utilization
   * - Macro halo
     - 2 µm on each side, and 8 µm on the pin edge of each
       ``fakeregfile_128x64`` (see RAM macros below)
   * - Hold repair margin
     - none, and 20 ps for ``ets_regs`` (sign-off times hold against zero)
   * - RAM macros
     - ``fakeram7_256x256``, ``fakeram_256x64``, ``fakeregfile_128x64`` and
       ``fakeregfile_32x46``, with their LEF and Liberty views. The LEF view
       of ``fakeregfile_128x64`` is read with its M4 obstruction extended
       to the pin edge (see RAM macros below)

Note that the resets fan out without buffers until the placed design is
resized. The reset sources (the reset ports of a block and the last stage
of every reset synchronizer in ``ets_top``) are therefore made false paths
at the start of the floorplan and of both global placement steps, and the
exception is removed again at the end of each of those steps. Only data
pins are timed before placement, and the constraints that each step writes
are those of synthesis. From the resize step on, every path is timed.

The port delays of a unit are counted from the clock edge at the clock
port, as synthesis reads them, until the clock tree is built. Before clock
tree synthesis ``syn/pnr/io_reference.tcl`` sets each port delay again,
counted from the clock's arrival at the register nearest the core center,
because in the whole design the flop on the other side of a port hangs on
the same tree. Without this, hold repair pads every input by the insertion
delay of the tree (about 450 ps at ``WC`` in ``ets_stream_table``), and the
padding then misses setup. Ports that are also ports of the top
(``s_axil_*``, ``m_axi_*``, ``pps_in``, ``pps_out``, ``irq``, ``alarm*`` and
the receive taps ``rx_valid``, ``rx_data*``, ``rx_ctrl*``)
keep their delays from the edge. The timer gives no reconvergence credit
between the reference pin and a register on the same branch of the tree,
so paths through the ports are timed a few tens of picoseconds
pessimistically, at both corners.

Sign-off figures
----------------

After the final report of the flow, ``syn/pnr/signoff.tcl`` writes
``signoff.rpt`` and ``signoff_power.rpt`` into the block's report folder.
``syn/pnr/pnr_report.py`` reads them and prints one block at a time. The
figures are listed below.

.. list-table::
   :header-rows: 1

   * - Figure
     - Source
   * - Worst setup slack and total negative slack, per clock
     - Every endpoint of the clock at the ``WC`` corner, with propagated
       clocks and parasitics from global routing
   * - Worst hold slack, per clock
     - Every endpoint of the clock at the ``BC`` corner
   * - DRC count
     - Faults in the detailed router's report (``5_route_drc.rpt``)
   * - Antenna count
     - Nets that ``check_antennas`` reports on the final layout
   * - Core area, utilization
     - Core area of the floorplan, and the area of cells and macros over
       it, without tap and fill cells
   * - Macro count
     - Instances whose master is a block
   * - Power
     - ``report_power`` at ``WC`` with the flow's default activity, since no
       simulation activity is read

The script fails when the flow stopped, when a report or one of its
sections is missing, and when a line cannot be read. A block passes when
every clock meets setup at ``WC`` and hold at ``BC`` and both fault counts
are zero. Any other block is listed with its misses.

RAM macros
----------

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

Only ``fakeregfile_128x64`` leaves M4 open between the end of its pins
and stripes that begin 0.024 µm beyond them. The router then ends some pin
wires a few nanometres past the pin, inside the end-of-line keep-out of M4
towards the stripe. Two settings, both in ``syn/config.mk`` for the blocks
that hold this macro (``ets_port_queue``, ``ets_xtap``, ``ets_gate_engine``
and ``ets_top``), make these blocks route clean:

* The layout reads a copy of the abstract whose M4 obstruction starts at
  the pin edge, as that of the ``fakeram7`` macros does. The copy is
  written into the layout's own folder by ``syn/pnr/cover_pin_edge.py``.
  It obstructs more than the original, so a layout that is clean against
  the copy is clean against the original as well.
* The macro placer gives each such macro a halo of 8 µm on its pin edge
  (``syn/pnr/macro_pin_halo.tcl``, ``ETS_PIN_HALO``) and the common 2 µm
  on its other sides, so every pin edge faces a channel of at least 10 µm.
  With the common halo most pin edges of ``ets_xtap`` faced the next macro
  across 2.1 µm to 2.8 µm.

Neither setting costs core area, because the core is sized from the
utilization of cells and macros. The halo takes rows from the cells
instead: in ``ets_xtap`` the macros left 39,762 µm² of rows for
16,182 µm² of cells, against 68,130 µm² with the common halo. No RAM
wrapper changed, and every RAM still maps onto the macro it used before.

The settings were found on ``ets_xtap``, whose 96 macros showed the fault
most clearly. The layouts below ran on the current tree with ``make
pnr-ets_xtap``. Each of the first two was stopped during detailed routing
once its count stopped falling.

.. list-table:: Detailed routing of ``ets_xtap`` under three settings
   :header-rows: 1

   * - Settings
     - Violations after the first route
     - Violations at the end
     - Result
   * - Common 2 µm halo, and a routing obstruction on M4 over the open
       strip (0.024 µm to 0.1 µm) of each macro
     - 74,354
     - 49,678 after two passes
     - stopped
   * - 8 µm halo on the pin edge
     - 25,036
     - 8,603 after four passes
     - stopped
   * - 8 µm halo on the pin edge and the abstract obstructed to its pin
       edge
     - 11,838
     - 0 after five passes
     - routed clean, sign-off figures below

In the second trial 7,841 of the 9,378 violations after its second pass
were M4 spacing faults between a pin wire of a ``fakeregfile_128x64`` and
the macro's own fixed shapes 0.048 µm from the pin edge. Every pin of
those macros was on an M4 track. The count varied from 0 to 229 a macro,
in groups of macros with nearly equal counts, and it did not follow the
width of the channel in front of the pins. The first trial began with
almost three times the 27,053 violations of the base tree's layout with
the common settings. Its obstruction abuts the pin ends, which likely
added faults, but that was not separated from the change of tree. The
abstract without the wide halo was not tried on ``ets_xtap``.

``ets_port_queue`` routed clean on the current tree with the common
settings alone (setup slack 318.4 ps at ``WC``, hold slack 9.4 ps at
``BC``): its four ``fakeregfile_128x64`` macros were placed in two pairs
whose pin edges face each other across 4.9 µm, and each of the 782 pin
wires reaches its pin on M4 from outside the macro. The results below are
those of the layout with both settings.

Results
-------

The ten units below were laid out on the current tree, which holds the
crossing drain, the loss sums, the integrator clamp and the timing work,
each from the netlist that ``make synth-BLOCK`` wrote on that tree and with
the settings above. They ran one or two at a time with two cores each, on
a shared machine whose load average was between 20 and 40 on 8 cores.

.. list-table:: Unit layouts on the current tree, measured by ``make pnr-BLOCK`` and ``make pnr-summary``
   :header-rows: 1

   * - Block
     - Clock
     - Setup WNS at WC (ps)
     - TNS at WC (ps)
     - Hold WNS at BC (ps)
     - DRC, antenna
     - Core (µm²)
     - Utilization
     - Macros
     - Power at WC (mW)
     - Result
   * - ``ets_rx_frontend``
     - ``clk``
     - 939.8
     - 0
     - 9.8
     - 0, 0
     - 4,614.7
     - 47.9 %
     - 0
     - 0.81
     - pass (100 s)
   * - ``ets_port_cdc``
     - ``core_clk``
     - 291.4
     - 0
     - 17.0
     - 0, 0
     - 11,328.2
     - 44.2 %
     - 0
     - 2.57
     - pass (120 s)
   * - 
     - ``rx_clk``
     - 1,214.4
     - 0
     - 11.0
     -
     -
     -
     -
     -
     -
   * - ``ets_merge``
     - ``clk``
     - 120.9
     - 0
     - 22.8
     - 0, 0
     - 56,095.1
     - 43.3 %
     - 6
     - 19.70
     - pass (301 s)
   * - ``ets_dma``
     - ``clk``
     - 198.5
     - 0
     - 11.1
     - 0, 0
     - 21,218.3
     - 44.0 %
     - 33
     - 107.00
     - pass (165 s)
   * - ``ets_port_sync``
     - ``core_clk``
     - 62.9
     - 0
     - 17.8
     - 0, 0
     - 3,766.4
     - 44.0 %
     - 0
     - 2.10
     - pass (86 s)
   * - 
     - ``rx_clk``
     - 1,733.7
     - 0
     - 12.6
     -
     -
     -
     -
     -
     -
   * - ``ets_phase``
     - ``clk``
     - 153.0
     - 0
     - 12.2
     - 0, 0
     - 7,539.8
     - 43.0 %
     - 0
     - 9.99
     - pass (122 s)
   * - ``ets_timebase``
     - ``clk``
     - 230.4
     - 0
     - 7.3
     - 0, 0
     - 1,758.2
     - 50.7 %
     - 0
     - 1.59
     - pass (75 s)
   * - ``ets_checker``
     - ``clk``
     - 85.8
     - 0
     - 2.1
     - 0, 0
     - 41,907.8
     - 46.7 %
     - 12
     - 80.60
     - pass (405 s)
   * - ``ets_regs``
     - ``clk``
     - 64.4
     - 0
     - 15.1
     - 0, 0
     - 13,642.7
     - 59.6 %
     - 0
     - 11.80
     - pass (258 s)
   * - ``ets_stream_table``
     - ``clk``
     - 33.2
     - 0
     - 18.1
     - 0, 0
     - 462,723.7
     - 40.4 %
     - 68
     - 113.00
     - pass (454 s)

Every one of the ten meets setup at ``WC`` and hold at ``BC`` with no
router or antenna fault. ``ets_stats`` was not laid out, and the three
units below were laid out on the base tree (the tree before the crossing
drain, the loss-sum and the timing changes) and not again.

.. list-table:: Unit layouts on the base tree, measured by ``make pnr-BLOCK`` and ``make pnr-summary``
   :header-rows: 1

   * - Block
     - Clock
     - Setup WNS at WC (ps)
     - TNS at WC (ps)
     - Hold WNS at BC (ps)
     - DRC, antenna
     - Core (µm²)
     - Utilization
     - Macros
     - Power at WC (mW)
     - Result
   * - ``ets_port_queue``
     - ``clk``
     - none
     -
     - none
     - 427 (one short), 0
     -
     -
     - 8
     -
     - miss, stopped in the final report (273 s)
   * - ``ets_xtap``
     - ``clk``
     - none
     -
     - none
     - 7,766 after five passes
     -
     -
     - 96
     -
     - miss, stopped in detailed routing
   * - ``ets_gate_engine``
     - ``clk``
     - none
     -
     - none
     - 17,108 after five passes, nets unrouted
     -
     -
     - 130
     -
     - miss, stopped in detailed routing (930 s)

Receive-side hold
~~~~~~~~~~~~~~~~~

On the base tree ``ets_rx_frontend`` missed hold at ``BC`` by 130.9 ps on
280 of its outputs (``wr.start`` and ``wr.end_desc`` bits). Its unit
budget asked every port to hold for 0.05 of the period after the clock,
320 ps at 6.4 ns, which is about 400 ps counted from the clock tree at
``BC``, and hold repair stopped at its buffer limit. In the whole design
these outputs end at the write port of the port crossing, on flops of the
same receive clock tree, and ``syn/ets_top.sdc`` asks that path only for
the hold of the receiving flop. The margin of a unit budget stands for the
skew between the two units' branches of the tree, which does not grow with
the period. The receive-side ports of ``ets_rx_frontend``,
``ets_port_cdc`` and ``ets_port_sync`` therefore take the 94 ps of the
core ports for their minimum delays, on inputs and outputs alike, and the
receive taps keep the budget of the top. With that, hold repair inserted
2,500 buffers in the front end (2,346 after clock tree synthesis and 154
after global routing), and the unit meets hold by 9.8 ps.

Register block
~~~~~~~~~~~~~~

On the base tree ``ets_regs`` missed setup by 96.1 ps on its six window
strobes, which the unit budget gave no time between the hit and the
strobe. The window budget of ``doc/spec/synthesis.rst`` now splits that
cycle along the path from the address to the strobe, and every endpoint of
the unit meets setup.

The first layout on this tree then missed hold at ``BC`` by 4.1 ps on 91 of
its configuration outputs (``cfg.sched`` and ``cfg.port`` bits), each of
which takes several hold buffers. Hold repair after clock tree synthesis
stopped at its buffer limit after 10,263 buffers, repair after global
routing brought the worst to 0.05 ps with 6,407 more, and the final layout
was 4.1 ps short. ``syn/config.mk`` now sets a hold margin of 20 ps for the
repair in this unit alone, and sign-off still times hold against zero. The
second layout, in the table, inserted 22,523 hold buffers (10,261 and
12,262) and meets hold by 15.1 ps and setup by 64.4 ps.

Merge
~~~~~

On the base tree ``ets_merge`` missed setup on six outputs that its inputs
reached without a register (``port[7].rd_data`` to ``xtap.record_ready``
by 416.4 ps, ``port[2].head_valid`` to ``xtap.emit_port`` and
``xtap.emit_valid``, and ``time_in.step`` to
``time_in.step_record_pending``). Since the merge and DMA work, the merge
sends the sequence number to the cross-tap matcher from flops and takes a
timeout record into a holding register whose ready comes from a flop, so
the first two of these paths no longer exist. The step handshake keeps its
one gate. Its budget matches the top, where the time base drives
``step`` from a flop and registers ``step_record_pending`` on entry, so
both ports get the delay of a register. Every endpoint now meets, the
worst by 120.9 ps.

Clock tree reference
~~~~~~~~~~~~~~~~~~~~

The first layouts of ``ets_stream_table`` and ``ets_regs`` on the base
tree counted the port delays from the clock edge throughout.
``ets_stream_table`` then missed setup by 33.1 ps on
``lookup.lookup_valid`` to ``s1_key``, where hold repair had put about 30
buffers, and ``ets_regs`` missed by 69.3 ps on its window strobes. Every
layout above counts the port delays from the clock tree.

Units that do not route clean
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The units with ``fakeregfile_128x64`` macros and the statistics unit were
laid out again on the current tree, from netlists that ``make
synth-BLOCK`` wrote on it, with the settings of RAM macros above, one at a
time with two cores on a machine whose load average was between 20 and 35.
On the base tree ``ets_xtap`` and ``ets_gate_engine`` stopped in detailed
routing (7,766 and 17,108 faults after five passes), and ``ets_port_queue``
was routed with 427 faults, one of them a short, so the final report of
the flow refused it. Nearly all of those faults lay at the pin edge of the
``fakeregfile_128x64`` macros.

``ets_xtap`` (115,714 cells, 96 macros) and ``ets_port_queue`` (37,486
cells, 8 macros) pass. The detailed routing of ``ets_xtap`` ends clean
after five passes, and the unit meets setup at ``WC`` by 147.6 ps and hold
at ``BC`` by 14.1 ps, in 620 s. ``ets_port_queue`` meets setup by 318.7 ps
and hold by 10.2 ps, in 144 s.

``ets_gate_engine`` (72,834 cells, 130 macros) now routes clean as well,
with 7,615 violations after the first route and none after five passes,
but it misses setup at ``WC`` by 166.3 ps (TNS -112,820 ps, 1,039 failing
endpoints) and hold at ``BC`` by 7.2 ps (13 endpoints). Of the failing
setup endpoints 1,030 are reached from the input ``port_state`` and 8 from
``time_in.now``. The unit budget gives these inputs half of the period,
and from the clock tree on the remaining 938 ps must cover the input's
fan-out into the schedule controller (the worst path ends at
``u_control.u_schedule.oper_base``). One register path misses, by 9.9 ps,
from the row register of the list RAM's read mux (``u_list``) to
``u_prep.running``. The hold misses are outputs of ``u_control`` to the
``ctl_port`` output, against the minimum output delay of the unit budget,
as in ``ets_rx_frontend``. Synthesis alone met the clock by 19 ps by its
estimate of the layout.

``ets_stats`` (106,278 cells, 207 ``fakeram7_256x256`` macros at 4,096
streams) was laid out for the first time. Its core is 1.48 mm², and it
routes clean in its first route. It meets hold at ``BC`` by 1.8 ps and
misses setup at ``WC`` by 139.9 ps (TNS -3,616.8 ps) on 56 endpoints, all
reached from inputs: ``st.update_port`` (32), ``st.event_add`` (16) and
``st.ring_lost`` (8), which the unit budget gives half of the period.
Every register-to-register path meets, the worst by 104.8 ps. The layout
took 2,676 s, of which global placement took 438 s, clock tree synthesis
366 s, global routing 482 s and detailed routing 614 s. Global routing
peaked at 7.7 GB and detailed routing at 5.8 GB.

Whole design
------------

``ets_top`` is laid out at full size (4,096 streams, every RAM macro) from
the netlist of ``make synth-ets_top`` on the tree as submitted for release
1.0, with 1,273,839 cells, 358,486 registers and 616 macros. Each stage ran
on its own (``make pnr-ets_top PNR_STAGE=...``, see the table at the end
of this section) with 2 cores, only once 12 GB of the machine's memory were
available, and under a time limit. The wall time and peak memory of each
stage are those that ``/usr/bin/time -v`` reports for its call. The
layout stops in global placement with pins, which did not finish in the
time left, so resize, detailed placement, the clock tree and routing were
not run and there is no timing of the whole at ``BC`` after a clock tree.

.. list-table:: Stages of the whole design, measured by ``make pnr-ets_top PNR_STAGE=...``
   :header-rows: 1

   * - Stage
     - Wall time
     - Peak memory
     - Result
   * - Netlist read into the database
     - 11 s
     - 2.0 GB
     - done
   * - Floorplan
     - 161 s
     - 7.1 GB
     - done. Die 1,681.9 µm by 1,681.9 µm, core 2,814,493 µm², 40 %
       utilization (1,128,480 µm² of cells and macros)
   * - Macro placement
     - 165 s
     - 4.3 GB
     - done. All 616 macros placed, 258 of them with the 8 µm halo on their
       pin edge. The macros leave 1,222,738 µm² of rows for 185,566 µm² of
       cells
   * - Tap cells
     - 6 s
     - 1.5 GB
     - done, 108,484 tap cells and 68,280 end caps
   * - Power grid
     - 46 s
     - 3.8 GB
     - done. The grid generator reported more than 1,000 vias that it
       removed between M2 and M5 and more than 1,000 places where it
       inserted no via between M4 and M5, and then stopped reporting them
   * - Global placement without pins
     - 79 s
     - 2.6 GB
     - done, overflow 0.099, 28.1 m of wire by half perimeter
   * - Pin placement
     - 12 s
     - 2.6 GB
     - done
   * - Global placement with pins
     - stopped after 20 min
     - 13.0 GB, sampled while it ran
     - not finished, not a pass (exit 124). It was stopped when the time
       set aside for the layout ran out, which left it 20 minutes rather
       than the 60 minutes allowed a stage. After 393 iterations the
       overflow was 0.18 to 0.25 between the timing-driven passes (target
       0.10) and 0.146 to 0.153 at each of the last five of them, whose
       worst setup slack at ``WC`` was -1.08 ns to -1.37 ns

Synthesis of the tree took three runs. The first two were stopped by the
machine's out-of-memory handler (exit 137) at 5.3 GB and 6.4 GB, while
other jobs held the rest of its 23 GB, and the third finished in 15.4 min
and 8.2 GB (``doc/spec/synthesis.rst``).

The floorplan stage times setup at ``WC`` before placement, with ideal
clocks and wire load models. After its own repair, the worst slack is
-2,071.0 ps (TNS -70,855.5 ps, 224 endpoints), from ``u_dma.rd_job`` to
the read address of the capture ring's stage RAM
(``u_dma.u_capture_ring.u_stage``), a net that is still unbuffered. Every
receive clock meets its 6.4 ns, the worst (``rx_clk_7``) with a least
period of 4.65 ns. Hold at ``BC`` with ideal clocks misses by 60.2 ps at
the ``irq`` output, after 2,553 hold buffers. These figures come before
placement, the clock tree and the resizer's repair of fan-out, and do not
decide whether the whole meets its clocks.

The macro placer warns that about 171 wires more than the channels between
the macros hold must pass between them, so global routing may fail, and
that 2 pieces of rows between macros may be out of reach of the power
straps. The stages that would show either effect, global routing and
detailed placement, have not run.

The macro locations are kept in ``syn/pnr/ets_top_macros.tcl``, which
``make macro-placement`` writes from the macro placement stage of ``make
pnr-ets_top``. It holds one ``place_macro`` command per macro and is not
read by the flow.

The stages after global placement have no measured figures for the whole.
The figures below are estimates from unit layouts, scaled by the cell
count of the whole. They are not measurements, and the memory of the flow
need not grow in proportion to the cells.

.. list-table:: Estimate of the peak memory of the later stages of the whole, by proportion
   :header-rows: 1

   * - Unit layout
     - Cells
     - Stage
     - Peak memory
     - Scaled to 1,273,839 cells
   * - ``ets_xtap``
     - 115,714
     - detailed routing
     - 3 GB
     - about 33 GB
   * - ``ets_stats``
     - 106,278
     - global routing
     - 7.7 GB
     - about 92 GB
   * - ``ets_stats``
     - 106,278
     - detailed routing
     - 5.8 GB
     - about 70 GB

Every estimate is above the 23 GB of the machine. The whole also holds
the ``fakeregfile_128x64`` macros of ``ets_xtap``, ``ets_gate_engine`` and
the eight port queues, which route clean in the unit layouts above only
with the settings given under RAM macros, and ``syn/config.mk`` applies
them to ``ets_top`` as well.

You can run the layout of the whole one stage at a time, so that the
memory and time of each stage can be read from its own log. The first call
starts from the netlist, and each later call adds ``PNR_RESUME=1`` and
keeps the stages already done. The ``do-`` goals of the flow run one step
without checking the steps before it.

.. list-table::
   :header-rows: 1

   * - Stage
     - ``PNR_STAGE``
   * - Netlist read into the database
     - ``do-1_synth`` (without ``PNR_RESUME``)
   * - Floorplan
     - ``do-2_1_floorplan``
   * - Macro placement
     - ``do-2_2_floorplan_macro``
   * - Tap cells, power grid
     - ``do-2_3_floorplan_tapcell``, then
       ``"do-2_4_floorplan_pdn do-2_floorplan do-2_floorplan.sdc"``
   * - Global placement, pin placement, global placement with pins
     - ``do-3_1_place_gp_skip_io``, ``do-3_2_place_iop``, ``do-3_3_place_gp``
   * - Resize, detailed placement
     - ``do-3_4_place_resized``, then
       ``"do-3_5_place_dp do-3_place do-3_place.sdc"``
   * - Clock tree, global routing, detailed routing
     - ``do-cts``, ``do-5_1_grt``, ``do-5_2_route``

Each unit is also laid out on its own, from its own floorplan and its
own constraint file of synthesis, with the one configuration in
``syn/config.mk`` (see Results and Units that do not route clean above).
The floorplan of every unit has a core sized for 40 % utilization of its
cells and macros, an aspect ratio of 1 and a 2 µm margin, with its macros
placed by the flow's macro placer and its pins placed by the flow's pin
placer on M4 and M5, every second track. ``ets_regs`` has its pins on
every track, and ``ets_checker`` on every track of M4 to M7. The unit
floorplans do not share the floorplan of the whole, and until the whole
is routed the paths between units, those from an input straight to an
output among them, are timed only against the budget of each unit.

Equivalence
-----------

The equivalence checker compares each netlist with a reference written from
the RTL of its block, with the macros compared at their pins. Registers are
matched freely (mode ``replace``), and an unknown value of the reference
must be matched for every value it can take, which is stricter than
treating it as a don't-care. For the two-clock units the check of glitches
and clock crossings is off, so the crossings are not checked here. The
budget is 900 s and two threads a block.

A check can also hold the reset of the block (``make equiv-BLOCK
EQ_RESET=rst_n``, for ``EQ_RESET_CYCLES`` cycles, 2 by default) before it
compares. The designs are then compared from the end of that reset on, so
such a pass says nothing about a netlist that is never reset. It is used
where the checker found no relation between the registers without it.

Synthesis also writes the design at its inner stages into
``build/syn/BLOCK/stages``, and the check of the synthesized and of the
laid-out netlist reads them as hints, which lead the checker from the
registers of the RTL to those that synthesis merged, dropped or recoded.
The hints guide the search only, and nothing in them is taken as proved. A
block synthesized without them is checked without hints, and the check
says so. For the checker, the merge, the DMA writer and the register block
the check did not follow the stages to their end within the budget, as its
report says, and searched on without them.

.. list-table:: Equivalence on the current tree, measured by ``make equiv-BLOCK`` and ``make equiv-pnr-BLOCK``, with hints
   :header-rows: 1

   * - Block
     - Synthesized netlist
     - Laid-out netlist
   * - ``ets_rx_frontend``
     - equivalent (10 s)
     - equivalent (11 s)
   * - ``ets_port_cdc``
     - equivalent (16 s)
     - equivalent (16 s)
   * - ``ets_port_sync``
     - equivalent (8 s)
     - equivalent (9 s)
   * - ``ets_timebase``
     - equivalent (7 s)
     - equivalent (6 s)
   * - ``ets_phase``
     - equivalent (26 s)
     - equivalent (26 s)
   * - ``ets_stream_table``
     - equivalent (47 s)
     - equivalent (50 s)
   * - ``ets_dma``
     - inconclusive, no relation found between the registers (610 s); with the reset held, inconclusive, budget spent (897 s)
     - equivalent (19 s)
   * - ``ets_merge``
     - inconclusive, no relation found between the registers (842 s)
     - inconclusive, no relation found between the registers (612 s); with the reset held, inconclusive, budget spent (901 s)
   * - ``ets_checker``
     - inconclusive, budget spent and no relation found between the registers (891 s); with the reset held, inconclusive, budget spent (901 s)
     - equivalent (750 s)
   * - ``ets_regs``
     - inconclusive, no relation found between the registers (766 s)
     - inconclusive, no relation found between the registers (788 s)
   * - ``ets_port_queue``
     - equivalent (107 s)
     - equivalent (16 s)
   * - ``ets_xtap``
     - inconclusive, budget spent (902 s)
     - inconclusive, budget spent (903 s)
   * - ``ets_gate_engine``
     - inconclusive, budget spent (905 s)
     - equivalent (242 s)
   * - ``ets_stats``
     - inconclusive, budget spent (907 s); without hints (``EQ_HINTS=``)
       inconclusive, budget spent (896 s)
     - equivalent (63 s)

Eleven of the fourteen laid-out netlists and seven of the synthesized ones
are equivalent, none of them with the reset held. The laid-out
``ets_checker``, which gave no answer on the base tree, is equivalent with
the hints of synthesis. Its synthesized netlist still gives no answer: the
reference holds 49,246 register bits against 34,292 in the netlist, 14,954
of them found no partner within the budget, and holding the reset did not
help. The laid-out ``ets_dma`` is equivalent while its synthesized netlist
gives no answer, which points at the search rather than at the logic. No
check found a difference. The synthesized ``ets_dma``, ``ets_merge``,
``ets_checker``, ``ets_regs``, ``ets_xtap``, ``ets_gate_engine`` and
``ets_stats`` and the laid-out ``ets_merge``, ``ets_regs`` and ``ets_xtap``
have no verdict, and these are not passes.

On the base tree the synthesized ``ets_stats`` was proved equivalent in
161 s without hints. On the current tree the check of its synthesized
netlist runs out of budget both with and without hints, so the hints are
not what stops it there, while its laid-out netlist is proved. The same
holds for ``ets_gate_engine``. Why the synthesized netlists of these two
units take longer to prove than their laid-out ones was not found.

.. list-table:: Equivalence on the base tree, measured by ``make equiv-BLOCK`` and ``make equiv-pnr-BLOCK``
   :header-rows: 1

   * - Block
     - Synthesized netlist
     - Laid-out netlist
   * - ``ets_xtap``
     - inconclusive, no relation found between the registers (853 s); with the reset held, inconclusive, budget spent (901 s)
     - no sign-off netlist (routing not finished)
   * - ``ets_stats``
     - equivalent (161 s)
     - no layout
   * - ``ets_port_queue``
     - not run on this tree
     - no sign-off netlist (final report stopped)
   * - ``ets_gate_engine``
     - not run on this tree
     - no sign-off netlist (routing not finished)

.. list-table:: Equivalence on the earlier tree, measured by ``make equiv-BLOCK`` and ``make equiv-pnr-BLOCK``
   :header-rows: 1

   * - Block
     - Synthesized netlist
     - Laid-out netlist
   * - ``ets_port_queue``
     - equivalent (542 s)
     - no layout
   * - ``ets_gate_engine``
     - inconclusive, budget spent (953 s)
     - no layout

The earlier runs had no thread limit. A result other than equivalent is not
a pass. An inconclusive block has no verdict, because its budget ran out or
because the checker found no relation between the registers. The checker
reads no reset unless it is named, so a netlist whose registers come up in
states that the RTL never reaches after reset can leave it with no
relation. Holding the reset gave no answer within the budget either for
``ets_xtap``, the synthesized ``ets_dma`` and ``ets_checker`` and the
laid-out ``ets_merge``.

Gate-level simulation
---------------------

Netlists are simulated with the ASAP7 cell models of the platform, without
their timing checks, and with the project's own models of the RAM macros.
A netlist has no start values, so every register starts unknown, and only
the resets make it known.

Whole design
~~~~~~~~~~~~

.. list-table:: Measured by ``make gls-reset-x`` and ``make gls-top`` on the synthesized ``ets_top``
   :header-rows: 1

   * - Run
     - Result
   * - Reset from unknown state (``dv/gls/tb_reset_x.sv``): every reset
       held for 40 core cycles, then every control output checked in each of
       200 core cycles (``pps_out``, ``irq``, ``alarm``, the AXI4-Lite ready
       and valid outputs, ``m_axi_awvalid``, ``m_axi_wvalid``,
       ``m_axi_bready``)
     - Pass on an earlier tree, every control output known, 68 s and 2.1 GB.
       Before the first clock edges the alarm outputs were unknown, which
       shows that the registers did start unknown. Not run on this tree
   * - ``smoke``, seed 1
     - Not finished. It passed its first register checks (ID read in the
       first cycle after the core reset, scratch register) in 216 s of wall
       time, in which it reached 0.13 % of the simulated time of the RTL
       run, so it would have needed about 45 hours. It was stopped when the
       machine ran out of memory
   * - ``one_port``, seed 1
     - Not run, for the same reason

Unit netlists
~~~~~~~~~~~~~

Because the whole netlist cannot run a top-level test in reasonable time,
the unit testbenches of the receive front end, port crossing, port queue,
merge and DMA writer also run on their synthesized unit netlists (``make
gls-units``, or ``make gls-rx``, ``gls-queue``, ``gls-rx-queue``,
``gls-merge`` and ``gls-dma`` alone). The port crossing and the port queue
share one testbench, so ``gls-queue`` runs both netlists together, and
``gls-rx-queue`` runs the front end, crossing and queue testbench on all
three. A missing unit netlist is synthesized first. After an RTL change, run
``make synth-UNIT`` again yourself, because the runs do not rebuild a
netlist that exists.

Synthesis flattens each interface port into one port per modport member
and each array or struct into one vector. ``dv/gls/gls_wrap.py`` writes a
wrapper that has the RTL module's name, parameters and ports around the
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
random start state. Each check that reads a signal inside the block reads
a port equivalent instead where the specification gives one, or is left
out. The RTL build is unchanged, and each testbench also passes on the RTL
with ``ETS_GLS`` defined, which shows that the port equivalents hold there.

.. list-table:: Measured by ``make gls-units``, seed 1 (seed 2 gives the same verdicts), on this tree's unit netlists
   :header-rows: 1

   * - Testbench
     - Netlists
     - Result
     - Wall time, memory
   * - ``gls-rx``
     - ``ets_rx_frontend``, 14,426 cells
     - Pass, 33,578 checks. 5 control outputs known at 32,035 edges
     - 2 s, 0.15 GB
   * - ``gls-queue``
     - ``ets_port_cdc``, 28,430 cells, and ``ets_port_queue``, 37,486 cells
     - Pass, 32,306 checks. 13 and 19 control outputs known at every edge
       after reset
     - 27 s
   * - ``gls-rx-queue``
     - ``ets_rx_frontend``, ``ets_port_cdc`` and ``ets_port_queue``
     - Pass, 2,997 checks. Every control output known at every edge after
       reset
     - 8 to 10 s, 0.31 GB
   * - ``gls-merge``
     - ``ets_merge``, 47,203 cells
     - Pass, 126 checks. 27 control outputs known at 40,163 edges
     - 8 s, 0.25 GB
   * - ``gls-dma``
     - ``ets_dma``, 40,392 cells
     - Pass, 73 checks. 9 control outputs known at 51,295 edges
     - 10 s, 0.22 GB

Just after time zero every control output was unknown, except three of the
nine of ``ets_dma``, so the registers did start unknown. The merge's
``capture.last`` and ``violation.last`` are unknown after reset while
``valid`` is low. The cell counts are those of ``make synth-UNIT``.

The check ``disable during activation returns to down`` failed on the
netlists at first. The testbench cleared ``cfg.enable`` in the time step of
the core clock edge at which it saw activating, so the RTL took the write
at that edge and the netlist one edge later. The testbench now clears it
after the falling edge and waits up to four cycles for down, and both pass.

Checks in the netlist build
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every bound checker module is left out, because it binds into RTL
internals. The other changes are listed below.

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
       returns; header writes meeting a pending payload line; the SFD drop
       count held on the receive side over a reset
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
