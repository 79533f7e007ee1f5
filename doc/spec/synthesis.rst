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
     - -58
     - 313
     - 14,222
     - 2,837
     - 0
     - 1,850
     - missed at its ports
   * - ``ets_port_cdc``
     - 1.876 and 6.4
     - 3
     - 1,543
     - 28,027
     - 10,151
     - 0
     - 4,484
     - met
   * - ``ets_port_sync``
     - 1.876 and 6.4
     - 10
     - 31
     - 9,930
     - 3,320
     - 0
     - 1,495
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
     - 13
     - 13
     - 32,600
     - 8,237
     - 21
     - 10,321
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
     - -464
     - 253
     - 1,202,803
     - 327,349
     - 592
     - 1,100,948
     - missed

Area counts cells and macros. A unit alone meets its clock, or misses it
only on a path from an input straight to an output, which the port budget
splits in half.

Whole design
------------

The run of ``ets_top`` builds each repeated unit once for its eight places
and times the whole again with the wires of the estimate. It builds for the
clocks as specified (``core_clk`` at 1.876 ns and every ``rx_clk`` at
6.4 ns), with no clock relaxed and no setup margin in the constraints.
Since the stream table, the statistics unit and the cross-tap matcher
joined the design, synthesis finds the core clock out of reach. It then
builds for what it can reach, and any other core path may miss by as much
as the worst one, so the core figure below belongs to the clock rather than
to one path.

.. list-table:: Worst slack of ``ets_top`` per clock by the layout estimate (ps), measured by ``make synth``
   :header-rows: 1

   * - Clock
     - Period (ns)
     - Before the fixes below
     - After the first fixes
     - After the second fixes
   * - ``core_clk``
     - 1.876
     - -561
     - -363
     - -464
   * - ``rx_clk_0``
     - 6.4
     - met
     - met
     - met
   * - ``rx_clk_1``
     - 6.4
     - -7
     - met
     - met
   * - ``rx_clk_2``
     - 6.4
     - -6
     - met
     - met
   * - ``rx_clk_3``
     - 6.4
     - met
     - met
     - met
   * - ``rx_clk_4``
     - 6.4
     - met
     - -82
     - met
   * - ``rx_clk_5``
     - 6.4
     - met
     - -11
     - met
   * - ``rx_clk_6``
     - 6.4
     - met
     - -11
     - met
   * - ``rx_clk_7``
     - 6.4
     - -3
     - met
     - met

The design as merged in this release, with the cross-tap verdict beside
the other verdicts, the last-bit path and the loss feeds of the statistics,
was synthesized once more with the same constraints (``make
synth-ets_top``): 1,231,214 cells, 333,769 registers and 602 macros. It
misses ``core_clk`` by 445 ps by the layout estimate, and synthesis reports
no other clock as missed. The clock is again out of reach. The latest path
of the whole that synthesis names is the integrator of a port
synchronizer's loop (``u_sync.u_loop.integral``, bit 0 to bit 39). Under
ideal clocks the worst core path, -5,965 ps, runs from the statistics update
queue's read pointer into the address pins of the histogram's live RAM, one
net that drives 64 macros. The address must be registered per group of
macros before the other core paths can be judged.

A clock that is not listed as missed in a run is met by that run. The
figures of the runs are:

.. list-table:: Size of ``ets_top``, measured by ``make synth``
   :header-rows: 1

   * - Run
     - Cells
     - Registers
     - Macros
     - Area (um²)
   * - Before the fixes below
     - 1,203,576
     - 326,735
     - 592
     - 1,100,850
   * - After the first fixes
     - 1,217,632
     - 326,529
     - 592
     - 1,101,507
   * - After the second fixes
     - 1,202,803
     - 327,349
     - 592
     - 1,100,948

The run before the fixes named the release path of the cross-tap matcher
(``u_kept.entries`` to ``u_release.sec_diff_1`` in ``ets_xtap_kept``) as
the latest of the whole. In every receive clock the latest paths ran from
the word register of ``ets_rx_decode`` through the byte realignment into
the signature CRC of ``ets_rx_capture``, and the eight-lane decode walk
came next. The reports do not name the core path behind the later core
figures. The estimate of a design this large lists no cells by clock, and
the ideal-clock reports are led by the unbuffered fan-out of the
statistics RAM addresses (``u_stats.u_hist``), which the layout buffers.

Three paths were shortened, and none of them adds a cycle to an end
descriptor or to the alarm path:

- The interrupt coalescing timer of each ring (``ets_dma_ring``) now keeps
  its timer test, its count enable and its both-off test in flops that are
  formed a cycle ahead from the settings as they enter ``cfg_q``. A commit
  event no longer waits on the 32-bit increment and compare of
  ``commit_timer``, and the flags equal the former compares in every
  cycle. The DMA alone now meets 1.876 ns by 13 ps, and its latest path is
  no longer in the timer.
- The decode walk (``ets_rx_decode``) takes the bytes before each lane from
  the lane number and shifts the preamble position one-hot, so the jabber
  tests and close lengths are formed from the stored count ahead of the
  walk. A bounded proof (SymbiYosys, 24 words from reset, every input free)
  shows the outputs equal to the former walk.
- The signature CRC of ``ets_rx_capture`` keeps only the step over the held
  word in the running signature. The step over the last word of a frame
  runs a cycle later from registers, beside the drop count of the end
  descriptor, so the descriptor leaves on the same cycle as before.

Under ideal clocks with wires by fan-out alone, the last run still shows
-812 to -1,387 ps in the receive clocks, on the signature path and on the
new last step into ``end_desc``, and -7,143 ps in the core clock at the
address fan-out of the statistics snapshot RAM. These figures leave out
the buffering that layout adds, and the estimate above is the figure by
which a clock is met or missed.

The alarm tests measure the same latencies as before the changes (49 to 51
core cycles at 10 Gb/s and 62 to 63 at 1 Gb/s).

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
     - -58
     - The push strobes of the three FIFOs depend on the FIFOs' ready
       without a register between them, a path through the unit that has
       no time under the port budget.
   * - ``ets_phase``
     - ``ph.query_valid`` to ``ph.ctl_ready``
     - -1
     - A path through the unit from an input to an output, which has no
       time under the port budget.
   * - ``ets_top``
     - Core clock, out of reach for synthesis. The run before the fixes
       named the release path of the cross-tap matcher
       (``ets_xtap_kept``), and the later runs name no core path.
     - -464
     - Not located by the reports of these runs. The run of the merged
       design misses by 445 ps and names the integrator of a port
       synchronizer's loop, with the histogram RAM's address fan-out far
       behind under ideal clocks (see above).

Not run
-------

Layout (``make pnr``) has not been run on any block. ``syn/config.mk``
was taken through the floorplan of ``ets_timebase`` and no further. Hold
is not timed by synthesis, the fast corner (BC) has not been timed, and no
netlist has been checked for equivalence against its RTL. In the run of
``ets_top`` every port bit has an input or output delay, and synthesis
reports no port without one.
