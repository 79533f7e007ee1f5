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
   * - Macro halo
     - 2 µm on each side
   * - RAM macros
     - ``fakeram7_256x256``, ``fakeram_256x64`` and ``fakeregfile_128x64``,
       with their LEF and Liberty views

Note that the resets fan out without buffers until the placed design is
resized. The reset sources (the reset ports of a block and the last stage
of every reset synchronizer in ``ets_top``) are therefore made false paths
at the start of the floorplan and of both global placement steps, and the
exception is removed again at the end of each of those steps. Only data
pins are timed before placement, and the constraints that each step writes
are those of synthesis. From the resize step on, every path is timed.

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

Results
-------

Every figure below was measured on the design before the last changes of
this release were merged in, with the unit netlists of ``make
synth-BLOCK``, except where a row says otherwise. The machine was shared
by eight engineers and its load average was between 30 and 75 on 8 cores,
so the run times are long.

.. list-table:: Unit layouts, measured by ``make pnr-BLOCK`` and ``make pnr-summary``
   :header-rows: 1

   * - Block
     - Clock
     - Setup WNS at WC (ps)
     - TNS at WC (ps)
     - Hold WNS at BC (ps)
     - DRC, antenna
     - Core (µm²)
     - Utilization
     - Power at WC (mW)
     - Result
   * - ``ets_timebase``
     - ``clk``
     - 264.3
     - 0
     - 15.2
     - 0, 0
     - 1,740.1
     - 44.6 %
     - 1.52
     - pass (104 s)
   * - ``ets_port_sync``
     - ``core_clk``
     - 117.5
     - 0
     - 20.3
     - 0, 0
     - 3,710.2
     - 48.0 %
     - 2.18
     - pass (2,149 s)
   * - 
     - ``rx_clk``
     - 1,723.6
     - 0
     - 7.3
     -
     -
     -
     -
     -
   * - ``ets_phase``
     - ``clk``
     - -47.5
     - -47.5
     - 21.9
     - 0, 0
     - 7,493.0
     - 43.3 %
     - 9.49
     - miss (2,642 s)
   * - ``ets_port_cdc``
     - ``core_clk``
     - 175.6
     - 0
     - 19.0
     - 0, 0
     - 11,167.8
     - 45.7 %
     - 2.49
     - pass (2,092 s)
   * - 
     - ``rx_clk``
     - 1,691.7
     - 0
     - 4.2
     -
     -
     -
     -
     -
   * - ``ets_rx_frontend``
     - ``clk``
     - -73.7
     - -218.0
     - -1.0
     - 0, 0
     - 4,578.1
     - 59.2 %
     - 0.77
     - miss (2,700 s stopped in the final report, then 142 s resumed)

None of these five units holds a RAM macro, so each macro count is 0. The
misses of ``ets_phase`` and ``ets_rx_frontend`` in setup are the paths
from an input straight to an output that synthesis names under the unit
budget (``ph.query_valid`` to ``ph.ctl_ready``, and ``wr.ready`` to
``wr.end_push``). The hold miss of ``ets_rx_frontend`` (1.0 ps) is from the
register of ``end_desc`` bit 102 to its output port against the minimum
output delay of the budget. All three are judged again only in a layout of
the whole, which was not made.

``ets_dma`` and ``ets_stream_table`` were started last, with time limits of
2,400 s and 2,100 s. Both were routed and were stopped by their limits in
the final report, before the sign-off figures were written, so they have no
figures. ``make pnr-BLOCK PNR_RESUME=1`` can finish them from the routed
design. The units
``ets_port_queue``, ``ets_regs``, ``ets_merge``, ``ets_gate_engine``,
``ets_checker``, ``ets_xtap`` and ``ets_stats`` were not laid out, because each layout took 35 to 45 minutes on the loaded
machine at two at a time and the session ended first.

Whole design
------------

The whole design (``ets_top`` with 4,096 streams) was synthesized again on
this tree for layout (``make synth-ets_top``): 1,231,214 cells, 334,371
registers and 602 RAM macros, with ``core_clk`` missed by 445 ps by the
synthesis estimate and every receive clock met. Its layout was not started.
Synthesis of the whole took 51 minutes and 3.9 GB, a unit of 12,906
instances took 36 minutes to lay out on the loaded machine, and the memory
free for new work fell to between 0.3 and 4 GB while the other engineers'
builds ran. A layout of 1.2 million cells needs several times that memory
from global placement on, so it could neither fit nor finish in the
session. The units were laid out on their own instead, each from its own
floorplan. The floorplan and macro placement of the whole, which the
requirements ask the unit layouts to share, were not made.

Equivalence
-----------

The equivalence checker compares each netlist with a reference written from
the RTL of its block, with the macros compared at their pins. Registers are
matched freely (mode ``replace``), and an unknown value of the reference
must be matched for every value it can take, which is stricter than
treating it as a don't-care. For the two-clock units the check of glitches
and clock crossings is off, so the crossings are not checked here. The
budget is 900 s a block.

.. list-table:: Measured by ``make equiv-BLOCK`` and ``make equiv-pnr-BLOCK``
   :header-rows: 1

   * - Block
     - Synthesized netlist
     - Laid-out netlist
   * - ``ets_rx_frontend``
     - equivalent (49 s)
     - equivalent (100 s)
   * - ``ets_port_cdc``
     - equivalent (390 s)
     - equivalent (114 s)
   * - ``ets_port_sync``
     - equivalent (133 s)
     - equivalent (54 s)
   * - ``ets_timebase``
     - equivalent (98 s)
     - equivalent (84 s)
   * - ``ets_port_queue``
     - equivalent (542 s)
     - no layout
   * - ``ets_phase``
     - inconclusive, budget spent (905 s)
     - inconclusive, budget spent (898 s)
   * - ``ets_gate_engine``
     - inconclusive, budget spent (953 s)
     - no layout
   * - ``ets_stream_table``
     - equivalent (452 s)
     - no sign-off netlist (stopped in the final report)
   * - ``ets_dma``
     - inconclusive, budget spent (877 s, and 901 s on the merged tree)
     - no sign-off netlist (stopped in the final report)
   * - ``ets_regs``
     - inconclusive, budget spent (853 s)
     - no layout
   * - ``ets_merge``
     - inconclusive, no relation found between the registers (671 s)
     - no layout
   * - ``ets_checker``
     - stopped, to leave the machine to the layouts
     - no layout
   * - ``ets_xtap``
     - not run in the session
     - no layout
   * - ``ets_stats``
     - not run in the session
     - no layout

A result other than equivalent is not a pass. An inconclusive block has no
verdict, because its budget ran out on the loaded machine or, for
``ets_merge``, because the checker paired no registers without a named
reset.

Gate-level simulation
---------------------

The synthesized ``ets_top`` is simulated with the ASAP7 cell models of the
platform, without their timing checks, and with the project's own models of
the three RAM macros. The netlist has no start values, so every register
starts unknown.

.. list-table:: Measured by ``make gls-reset-x`` and ``make gls-top``
   :header-rows: 1

   * - Run
     - Result
   * - Reset from unknown state (``dv/gls/tb_reset_x.sv``): every reset
       held for 40 core cycles, then every control output checked in each of
       200 core cycles (``pps_out``, ``irq``, ``alarm``, the AXI4-Lite ready
       and valid outputs, ``m_axi_awvalid``, ``m_axi_wvalid``,
       ``m_axi_bready``)
     - Pass, every control output known, 68 s and 2.1 GB. Before the first
       clock edges the alarm outputs were unknown, which shows that the
       registers did start unknown
   * - ``smoke``, seed 1
     - Not finished. It passed its first register checks (ID read in the
       first cycle after the core reset, scratch register) in 216 s of wall
       time, in which it reached 0.13 % of the simulated time of the RTL
       run, so it would have needed about 45 hours. It was stopped when the
       machine ran out of memory
   * - ``one_port``, seed 1
     - Not run, for the same reason

The unit testbenches were not run on their netlists either. Each of them
reads signals inside its block by name, which the flat netlist does not
keep (the DMA testbench reads ``dut.viol_outstanding`` and
``dut.u_capture_ring.half``, the port queue testbench
``u_queue.open_count_q``, for example). The receive front end testbench
also builds port 5 and the merge testbench a violation FIFO of 16 units,
while synthesis builds the defaults (port 0, 256 units).
