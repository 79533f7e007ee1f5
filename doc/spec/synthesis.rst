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
register, register to register, register to port, port to port).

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
     - -43
     - 79
     - 14,635
     - 2,766
     - 0
     - 1,863
     - missed at its ports
   * - ``ets_port_cdc``
     - 1.876 and 6.4
     - 1
     - 1,573
     - 37,425
     - 10,141
     - 0
     - 4,896
     - met
   * - ``ets_port_sync``
     - 1.876 and 6.4
     - 1
     - 8
     - 10,213
     - 3,253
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
     - 4
     - 22
     - 31,813
     - 8,242
     - 8
     - 16,454
     - met
   * - ``ets_phase``
     - 1.876
     - 2
     - 11
     - 21,435
     - 4,201
     - 0
     - 3,000
     - met
   * - ``ets_gate_engine``
     - 1.876
     - 45
     - 45
     - 74,230
     - 19,602
     - 130
     - 45,793
     - met
   * - ``ets_checker``
     - 1.876
     - 21
     - 25
     - 78,387
     - 24,483
     - 0
     - 11,370
     - met
   * - ``ets_merge``
     - 1.876
     - 59
     - 59
     - 39,168
     - 6,046
     - 6
     - 21,104
     - met
   * - ``ets_dma``
     - 1.876
     - 6
     - 6
     - 32,995
     - 8,807
     - 21
     - 10,512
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
     - 1
     - 1
     - 76,228
     - 13,996
     - 207
     - 578,952
     - met
   * - ``ets_top``
     - 1.876 and 6.4
     - 23
     - -1
     - 817,531
     - 232,036
     - 221
     - 272,498
     - met

Area counts cells and macros. The port synchronizer is built once for its
eight places in ``ets_top``, and its own estimate there gives a
register-to-register slack of -1 ps, while the timing of the whole design
meets with 23 ps to spare.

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
     - -43
     - The push strobes of the three FIFOs depend on the FIFOs' ready
       without a register between them, a path through the unit that has
       no time under the port budget. The run of ``ets_top`` times the
       same path inside the receive domain and meets.

Not run
-------

Layout (``make pnr``) has not been run on any block. ``syn/config.mk``
was taken through the floorplan of ``ets_timebase`` and no further. Hold
is not timed by synthesis, the fast corner (BC) has not been timed, and no
netlist has been checked for equivalence against its RTL. In the run of
``ets_top``, 560 bits of ``rx_data`` and ``rx_ctrl`` have no input delay,
because the receive tap constraints of ``syn/ets_top.sdc`` name the bits
of the flattened buses by port number, so paths from those bits are not
timed.
