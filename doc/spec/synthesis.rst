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
       ``ets_gate_engine``, ``ets_checker``, ``ets_xtap``, ``ets_merge``,
       ``ets_dma``, ``ets_regs``, ``ets_stats``
     - ``clk`` at 1.876 ns
   * - ``syn/ets_unit_stream.sdc``
     - ``ets_stream_table``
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
the estimate names each of them with its own slack in the run's log. A block
whose clock synthesis finds out of reach is marked as missed and out of
reach, because its latest paths are then timed at the longer period it was
built for.

Results
-------

Units
~~~~~

The units below were synthesized on the tree of the final whole-design run
(see below), each with ``make synth-UNIT``. The other units (port queue and
crossing, gate engine, checker, stream table, merge, statistics, DMA writer
and register block) were not synthesized again on this tree.

.. list-table:: Measured by ``make synth-UNIT``
   :header-rows: 1

   * - Block
     - Clock (ns)
     - Slack (ps)
     - Cells
     - Registers
     - Macros
     - Area (um²)
     - Result
   * - ``ets_rx_frontend``
     - 6.4
     - 3
     - 14,522
     - 2,837
     - 0
     - 1,866
     - met
   * - ``ets_port_sync``
     - 1.876 and 6.4
     - 10
     - 9,874
     - 3,371
     - 0
     - 1,504
     - met
   * - ``ets_timebase``
     - 1.876
     - 17
     - 4,987
     - 1,474
     - 0
     - 704
     - met
   * - ``ets_phase``
     - 1.876
     - 6
     - 21,578
     - 4,277
     - 0
     - 3,029
     - met
   * - ``ets_xtap``
     - 1.876
     - 59
     - 115,714
     - 26,352
     - 96
     - 42,171
     - met

Synthesis trades spare time for area (ripple adders where a path has room),
so a unit that meets its clock does so by a few picoseconds whatever its
depth of logic. A small slack here is not a sign of a tight path.

Each of the five units now meets its clock with no path from an input straight
to an output:

- The receive front end drives its three push strobes from flops. The
  crossing drops a push while it is not ready, so the strobes are no longer
  gated by ``wr.ready``.
- The phase unit holds a control query in a one-entry slot when the
  classifier presents a query, so ``ctl_ready`` comes from a flop. A held
  query is issued in the first free cycle, which is when it was accepted
  before, so its result is not later.
- The port synchronizer adds its 40-bit integrator in two halves over two
  cycles and forms the rate word with one three-input add, so the rate word
  leaves in the same cycle as before. The unit test and target 1 give the
  same figures as before the change (``make test-time``, ``make
  top.target1.1``, worst 186 ps).
- The cross-tap pair compares a source frame with the kept sink frames from
  its own stage 1 flops rather than from the checker's take multiplexer. The
  result is first needed in stage 3, so the verdict keeps its cycle.

Whole design
~~~~~~~~~~~~

``ets_top`` was synthesized three times with the clocks as specified
(``core_clk`` at 1.876 ns, every ``rx_clk`` at 6.4 ns), with no clock relaxed
in the constraints and no setup margin removed. Every run took 4 or fewer
threads on a shared machine, so the wall times are long.

.. list-table:: Whole-design runs, measured by ``make synth-ets_top``
   :header-rows: 1

   * - Tree
     - Cells
     - Registers
     - Macros
     - Area (um²)
     - ``core_clk`` slack (ps)
     - ``rx_clk`` 0 to 7
     - Wall time
   * - Release as merged, before the registered RAM inputs
     - 1,231,214
     - 333,769
     - 602
     - 1,107,334
     - -445, out of reach
     - met
     - 38 min (4 threads)
   * - With the statistics RAM input stage and the fixes above (this branch
       merged with the statistics branch)
     - 1,255,966
     - 349,991
     - 602
     - 1,112,390
     - -296, out of reach
     - met
     - 59 min (3 threads)
   * - Final: this branch merged with the statistics and checker branches
       (the statistics RAM input stage, the header delay RAM in column
       groups, the registered checker stages)
     - 1,259,807
     - 352,208
     - 602
     - 1,113,115
     - -369, out of reach
     - met
     - 36 min (4 threads)

When the worst path misses by more than 15 % of the period, synthesis finds
the clock out of reach. It then builds the netlist for the period it can
reach (3,412 ps and 3,375 ps in the first two runs), so every other core path
is built slower as well, and the figure belongs to the clock rather than to
one path. The reports of such a run list the paths in that relaxed frame,
which is why the latest paths they name can be receive paths with positive
slack.

The final run misses ``core_clk`` by 369 ps and the best run by 296 ps, so
``ets_top`` does not meet 1.876 ns after two attempts. Every receive clock is
met in all three runs, since synthesis names none of them as missed. The
figures of the final run are:

.. list-table:: Final run of ``ets_top``, measured by ``make synth-ets_top``
   :header-rows: 1

   * - Clock
     - Period (ns)
     - Slack by the estimate (ps)
     - Worst path under ideal clocks (ps)
   * - ``core_clk``
     - 1.876
     - -369, out of reach
     - -5,426, ``u_gate.u_prep.issue_index`` (a 35-pin net, unbuffered)
   * - ``rx_clk_0`` to ``rx_clk_7``
     - 6.4
     - met
     - -585 to -1,692, ``u_decode.word`` to ``u_capture.sig_q`` in each port

Under ideal clocks every net is timed unbuffered, so these figures are far
below the estimate, and the estimate decides whether a clock is met.

The latest path that the final run names is in the merge, from
``u_merge.u_violation_fifo.skip_step`` to ``u_merge.u_violation_fifo.pending``
(151 ps in the relaxed frame, which is also the worst register-to-register
path of the estimate). Next come ``u_dma.u_capture_ring.u_losses.given_up_q``
to ``u_dma.u_capture_ring.u_losses.pending`` (216 ps in that frame) and more
of the violation FIFO's pending sums. The run of this branch with the
statistics branch alone named the receive signature path
(``g_port[3].u_frontend.u_decode.word`` to ``u_capture.sig_q``) instead, with
185 ps in its relaxed frame. No path of the time base, the receive front end,
the phase unit or the cross-tap matcher is named by either run, and the
integrator of the port synchronizer, which the first run named, is gone from
the reports. The statistics histogram address (-5,965 ps under ideal clocks
in the first run) no longer leads the ideal-clock report.

Paths that miss
---------------

.. list-table:: Left after two attempts, measured by ``make synth-ets_top``
   :header-rows: 1

   * - Path
     - Slack (ps)
     - Unit
   * - ``core_clk`` as a whole, out of reach for synthesis
     - -369 (final), -296 (best)
     - not located by the estimate
   * - ``u_merge.u_violation_fifo.skip_step`` to ``pending``
     - latest path of the final run
     - merge
   * - ``u_dma.u_capture_ring.u_losses.given_up_q`` to ``pending``
     - second in the final run
     - DMA writer
   * - ``u_gate.u_prep.issue_index`` (35 pins) and the 2,059-pin enable net
       into ``u_checker.u_stream.pipe``
     - -5,426 under ideal clocks, left to layout's buffering
     - gate engine, checker

Because a clock out of reach is built for a longer period (3,378 ps in the
final run), these paths may not be the ones that decide the clock once the
worst has been mended. The estimate does not list core paths in the 1.876 ns
frame for such a run.

Not run
-------

Hold is not timed by synthesis. Layout, which times hold at the fast
corner (BC), and the equivalence of the unit netlists with their RTL are
given with their results in ``doc/spec/layout.rst``. In the run of
``ets_top`` every port bit has an input or output delay, and synthesis
reports no port without one. A static timing run without wires was tried on the
netlist of the second run and is not given here, because the unbuffered
fan-out nets that layout repairs lead it by over 20 ns.
