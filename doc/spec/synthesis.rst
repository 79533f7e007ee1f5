Synthesis
=========

Every unit is synthesized on its own, with its own clock and a budget at
its ports, and the whole design is synthesized once more as ``ets_top``.
Synthesis uses the ASAP7 slow corner (WC) cells at the regular threshold
voltage and the Liberty models of the fakeram and fakeregfile macros. The
RAM wrappers map every array over 4,096 bits to these macros. Registers
keep the polarity of the source, so a later equivalence check can pair
them by name.

Running it
----------

.. list-table::
   :header-rows: 1

   * - Target
     - What it does
   * - ``make synth``
     - Every unit, then ``ets_top``, then the summary
   * - ``make synth-units``
     - Every unit and the summary, without ``ets_top``
   * - ``make synth-UNIT``
     - One block, such as ``make synth-ets_phase``
   * - ``make synth-summary``
     - The summary of the runs that are present

Each block writes its netlist and reports into ``build/syn/BLOCK/``, and
the summary goes to ``build/syn/summary.txt``. The target fails when a
run stops, when a Liberty file, file list or report is missing, when a
report line cannot be read, and when a block misses its clock. The blocks
and their file lists and constraints are listed in ``syn/units.mk``,
which the layout configuration ``syn/config.mk`` reads as well.

Constraints
-----------

.. list-table::
   :header-rows: 1

   * - File
     - Blocks
     - Clocks
   * - ``syn/ets_unit_core.sdc``
     - ``ets_timebase``, ``ets_port_queue``, ``ets_phase``,
       ``ets_gate_engine``, ``ets_checker``, ``ets_merge``, ``ets_dma``,
       ``ets_regs``, ``ets_stats``
     - ``clk`` at 1.876 ns
   * - ``syn/ets_unit_rx.sdc``
     - ``ets_rx_frontend``
     - ``clk`` at 6.4 ns
   * - ``syn/ets_unit_cdc.sdc``
     - ``ets_port_cdc``, ``ets_port_sync``
     - ``core_clk`` at 1.876 ns and ``rx_clk`` at 6.4 ns, asynchronous
   * - ``syn/ets_top.sdc``
     - ``ets_top``
     - ``core_clk`` and eight ``rx_clk``, asynchronous

The clocks of a constraint file are asynchronous to each other, and every
path between them passes through a crossing wrapper (``ets_sync_bit``, the
gray-coded pointers of ``ets_async_fifo`` or the held value of
``ets_sync_bus``). Each such path has a maximum delay of one period of its
source clock (1.876 ns from the core, 6.4 ns from a receive clock), so a
pointer or a held value has settled before its synchronized qualifier
arrives. The clocks are not declared as asynchronous clock groups, because a
group would make these paths false and override the bound. Hold is not
checked between the domains.

A port between two units gets half of its clock period on each side. An
input arrives at half the period, and an output must be valid half a
period before the edge, so a path from a flop in one unit to a flop in the
next fits one period when both units keep to their half. Note that a
combinational path from an input straight to an output has no time left
under this split, and fails by its own delay. Such a path is reported
separately, and the run of ``ets_top`` shows whether it fits once the
units are joined. The reset gets a quarter period, because it comes
straight from its synchronizer flop. The addresses of a register window
arrive at 0.15 of the period, because the register block drives them from
its address registers and the window answers its hit in the same cycle.
Ports that are also ports of the top
(AXI, AXI4-Lite, receive taps, 1PPS, interrupt and alarms) keep the
budget of ``syn/ets_top.sdc``.

Reading the summary
-------------------

The slack of a block is the synthesis estimate of the layout, which adds
wires, the clock tree and buffers at the ports. It is the figure by which
a block meets or misses its clock. The summary also gives the worst
register-to-register slack, and the slack under ideal clocks with wires by
fan-out and no buffering, which is pessimistic wherever a net has a large
fan-out. For each block it lists the latest paths of each kind (port to
register, register to register, register to port, port to port), and the
worst ideal-clock path into each clock. When a block misses several clocks,
the estimate names each of them with its own slack in the run's log.

Results
-------

.. list-table:: Measured by ``make synth``
   :header-rows: 1

   * - Block
     - Clock (ns)
     - Slack (ps)
     - Register to register (ps)
     - Cells
     - Registers
     - Macros
     - Area (um²)
     - Result
   * - ``ets_rx_frontend``
     - 6.4
     - -54
     - 135
     - 15,074
     - 2,766
     - 0
     - 1,890
     - missed at its ports
   * - ``ets_port_cdc``
     - 1.876 and 6.4
     - 4
     - 1,541
     - 27,969
     - 10,141
     - 0
     - 4,479
     - met
   * - ``ets_port_sync``
     - 1.876 and 6.4
     - 14
     - 25
     - 9,886
     - 3,316
     - 0
     - 1,493
     - met
   * - ``ets_timebase``
     - 1.876
     - 11
     - 11
     - 4,986
     - 1,473
     - 0
     - 703
     - met
   * - ``ets_port_queue``
     - 1.876
     - 3
     - 87
     - 36,681
     - 9,638
     - 8
     - 17,248
     - met
   * - ``ets_phase``
     - 1.876
     - -1
     - 27
     - 21,622
     - 4,200
     - 0
     - 3,013
     - missed at its ports
   * - ``ets_gate_engine``
     - 1.876
     - 2
     - 2
     - 72,631
     - 18,736
     - 130
     - 45,461
     - met
   * - ``ets_checker``
     - 1.876
     - 19
     - 1
     - 78,811
     - 24,734
     - 0
     - 11,454
     - met
   * - ``ets_merge``
     - 1.876
     - 48
     - 48
     - 39,748
     - 6,046
     - 6
     - 21,116
     - met
   * - ``ets_dma``
     - 1.876
     - 4
     - 4
     - 34,891
     - 8,743
     - 22
     - 10,903
     - met
   * - ``ets_regs``
     - 1.876
     - 31
     - 31
     - 39,220
     - 11,260
     - 0
     - 5,445
     - met
   * - ``ets_stats`` (4,096 streams)
     - 1.876
     - 4
     - 4
     - 80,798
     - 14,829
     - 207
     - 579,491
     - met
   * - ``ets_top``
     - 1.876 and 6.4
     - -599
     - 72
     - 843,416
     - 236,959
     - 221
     - 276,097
     - missed

Area counts cells and macros. A unit alone meets its clock, or misses it
only on a path from an input straight to an output, which the port budget
splits in half.

Whole design
------------

The run of ``ets_top`` builds each repeated unit once for its eight places
and times the whole again with the wires of the estimate. The core clock
and every receive clock stay in reach, so synthesis builds for the clocks as
specified, but the whole design misses them:

.. list-table:: Worst slack of ``ets_top`` per clock, measured by ``make synth``
   :header-rows: 1

   * - Clock
     - Period (ns)
     - Estimate of the layout, ideal clocks (ps)
     - Ideal clocks, wires by fan-out (ps)
   * - ``core_clk``
     - 1.876
     - -599
     - -5,435
   * - ``rx_clk_0``
     - 6.4
     - -467
     - -1,184
   * - ``rx_clk_1``
     - 6.4
     - -241
     - -840
   * - ``rx_clk_2``
     - 6.4
     - -264
     - -887
   * - ``rx_clk_3``
     - 6.4
     - met
     - -973
   * - ``rx_clk_4``
     - 6.4
     - met
     - -534
   * - ``rx_clk_5``
     - 6.4
     - -210
     - -1,437
   * - ``rx_clk_6``
     - 6.4
     - -214
     - -1,506
   * - ``rx_clk_7``
     - 6.4
     - -50
     - -1,363

With the estimated clock trees added, the worst slack of the whole comes to
-243 ps. The latest core path by the estimate runs through the interrupt
coalescing timer of the violation ring (``commit_timer``, an increment and
two compares in one cycle). In every receive clock the worst ideal-clock
paths run from the tap inputs or the decode state through the eight-lane
walk of ``ets_rx_decode``, and the core clock's ideal-clock figure comes
from the high fan-out of the gate list preparation's issue index.

Earlier runs of this design found the clock out of reach and built the
whole netlist for a longer period, so their reports did not name the cause.
A run of the same script with the tap input delays at 5 % of the receive
period instead of 30 % kept the clocks in reach, which points at the tap
inputs leading straight into the decode walk. The decode now forms its byte
counts and jabber tests ahead of the walk, and in this run synthesis built
for the clocks as specified. The receive stamp, the start offer of the port queue, the
correction of the cycle-phase divider and the loop integrator were
shortened in the same way, without a stage. The setup margin is not in the
constraints, and no clock is relaxed.

Paths that miss
---------------

.. list-table:: Measured by ``make synth``
   :header-rows: 1

   * - Block
     - Path
     - Slack (ps)
     - Cause
   * - ``ets_rx_frontend``
     - ``wr.ready`` to ``wr.end_push``, ``wr.start_push`` and
       ``wr.data_push``
     - -54
     - The push strobes of the three FIFOs depend on the FIFOs' ready
       without a register between them, a path through the unit that has
       no time under the port budget.
   * - ``ets_phase``
     - ``ph.query_valid`` to ``ph.ctl_ready``
     - -1
     - A path through the unit from an input to an output, which has no
       time under the port budget.
   * - ``ets_top``
     - ``commit_timer`` of the violation ring to itself
     - -599
     - A 32-bit increment and two compares with the coalescing limits in
       one core cycle.
   * - ``ets_top``
     - Receive tap inputs to ``u_decode.word`` and ``u_decode.count_q``
     - -467 (``rx_clk_0``)
     - The eight-lane walk of the decode follows the 30 % input budget of
       the taps.

Not run
-------

Layout (``make pnr``) has not been run on any block. ``syn/config.mk``
was taken through the floorplan of ``ets_timebase`` and no further. Hold
is not timed by synthesis, the fast corner (BC) has not been timed, and no
netlist has been checked for equivalence against its RTL. In the run of
``ets_top`` every port bit has an input or output delay, and synthesis
reports no port without one.
