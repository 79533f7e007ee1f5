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
   * - ``make equiv-syn-pnr-BLOCK``
     - Equivalence of the synthesized netlist with the laid-out one
   * - ``make equiv-open-BLOCK``, ``make equiv-open-pnr-BLOCK``,
       ``make equiv-open-syn-pnr-BLOCK``
     - The open sequential check of the same netlists, for a block that
       the equivalence checker leaves without a verdict
   * - ``make gls``
     - Gate-level simulation of the synthesized ``ets_top``
       (``gls-reset-x`` and ``gls-top``)
   * - ``make gls-units``, ``make gls-rx``, ``gls-queue``, ``gls-merge``,
       ``gls-dma``
     - The unit testbenches on their synthesized unit netlists

You must synthesize a block before you lay it out. A layout writes its
results, reports and logs into ``build/pnr/BLOCK/``, and the summary reads
them again, so ``make pnr-summary`` can be run at any time. A layout that
stopped can be taken up from its last finished stage with
``PNR_RESUME=1``.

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
     - 20 ps on every path into a RAM macro, and 20 ps on every path of
       ``ets_regs``, ``ets_gate_engine``, ``ets_checker`` and
       ``ets_port_queue``. Sign-off times hold against zero
   * - Hold buffers
     - 20 % of the instances in each repair, and in ``ets_regs`` a second
       hold repair after the clock tree with up to 60 %
       (``syn/pnr/hold_buffers.tcl``)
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

The port delays of a block are counted from the clock edge at the clock
port, as synthesis reads them, until the clock tree is built. Before clock
tree synthesis ``syn/pnr/io_reference.tcl`` sets each port delay again,
the minimum and the maximum alike, counted from the clock's arrival at the
register nearest the core center. This applies to every port of every
block, the ports of ``ets_top`` included. The flop on the other side of a
port between units hangs on the same tree in the whole design. The flops
on the other side of a port of ``ets_top`` (the AXI and AXI4-Lite
interfaces, ``irq``, ``alarm``, ``pps_in``, ``pps_out`` and the PCS that
drives the receive taps) are clocked from the same clock in the chip that
holds the block, balanced with its tree, so they too see the edge at about
the insertion delay of the block's tree and not at its clock port. Counted
from the ideal edge, hold repair at ``BC`` pads every input by the whole
insertion delay (about 450 ps at ``WC`` in ``ets_stream_table``, and
about 600 ps at ``WC`` in the reduced whole), and the padding then misses setup
at ``WC``. The timer gives no reconvergence credit between the reference
pin and a register on the same branch of the tree, so paths through the
ports are timed a few tens of picoseconds pessimistically, at both
corners.

Paths into the RAM macros are repaired for hold 20 ps past zero in every
block (``syn/pnr/macro_hold_margin.tcl``, ``ETS_MACRO_HOLD_MARGIN``). The
macros have one Liberty view for both corners, which asks for 50 ps of
hold at ``BC`` as at ``WC``. Repair times the paths into their pins with
the parasitics of global routing, and the routed layout of the statistics
unit came out up to about 12 ps below the slack that repair had left on
such paths. The margin is a hold uncertainty on the macros' clock pins,
set before clock tree synthesis and removed by ``syn/pnr/signoff.tcl``
before the sign-off figures. Paths that end elsewhere are repaired to
zero, and sign-off times hold against zero. A margin on every path of the statistics
unit also padded its registered outputs, and one of them then missed
setup.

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
       clocks and the parasitics extracted from the routed layout
   * - Worst hold slack, per clock
     - Every endpoint of the clock at the ``BC`` corner, timed the same
       way, with no hold margin at the macros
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

Units changed for the change lead and late stream keys
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The gate engine, the checker, the port queue, the receive front end and
the port crossing changed for the change lead and the late stream keys.
Each was synthesized (``make synth-UNIT SYN_THREADS=2``) and laid out with
four cores (``make pnr-UNIT PNR_CORES=4``), one layout at a time, with the
settings above, while the machine's load average stood between 12 and 48
on 8 cores. The gate engine ran at commit bf027e0 and the other four at
commit d26a2aa, which adds main's merge of the late stream keys. The
files of the gate engine are the same at both commits. The ports of these
units did not change which of them leave a flop, as ``syn/boundary_paths.py``
shows on the new netlists against those of the tree before, so the
registered-port lists were not drawn again.

.. list-table:: Unit layouts with the change lead and late stream keys, measured by ``make pnr-BLOCK PNR_CORES=4`` and ``make pnr-summary``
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
   * - ``ets_gate_engine``
     - ``clk``
     - 66.2
     - 0
     - 8.0
     - 0, 0
     - 118,062.3
     - 44.4 %
     - 130
     - 421.00
     - pass (233 s)
   * - ``ets_checker``
     - ``clk``
     - 34.8
     - 0
     - 13.5
     - 0, 0
     - 64,318.5
     - 46.1 %
     - 12
     - 103.00
     - pass (335 s)
   * - ``ets_port_queue``
     - ``clk``
     - 143.8
     - 0
     - 13.2
     - 0, 0
     - 44,523.1
     - 43.1 %
     - 8
     - 28.90
     - pass (88 s)
   * - ``ets_rx_frontend``
     - ``clk``
     - 1,080.3
     - 0
     - 4.5
     - 0, 0
     - 6,105.5
     - 46.5 %
     - 0
     - 0.77
     - pass (53 s)
   * - ``ets_port_cdc``
     - ``core_clk``
     - 191.4
     - 0
     - 9.7
     - 0, 0
     - 11,391.5
     - 44.1 %
     - 0
     - 2.61
     - pass (60 s)
   * -
     - ``rx_clk``
     - 1,259.0
     - 0
     - 13.8
     -
     -
     -
     -
     -
     -

Every layout in the table meets setup at ``WC`` and hold at ``BC`` on every
clock with no router or antenna fault. The worst paths below are those of
the flow's final report (``6_finish.rpt``).

.. list-table:: Worst paths and repair of the same layouts
   :header-rows: 1

   * - Block
     - Worst setup path
     - Worst hold path
     - Hold buffers (clock tree, global routing)
     - Router violations after the first pass
   * - ``ets_gate_engine``
     - ``u_control.u_schedule.hold_from`` to the output ``gt.view``
     - the output ``gt.result_close`` from ``u_search.out_close``
     - 28,700, 1,582
     - 7,226
   * - ``ets_checker``
     - ``u_end.u_last.last_close`` to the output ``cls[0].hdr_line``
     - the output ``xtap.end_key`` from its flop
     - 11,394, 2,251
     - 11,205
   * - ``ets_port_queue``
     - ``offer_head_q`` to the output ``cls.start``
     - not named, because the final report times the paths into the macros
       against the margin and there names ``header_data_q`` to a macro of
       ``u_buffer`` (11.9 ps)
     - 8,306, 1,213
     - 3,624
   * - ``ets_rx_frontend``
     - the input ``slave.now`` to ``end_pending_q``
     - the output ``wr.start`` from ``start_q``
     - 2,737, 194
     - 1,123
   * - ``ets_port_cdc``
     - ``core_clk``: ``u_data_fifo.storage`` to the output ``rd.data``
     - ``core_clk``: the output ``rd.drain_sfd`` from ``u_held_sync.data_q``
     - 1,249, 380
     - 1,694

The gate engine has 144,326 instances after layout against 79,672 cells
after synthesis, and the checker 210,892 against 165,622. The worst
register-to-register path of the checker meets setup by 226.9 ps. The
storage path of the crossing runs under the held-data bound of one core period and meets by 494.3 ps after the
half period that the unit budget keeps for the port queue behind
``rd.data``. Its worst setup path under the unit budget alone meets by
191.4 ps.

The port queue repairs hold 20 ps past zero on every path (see Settings).
A layout of the same netlist under the settings before the hold margin at
the macros, and with repair to zero, met setup by 148.4 ps and missed hold
at ``BC`` by 1.5 ps on the output ``mrg.head_line``, which leaves
``head_line_q`` through an inverter and an output buffer. With the margin
the same netlist met setup by 138.7 ps and hold by 15.9 ps under those
settings, and the table gives its layout under the current ones.

Earlier unit layouts
~~~~~~~~~~~~~~~~~~~~

The seven units below were laid out on an earlier tree, which holds the
crossing drain, the loss sums, the integrator clamp and the timing work,
each from the netlist that ``make synth-BLOCK`` wrote on that tree and with
the settings above. They ran one or two at a time with two cores each, on
a shared machine whose load average was between 20 and 40 on 8 cores.

The rows of ``ets_merge``, ``ets_dma`` and ``ets_regs`` were measured again
on the tree as submitted for release 1.0. It adds to the current tree the
merge's count of violation FIFO input losses applied a cycle late, without
the record FIFO's input for records lost ahead of it, the DMA writer's
changes to its rings and their commit, and ``SCHED_STATUS.LIST_REFUSED``
and a ``TRIG_STATUS.FIRED`` held until cleared in the register block. These
three ran two at a time with two cores each while the load average was
between 28 and 70, so their run times are longer than before.

.. list-table:: Unit layouts on an earlier tree, measured by ``make pnr-BLOCK`` and ``make pnr-summary``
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
   * - ``ets_merge``
     - ``clk``
     - 91.4
     - 0
     - 13.7
     - 0, 0
     - 56,530.7
     - 43.2 %
     - 6
     - 20.10
     - pass (662 s)
   * - ``ets_dma``
     - ``clk``
     - 246.8
     - 0
     - 13.6
     - 0, 0
     - 21,226.1
     - 44.1 %
     - 33
     - 107.00
     - pass (397 s)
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
   * - ``ets_regs``
     - ``clk``
     - 38.9
     - 0
     - 15.0
     - 0, 0
     - 13,686.9
     - 59.4 %
     - 0
     - 11.30
     - pass (874 s)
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

Every one of the seven meets setup at ``WC`` and hold at ``BC`` with no
router or antenna fault.

Current tree
~~~~~~~~~~~~

Of the units whose RTL changed since release 1.0, the register block was
laid out again on the current tree, from the netlist of ``make
synth-ets_regs`` under the registered-port lists drawn from that tree (see
``doc/spec/synthesis.rst``). It ran alone with two cores while the
machine's load average stood between 30 and 40 on 8 cores.

.. list-table:: Unit layouts on the current tree, measured by ``make pnr-BLOCK``
   :header-rows: 1

   * - Block
     - Setup WNS at WC (ps)
     - Hold WNS at BC (ps)
     - DRC, antenna
     - Core (µm²)
     - Utilization
     - Power at WC (mW)
     - Result
   * - ``ets_regs``, first run
     - 114.7
     - -46.9 (1,480 endpoints)
     - 0, 0
     - 14,126.3
     - 59.5 %
     - 11.80
     - miss (275 s)
   * - ``ets_regs``
     - 91.7
     - 18.0
     - 0, 0
     - 14,126.3
     - 64.7 %
     - 11.80
     - pass (337 s)

In the first run of the register block, hold repair stopped at its buffer
limit of 20 % of the instances both after the clock tree (10,568 buffers)
and after global routing (12,689 buffers). Of the 1,480 endpoints left, the
worst 400 were configuration outputs (``cfg.port``, ``cfg.sched`` and two
``cfg.gcl_interval`` bits), and each of these leaves a flop and must hold
its value 94 ps past the clock of the reference register. The second run
adds a hold repair after the clock tree with up to 60 % of the instances
(``syn/pnr/hold_buffers.tcl``), which inserted 19,288 more buffers, and
global routing added 1,019. It meets setup and hold with no router or
antenna fault.

The checker repairs hold 20 ps past zero, as ``ets_regs`` and
``ets_gate_engine`` do, because a layout on that tree repaired to zero
missed hold at ``BC`` by 3.6 ps on the output ``st.lookup_key[282]``.
Repair after global routing had met hold there, and detailed routing took
the 3.6 ps.

Stream ids, port events and the crossing bound
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Once stream ids were kept whole in every build size, the port event fields
placed at their map positions and the held crossing data bounded by one
core period, the stream table, the register block and the statistics were
synthesized and laid out again with ``make synth-UNIT SYN_THREADS=2`` and
``make pnr-UNIT``, and so was the synchronizer, whose constraints
changed. At the full size the logic of the three changed units
is the same as before, because the id width and the port count of the full
size did not change. The layouts ran two at a time with two cores each,
while the machine's load average stood between 3 and 45 on 8 cores.

.. list-table:: Unit layouts after the stream id, port event and crossing bound changes, measured by ``make pnr-UNIT``
   :header-rows: 1

   * - Block
     - Clock
     - Setup WNS at WC (ps)
     - Hold WNS at BC (ps)
     - DRC, antenna
     - Core (µm²)
     - Utilization
     - Power at WC (mW)
     - Result
   * - ``ets_stream_table``
     - ``clk``
     - 142.5
     - 10.4
     - 0, 0
     - 462,760.5
     - 40.5 %
     - 116.00
     - pass (1,199 s)
   * - ``ets_regs``
     - ``clk``
     - 91.7
     - 18.0
     - 0, 0
     - 14,126.3
     - 64.7 %
     - 11.80
     - pass (249 s)
   * - ``ets_stats``, first run
     - ``clk``
     - 20.4
     - -1.9 (5 endpoints)
     - 0, 0
     - 1,482,333.0
     - 40.9 %
     - 367.00
     - miss (2,815 s)
   * - ``ets_stats``, second run
     - ``clk``
     - -8.5 (1 endpoint)
     - 4.4
     - 0, 0
     - 1,482,333.0
     - 40.9 %
     - 367.00
     - miss (1,481 s)
   * - ``ets_stats``, third run
     - ``clk``
     - 24.2
     - -6.9 (2 endpoints)
     - 0, 0
     - 1,482,333.0
     - 40.9 %
     - 367.00
     - miss (1,348 s)
   * - ``ets_port_sync``
     - ``core_clk``, ``rx_clk``
     - 90.2, 1,727.2
     - 17.3, 14.7
     - 0, 0
     - 3,766.4
     - 43.8 %
     - 1.98
     - pass (39 s)

The first layout of the statistics unit missed hold at ``BC`` by 1.9 ps on
five paths from the write data registers of its RAM wrapper's input stage
(``u_stream.u_live.g_macro.g_input_stage``) to the write data pins of its
macros, after hold repair to zero. The second run repaired hold 20 ps past
zero, as the register block, gate engine and checker do. It met hold, but
the repair put a second hold buffer on the registered output
``win.irq_event``, which leaves its flop about 860 ps after the clock
behind the unit's clock tree, and that output missed setup at ``WC`` by 8.5
ps. The third run repaired hold 5 ps past zero with three cores. It met
setup, and missed hold at ``BC`` by 6.9 ps on two paths of the same kind,
from the input stage's write data registers to a macro's write data pins.
None of the three met both setup and hold. The stream id change leaves the
logic of the full-size unit as it was, and the unit had not been laid out
on that tree before, so the misses were not caused by that change. The
unit was laid out again with the hold margin at the macros, as given under
Statistics unit at commit d2e5e31.

Every bounded path of the laid-out synchronizer, the slave sample bus
among them, meets by 1,727.2 ps or more.

.. list-table:: Equivalence after the same changes, measured by ``make equiv-UNIT`` and ``make equiv-pnr-UNIT``
   :header-rows: 1

   * - Block
     - Synthesized netlist
     - Laid-out netlist
   * - ``ets_stream_table``
     - equivalent (33 s)
     - equivalent (28 s)
   * - ``ets_regs``
     - equivalent (20 s)
     - equivalent (20 s)
   * - ``ets_stats``
     - equivalent (32 s)
     - first layout equivalent (31 s), third layout equivalent (33 s),
       second layout not run
   * - ``ets_port_sync``
     - equivalent (4 s)
     - equivalent (3 s)

Statistics unit at commit d2e5e31
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

At commit d2e5e31 hold is repaired 20 ps past zero at the clock pins of
the RAM macros only (see Settings), and the rest of the unit is repaired to
zero. The RTL of the statistics unit is that of the runs above. The unit
was synthesized (``make synth-ets_stats SYN_THREADS=2``, 109,752 cells, in
about 20 s) and laid out with four cores (``make pnr-ets_stats
PNR_CORES=4``), alone among layouts, while the machine's load average
stood between 6 and 11 on 8 cores.

.. list-table:: Layout of ``ets_stats`` at commit d2e5e31, measured by ``make pnr-ets_stats PNR_CORES=4``
   :header-rows: 1

   * - Setup WNS at WC (ps)
     - TNS at WC (ps)
     - Hold WNS at BC (ps)
     - DRC, antenna
     - Core (µm²)
     - Utilization
     - Power at WC (mW)
     - Result
   * - 35.0
     - 0
     - 16.9
     - 0, 0
     - 1,482,333.0
     - 40.9 %
     - 367.00
     - pass (1,290 s)

The worst hold path is of the kind that missed before, from the input
stage's write data register ``u_stream.u_snapshot.g_macro.g_input_stage``
to a macro's write data pin. The flow's final report, which is timed
before the margin is removed, gives it -3.1 ps against the margin, and
against zero it meets by 16.9 ps. The
worst setup path is the registered output ``win.irq_event`` (from
``snapshot_done``), which meets by 35.0 ps. Hold repair inserted 7,052
buffers after the clock tree and 2,597 after global routing. Detailed
routing starts with 24,726 violations and ends with none. The stages took
1,245 s in all, global placement 239 s, global routing 305 s and detailed
routing 312 s, with a peak of 8.0 GB in global routing.

The same command run again from the same netlist, at commit 65eedd3,
whose layout files are those of commit d2e5e31, wrote the same database
at every stage (the flow's checksums agree) and the same figures, in
1,618 s while the load average stood between 15 and 21. Each of the
earlier runs differed from the others in its margin or its core count.

The routed netlist is equivalent to the RTL (``make equiv-pnr-ets_stats``,
77 s), and so is the synthesized netlist (``make equiv-ets_stats``, 44 s).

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
second layout inserted 22,523 hold buffers (10,261 and 12,262) and met
hold by 15.1 ps and setup by 64.4 ps. On the tree as submitted for release
1.0 the layout in the table inserted 22,529 (10,275 and 12,254) and meets
hold by 15.0 ps and setup by 38.9 ps. Its latest path is the window strobe
from ``stream_win.write_hit`` to ``stream_win.write``, which carries five
hold buffers. Synthesis alone missed its estimate by 0.7 ps on the address
(see ``doc/spec/synthesis.rst``), and the layout meets every endpoint.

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
worst by 120.9 ps on the current tree and by 91.4 ps on the tree as
submitted for release 1.0, where the latest path is the pick's order
matrix (``u_pick.sample_key`` to ``u_pick.order_le``).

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

``ets_gate_engine`` (72,834 cells, 130 macros) routed clean on the current
tree as well, with 7,615 violations after the first route and none after
five passes, but it missed setup at ``WC`` by 166.3 ps (TNS -112,820 ps,
1,039 failing endpoints) and hold at ``BC`` by 7.2 ps (13 endpoints). Of
the failing setup endpoints 1,030 were reached from the input
``port_state`` and 8 from ``time_in.now``, with the worst path ending at
``u_control.u_schedule.oper_base``. One register path missed by 9.9 ps,
from the row register of the list RAM's read mux (``u_list``) to
``u_prep.running``. The hold misses were phase query outputs of
``u_control`` (``ph.ctl_port``) against the minimum output delay.

``ets_stats`` (106,278 cells, 207 ``fakeram7_256x256`` macros at 4,096
streams) was laid out for the first time on the current tree. Its core is
1.48 mm², and it routed clean in its first route. It met hold at ``BC`` by
1.8 ps and missed setup at ``WC`` by 139.9 ps (TNS -3,616.8 ps) on 56
endpoints, all reached from inputs: ``st.update_port`` (32),
``st.event_add`` (16) and ``st.ring_lost`` (8). Every register-to-register
path met, the worst by 104.8 ps. The layout took 2,676 s, of which global
placement took 438 s, clock tree synthesis 366 s, global routing 482 s and
detailed routing 614 s. Global routing peaked at 7.7 GB and detailed
routing at 5.8 GB.

Registered ports between units
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every input behind the setup misses above is driven in the top straight
from a register of another unit, with nothing but wire in between.
``port_state`` comes from the state register of ``ets_port_queue``,
``time_in.now`` from the counter of ``ets_timebase``, ``st.update_port``
from the update register of ``ets_checker``, ``st.event_add`` from the loss
register of ``ets_merge`` and ``st.ring_lost`` from the loss register of
``ets_dma``. The half-period split gave the sending unit 938 ps for one
flop and its wire, and left the receiving unit the other 938 ps, counted
from the clock tree, for the whole fan-out of the input. These ports now
take the split of a quarter to three quarters that
``doc/spec/synthesis.rst`` gives under Constraints. The sending unit must
drive each of them by 469 ps, and the receiving unit takes them at 469 ps,
so the pair of budgets still adds up to one period and no path of the top
gets more time than the clock gives.

A split of 0.15 to 0.85 was tried first. Under it ``ets_gate_engine`` met
setup at ``WC`` by 36.1 ps and hold at ``BC`` by 4.9 ps, but
``ets_timebase`` met setup by only 10.4 ps and missed hold by 0.3 ps on
three ``master.now`` outputs, because each output then had to change
between 94 ps and 281 ps after the clock. The synthesis estimates of
``ets_timebase`` and ``ets_dma`` missed by 8 ps and 14 ps on these
outputs (``master.now`` and ``lost_records``). The estimate for
``ets_timebase``, which allows for the clock tree and a buffer at the
port, needed the data 124 ps after the clock.

Under the quarter split, three of the five sending units were laid out
again on the tree as submitted for release 1.0 (``make pnr-BLOCK``). Each
passes with no router or antenna fault. The other two, the port queue and
the checker, are given under Units changed for the change lead and late
stream keys.

.. list-table:: Senders of the registered ports, measured by ``make pnr-BLOCK`` on the tree as submitted for release 1.0
   :header-rows: 1

   * - Block
     - Setup WNS at WC (ps)
     - Hold WNS at BC (ps)
     - Result
   * - ``ets_timebase``
     - 171.0
     - 5.8
     - pass (87 s)
   * - ``ets_dma``
     - 165.3
     - 11.6
     - pass (304 s)
   * - ``ets_merge``
     - 73.3
     - 19.1
     - pass (272 s)

The hold misses of ``ets_gate_engine`` are outputs that leave registers of
the schedule controller and end, in the top, on registers of ``ets_phase``
behind a select. ``ets_phase`` takes them with the minimum input delay of
94 ps, under which it was laid out and met hold. The minimum output delay
of the gate engine therefore stays at 94 ps, which is what the receiving
side assumes. Hold repair to zero had left 13 of these outputs up to
7.2 ps short after detailed routing, so hold repair in the gate engine now
aims 20 ps past zero, as it does in ``ets_regs``. Sign-off still times hold
against zero.

The RTL of both units was not changed for timing. The register path of the
gate engine that missed by 9.9 ps meets in the new layout, as does every
other register path.

Results on the tree as submitted for release 1.0
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The statistics unit was laid out again on the tree as submitted for
release 1.0, which holds its latest RTL changes (the snapshot flip order
and the ``DROP_QUEUE`` and ``DROP_RESET`` inputs), from the netlist that
``make synth-ets_stats`` wrote under the constraints as submitted. It ran
with two cores on a shared machine whose load average was between 50 and
85 and whose memory was at times all taken. Two of its layouts were ended
by the kernel for want of memory in global placement (at 2.6 GB and
2.8 GB).

On the same tree a layout of the gate engine with ``watermark`` at half the
period missed setup at ``WC`` by 42.1 ps, from ``watermark`` to
``u_control.u_schedule.oper_base``. The checker drives ``watermark`` (its
classified time, ``classified``) straight from a register, so both were
added to the registered ports.

``ets_stats`` (109,506 cells after synthesis, 223,262 instances after
layout, 207 ``fakeram7_256x256`` macros at 4,096 streams) was laid out once
under the constraints as submitted (``make pnr-ets_stats``). It passes.

.. list-table:: Layout of ``ets_stats`` on the tree as submitted for release 1.0, measured by ``make pnr-ets_stats``
   :header-rows: 1

   * - Setup WNS at WC (ps)
     - TNS at WC (ps)
     - Hold WNS at BC (ps)
     - DRC, antenna
     - Core (µm²)
     - Utilization
     - Power at WC (mW)
     - Result
   * - 71.0
     - 0
     - 0.4
     - 0, 0
     - 1,482,267.3
     - 40.7 %
     - 366.00
     - pass (2,990 s)

The worst setup path now runs from the window input ``win.read_addr`` to
the output ``win.read_hit``, under the window budget, so every path from
the inputs that missed on the current tree meets by at least 71.0 ps. The
worst register-to-register path meets by 163.2 ps (``u_hist.clear_3`` to
``u_port.low_4``). Hold is met by 0.4 ps, on the input stage of the
snapshot RAM of the stream counters (``u_stream.u_snapshot``) to its macro.
Detailed routing starts with 21,033 violations and ends with none after
five passes. Global placement took 828 s, clock tree synthesis 284 s,
global routing 462 s and detailed routing 543 s. Global routing peaked at
7.8 GB and detailed routing at 7.0 GB.

Units changed for the port defects
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The synchronizer, whose RTL changed to mend the defects seen at the ports,
was laid out again on main at the merge of the stopped slave detection and
the withdrawn configuration send, and again at the merge of the core bound
of the held crossing data, from the netlists of ``make
synth-ets_port_sync`` on the same tree (see ``doc/spec/synthesis.rst``),
with the settings above and two cores, while the machine's load average
stood between 4 and 28 on 8 cores.

.. list-table:: Unit layouts on main with the port defect mends, measured by ``make pnr-BLOCK`` and ``make pnr-summary``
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
   * - ``ets_port_sync``, at the merge of the withdrawn configuration
       send
     - ``core_clk``
     - 111.3
     - 0
     - 21.6
     - 0, 0
     - 3,769.7
     - 43.9 %
     - 0
     - 2.00
     - pass (53 s)
   * -
     - ``rx_clk``
     - 1,731.5
     - 0
     - 14.7
     -
     -
     -
     -
     -
     -
   * - ``ets_port_sync``, under the held-data bound
     - ``core_clk``
     - 95.0
     - 0
     - 14.1
     - 0, 0
     - 3,796.3
     - 43.7 %
     - 0
     - 1.96
     - pass (37 s)
   * -
     - ``rx_clk``
     - 1,725.5
     - 0
     - 10.9
     -
     -
     -
     -
     -
     -

Both layouts meet setup at ``WC`` and hold at ``BC`` on both clocks with
no router or antenna fault.

Whole design
------------

``ets_top`` is placed at full size (4,096 streams, every RAM macro) from
the netlist of ``make synth-ets_top SYN_PIN_TREES=8`` on the reworked tree,
with 1,307,928 cells, 367,254 registers and 616 macros (see
``doc/spec/synthesis.rst``). The reworked tree registers every signal
between core units on one side and distributes the resets as trees of
registered stages. It is main as it stood at the commit that moves two
coverage exclusions to the lines their text moved to. The layout reads the
same ``syn/config.mk`` and ``syn/ets_top.sdc`` as every other block, and
stops after detailed placement. Routing the whole at full size does not fit
the machine (see the estimate under Earlier attempt on the release 1.0
tree), so the clock tree and routing were not run, and there is no timing of
the whole after a clock tree or at ``BC``.

Each stage ran on its own (``make pnr-ets_top PNR_STAGE=...``) with 2
cores, under ``nice`` and its own time limit, and waited until the machine,
which other jobs shared, had a set amount of memory free. The wall time and
peak memory of each stage are those that ``/usr/bin/time -v`` reports for
its call.

Global placement with pins was run three times, and every run left out
the routability mode (``GPL_ROUTABILITY_DRIVEN=0`` on the command line of
the stage), which in the earlier attempt held 13.0 GB and had not converged
after 20 minutes. The first run kept the timing mode without its buffering
and sizing passes (``GPL_KEEP_OVERFLOW=0``), and was stopped when it went
past the 10 GB that the job was allowed on the shared machine. The second
left out the timing mode as well (``GPL_TIMING_DRIVEN=0``). Even so the
placer looks at the global routes of the whole once the overflow falls to
0.15, and makes room for wires where they crowd. Its first look (the top
1 % of the routing estimate at 1.26 of the target) took the overflow back
up from 0.159 to 0.260, and the run was stopped during its second look so
that the later stages could still run. The third run also turned those
looks off, with the router's option for it (``tools/README.rst``), and is
the placement that the later stages took. It is placed for wire length
alone, and no stage up to detailed placement repairs setup.

.. list-table:: Stages of the whole design on the reworked tree, measured
   by ``make pnr-ets_top PNR_STAGE=...``
   :header-rows: 1

   * - Stage
     - Wall time
     - Peak memory
     - Result
   * - Netlist read into the database
     - 17 s
     - 2.1 GB
     - done
   * - Floorplan
     - 337 s
     - 7.5 GB
     - done. Die 1,685.2 µm by 1,685.2 µm, 40 % utilization (1,132,748 µm²
       of cells and macros). Its repair found 17,197 endpoints that missed
       setup and left the worst at +1.4 ps
   * - Macro placement
     - 314 s
     - 4.5 GB
     - done. All 616 macros placed, 258 of them with the 8 µm halo on their
       pin edge
   * - Tap cells
     - 12 s
     - 1.6 GB
     - done, 107,344 tap cells and 37,666 end caps
   * - Power grid
     - 205 s
     - 4.4 GB
     - done, with warnings. The grid generator reported 1,000 vias that it
       removed between M2 and M5 and 1,000 places where it inserted no via
       between M4 and M5, and then stopped reporting them. Two pieces of the
       VDD rail on M2, each 3.5 µm long near (649 µm, 614 µm), lost every
       via above them, so cells on them may have no supply. Two slivers of
       rows with 4 cells, which no strap reaches, were removed
   * - Global placement without pins
     - 172 s
     - 2.8 GB
     - done, overflow 0.100 after 143 iterations, 25.5 m of wire by half
       perimeter
   * - Pin placement
     - 27 s
     - 2.8 GB
     - done
   * - Global placement with pins, timing mode without its repair passes
     - stopped after 619 s
     - 10.6 GB
     - not finished, not a pass. Stopped above 10 GB after iteration 60
       (overflow 0.362). The timing mode first removed the 5,663 buffers of
       synthesis, and its one timing pass, at iteration 3, gave a worst
       slack of -4.25 ns on the unbuffered nets
   * - Global placement with pins, without the timing mode
     - stopped after 679 s
     - 9.5 GB
     - not finished, not a pass. Stopped at iteration 180 (overflow 0.149),
       during its second look at the routes
   * - Global placement with pins, without the timing mode and the route
       looks
     - 345 s
     - 7.3 GB
     - done, overflow 0.0996 after 149 iterations, 25.4 m of wire by half
       perimeter
   * - Resize
     - 412 s
     - 8.2 GB
     - done. The resizer found 88,233 slew and 27,352 capacitance
       violations, inserted 185,109 buffers in 79,760 nets and resized
       28,403 cells (1,907,018 instances after it)
   * - Detailed placement, with the timing report of
       ``syn/pnr/placed_paths.tcl``
     - 446 s
     - 8.4 GB
     - done, no placement violation. 28.05 m of wire by half perimeter,
       1 % less than before detailed placement

The floorplan stage times setup at ``WC`` before placement, with ideal
clocks and wire load models. After its own repair every clock meets, with
a least period of 1,874.6 ps on ``core_clk`` (1,876 ps asked) and 3.90 ns to
4.46 ns on the receive clocks. The earlier attempt left -2,071 ps here, on
the then unbuffered ``u_dma.rd_job``. Hold at ``BC`` with ideal clocks
misses by 60.2 ps at the ``irq`` output after 1,245 hold buffers, as in the
earlier attempt. None of these figures counts placement wires.

The macro placer warns that about 1,717 wires more than the channels
between the macros hold must pass between them, so global routing may fail.
The earlier attempt had about 171. Global routing of the whole was not run,
so the warning was not tested.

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

After detailed placement of ``ets_top``, ``syn/pnr/placed_paths.tcl`` times
setup at ``WC`` with placement wires and ideal clocks, and writes four
reports into the layout's report folder. ``placed_clocks.rpt`` gives the
worst slack of each clock and its failing endpoints, ``placed_paths.tsv``
the worst path into each of the latest endpoints of every clock (up to
20,000 a clock) with the unit at each end, ``placed_units.rpt`` those
endpoints grouped by clock, start unit and end unit, and ``placed_worst.rpt``
the three worst paths of each clock in full. A report that cannot be written
leaves a ``FAIL`` line in ``placed_clocks.rpt`` and does not stop the stage.

The macro locations are kept in ``syn/pnr/ets_top_macros.tcl``, which
``make macro-placement`` writes from the macro placement stage of ``make
pnr-ets_top``. It holds one ``place_macro`` command per macro and is not
read by the flow. The file now holds the placement of the reworked tree.

Each unit is also laid out on its own, from its own floorplan and its
own constraint file of synthesis, with the one configuration in
``syn/config.mk``. The floorplan of every unit has a core sized for 40 %
utilization of its cells and macros, an aspect ratio of 1 and a 2 µm margin,
with its macros placed by the flow's macro placer inside a 2 µm halo and
its pins placed by the flow's pin placer on M4 and M5, every second track.
``ets_regs`` has its pins on every track, and ``ets_checker`` on every track
of M4 to M7. The tree on which each unit was laid out is given with its
row in the results above. The unit floorplans do not share the floorplan
of the whole, and until the whole is routed the paths between units, those
from an input straight to an output among them, are timed only against the
budget of each unit.

Setup after detailed placement
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The placed whole is timed at ``WC`` with placement wires and ideal clocks.
The flow repairs setup only from the clock tree on, so these figures come
after the resizer's repair of slew, capacitance and fan-out and before any
repair of setup. The placement was made for wire length alone.

.. list-table:: Setup at ``WC`` after detailed placement, measured by
   ``make pnr-ets_top PNR_STAGE="do-3_5_place_dp do-3_place do-3_place.sdc"``
   on the reworked tree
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
and pending registers of the same port. The worst slack and least period
of each clock come from ``placed_paths.tsv`` and the flow's report of the
stage. The ``placed_clocks.rpt`` of this run took the first path group of
each clock rather than the worst. The script was corrected after the run,
and the corrected script, run once more on the saved placement
(``3_place.odb`` with its constraints and placement wires), gives the
figures in the table.

The core paths between units are listed below, grouped by the unit of
their start and end register. Each endpoint is counted once, by its worst
path, among the 20,000 latest endpoints of ``core_clk``, so a group with
few endpoints may have more behind a worse path inside a unit.

.. list-table:: Core paths between units after detailed placement, from the
   same run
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
5.3 ns, the register and its logic cells take 1.45 ns and 59 buffers that
the resizer put on long wires take 3.85 ns, 14 of them in a row behind
``pop_lines_q``. The placement for wire length alone left the
ends of such nets far apart among the 616 macros, and the timing mode of
global placement, which would pull them together, did not fit in the
memory. The whole therefore misses 1.876 ns after placement by about
3.5 ns before setup repair. Whether setup repair and a timing-driven
placement close it is not known, because neither has run on the whole.

Earlier attempt on the release 1.0 tree
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``ets_top`` is laid out at full size (4,096 streams, every RAM macro) from
the netlist of ``make synth-ets_top`` on the tree as submitted for release
1.0, with 1,273,839 cells, 358,486 registers and 616 macros. Each stage ran
on its own (``make pnr-ets_top PNR_STAGE=...``) with 2 cores, only once 12
GB of the machine's memory were available, and under a time limit. The wall
time and peak memory of each stage are those that ``/usr/bin/time -v``
reports for its call. The layout stops in global placement with pins, which
did not finish in the time left, so resize, detailed placement, the clock
tree and routing were not run and there is no timing of the whole at ``BC``
after a clock tree.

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

The stages after global placement had no measured figures for the whole
on that tree.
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

Whole design at reduced size
----------------------------

The whole design at full size does not fit the memory of the layout
machine (see the estimate above), so ``ets_top`` is also laid out at a
reduced size, through routing. The reduced size is the same
RTL built with the macro ``ETS_REDUCED``, and it is laid out with the same
``syn/config.mk`` and ``syn/ets_top.sdc``. The constraint file counts the
receive clock ports of the netlist, so it gives 2 receive clocks at the
reduced size and 8 at the full size. Without the macro the design is
unchanged. Its packages read the same after preprocessing, and at the full
size the timer writes back the same constraints as before from a netlist
with the ports of ``ets_top``.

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
overflow, so the pair count must be a power of two. One pair would leave
the pointer on a pair that does not exist, and 2 pairs are used instead.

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
     - Its layout through routing, with the sign-off figures
   * - ``make equiv-ets_top ETS_SIZE=reduced``,
       ``make equiv-pnr-ets_top ETS_SIZE=reduced``
     - Equivalence of the synthesized and the routed netlist with the
       reduced RTL
   * - ``make smoke ETS_SIZE=reduced``, ``make top.one_port.1 ETS_SIZE=reduced``
     - Top-level tests on the reduced RTL
   * - ``make gls-reset-x ETS_SIZE=reduced``, ``make gls-top ETS_SIZE=reduced``
     - Gate-level runs on the synthesized reduced netlist

Lint at the reduced size waives width and unused-bit warnings, which come
from the register fields and record pads listed above. Lint of the full
size is unchanged. Both lint targets and both elaboration checks pass.

Results at commit d26a2aa
~~~~~~~~~~~~~~~~~~~~~~~~~

The reduced whole was synthesized and laid out at commit d26a2aa, which
holds main's merge of the change lead and the late stream keys and the
hold margin of the port queue. Its layout counts the port delays of
``ets_top`` from the clock tree and repairs hold into the RAM macros 20 ps
past zero (see Settings). Synthesis (``make synth-ets_top ETS_SIZE=reduced
SYN_THREADS=2``) wrote 578,657 cells, 173,442 registers and 176 macros,
with no constraint line left unrun (see ``doc/spec/synthesis.rst``). The
layout (``make pnr-ets_top ETS_SIZE=reduced PNR_CORES=4
PNR_TIME_LIMIT=7200``) ran to the end of the flow in 943 s, alone among
layouts, while the machine's load average stood between 30 and 48 on 8
cores.

.. list-table:: Reduced whole at commit d26a2aa, measured by ``make pnr-ets_top ETS_SIZE=reduced PNR_CORES=4``
   :header-rows: 1

   * - Clock
     - Setup WNS at WC (ps)
     - TNS at WC (ps)
     - Hold WNS at BC (ps)
   * - ``core_clk``
     - 75.1
     - 0
     - 11.7
   * - ``rx_clk_0``
     - 327.1
     - 0
     - 21.9
   * - ``rx_clk_1``
     - 563.9
     - 0
     - 21.9

The router reports 0 DRC faults (50,002 violations after the first pass),
and ``check_antennas`` reports 0 antenna faults. The core is 597,753.2 µm²
at 41.5 % utilization, with 667,908 instances, 176 macros and 654 mW at
``WC``. Every clock meets setup at ``WC`` and hold at ``BC``, so the
reduced whole passes the layout checks.

The worst setup path of ``core_clk`` runs inside cross-tap pair 1, from
``u_xtap.g_pair[1].u_pair.sink_time`` to ``u_due.sec_diff_1``. The
latest path under the held-data bound, from the start FIFO storage of
port 1's crossing to ``u_queue.u_losses.owed_q``, meets by 735.9 ps.
Hold repair inserted 7,043 buffers after the clock tree and 7,948 after
global routing. The paths are those of the flow's final report
(``6_finish.rpt``), which times hold into the macros against the margin
and there gives -4.4 ps from ``u_stream.g_slot[6].ram_we`` to its macro,
15.6 ps against zero.

.. list-table:: Stages of the reduced whole at commit d26a2aa, from the flow's log
   :header-rows: 1

   * - Stage
     - Wall time
     - Peak memory
   * - Floorplan, macro placement, tap cells, power grid
     - 27 s, 10 s, 1 s, 5 s
     - 3.9 GB
   * - Global placement without pins, pin placement, global placement
     - 15 s, 2 s, 132 s
     - 5.6 GB
   * - Resize, detailed placement
     - 29 s, 50 s
     - 4.2 GB
   * - Clock tree, with repair of setup and hold
     - 195 s
     - 7.0 GB
   * - Global routing, with repair of setup and hold
     - 115 s
     - 7.6 GB
   * - Detailed routing
     - 134 s
     - 8.9 GB
   * - Fill, GDS merge, final report
     - 13 s, 80 s, 81 s
     - 7.6 GB

The gate-level runs below took the synthesized netlist of the same commit,
with the ASAP7 cell models and the macro models, every register starting
unknown.

.. list-table:: Gate-level runs on the synthesized reduced netlist at commit d26a2aa
   :header-rows: 1

   * - Run
     - Make target
     - Result
   * - Reset from unknown state
     - ``make gls-reset-x ETS_SIZE=reduced``
     - Pass, every control output known in each of 200 core cycles after
       the resets
   * - ``smoke``, seed 1
     - ``make gls-top ETS_SIZE=reduced GLS_TESTS="smoke one_port"``
     - Pass, 4 checks. The ID read in the first cycle after the core reset,
       the scratch register, port 0 locked, and 9 records that match the
       model with no frame unaccounted (108 s)
   * - ``one_port``, seed 1
     - the same run
     - Pass, 2 checks. Port 0 locked, and 36 records that match the model
       with no frame unaccounted (125 s)

The top-level testbench on a netlist defines ``ETS_GLS``, which leaves out
the crossing faults that force signals inside the RTL. A test that arms
such a fault fails on a netlist.

The routed netlist was checked against the reduced RTL with the hints of
its synthesis (``make equiv-pnr-ets_top ETS_SIZE=reduced EQ_BUDGET=1800``,
2 threads). The check gave no verdict (``INCONCLUSIVE``, exit 2), because
its budget of 1,800 s ran out, so it is not a pass. The synthesized
netlist was not checked at this commit. On earlier trees the check of the synthesized
reduced whole (``make equiv-ets_top ETS_SIZE=reduced EQ_BUDGET=2400``) and
of the routed one (``make equiv-pnr-ets_top ETS_SIZE=reduced``, with a
budget of 2,400 s, and of 1,800 s with the three resets held) each ended
without a verdict, with no relation found between the registers or the
budget spent.

Equivalence
-----------

The equivalence checker compares each netlist with a reference written from
the RTL of its block, with the macros compared at their pins. Registers are
matched freely (mode ``replace``), and an unknown value of the reference
must be matched for every value it can take, which is stricter than
treating it as a don't-care. For the two-clock units the check of glitches
and clock crossings is off, so the crossings are not checked here. The
budget is 900 s and two threads a block. The flat checks of ``ets_xtap``
and ``ets_checker`` on the tree as submitted for release 1.0 had 3,600 s
and three threads.

A check can also hold the reset of the block (``make equiv-BLOCK
EQ_RESET=rst_n``, for ``EQ_RESET_CYCLES`` cycles, 2 by default) before it
compares. The designs are then compared from the end of that reset on, so
such a pass says nothing about a netlist that is never reset. It is used
where the checker found no relation between the registers without it.

``EQ_GOLDEN_X=dont_care`` on the same command line lets an unknown value of
the reference take whatever value serves the netlist. Such a pass is a
weaker claim than the default one, because the netlist may then give any
value where the RTL gives x, and its result line says so. It is used to
find out whether such an x is what stops a check (see Reruns on the release
1.0 tree below), and it is never counted as a pass of the block.

Synthesis also writes the design at its inner stages into
``build/syn/BLOCK/stages``, and the check of the synthesized and of the
laid-out netlist reads them as hints, which lead the checker from the
registers of the RTL to those that synthesis merged, dropped or recoded.
The hints guide the search only, and nothing in them is taken as proved. A
block synthesized without them is checked without hints, and the check
says so. For the checker, the merge, the DMA writer and the register block
the check did not follow the stages to their end within the budget, as its
report says, and searched on without them.

A unit that gives no answer as a whole can be proved in parts. ``make
synth-parts-UNIT`` synthesizes each part named in ``EQ_PARTS_UNIT`` of
``syn/units.mk`` as a top of its own, with the unit's constraints and with
the other named parts inside it as black boxes, and then the rest of the
unit with every part as a black box. ``make equiv-parts-UNIT`` checks each
of these netlists against a reference written from the RTL with the same
black boxes, whose pins are compared as those of a macro are, and passes
only if every check passes. A part is synthesized with its default
parameters. The check of the rest names each black box by the values that
the unit gives it, which you can read in the comments of
``build/eq/parts_UNIT/rest/in/ref.v.boxes``, and these must equal the
defaults.

Such a pass proves the netlists of these runs, which together make up the
unit. It does not prove the flat netlist of ``make synth-UNIT``, which is
the one that is laid out, because synthesis optimizes across the borders of
the parts there. The flat netlist can be proved through its layout
instead. ``make equiv-syn-pnr-BLOCK`` checks the synthesized netlist
against the laid-out netlist as the reference, in the same one-way sense
as a check against the RTL. A pass of this check and of ``make
equiv-pnr-BLOCK`` together prove the synthesized netlist against the RTL.

.. list-table:: Equivalence on the current tree, measured by ``make equiv-BLOCK`` and ``make equiv-pnr-BLOCK``, with hints
   :header-rows: 1

   * - Block
     - Synthesized netlist
     - Laid-out netlist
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
     - inconclusive, no relation found between the registers (663 s); with the reset held, inconclusive, budget spent (897 s)
     - equivalent (70 s)
   * - ``ets_merge``
     - inconclusive, no relation found between the registers (885 s); with the reset held, inconclusive, budget spent (897 s)
     - inconclusive, no relation found between the registers (665 s); with the reset held, inconclusive, budget spent (901 s)
   * - ``ets_regs``
     - inconclusive, budget spent and no relation found between the registers (804 s); with the reset held, inconclusive, budget spent (893 s)
     - inconclusive, no relation found between the registers (823 s); with the reset held, equivalent from the end of the reset (718 s)
   * - ``ets_xtap``
     - on the tree as submitted for release 1.0, inconclusive, no relation
       found between the registers (3,049 s by the checker's report, budget
       3,600 s), and
       equivalent through the laid-out netlist (``make
       equiv-syn-pnr-ets_xtap``, 113 s); in parts, every part equivalent
     - on the tree as submitted for release 1.0, equivalent (721 s, budget
       3,600 s)
   * - ``ets_stats``
     - inconclusive, budget spent (907 s); without hints (``EQ_HINTS=``)
       inconclusive, budget spent (896 s)
     - equivalent (63 s)

The rows of ``ets_dma``, ``ets_merge`` and ``ets_regs`` were measured on the
tree as submitted for release 1.0, from the netlists of the synthesis and
layout runs given above for that tree, two checks at a time. Without the
reset the search for these three followed the stages of synthesis to their
end only for the laid-out ``ets_dma``.

The synthesized ``ets_xtap`` and ``ets_dma`` are proved through their
laid-out netlists, as described below and under Reruns on the release 1.0
tree, and so are the synthesized checker and gate engine (see Units
changed for the change lead and late stream keys). The laid-out
``ets_regs``, and the synthesized one through it, are equivalent only with
the reset held, which says nothing about the netlist before its first
reset. No check found a difference. Both netlists of ``ets_merge``, and
both netlists of ``ets_regs`` without the reset, have no verdict, and these
are not passes. What was found of the reason is given under Reruns on the
release 1.0 tree. The layouts of ``ets_timebase``, ``ets_dma`` and
``ets_merge`` made again under the quarter split of the registered ports
were not checked for equivalence.

The row of ``ets_xtap`` was measured again on the tree as submitted for
release 1.0, whose RTL of the unit is that of the current tree. Its
laid-out netlist comes from ``make pnr-ets_xtap`` on that tree, which
routed with no fault and met setup by 121.6 ps and hold by 11.0 ps. With a
budget of 3,600 s the flat check of the synthesized netlist against the
RTL still ends with no relation found between the registers, before the
budget is spent, and this check is not a pass. The reference holds 31,884
register bits against 26,352 in the netlist. The checks along the other
two routes pass. The laid-out netlist is equivalent to the RTL, and the
synthesized netlist is equivalent to the laid-out one, so the synthesized
netlist is proved through the layout. The unit also passes in parts, as
the table below shows, which proves the netlists that synthesis writes for
the parts and not the flat netlist.

.. list-table:: Equivalence in parts on the tree as submitted for release 1.0, measured by ``make equiv-parts-ets_xtap`` (budget 1,800 s), two threads, with hints
   :header-rows: 1

   * - Unit
     - Netlist checked
     - Black boxes in it
     - Result
   * - ``ets_xtap``
     - ``ets_xtap_kept``
     - none
     - equivalent (73 s)
   * - ``ets_xtap``
     - ``ets_xtap_index``
     - none
     - equivalent (778 s)
   * - ``ets_xtap``
     - ``ets_xtap_bounds``
     - none
     - equivalent (10 s)
   * - ``ets_xtap``
     - ``ets_xtap_attach``
     - none
     - equivalent (4 s)
   * - ``ets_xtap``
     - ``ets_xtap_pair`` without the four parts above
     - ``u_kept``, ``u_index``, ``u_bounds``, ``u_attach``
     - equivalent (25 s)
   * - ``ets_xtap``
     - rest (``ets_xtap`` with ``ets_xtap_regs``)
     - the four ``ets_xtap_pair``
     - equivalent (24 s)

The unit therefore passes in parts. The black boxes of ``ets_xtap_pair``
take no parameters. Before the pair was split, ``ets_xtap_pair`` with
its submodules inside was checked whole and gave no answer (budget of
1,200 s spent, 47,420 compare points of the stages not decided). The
times in these tables are wall-clock times on a machine shared with other
jobs, whose load average stood at 40 to 55 on 8 cores, and each check was
given a tenth to a quarter of the CPU time its threads could have used
(``report.json``).

On the base tree the synthesized ``ets_stats`` was proved equivalent in
161 s without hints. On the current tree the check of its synthesized
netlist runs out of budget both with and without hints, so the hints are
not what stops it there, while its laid-out netlist is proved. Why the
synthesized netlist takes longer to prove than the laid-out one was not
found.

The statistics unit was checked again on the tree as submitted for release
1.0, with hints, from the netlists of the layout above.

.. list-table:: Equivalence on the tree as submitted for release 1.0, measured by ``make equiv-BLOCK`` and ``make equiv-pnr-BLOCK``, with hints
   :header-rows: 1

   * - Block
     - Synthesized netlist
     - Laid-out netlist
   * - ``ets_stats``
     - equivalent (432 s)
     - equivalent (57 s)

Under the split of 0.15 to 0.85 the synthesized netlist of the statistics
unit ran out of budget (901 s).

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

The earlier runs had no thread limit. A result other than equivalent is not
a pass. An inconclusive block has no verdict, because its budget ran out or
because the checker found no relation between the registers. The checker
reads no reset unless it is named, so a netlist whose registers come up in
states that the RTL never reaches after reset can leave it with no
relation. Holding the reset gave no answer within the budget either for
``ets_xtap``, the synthesized ``ets_dma``, ``ets_merge``, ``ets_regs`` and
``ets_checker`` and the laid-out ``ets_merge``.

Units changed for the change lead and late stream keys
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The netlists of the synthesis and layouts given under Units changed for
the change lead and late stream keys were checked against the RTL of the
same tree, with hints and with the x of the reference matched strictly,
with two threads and the default budget of 900 s unless the target says
otherwise. The gate engine was checked at commit bf027e0 and the other
units at commit d26a2aa. The checker was checked along the routes of its
earlier sign-off: its laid-out netlist against the RTL, its synthesized
netlist against the laid-out one, and the unit in parts (``make
synth-parts-ets_checker SYN_THREADS=2``, then ``make
equiv-parts-ets_checker``). The flat check of its synthesized netlist was
not run, because it found no relation between the registers on every
earlier tree.

.. list-table:: Equivalence with the change lead and late stream keys
   :header-rows: 1

   * - Block
     - Netlist and claim
     - Make target
     - Result
   * - ``ets_gate_engine``
     - Laid-out
     - ``make equiv-pnr-ets_gate_engine``
     - equivalent (31 s)
   * - ``ets_gate_engine``
     - Synthesized against laid-out
     - ``make equiv-syn-pnr-ets_gate_engine``
     - equivalent (15 s), so the synthesized netlist is proved through the
       laid-out one
   * - ``ets_gate_engine``
     - Synthesized
     - ``make equiv-ets_gate_engine``
     - inconclusive, no relation found between the registers (754 s)
   * - ``ets_gate_engine``
     - Synthesized, x as don't care (weaker claim)
     - ``make equiv-ets_gate_engine EQ_GOLDEN_X=dont_care EQ_BUDGET=1200``
     - equivalent (39 s)
   * - ``ets_checker``
     - Laid-out
     - ``make equiv-pnr-ets_checker EQ_BUDGET=3600``
     - equivalent (1,311 s)
   * - ``ets_checker``
     - Synthesized against laid-out
     - ``make equiv-syn-pnr-ets_checker EQ_BUDGET=1200``
     - equivalent (17 s), so the synthesized netlist is proved through the
       laid-out one
   * - ``ets_checker``
     - Part ``ets_checker_first``
     - ``make equiv-parts-ets_checker EQ_BUDGET=1200``
     - equivalent (10 s)
   * - ``ets_checker``
     - Part ``ets_checker_stream``
     - ``make equiv-parts-ets_checker EQ_BUDGET=1200``
     - equivalent (6 s)
   * - ``ets_checker``
     - Part ``ets_checker_end``
     - ``make equiv-parts-ets_checker EQ_BUDGET=1200``
     - equivalent (42 s)
   * - ``ets_checker``
     - Rest, with ``u_first``, ``u_stream`` and ``u_end`` as black boxes
     - ``make equiv-parts-ets_checker EQ_BUDGET=1200``
     - equivalent (45 s)
   * - ``ets_port_queue``
     - Synthesized
     - ``make equiv-ets_port_queue``
     - equivalent (15 s)
   * - ``ets_port_queue``
     - Laid-out
     - ``make equiv-pnr-ets_port_queue``
     - equivalent (27 s)
   * - ``ets_rx_frontend``
     - Synthesized
     - ``make equiv-ets_rx_frontend``
     - equivalent (45 s)
   * - ``ets_rx_frontend``
     - Laid-out
     - ``make equiv-pnr-ets_rx_frontend``
     - equivalent (42 s)
   * - ``ets_port_cdc``
     - Synthesized
     - ``make equiv-ets_port_cdc``
     - equivalent (11 s)
   * - ``ets_port_cdc``
     - Laid-out
     - ``make equiv-pnr-ets_port_cdc``
     - equivalent (15 s)

The flat check of the synthesized gate engine is not a pass, and neither
is the weaker claim. The reference reads the row data of a one-row macro
in ``ets_ram_1r1w`` as x (see Why these checks find no relation below),
and with that x taken as don't care the same netlist is equivalent. Both
netlists of the gate engine and the checker are proved through their
layouts, and the checker also passes in parts. The black boxes of the
checker's rest take ``PHASE_LATENCY`` 9 and ``GATE_LATENCY`` 14, the
defaults with which the parts were synthesized. The crossing is checked
with the check of glitches and crossings off, as every two-clock unit is.

Units changed for the port defects
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The netlists of the synchronizer given under Units changed for the port
defects were checked against the RTL of the same tree, with hints and with
the x of the reference matched strictly, with two threads.

.. list-table:: Equivalence on main with the port defect mends
   :header-rows: 1

   * - Block
     - Netlist and claim
     - Make target
     - Result
   * - ``ets_port_sync``
     - Synthesized, at the merge of the withdrawn configuration send
     - ``make equiv-ets_port_sync``
     - equivalent (3 s)
   * - ``ets_port_sync``
     - Laid-out, at the merge of the withdrawn configuration send
     - ``make equiv-pnr-ets_port_sync``
     - equivalent (3 s)
   * - ``ets_port_sync``
     - Synthesized, under the held-data bound
     - ``make equiv-ets_port_sync``
     - equivalent (3 s)
   * - ``ets_port_sync``
     - Laid-out, under the held-data bound
     - ``make equiv-pnr-ets_port_sync``
     - equivalent (4 s)

The synchronizer is checked with the check of glitches and crossings off,
as every two-clock unit is.

Reruns on the release 1.0 tree
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The blocks without a verdict were checked again on the release 1.0 tree.
Each unit was synthesized again with ``make synth-UNIT SYN_THREADS=2``,
which keeps the stages that the checker reads as hints, and the layouts of ``ets_dma``,
``ets_merge`` and ``ets_regs`` were made again from
these netlists with ``make pnr-BLOCK``. Every check ran with two threads and with hints, while
the machine's load average stood between 20 and 85 on 8 cores.

.. list-table:: Layouts for the reruns on the release 1.0 tree, measured by ``make pnr-BLOCK``
   :header-rows: 1

   * - Block
     - Setup WNS at WC (ps)
     - Hold WNS at BC (ps)
     - DRC, antenna
     - Core (µm²)
     - Power at WC (mW)
     - Result
   * - ``ets_dma``
     - 165.3
     - 11.6
     - 0, 0
     - 21,297.0
     - 107.00
     - pass (436 s)
   * - ``ets_merge``
     - 73.3
     - 19.1
     - 0, 0
     - 56,505.1
     - 19.80
     - pass (1,037 s)
   * - ``ets_regs``
     - 38.9
     - 15.0
     - 0, 0
     - 13,686.9
     - 11.30
     - pass (482 s)

The layouts of ``ets_dma`` and ``ets_merge`` differ slightly from their
rows in the results above, so the laid-out netlists checked below are those
of these new layouts. The synthesized netlists hold 41,053 cells and 8,279
registers (``ets_dma``), 49,270 and 8,419 (``ets_merge``) and 39,535 and
11,311 (``ets_regs``).

.. list-table:: Equivalence on the release 1.0 tree
   :header-rows: 1

   * - Block
     - Netlist and claim
     - Make target
     - Result
   * - ``ets_dma``
     - Synthesized
     - ``make equiv-ets_dma EQ_BUDGET=1800``
     - inconclusive, no relation found between the registers (1,269 s)
   * - ``ets_dma``
     - Synthesized, x as don't care (weaker claim)
     - ``make equiv-ets_dma EQ_GOLDEN_X=dont_care EQ_BUDGET=1200``
     - equivalent (65 s)
   * - ``ets_dma``
     - Laid-out
     - ``make equiv-pnr-ets_dma EQ_BUDGET=1200``
     - equivalent (58 s)
   * - ``ets_dma``
     - Synthesized against laid-out
     - ``make equiv-syn-pnr-ets_dma EQ_BUDGET=1200``
     - equivalent (21 s), so the synthesized netlist is proved through the laid-out one
   * - ``ets_merge``
     - Synthesized
     - ``make equiv-ets_merge EQ_BUDGET=1200``
     - inconclusive, no relation found between the registers (1,127 s)
   * - ``ets_merge``
     - Synthesized, x as don't care (weaker claim)
     - ``make equiv-ets_merge EQ_GOLDEN_X=dont_care EQ_BUDGET=1200``
     - equivalent (101 s)
   * - ``ets_merge``
     - Laid-out
     - ``make equiv-pnr-ets_merge EQ_BUDGET=1200``
     - inconclusive, no relation found between the registers (1,121 s)
   * - ``ets_merge``
     - Laid-out, x as don't care (weaker claim)
     - ``make equiv-pnr-ets_merge EQ_GOLDEN_X=dont_care EQ_BUDGET=1200``
     - equivalent (221 s)
   * - ``ets_regs``
     - Synthesized
     - ``make equiv-ets_regs EQ_BUDGET=1200``
     - inconclusive, no relation found between the registers (973 s)
   * - ``ets_regs``
     - Laid-out
     - ``make equiv-pnr-ets_regs EQ_BUDGET=1200``
     - inconclusive, no relation found between the registers (972 s)
   * - ``ets_regs``
     - Laid-out, reset held
     - ``make equiv-pnr-ets_regs EQ_RESET=rst_n EQ_BUDGET=1200``
     - inconclusive, budget spent (1,163 s)
   * - ``ets_regs``
     - Laid-out, reset held
     - ``make equiv-pnr-ets_regs EQ_RESET=rst_n EQ_BUDGET=2400``
     - equivalent from the end of the reset (1,162 s)
   * - ``ets_regs``
     - Laid-out, x as don't care (weaker claim)
     - ``make equiv-pnr-ets_regs EQ_GOLDEN_X=dont_care EQ_BUDGET=1200``
     - equivalent (79 s)
   * - ``ets_regs``
     - Synthesized against laid-out
     - ``make equiv-syn-pnr-ets_regs EQ_BUDGET=1200``
     - equivalent (19 s), so the synthesized netlist carries each result of the laid-out one

A result marked weaker claim is not a pass of the block, as described
above.

Why these checks find no relation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each of these units reads an array through an index that can point past
the array's end in a state that the reset rules out. The reference writes
such a read as x, synthesis warns of each one, and the reads are listed
below.

.. list-table:: Reads past an array's end that the reference writes as x
   :header-rows: 1

   * - Unit
     - Read
   * - ``ets_regs``
     - ``window_read_data`` (three entries) in ``ets_regs_window``
   * - ``ets_merge``
     - ``window`` (six entries) in ``ets_record_fifo``, and the row data of
       a one-row macro in ``ets_ram_sp``
   * - ``ets_dma``, ``ets_gate_engine``
     - The row data of a one-row macro in ``ets_ram_1r1w``, whose row
       register has no reset

In the register block ``late_index`` of ``ets_regs_window`` is two bits
wide and selects one of the three entries of ``window_read_data``. After a
reset it only takes the values 0 to 2, because a read of window 3 is not
forwarded. At power-up it can hold 3, and with ``late_pending`` and
``late_ok`` set the next AXI4-Lite read data is x in the reference. The
checker must then match the netlist to every value of that x, which no
netlist can, so no state of the reference acts like the netlist from such a
power-up and no relation between the registers exists. With the reset held
the laid-out register block is equivalent, with a budget of 2,400 s (the
run with 1,200 s spent its budget), and with the x taken as don't care it is
equivalent from every power-up. The register block's difference is
therefore an uninitialized state that only a power-up reaches, and not a
mismatch of the logic. Through its layout the synthesized register block
holds the same two results, and neither is the full claim.

In the DMA writer and the gate engine the x does not decide the check. The
laid-out ``ets_dma`` and ``ets_gate_engine`` are equivalent with the x
matched strictly (58 s on the release 1.0 tree, and 31 s at commit
bf027e0). With the x taken as don't care, the synthesized DMA writer, gate
engine and merge and the laid-out merge are equivalent without the reset,
each within four minutes. For these units the x therefore keeps the search
from finding the relation between the registers, but it was not shown to
make the netlists differ. For the merge it was not found out whether the x
can reach a port from a power-up state. No check found a difference.

A check with the full claim needs RTL without these x, for example arrays
of a power-of-two size or an index kept in range, as the warning of
synthesis proposes. That is a change of the units' RTL, and it was not made
here.

Checks on the current tree
~~~~~~~~~~~~~~~~~~~~~~~~~~

The register block no longer reads past the end of an array. Its window
now takes each window unit's registered answer through a one-hot answer
register, and ``late_index`` is gone, so synthesis warns of no such read in
``ets_regs``. The merge still reads ``window`` of ``ets_record_fifo`` (six
entries) past its end and the row data of the violation FIFO's one-row
macros (``ets_ram_sp``), and the DMA writer and the gate engine still read
the row data of a one-row macro in ``ets_ram_1r1w``. Each check below ran
with two threads, with the stages of its synthesis as hints and with
``golden_x: free``, on the netlists of the unit synthesis and layouts of
the current tree given in ``doc/spec/synthesis.rst`` and under Results.

.. list-table:: Equivalence on the current tree
   :header-rows: 1

   * - Block
     - Netlist and claim
     - Make target
     - Result
   * - ``ets_regs``
     - Synthesized
     - ``make equiv-ets_regs EQ_BUDGET=1200``
     - equivalent (60 s)
   * - ``ets_regs``
     - Laid-out (the second layout)
     - ``make equiv-pnr-ets_regs EQ_BUDGET=1200``
     - equivalent (66 s)
   * - ``ets_merge``
     - Synthesized, reset held (claim from the end of the reset)
     - ``make equiv-ets_merge EQ_RESET=rst_n EQ_BUDGET=2400``
     - inconclusive, budget spent and no relation found between the
       registers (2,395 s)

The register block is now equivalent to its RTL from every power-up, in
both netlists, with the full claim.

The merge has no verdict on this tree. The check ran with the reset held,
because the check without it had found no relation between the registers on
the release 1.0 tree, and the reads past an end that were named there are
still in the RTL. The checker's verdict says that the reset leaves
registers unset and that the check may hold if they power up as chosen
after the reset, which would be a weaker claim. That run, the check of the
merge without the reset, the merge in parts, the open sequential check of
the merge and the layout of the merge were not run on this tree, and
neither were the checks of the synthesized DMA writer and gate engine,
because the time ran out. A check of the merge with the full claim needs
its RTL without these reads, for example with the window index kept in
range and the row select of a one-row macro removed.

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
directed reachability in turn. The settings are listed below.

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

A pass proves the two designs alike from the all-zero start only. The
checker proves a netlist for every state that it can power up in, so a pass
here is the weaker claim. A run that reaches its time limit, or that ends
undecided, has no verdict.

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

The checker proves the same ``ets_timebase`` netlist equivalent in 12 s
(``make equiv-ets_timebase``), so the difference from the all-zero start is
not a fault of the netlist. The
all-zero start of the reference is not a start of the netlist, likely
because synthesis replaces registers whose value after reset never changes
by that value. Against the reference the open check therefore needs the
reset, and with it the proof did not finish on the smallest unit tried.
Between two netlists it proved the register block. No netlist was proved by
the open check alone. The one it proved, the synthesized ``ets_regs``
against its layout, the checker proved as well, for every power-up and in
19 s.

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
     - Pass on the netlist of ``make synth-ets_top SYN_PIN_TREES=8`` on the
       reworked tree (1,307,928 cells), every control output known in the
       200 cycles, 46 s and 2.5 GB. An earlier tree passed as well, in 68 s
       and 2.1 GB, and there the alarm outputs were unknown before the first
       clock edges, which showed that the registers did start unknown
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

The testbenches of the receive front end, port crossing and port queue ran
again on the unit netlists of main with the port defect mends (see Units
changed for the port defects), seed 1 only. ``gls-queue`` ran first at the
merge of the withdrawn configuration send, and every run below at the
merge of the end path.

.. list-table:: Measured by ``make gls-rx``, ``make gls-queue`` and ``make gls-rx-queue``, seed 1, on main with the port defect mends
   :header-rows: 1

   * - Testbench
     - Netlists
     - Result
     - Wall time
   * - ``gls-queue``, at the merge of the withdrawn configuration send
     - ``ets_port_cdc``, 28,445 cells, and ``ets_port_queue``, 39,212 cells
     - Pass, 38,888 checks. 13 and 19 control outputs known at every edge
       after reset
     - 31 s
   * - ``gls-rx``
     - ``ets_rx_frontend``, 17,814 cells
     - Pass, 38,760 checks. 5 control outputs known at 71,112 edges
     - 1 s
   * - ``gls-queue``
     - ``ets_port_cdc``, 28,445 cells, and ``ets_port_queue``, 40,063 cells
     - Pass, 38,900 checks. 13 and 19 control outputs known at every edge
       after reset
     - 39 s
   * - ``gls-rx-queue``
     - ``ets_rx_frontend``, ``ets_port_cdc`` and ``ets_port_queue``
     - Pass, 3,021 checks. Every control output known at every edge after
       reset
     - 4 s

``gls-queue`` and ``gls-rx-queue`` ran once more on the crossing netlist
synthesized under the held-data bound (28,890 cells), with the same results
(38,900 checks in 41 s and 3,021 checks in 5 s).

In each run every control output was unknown at the start. The merge and
DMA writer did not change, and ``gls-merge`` and ``gls-dma`` were not run
again.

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
