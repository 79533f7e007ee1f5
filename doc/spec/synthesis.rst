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
gray-coded pointers and the storage of ``ets_async_fifo``, the held value of
``ets_sync_bus`` or ``ets_sync_held``). A pointer, toggle or flush request
that enters a synchronizer has a maximum delay of one period of its source
clock (1.876 ns from the core, 6.4 ns from a receive clock), so successive
changes of a gray-coded pointer reach the destination in order.

Held data must be stable before the destination samples it. The
destination takes a FIFO word or a held bus once its qualifier has passed
two synchronizer stages, which can be as early as two destination periods
after the launching edge, less setup, when the qualifier's own path is
short. Every data path from a receive clock to ``core_clk`` (the storage of
the start, data and end FIFOs, ``src_hold`` of the slave sample bus, and
the held drain counts ``held_sfd_q`` and ``held_cut_q``) therefore has a
maximum delay of one core period, 1.876 ns, and not the receive period.
The constraints select these cells by name, and ``syn/ets_top.sdc`` stops
with an error when a pattern matches nothing, so the bound cannot be lost
to a renamed register. The crossing's acknowledge bus holds a constant,
which synthesis removes, so it needs no bound. In the other direction the
core-to-receive bound of one core period already lies well inside the two
receive periods that the receive side waits, for the data of the
configuration and step buses as for their toggles.

The clocks are not declared as asynchronous clock groups, because a group
would make these paths false and override the bounds. Hold is not checked
between the domains.

A port between two units gets half of its clock period on each side. An
input arrives at half the period, and an output must be valid half a
period before the edge, so a path from a flop in one unit to a flop in the
next fits one period when both units keep to their half. Note that a
combinational path from an input straight to an output has no time left
under this split, and fails by its own delay. Such a path is reported
separately, and the run of ``ets_top`` shows whether it fits once the
units are joined. The reset gets a quarter period, because it comes
straight from its synchronizer flop. A register window splits its cycle
along the path from address to strobe, as described under Results. Ports
that are also ports of the top (AXI, AXI4-Lite, receive taps, 1PPS,
interrupt and alarms) keep the budget of ``syn/ets_top.sdc``.

Some ports leave the sending unit straight from a flop, with nothing but
wire between that flop and the receiving unit in the top. Such a port is
split a quarter to three quarters instead, as the reset is. The sender must
drive it by a quarter period, and the receiver takes it at a quarter
period, so the two still add up to one period. The split applies to every
output that the unit netlists show leaving a flop with no cell after it,
and to every input that such an output drives in ``ets_top``, on both sides
of the core clock in ``syn/ets_unit_core.sdc``, ``syn/ets_unit_stream.sdc``
and the core side of ``syn/ets_unit_cdc.sdc``. The lists were drawn with
``syn/boundary_paths.py`` from the netlists of ``make synth-UNIT`` on the
current tree (165 output and 178 input names for the core units, 9 and 5
for the stream table, 4 and 9 for the core side of the crossing). The
netlists were first traced into one port table, and each constraint file
was then given the lists of its own units with ``--budget``, which fails
when a name would also select a port that is not registered. The step pulse
(``time_in.step``) keeps the budget of its handshake, described under
Results. The receive side (``syn/ets_unit_rx.sdc`` and the receive ports of
the crossing) keeps half a period on each side, because its ports were not
traced. The window addresses, strobes and hits now leave flops as well, but
the tracer leaves them out of the lists, so they keep the window budget
described under Results.

When a unit's RTL changes which of its ports leave a flop, the lists must
be drawn again, or the port keeps the budget of the old RTL.

Every port between two units must also hold its value for 94 ps after the
edge (0.05 of the core period), and an input can change 94 ps after the
edge at the earliest. This holds for the receive-clock ports as well,
because hold is set by the receiving flop and the skew between two branches
of one clock tree, and neither grows with the period. In the whole design
such a port joins two flops on the same tree, and ``syn/ets_top.sdc`` asks
that path only for the hold of the receiving flop.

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

Units changed for the change lead and late stream keys
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The units whose RTL changed for the change lead and the late stream keys
were synthesized with ``make synth-UNIT SYN_THREADS=2`` and the
constraints as they stand, the gate engine at commit bf027e0 and the other
four at commit d26a2aa, which adds main's merge of the late stream keys.
The files of the gate engine are the same at both commits. ``make
synth-summary`` gives the slack of the estimate, the register-to-register
slack and the latest path. Each run took under two minutes of wall time
while the machine's load average stood between 12 and 48 on 8 cores.

.. list-table:: Measured by ``make synth-UNIT SYN_THREADS=2`` and ``make synth-summary``
   :header-rows: 1

   * - Block
     - Clock (ns)
     - Slack (ps)
     - Register to register (ps)
     - Latest path
     - Cells
     - Registers
     - Macros
     - Result
   * - ``ets_gate_engine``
     - 1.876
     - -56
     - -5
     - ``u_control.port`` to ``ph.load_port``
     - 79,672
     - 21,113
     - 130
     - missed
   * - ``ets_checker``
     - 1.876
     - -35
     - 25
     - ``u_stats.st.update_drops`` to ``stats.update_drops``
     - 165,622
     - 53,010
     - 12
     - missed at its ports
   * - ``ets_port_queue``
     - 1.876
     - 2
     - 42
     - ``remove_valid_q`` to ``cls.start_remove``
     - 39,861
     - 10,620
     - 8
     - met
   * - ``ets_rx_frontend``
     - 6.4
     - 6
     - 6
     - ``u_decode.word`` to ``u_capture.end_q``
     - 19,591
     - 3,289
     - 0
     - met
   * - ``ets_port_cdc``
     - 1.876 and 6.4
     - 1
     - 1,540
     - ``u_data_fifo.rd_bin`` to ``rd.data``
     - 28,948
     - 10,286
     - 0
     - met

The gate engine misses by 56 ps by the estimate, on the registered outputs
``ph.load_port`` (-56 ps to -42 ps) and ``gt.result_kind`` (-26 ps), each
of which leaves its flop through one inverter. Its latest register path,
-5 ps, runs from ``u_control.new_phase`` through an adder to
``u_control.close_result``. Under ideal clocks the worst path is
-1,779 ps, from ``u_search.edge_end_near`` over an unbuffered net of 32
loads to the read address of a list macro (``u_search.u_offset_end``).

The checker misses by 35 ps, and only at its ports. Its four latest paths
are the statistics update outputs (``stats.update_drops``,
``stats.update_valid``, ``stats.update_class``, -35 ps to -31 ps), which
leave their flops through one inverter, and its latest register path meets
by 25 ps. Under ideal clocks the worst path is -244 ps, between stages 26
and 27 of the stream stage (``u_stream.pipe``).

Both misses are of the kind described below for earlier trees, at outputs
that leave a flop through an inverter, and the layout of each netlist meets
setup at ``WC`` and hold at ``BC`` (see ``doc/spec/layout.rst``), so the
RTL was not changed for timing. On the tree before the merge (commit
bf027e0) the same runs wrote 17,790 cells for the receive front end and
157,329 for the checker.

Units changed for the port defects
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The synchronizer, whose RTL changed to mend the defects seen at the ports,
was synthesized again on main with ``make synth-ets_port_sync
SYN_THREADS=2`` at the merge of the stopped slave detection and the
withdrawn configuration send, and again at the merge of the core bound of
the held crossing data. Each run took a few seconds of wall time while the
machine's load average stood between 4 and 28 on 8 cores.

.. list-table:: Measured by ``make synth-UNIT`` and ``make synth-summary`` on main with the port defect mends
   :header-rows: 1

   * - Block
     - Clock (ns)
     - Slack (ps)
     - Register to register (ps)
     - Latest path
     - Cells
     - Registers
     - Macros
     - Result
   * - ``ets_port_sync``, at the merge of the withdrawn configuration
       send
     - 1.876 and 6.4
     - 15
     - 15
     - ``u_sample_bus.dst_data_q`` to
       ``u_loop.u_slave_minus_master.s1_ns``
     - 10,017
     - 3,415
     - 0
     - met
   * - ``ets_port_sync``, under the held-data bound
     - 1.876 and 6.4
     - 1
     - 9
     - ``cfg`` to ``u_loop.rate_incr``
     - 10,146
     - 3,415
     - 0
     - met

Under the held-data bound of ``syn/ets_unit_cdc.sdc`` (one core period
from the sample bus's ``src_hold`` to the core clock) the synchronizer
still meets its clocks by the estimate, with 129 more cells than under the
bound of one receive period.

Units
~~~~~

Every unit of ``syn/units.mk`` was synthesized on the current tree with
``make synth-UNIT SYN_THREADS=4``, first with the registered-port lists of
the tree as submitted for release 1.0 and then again with the lists drawn
from those netlists, as described under Constraints. The receive front
end, the crossing and the synchronizer were run only once, because their
lists did not change. ``make synth-summary`` gives the slack of the
estimate, the register-to-register slack and the latest path of the
second run. The machine's load average was between 17 and 48 on 8 cores.

.. list-table:: Measured by ``make synth-UNIT`` and ``make synth-summary`` on the current tree
   :header-rows: 1

   * - Block
     - Clock (ns)
     - Slack, earlier lists (ps)
     - Slack (ps)
     - Register to register (ps)
     - Latest path
     - Cells
     - Registers
     - Result
   * - ``ets_rx_frontend``
     - 6.4
     - 0
     - 0
     - 58
     - ``slave.now`` to ``start_q``
     - 15,101
     - 2,845
     - met
   * - ``ets_port_cdc``
     - 1.876 and 6.4
     - 4
     - 4
     - 1,537
     - ``u_data_fifo.rd_bin`` to ``rd.data``
     - 28,426
     - 10,262
     - met
   * - ``ets_port_sync``
     - 1.876 and 6.4
     - 6
     - 6
     - 34
     - ``sync_cfg`` to ``u_loop.t1_step_over``
     - 9,931
     - 3,396
     - met
   * - ``ets_timebase``
     - 1.876
     - 5
     - 5
     - 5
     - ``step_offset`` to ``u_step_add.s1_ns``
     - 5,078
     - 1,499
     - met
   * - ``ets_port_queue``
     - 1.876
     - -30
     - 5
     - 75
     - ``header_valid_q`` to ``mrg.rd_gnt``
     - 36,365
     - 9,878
     - met
   * - ``ets_phase``
     - 1.876
     - 0
     - 3
     - 3
     - ``u_divide.prod_low`` to ``u_divide.res_corrected``
     - 21,611
     - 4,278
     - met
   * - ``ets_gate_engine``
     - 1.876
     - -46
     - -34
     - -31
     - ``u_control.cycle`` to ``ph.load_cycle``
     - 78,138
     - 20,832
     - missed
   * - ``ets_checker``
     - 1.876
     - -58
     - -69
     - 25
     - ``u_arbiter.take_port`` to ``xtap.end_port``
     - 144,510
     - 43,570
     - missed at its ports
   * - ``ets_stream_table``
     - 1.876
     - 2
     - 3
     - 149
     - ``read_window`` to ``lookup.result_id``
     - 29,321
     - 5,266
     - met
   * - ``ets_xtap``
     - 1.876
     - 8
     - -6
     - 42
     - ``mrg.record_line`` register to its port
     - 117,414
     - 26,694
     - missed at its ports
   * - ``ets_merge``
     - 1.876
     - 8
     - 27
     - 41
     - ``u_read.issue_addr`` to ``port[3].rd_addr``
     - 49,103
     - 8,445
     - met
   * - ``ets_stats``
     - 1.876
     - 18
     - 11
     - 11
     - ``u_queue.read_ptr`` to ``u_port.step_1``
     - 109,752
     - 30,071
     - met
   * - ``ets_dma``
     - 1.876
     - 10
     - 21
     - 21
     - ``u_violation_ring.position`` to ``u_space.distance_q``
     - 37,647
     - 10,325
     - met
   * - ``ets_regs``
     - 1.876
     - 4
     - 7
     - 13
     - ``u_window.write_data_q`` to ``xtap_win.write_data``
     - 40,491
     - 11,764
     - met

Eleven of the fourteen units meet their clock alone. The worst path of each
miss is an output that leaves a flop through inverters only. The estimate
needs such an output 122 ps to 163 ps after the edge, once the clock tree
(275 ps to 300 ps) and the port buffer are taken from the quarter period of
the registered-port split, and the flop and its inverters take 158 ps to
210 ps. The checker misses by 69 ps on ``xtap.end_port``, which the
arbiter's ``take_port`` register drives while it also selects the offer
fields inside the unit, and by 36 ps on ``stats.update_valid``. The gate
engine misses by 34 ps on ``ph.load_cycle`` and ``ph.load_bank``, and by 31
ps inside the unit, from the schedule list macro's row register
(``u_list.g_macro.rd_row_q``) to ``u_prep.running``. The cross-tap matcher
misses by 6 ps on ``mrg.record_line``. The port queue missed by 30 ps under
the earlier lists, on ``rd.end_pop``, an output that leaves through logic
and keeps half the period in both runs. The new lists give three quarters
of the period to its inputs from the merge's registered read request
(``mrg.rd_req``) and from the checker's channel (``cls.start_ready``,
``cls.end_ready``, ``cls.remove_done``, ``cls.remove_discarded``), and it
met by 5 ps.

With the held crossing data bounded by one core period, ``make
synth-ets_port_cdc SYN_THREADS=2`` and ``make synth-ets_port_sync
SYN_THREADS=2`` were run again. The estimate met the clock with 3 ps and 2
ps to spare (28,854 and 10,015 cells, 10,262 and 3,396 registers), and the
latest paths are those of the table above.

The tables below were measured on earlier trees.

The ten units below were synthesized with ``make synth-UNIT`` on an
earlier tree, which holds the crossing drain, the loss sums, the
integrator clamp and the timing work, with the constraints as they stand
(the hold budget and the window budget of this chapter). ``make
synth-summary`` gives their register-to-register slack and the latest path
of each kind. The rows of ``ets_merge``, ``ets_dma`` and ``ets_regs`` were
measured again on the tree as submitted for release 1.0 (see
``doc/spec/layout.rst`` for what it adds), each with two threads, and give
the wall time of the run.

.. list-table:: Measured by ``make synth-UNIT`` on the current tree
   :header-rows: 1

   * - Block
     - Clock (ns)
     - Slack (ps)
     - Register to register (ps)
     - Latest path
     - Cells
     - Registers
     - Macros
     - Result
   * - ``ets_rx_frontend``
     - 6.4
     - 39
     - 39
     - ``u_decode.word`` to ``u_capture.token``
     - 14,426
     - 2,843
     - 0
     - met
   * - ``ets_port_cdc``
     - 1.876 and 6.4
     - 1
     - 937
     - ``u_data_fifo.rd_bin`` to ``rd.data``
     - 28,430
     - 10,262
     - 0
     - met
   * - ``ets_port_sync``
     - 1.876 and 6.4
     - 33
     - 47
     - ``cfg`` to ``u_loop.rate_incr``
     - 9,934
     - 3,396
     - 0
     - met
   * - ``ets_timebase``
     - 1.876
     - 6
     - 6
     - ``step_offset`` to ``u_step_add.s1_ns``
     - 5,026
     - 1,499
     - 0
     - met
   * - ``ets_phase``
     - 1.876
     - 5
     - 5
     - ``read_recip`` to ``u_divide.mul_tile``
     - 21,676
     - 4,277
     - 0
     - met
   * - ``ets_checker``
     - 1.876
     - -61
     - 13
     - ``u_stream.pipe`` stage 21 to stage 22
     - 106,400
     - 34,292
     - 12
     - missed
   * - ``ets_stream_table``
     - 1.876
     - 4
     - 37
     - ``win.read_addr`` to ``win.read_hit`` (port to port)
     - 28,777
     - 5,264
     - 68
     - met
   * - ``ets_merge``
     - 1.876
     - 43
     - 43
     - ``port.rd_data`` to the violation FIFO's bank address
     - 49,575
     - 8,413
     - 6
     - met (14 s)
   * - ``ets_dma``
     - 1.876
     - 1
     - 1
     - ``u_capture_ring.acct_valid`` to ``u_capture_ring.u_losses.arrived_q``
     - 40,475
     - 8,246
     - 33
     - met (12 s)
   * - ``ets_regs``
     - 1.876
     - -0.7
     - 7
     - ``u_axil.u_ar_skid.head`` to ``xtap_win.read_addr``
     - 39,535
     - 11,311
     - 0
     - missed at a port (9 s)

Two more units were synthesized with ``make synth-UNIT`` on the
timing branch, before the merge and DMA work was merged in, with the
window budget that gave the addresses 0.15 of the period and the hits
half a period.

.. list-table:: Measured by ``make synth-UNIT`` on the timing branch
   :header-rows: 1

   * - Block
     - Clock (ns)
     - Slack (ps)
     - Register to register (ps)
     - Latest path
     - Cells
     - Registers
     - Macros
     - Result
   * - ``ets_port_queue``
     - 1.876
     - 3
     - 16
     - ``u_keys.head_pos_q`` to ``mrg.next_key``
     - 36,788
     - 9,647
     - 8
     - met
   * - ``ets_xtap``
     - 1.876
     - 59
     - 59
     - ``u_pair.sink_ts_5`` to ``u_pair.u_value.ns_diff_1``
     - 115,714
     - 26,352
     - 96
     - met

The statistics unit was synthesized again on the tree as submitted for
release 1.0, which holds its latest RTL changes and the split of
registered ports given under Constraints.

.. list-table:: Measured by ``make synth-UNIT`` and ``make synth-summary`` on the tree as submitted for release 1.0
   :header-rows: 1

   * - Block
     - Clock (ns)
     - Slack (ps)
     - Register to register (ps)
     - Latest path
     - Cells
     - Registers
     - Macros
     - Result
   * - ``ets_stats`` (4,096 streams)
     - 1.876
     - 0
     - 0
     - ``u_queue.read_ptr`` to ``u_port.step_1``
     - 109,506
     - 30,069
     - 207
     - met

The units that send the registered ports were synthesized under the split
on the same tree, before the classified time joined it. Only the checker
has a port that this changes (``classified``), and it was not synthesized
again.

.. list-table:: Senders of the registered ports, measured by ``make synth-UNIT`` and ``make synth-summary`` on the tree as submitted for release 1.0
   :header-rows: 1

   * - Block
     - Slack (ps)
     - Register to register (ps)
     - Worst registered output (ps)
     - Cells
     - Result
   * - ``ets_timebase``
     - 13
     - 13
     - 24.1 (``master.now``)
     - 5,055
     - met
   * - ``ets_dma``
     - 4
     - 4
     - 24.7 (``lost_records``)
     - 41,053
     - met
   * - ``ets_port_queue``
     - 0
     - 12
     - 0.2 (``state``)
     - 38,156
     - met
   * - ``ets_merge``
     - 44
     - 44
     - 59.9 (``drop_events``)
     - 49,270
     - met
   * - ``ets_checker``
     - -26
     - 13
     - -25.6 (``stats.update_length``)
     - 106,421
     - missed at its ports

The checker misses by the estimate on its statistics update outputs, which
leave the update register straight for the port, and this miss is listed
among the known issues. The estimate allows for the clock tree and a buffer
at each port, while the layout counts the port delays from the clock tree.
The checker was not laid out under the split, so whether its layout meets
these outputs is not known.

Synthesis trades spare time for area (ripple adders where a path has room),
so a unit that meets its clock does so by a few picoseconds whatever its
depth of logic. A small slack here is not a sign of a tight path.

Nine of the ten units on the current tree meet their clock alone. The
checker misses by 61 ps by the estimate, which names its stream stage
(``u_stream.pipe``). The latest path of each kind in the summary meets,
the worst by 13 ps, and the layout of the unit meets setup by 85.8 ps
(``make pnr-ets_checker``, see ``doc/spec/layout.rst``). On the timing
branch the checker met by 30 ps.

Under the registered-port budget
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every core unit of ``syn/units.mk`` was synthesized twice on the tree as
submitted for release 1.0, each with two threads: first with the
constraints as they were (half a period at every port but the six
registered signals of the earlier table), then with every registered port
between units split a quarter to three quarters, as given under
Constraints. The receive front end was not run. The slack is that of the
estimate.

.. list-table:: Measured by ``make synth-UNIT``, before and after the
   registered-port lists
   :header-rows: 1

   * - Block
     - Slack before (ps)
     - Slack after (ps)
     - Latest path after
   * - ``ets_timebase``
     - 13
     - 5
     - ``step_offset`` to ``u_step_add.s1_ns``
   * - ``ets_port_queue``
     - 0
     - 1
     - ``pop_lines_q`` to ``mrg.head_ready``
   * - ``ets_port_cdc``
     - 1
     - 7
     - ``u_data_fifo.rd_bin`` to ``rd.data``
   * - ``ets_port_sync``
     - 33
     - 4
     - ``cfg`` to ``u_loop.rate_incr``
   * - ``ets_phase``
     - 5
     - 5
     - ``u_divide.csa_carry`` to ``u_divide.add_carry_2_one``
   * - ``ets_gate_engine``
     - 25
     - -46
     - ``u_control.port`` to ``ph.load_port``
   * - ``ets_checker``
     - -30
     - -46
     - ``u_arbiter.take_port`` to ``xtap.end_port``
   * - ``ets_stream_table``
     - 4
     - 2
     - ``read_window`` to ``lookup.result_id``
   * - ``ets_xtap``
     - 45
     - 9
     - ``mrg.record_line`` register to its port
   * - ``ets_merge``
     - 44
     - 23
     - ``timeout_ready`` to ``xtap.record_ready``
   * - ``ets_stats``
     - 0
     - 5
     - ``epoch`` to ``u_events.nonzero``
   * - ``ets_dma``
     - 4
     - -4
     - ``u_capture_ring.u_losses.pending`` bit 64 to bit 74
   * - ``ets_regs``
     - -1
     - -17
     - ``u_axil.u_ar_skid.head`` to ``xtap_win.read_addr``

Four units miss after the change. The gate engine and the checker miss by
46 ps at outputs that leave a flop with nothing but an inverter after it
(``u_control.port`` to ``ph.load_port``, and ``u_arbiter.take_port`` to
``xtap.end_port``). The estimate needs such an output 145 ps to 185 ps after
the edge, once the clock tree and the port buffer are counted against the
quarter period, and the flop and its inverter take 190 ps to 230 ps. This
is the miss that the checker's statistics update outputs showed under the
first split (the senders' table above), now on every registered output of
these two units. The layout counts the port delays from the clock tree, so
whether a laid-out unit meets these outputs is not known until it is laid
out again, which was not run. The DMA writer misses by 4 ps inside its loss
sum, and the register block by 17 ps on the window address, which keeps its
own budget. Neither path has a port that the change moved, so these two
misses show how far a run can move with the area that synthesis trades
elsewhere in the unit.

Boundary work as integrated
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The boundary work was synthesized on an integration tree that held the
registered boundaries of the merge, DMA writer, register block, receive
front end, reset tree and classify channel, before they reached the main
tree. That tree lacks four later
changes: the checker's outputs driven straight from flops,
the cross-tap matcher's untracked events in one flop per port, the phase
unit's load ready from a flop, and the register block's status inputs taken
into flops. Every unit of ``syn/units.mk`` was run with two threads and
the constraints of that tree, which do not hold the registered-port lists
above. ``ets_top`` was not synthesized on it, because a run takes about 40
min and 8.4 GB and could not finish in the time left.

.. list-table:: Measured by ``make synth-UNIT`` on the integration tree
   :header-rows: 1

   * - Block
     - Clock (ns)
     - Slack (ps)
     - Latest path
     - Cells
     - Registers
   * - ``ets_rx_frontend``
     - 6.4
     - 0
     - ``slave.now`` to ``start_q``
     - 15,101
     - 2,845
   * - ``ets_port_cdc``
     - 1.876 and 6.4
     - 3
     - ``u_data_fifo.rd_bin`` to ``rd.data``
     - 28,456
     - 10,262
   * - ``ets_port_sync``
     - 1.876 and 6.4
     - 14
     - ``u_sample_bus.dst_data_q`` to ``u_loop.u_master_minus_slave.s1_ns``
     - 9,949
     - 3,396
   * - ``ets_timebase``
     - 1.876
     - 13
     - ``u_step_add.s2_negative`` to ``u_step_add.out_sec``
     - 5,055
     - 1,499
   * - ``ets_port_queue``
     - 1.876
     - 3
     - ``u_control.state_q`` to ``state``
     - 37,357
     - 9,878
   * - ``ets_phase``
     - 1.876
     - 5
     - ``read_recip`` to ``u_divide.mul_tile``
     - 21,676
     - 4,277
   * - ``ets_gate_engine``
     - 1.876
     - 25
     - ``u_search.u_offset_end`` read row to ``u_search.out_close``
     - 78,142
     - 20,832
   * - ``ets_checker``
     - 1.876
     - -37
     - ``u_end.u_last.g_hold[2].write_enable`` to ``stats.update_valid``
     - 146,297
     - 43,569
   * - ``ets_stream_table``
     - 1.876
     - 20
     - ``win.read`` to ``u_regwin.win.read_data``
     - 28,802
     - 5,266
   * - ``ets_xtap``
     - 1.876
     - 53
     - ``g_pair[2].u_pair.op_1`` to ``u_bounds.shifted_1``
     - 116,571
     - 26,698
   * - ``ets_merge``
     - 1.876
     - 59
     - ``drop_events`` register to its port
     - 49,992
     - 8,445
   * - ``ets_stats``
     - 1.876
     - 16
     - ``epoch`` to ``u_events.nonzero``
     - 109,711
     - 30,071
   * - ``ets_dma``
     - 1.876
     - -5
     - ``u_capture_ring.u_losses.arrived_q`` to ``pending``
     - 37,603
     - 10,325
   * - ``ets_regs``
     - 1.876
     - 1
     - ``u_axil.u_ar_skid.head`` to ``u_axil.s_axil_rdata``
     - 39,850
     - 11,371

Twelve units meet their clock alone. The checker misses by 37 ps on a
statistics update output, and the DMA writer by 5 ps inside the capture
ring's loss sum. The same tracing as under Paths between units, run on
these netlists, finds logic on both sides of 31 pairs of a wire and a
receiving unit, against 59 on the tree as submitted. The register windows, the checker's start take, the port
queue's start valid and the DMA writer's ready no longer appear. Left are
the port queue's outputs to the merge and its read side of the crossing,
the checker's reset-gated valids (``gt.first_valid``, ``gt.last_valid``,
``ph.query_valid``, ``cls.hdr_write``, ``xtap.end_valid`` and
``cfg.alarm_state``), the end fields to the cross-tap matcher, the phase
unit's ``ctl_result_valid`` and ``load_ready``, the matcher's
``xtap_untracked`` and the gate engine's ``cfg.sched_status``. Several of
these are the object of the four later changes. The merge's step handshake
is the only path from an input to an output that remains.

Register windows
~~~~~~~~~~~~~~~~

A window's ``read`` and ``write`` strobes are gated by the ``read_hit`` and
``write_hit`` that the unit behind the window decodes from the address in
the same cycle. One path therefore runs from the register block's address
registers through the decode in the window unit, back through one gate in
the register block and on to the window unit's registers. With half a
period on each side of every port, the gate had no time at all, and the
register block missed its clock by 45 ps on the strobes alone. The unit
budgets now split that cycle along the path:

.. list-table:: Window budget, as a share of the period after the edge
   :header-rows: 1

   * - Point on the path
     - Valid by
     - Register block
     - Window unit
   * - Address (``write_addr``, ``read_addr``)
     - 0.3
     - output delay 0.7
     - input delay 0.3
   * - Hit (``write_hit``, ``read_hit``)
     - 0.5
     - input delay 0.5
     - output delay 0.5
   * - Strobe (``write``, ``read``)
     - 0.65
     - output delay 0.35
     - input delay 0.65

The address comes from a register through the select of the AXI4-Lite skid
buffer and fans out to the register file and three windows. Required by
0.15 of the period it missed by 112 ps, and by 0.25 by 44 ps, so it gets
0.3. Under this split the register block meets its clock, the worst strobe
with 118.5 ps to spare, and the stream table meets with 4 ps on its decode.
The cross-tap matcher and the statistics, the other two window units, were
not synthesized again under it. A registered strobe would move the write
response or add a cycle to a window read, which the specification of the
window interface does not allow, so the strobe stays gated in the same
cycle.

On the tree as submitted for release 1.0 the register block misses the
estimate by 0.7 ps on the address itself, from the read skid buffer's
``u_axil.u_ar_skid.head`` to ``xtap_win.read_addr``, which had 2 ps to
spare before. Its layout meets every endpoint, the worst by 38.9 ps (``make
pnr-ets_regs``).

These changes took paths out of the units or off their critical nets:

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
- The gate engine's list preprocessing drives the read address of the list
  RAM (a macro in each of 32 rows) from a copy of its issue index that
  nothing else loads, so the index counter keeps a short net. The gate
  engine went from 5 ps to 52 ps of slack alone, and ``make test-gate``
  passes unchanged.
- The phase unit's reciprocal engine steps a low estimate up by one in two
  halves over two cycles, as it already adds each Newton-Raphson correction.
  A schedule load takes one cycle more when the fix-up steps, and ``make
  test-phase`` passes unchanged.

The stream stage of the checker (``u_stream.pipe``) has no enable. Its data
stages shift every cycle, and only its valid bits are reset.

On the merge and DMA branch, before the changes below, the merge missed
its clock by 205 ps by the estimate (-420 ps under ideal clocks, on the
violation FIFO's pending count) and the DMA writer met it by 6 ps.

The changes that bring the two units within their clock are these:

- Each record FIFO forms a record's patched drop field while the record
  waits for the read side's decision, and the port's pending count is taken
  at that decision. The ring writer's ready therefore reaches no sum. Every
  drops sum saturates at 2^32 - 1.
- The record FIFO's output beat has a spare register behind it, so the ring
  writer's ready enables only the output register and no longer moves the
  read window.
- The merge sends each capture record's sequence number to the cross-tap
  matcher from flops, one cycle after the pick, and takes a cross-tap
  timeout record into a holding register whose ready comes from a flop.
  Both paths ran from the port queues' inputs straight to outputs.
- The read side's tags carry the pop as a one-hot field, so the pop no
  longer shares the flops that select the read data of eight queues.
- The trigger keeps the number of held records in a register of its own,
  with both of its next values formed ahead of the read side's take.
- The DMA writer's loss block sums the losses of one cycle into one
  register per port, and the pending count then takes a single two-input
  sum.
- ``time_in.step`` and ``time_in.step_record_pending`` get the delay of a
  register in ``syn/ets_unit_core.sdc``, because the time base drives the
  step pulse from a flop and registers step_record_pending on entry. The
  merge keeps the one gate between them, which the time base's refusal of a
  second step relies on.

Whole design
~~~~~~~~~~~~

``ets_top`` is synthesized with the clocks as specified (``core_clk`` at
1.876 ns, every ``rx_clk`` at 6.4 ns), with no clock relaxed in the
constraints and no setup margin removed. Every run took 4 or fewer threads
on a shared machine. Two rows were measured on the timing branch, the
first with the gate index copy and the first loss change of the merge and
DMA work merged in, the second with the reciprocal change and the whole
merge and DMA work merged in. The last row was measured on the second
timing branch, which is that tree with the split increment of the loaded
seconds described below.

The runs in the table below left high fan-out nets to layout. The current
figure of the whole, -457 ps on ``core_clk`` on the reworked tree, comes from
a run with those nets buffered and is given under High fan-out nets buffered
by the estimate.

.. list-table:: Whole-design runs, measured by ``make synth-ets_top``
   :header-rows: 1

   * - Tree
     - Cells
     - Registers
     - Macros
     - Area (um²)
     - ``core_clk`` slack (ps)
     - ``rx_clk`` 0 to 7
     - Wall time, peak memory
   * - Release as merged, before the registered RAM inputs
     - 1,231,214
     - 333,769
     - 602
     - 1,107,334
     - -445, out of reach
     - met
     - 38 min
   * - With the statistics RAM input stage
     - 1,255,966
     - 349,991
     - 602
     - 1,112,390
     - -296, out of reach
     - met
     - 59 min
   * - With the statistics and checker work (header delay RAM in column
       groups, registered checker stages)
     - 1,259,807
     - 352,208
     - 602
     - 1,113,115
     - -369, out of reach
     - met
     - 36 min
   * - Timing branch with the gate index copy and the merge and DMA loss
       sums off the ready path
     - 1,248,838
     - 351,694
     - 616
     - 1,107,628
     - -947 under ideal clocks (-825 with clock trees), out of reach
     - met
     - 16 min, 5.0 GB
   * - Final: timing branch with the reciprocal change and the whole merge
       and DMA work
     - 1,251,912
     - 352,999
     - 616
     - 1,108,234
     - -769, out of reach
     - met
     - 10 min, 4.9 GB
   * - Second timing branch: the tree above with the loaded seconds'
       increment in two halves
     - 1,254,968
     - 353,224
     - 616
     - 1,108,435
     - -580, out of reach
     - met
     - 11.5 min, 5.0 GB
   * - Tree as submitted for release 1.0
     - 1,273,839
     - 358,486
     - 616
     - 1,111,072
     - -921 under ideal clocks (-466 with clock trees), out of reach
     - met
     - 15.4 min, 8.2 GB

The run of the tree as submitted for release 1.0 is the third of three.
The first two were stopped with exit 137, after 5.7 min at 5.3 GB and after
9.5 min at 6.4 GB, when the machine, whose 23 GB were shared with other
jobs, ran out of memory and its out-of-memory handler stopped the largest
process, which was synthesis each time. The peak memory of these runs is
the resident size that ``/usr/bin/time -v`` reports, and the third run
needed 8.2 GB, well above the 5.0 GB given for the runs before.

In the third run the latest path of the estimate is again the DMA writer's
loss sum in the capture ring (``u_dma.u_capture_ring.in_beat`` to
``u_dma.u_capture_ring.u_losses.arrived_q``), as in the final run, and
its worst register-to-register slack is -95 ps at the relaxed period.
Under ideal clocks the worst core path is new. It runs in the gate engine
from ``u_gate.u_prep.pair`` to the storage registers of a search level,
``u_gate.u_search.g_level[3].u_level.g_model.storage`` (-3,751 ps), where
the run before named ``u_xtap.g_pair[3].u_pair.tail_pos`` to ``live``.
Every receive clock is met by the estimate, and under ideal clocks they
miss by 613 ps to 1,418 ps, on ``u_decode.word`` to ``u_capture.sig_q`` in
most ports and to ``u_capture.end_q`` in ports 2 and 6. The tie net with
2,062 register data pins is still left to layout.

When the worst path misses by more than 15 % of the period, synthesis finds
the clock out of reach. It then builds the netlist for the period it can
reach (3,378 ps in both runs of the tree above and of the second timing
branch), so every other core path is built slower
as well, with ripple adders wherever that period leaves room, and the figure
belongs to the clock rather than to one path. The reports of such a run list
the paths in that relaxed frame.

``ets_top`` does not meet 1.876 ns. Every receive clock is met in every run,
since synthesis names none of them as missed. The figures of the run of the
second timing branch are:

.. list-table:: Run of ``ets_top`` on the second timing branch, measured by
   ``make synth-ets_top``
   :header-rows: 1

   * - Clock
     - Period (ns)
     - Slack by the estimate (ps)
     - Worst path under ideal clocks (ps)
   * - ``core_clk``
     - 1.876
     - -580, out of reach
     - -3,797, ``u_xtap.g_pair[3].u_pair.tail_pos`` to ``live`` (a 26-pin
       net, unbuffered)
   * - ``rx_clk_0`` to ``rx_clk_7``
     - 6.4
     - met
     - -354 to -1,361, ``u_decode.word`` to ``u_capture.sig_q`` in most
       ports, ``u_capture.last_bytes_q`` to ``u_capture.end_desc`` in port 3
       and ``u_decode.state_q`` to ``u_decode.word`` in port 5

Under ideal clocks every net is timed unbuffered, so these figures are far
below the estimate, and the estimate decides whether a clock is met.

The path behind the figure of -769 ps, timed over the whole design with
longer wires and less repair than the estimate, is the time base's 48-bit
increment of the loaded seconds (``u_timebase.load_sec`` to
``u_timebase.u_counter.load_sec_next_q``). The run before it named the phase
unit's increment of the reciprocal estimate (``u_phase.u_recip.estimate``
bit 0 to bit 62), which now takes two cycles and is not named again. The
latest register-to-register path of the estimate is in both runs the DMA
writer's loss sum, from ``u_dma.u_capture_ring.in_beat`` to
``u_dma.u_capture_ring.u_losses.arrived_q`` (171 ps later than the period
that synthesis aimed at in the final run, and 254 ps in the violation ring
in the run before). Both paths meet 1.876 ns in their units alone, so the
increment may only be the latest of the adders that the relaxed period let
synthesis build as ripple chains.

To tell the two apart, the final tree was synthesized once more with the
goal of speed (``make synth-ets_top SYN_GOAL=speed``, 16 min, 5.4 GB), so
that no path is built slower than it can be. The clock is still out of
reach, missed by 537 ps with 1,261,020 cells, and both the path behind that
figure and the latest register-to-register path of the estimate are now the
DMA writer's loss sum in the violation ring (``u_dma.u_violation_ring.in_beat``
and ``in_valid`` to ``u_dma.u_violation_ring.u_losses.arrived_q``). No path
of the time base is named. The loss sums of the DMA writer's two rings are
therefore the path to mend first.

The second timing branch traced both paths in the netlists of
``make synth-ets_top``. The run of the unchanged tree was repeated first and
gave the same netlist figures as the final run above (-769 ps, 1,251,912
cells, 352,999 registers). Neither path crosses a unit boundary:

- ``in_beat`` and ``in_valid`` are registers of the ring writer's own input
  stage, loaded from its spare beat or from the beat arriving from the
  record FIFO. The path from them to ``u_losses.arrived_q`` lies wholly
  inside the DMA writer, and neither the read side of the merge's FIFO nor
  the wiring of the top is on it. The estimate lists it as about 30 full
  adders in a row, which is the carry of the loss block's sum of up to four
  terms built as a ripple chain.
- ``u_timebase.load_sec`` is loaded only from the time base's own step adder,
  once per accepted step, and its only loads are the counter's load
  registers. The register block's step request reaches it through the step
  sequence and its registers, so it carries no fan-out from the register
  block.

Both are therefore adders that the period of 3,378 ps let synthesis build as
ripple chains, and neither is the path that takes the clock out of reach.
The counter now forms the next second of a loaded value in two halves over
two cycles, since the time base presents the loaded value from the cycle
before the load on (asserted in the time base's checker). The step
still applies in cycle *r* + 10, and ``make test-time`` and its Verilator
target pass unchanged. With that change the run names the DMA writer's loss
sum in the violation ring behind the figure of -580 ps. Its latest path
arrives 2.42 ns after the clock edge, inside the period that synthesis aimed
at, so the reports of this run show no path that needs 3,378 ps either. The
path that makes synthesis give up the clock is not in its reports, and the
figure follows whichever adder the relaxed build made longest.

Synthesis leaves one net with 2,062 register data pins to layout. It is the
constant zero of a tie cell, which loads constant bits of the statistics
RAM input stages and 22 bits of the checker's stream stage (high bits of
the partial remainder, still zero in the first divide steps), so it carries
no timing path. The run before it had 2,059 such pins. The stream stage has
no enable. The gate engine's ``u_prep.issue_index``, which led the
ideal-clock report of earlier runs, now loads only the preprocessing logic,
and its copy ``u_prep.read_index`` drives the read address of the list RAM.

High fan-out nets buffered by the estimate
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The figure of a whole-design run is the lower of the layout estimate and a
timing of the whole under ideal clocks. Without further settings, synthesis
leaves every net to many register data pins unbuffered for layout, so the
ideal-clock timing sees the core reset (one synchronizer flop driving the
data input of every core flop, since every flop has a synchronous reset) and
nets such as ``u_dma.rd_job`` (-2,071 ps at the floorplan) as single heavy
nets. ``make synth-ets_top SYN_PIN_TREES=8`` has synthesis count the load of
every net to 8 or more register or macro data pins and build its buffer
tree, so that these nets no longer decide the figure.

The current figure is that of the second attempt, made on the reworked
tree. In that tree every signal between two core units leaves or enters a
flop, the core and receive resets are distributed as trees of registered
stages, and the register windows register their hit and read data. It is
main as it stood at the commit that moves two coverage exclusions to the
lines their text moved to. The run took two threads (``SYN_THREADS=2``),
19.0 min and 9.21 GB (``/usr/bin/time -v``). The first attempt, on the tree
as submitted for release 1.0, is kept below as the earlier attempt.

.. list-table:: Runs of ``ets_top`` with high fan-out nets buffered, measured
   by ``make synth-ets_top SYN_PIN_TREES=8``
   :header-rows: 1

   * - Tree
     - Cells
     - Registers
     - Macros
     - Area (um²)
     - ``core_clk`` slack (ps)
     - ``rx_clk`` 0 to 7
     - Wall time, peak memory
   * - Reworked tree (current)
     - 1,307,928
     - 367,254
     - 616
     - 1,115,600
     - -457, out of reach
     - met
     - 19.0 min, 9.21 GB
   * - Tree as submitted for release 1.0 (earlier attempt)
     - 1,268,031
     - 358,486
     - 616
     - 1,110,717
     - -611, out of reach
     - met
     - 39.7 min, 8.40 GB

``ets_top`` still misses 1.876 ns on the reworked tree, by 457 ps by the
estimate, and synthesis finds the clock out of reach. Every receive clock is
met by the estimate. The core clock has now missed in both attempts with
high fan-out nets buffered.

.. list-table:: Clocks of the current run, measured by
   ``make synth-ets_top SYN_PIN_TREES=8`` on the reworked tree
   :header-rows: 1

   * - Clock
     - Period (ns)
     - Slack by the estimate (ps)
     - Worst path under ideal clocks (ps)
   * - ``core_clk``
     - 1.876
     - -457, out of reach
     - -3,604, ``u_xtap.g_pair[2].u_pair.tail_pos`` to ``live``
   * - ``rx_clk_0`` to ``rx_clk_7``
     - 6.4
     - met
     - -636 (port 5) to -1,721 (port 6), ``u_decode.word`` to
       ``u_capture.sig_q`` or ``u_capture.end_q``, and
       ``u_capture.last_bytes_q`` to ``u_capture.end_desc`` in ports 3 and 4

The path behind the figure of -457 ps, which synthesis times over the whole
with longer wires and less repair than the estimate, runs in the DMA
writer's violation ring from ``u_dma.u_violation_ring.u_commit.commit_timer``
bit 0 to ``u_commit.timer_fire_q``. It crosses no unit boundary. Once the
clock is out of reach, synthesis builds the core for 3,378 ps, as in the
earlier runs, and the estimate times the core paths at that period. The
estimate lists the four latest paths of each kind over all clocks, and at
the relaxed period every core path has more slack than the receive paths
in that list, so the list holds no core register-to-register path in the
1.876 ns frame:

.. list-table:: Latest paths of the estimate in the current run
   :header-rows: 1

   * - Kind
     - Start
     - End
     - Slack (ps)
     - Units crossed
   * - Register to register
     - ``g_port[*].u_frontend.u_decode.word``
     - ``u_capture.sig_q`` of the same port (ports 0, 1, 2 and 5)
     - 127 to 154 at 6.4 ns
     - none (receive front end)
   * - Input to register
     - ``rx_data[256]``
     - ``g_port[4].u_frontend.cfg_q``
     - 649 to 680 at 6.4 ns
     - none (receive front end)
   * - Register to output
     - ``u_core_reset_tree.branch_stage[0]`` and ``branch_stage[9]``
     - ``s_axil_rvalid``, ``s_axil_awready``, ``s_axil_wready``,
       ``m_axi_bready``
     - 704 to 746
     - core reset tree to the register block and the DMA writer outputs

The timing under ideal clocks (wires by fan-out, no repair) lists its 200
latest endpoints, and every one of them is a ``live`` bit of cross-tap pair 2,
from its ``tail_pos`` register (-3,604 ps to -2,966 ps). Nothing crosses a
unit boundary on these paths. The first two cells of the worst path take
3.8 ns between them. An ``INVxp33`` drives 28 gate pins and 115.6 fF with a
slew of 4.9 ns, and a ``NOR2xp33`` follows it. These are nets to logic
pins, which the pin trees do not cover because they count register and
macro data pins only, and layout repair sizes and buffers them. The group
of the earlier attempt that crossed units, the checker's take port into the
cross-tap matcher's pair index, is not among the 200 endpoints of this run.
The report stops there, so synthesis alone does not show whether it is
gone. The paths between units in the 1.876 ns frame are timed with
placement wires in the placed whole (``doc/spec/layout.rst``, Whole design).

Earlier attempt on the release 1.0 tree
"""""""""""""""""""""""""""""""""""""""

The run was made on the tree as submitted for release 1.0. A first run,
with four threads, was stopped by the machine's out-of-memory
handler (exit 137) after 40.0 min at 8.66 GB resident, in the step that maps
the design to cells, while other jobs held most of the machine's 23 GB. It
wrote no netlist and gives no figure. The second run, with two threads,
finished in 39.7 min at 8.40 GB (``/usr/bin/time -v``).

.. list-table:: Run of ``ets_top`` with high fan-out nets buffered, measured
   by ``make synth-ets_top SYN_PIN_TREES=8`` on the tree as submitted for
   release 1.0
   :header-rows: 1

   * - Cells
     - Registers
     - Macros
     - Area (um²)
     - ``core_clk`` slack (ps)
     - ``rx_clk`` 0 to 7
   * - 1,268,031
     - 358,486
     - 616
     - 1,110,717
     - -611, out of reach
     - met

With the trees built, the core clock is still out of reach and the figure
improves from -921 ps to -611 ps. The run reports no net of many
register pins left to layout, where the release run reported the tie net of
2,062 pins. The path behind the figure is again the DMA writer's loss sum in the violation
ring, from ``u_dma.u_violation_ring.in_beat`` to
``u_dma.u_violation_ring.u_losses.arrived_q``, timed over the whole. The
estimate times its latest paths in the 1.876 ns frame, with the clock tree
at the registers, and names these:

.. list-table:: Latest paths of the estimate in the 1.876 ns frame
   :header-rows: 1

   * - Kind
     - Start
     - End
     - Slack (ps)
     - Units crossed
   * - Register to register
     - ``u_dma.u_violation_ring.u_commit.stopped``
     - ``u_dma.u_violation_ring.u_losses.arrived_q`` (four endpoints)
     - -164 to -157
     - none (DMA writer)
   * - Register to output
     - ``u_core_reset.stage[1]``
     - ``alarm[4]``, ``alarm[3]``, ``alarm[0]``, ``s_axil_bvalid``
     - 97 to 113
     - core reset into the checker and the register block
   * - Input to register
     - ``m_axi_wready``
     - ``u_dma.w_spare_data``
     - 364 to 366
     - none (DMA writer)

The loss sum is a chain of about 30 full adders, which synthesis built as
a ripple chain for the 3,378 ps period it aimed at once the clock was out of
reach. The DMA writer alone meets 1.876 ns by 4 ps, with its latest path in the
capture ring's loss sum (``make synth-ets_dma``), so this path shows how the relaxed build was made and is
not the cause of the miss.

The timing under ideal clocks in the same run (wires by fan-out, no
repair and none of the estimate's buffers) lists its 200 latest
endpoints in the 1.876 ns frame. On the core clock they fall into the
groups below. Receive-clock paths of the front end, timed at 6.4 ns, are
left out.

.. list-table:: Latest core endpoints under ideal clocks, from the same run
   :header-rows: 1

   * - Start
     - End
     - Worst slack (ps)
     - Endpoints
     - Units crossed
   * - ``u_dma.rd_job``
     - Read address of the stage RAM of both rings (24 macros)
     - -2,749
     - 24
     - none (DMA writer)
   * - ``u_checker.u_arbiter.take_port``
     - ``u_xtap.g_pair[0].u_pair.u_index.bucket_2`` and the slot RAM address
     - -1,981
     - 20
     - checker to cross-tap matcher
   * - ``u_gate.u_prep.pair``
     - ``u_gate.u_search.g_level[*].u_level.g_model.storage``
     - -1,780
     - 30
     - none (gate engine)
   * - ``u_dma.u_capture_ring.position``, ``u_dma.u_violation_ring.position``
     - ``u_space.distance_q`` of the same ring
     - -1,772
     - 4
     - none (DMA writer)
   * - ``u_gate.u_search.edge_end_near``
     - ``u_gate.u_search.u_offset_end`` macros
     - -1,752
     - 116
     - none (gate engine)

The report stops at 200 endpoints, so it gives five groups and not the 30
or so paths that were asked for. Its slacks are far below the estimate's,
because it times ``u_dma.rd_job`` as one full adder output driving 24 macro
pins without the buffers that the estimate built (4.0 ns on that one net).
The only group that crosses a unit boundary is the checker's take port into
the cross-tap matcher's pair index, through the checker's select of the end
signature (``xtap.end_signature``, listed under Paths between units). Every other group lies inside one unit.
A longer list needs a further timing of the netlist, which was not run.

Whole design at reduced size
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The reduced build of ``ets_top`` (2 ports, 256 streams and 2 cross-tap
pairs, described in Layout, section Whole design at reduced size) was
synthesized at commit d26a2aa with two threads. The run read every line of
``syn/ets_top.sdc``, with 2 receive clocks.

.. list-table:: Reduced whole at commit d26a2aa, measured by ``make synth-ets_top ETS_SIZE=reduced SYN_THREADS=2``
   :header-rows: 1

   * - Figure
     - Value
   * - Cells, registers, macros
     - 578,657, 173,442, 176
   * - Area
     - 236,096.5 µm²
   * - ``core_clk`` slack by the estimate of the layout
     - -616 ps with ideal clocks, -367 ps with clock trees, out of reach
   * - Worst slack under ideal clocks, wires by fan-out, before repair
     - ``core_clk`` -4,056.0 ps, ``rx_clk_0`` -1,424.4 ps, ``rx_clk_1``
       -1,233.0 ps
   * - Wall time
     - about 250 s, beside a unit layout, with a load average near 40 on
       8 cores

The summary marks the run as missed, because the estimate finds
``core_clk`` out of reach. The latest path of the estimate runs inside the
DMA writer, from ``u_dma.u_violation_ring.u_commit.commit_timer[0]`` to
``timer_fire_q``, as on the tree before. The worst path under ideal clocks
runs in the gate engine, from ``u_gate.u_prep.entry_index`` to the storage
of a search level (``u_gate.u_search.g_level[4]``), and in the receive
clocks from ``u_frontend.u_decode.word`` to the signature registers of
``u_frontend.u_capture``. As for the whole at full size, these figures do
not decide timing. The layout of this netlist meets setup at WC and hold
at BC on every clock (Layout, section Whole design at reduced size).

Paths between units
-------------------

The list below is the current tree. It was made from the unit netlists of
``make synth-UNIT`` (every core unit of ``syn/units.mk``, and the core side
of ``ets_port_cdc`` and ``ets_port_sync``) by ``syn/boundary_paths.py``,
which traces the cells behind every output and ahead of every input to the
first register or macro pin, and joins the ports by their wires in
``ets_top`` (``--join``). Buffers, inverters and tie cells are not counted.
An output counts as registered only with no cell between its flop and the
port, and an input only with at most two cells before its first flop, which
leaves room for the flop's own enable and reset gates. An input at that
limit can still hide a compare, so the lists can miss a path but do not add
one that has no logic. The cell counts are the deepest of any bit of the
wire and of any port of an array. For a wire that the list of the tree as
submitted for release 1.0 held too, the logic named is that of that list,
which was read in the RTL of that tree on the sending side. For
``ph.query_valid`` and the end fields to the cross-tap matcher it was read
in the current RTL. The receiving side names the function that reads the
port, which was not traced further in the RTL.

The area column groups the units whose RTL holds the path: the port queue,
checker, phase unit, gate engine and cross-tap matcher (queue and checker),
the merge and DMA writer (merge and DMA), the register block and the window
units' register windows (registers), and the time base and port crossing
(resets and time).

.. list-table:: Wires with logic on both sides, from the unit netlists of ``make synth-UNIT`` on the current tree
   :header-rows: 1

   * - Wire in ``ets_top``
     - Sender
     - Cells before the wire
     - Receiver
     - Cells after the wire
     - Area
   * - ``mrg.head_valid``
     - port queue
     - 5 (record count compared with zero)
     - merge
     - 15 (pick over the port keys)
     - queue and checker, merge and DMA
   * - ``mrg.next_valid``
     - port queue
     - 5 (record count compared with one)
     - merge
     - 4 (pick)
     - queue and checker, merge and DMA
   * - ``mrg.head_line``, ``mrg.head_lines``
     - port queue
     - 3 (select by the head offset)
     - merge
     - 4 (read issue)
     - queue and checker, merge and DMA
   * - ``mrg.discontinuity``
     - port queue
     - 3 (head flag select)
     - merge
     - 5 (record packing)
     - queue and checker, merge and DMA
   * - ``mrg.rd_gnt``
     - port queue
     - 1 (``read_free`` from the header and payload writes)
     - merge
     - 6 (read issue)
     - queue and checker, merge and DMA
   * - ``mrg.rd_data``
     - port queue
     - 1 (record buffer macro output select)
     - merge
     - 14 (record packing)
     - queue and checker, merge and DMA
   * - ``rd.start``, ``rd.start_valid``
     - port crossing
     - 4 to 5 (asynchronous FIFO read side)
     - port queue
     - 8 to 9 (token intake)
     - resets and time, queue and checker
   * - ``rd.end_valid``, ``rd.data_valid``
     - port crossing
     - 4 (asynchronous FIFO read side)
     - port queue
     - 6 (descriptor and payload intake)
     - resets and time, queue and checker
   * - ``rd.cfg_ack``, ``rd.cfg_busy``, ``rd.drain_open``
     - port crossing
     - 1 to 4 (the acknowledge, ``cfg_busy | cfg_wait_q`` and the drain state)
     - port queue
     - 4 to 6 (activation and drain control)
     - resets and time, queue and checker
   * - ``rd.start_pop``, ``rd.end_pop``, ``rd.data_pop``
     - port queue
     - 7 to 9 (pop decisions)
     - port crossing
     - 7 to 10 (read pointer increment)
     - queue and checker, resets and time
   * - ``ph.query_valid``
     - checker
     - 2 (start or end query valid, ORed)
     - phase unit
     - 3 (query intake and the hold of a control request)
     - queue and checker
   * - ``ph.ctl_result_valid``
     - phase unit
     - 1 (output valid and tag bit)
     - gate engine
     - 5 (schedule controller state)
     - queue and checker
   * - ``xtap.end_error``
     - checker
     - 4 (offer select by the take port)
     - cross-tap matcher
     - 11 (pair lookup)
     - queue and checker
   * - ``xtap.end_signature``, ``xtap.end_length``, ``xtap.end_key``
     - checker
     - 4 (offer select by the take port)
     - cross-tap matcher
     - 3 (pair key and end time)
     - queue and checker

Since the list of the tree as submitted for release 1.0, every register
window path has gone, and so have the checker's valids and takes that were
gated by the reset (``cls.start_take``, ``cls.hdr_write``,
``gt.first_valid``, ``gt.last_valid``, ``st.lookup_valid``,
``xtap.end_valid``, ``cfg.alarm_state``), the port queue's
``cls.start_valid`` and ``cls.end_valid``, the cross-tap matcher's
``xtap.end_block``, ``xtap.verdict`` and ``stats.xtap_untracked``, the DMA
writer's ``capture.ready`` and ``violation.ready``, the phase unit's
``ph.load_ready``, the gate engine's ``cfg.sched_status`` and the merge's
``cfg.trig_armed``. Of these, ``cls.hdr_write`` and ``cfg.sched_status``
still leave their unit through one or two cells, but are taken into a flop
at the receiver.

.. list-table:: Paths from an input to an output of one unit, from the same netlists
   :header-rows: 1

   * - Unit
     - Input
     - Output
     - Logic
     - Area
   * - merge
     - ``master.step``
     - ``master.step_record_pending``
     - Two cells, given the delay of a register at both ends in ``syn/ets_unit_core.sdc``.
     - merge and DMA

No other unit has a path from an input to an output. The ports of
``ets_top`` (AXI, AXI4-Lite, alarms, interrupt and 1PPS) and the receive
side are not in the lists.

To draw the lists again, trace the netlists into one port table and join
it::

   syn/boundary_paths.py build/syn/UNIT/UNIT.v ... > ports.tsv
   syn/boundary_paths.py --join ports.tsv > wires.tsv

Of the rows of the checker, phase unit, gate engine and cross-tap matcher,
a tracing of the unit netlists of the tree that followed release 1.0 still
found logic on both sides of ``ph.query_valid``, ``ph.ctl_result_valid`` and
the cross-tap end fields (``xtap.end_signature``, ``xtap.end_length``,
``xtap.end_error`` and ``xtap.end_key``). Every other row of these units had
a flop on one side by then. These changes removed the rest, and none of them
is left as an exception:

- The checker loads the end port and end fields into flops in the cycle
  before the take, from the end offer and the oldest context of the port
  that the arbiter picks in that cycle. The matcher gets them from flops in
  the grant cycle, where it got the take-port multiplexer's output before,
  so the end path keeps its cycles.
- The phase unit takes every query input into a flop before any logic. A
  control query is held for a cycle and issued from its hold flop in the
  stage that a classifier query takes, so both results keep their latency
  of 9 cycles.
- The phase unit carries a valid bit per result kind through its pipeline,
  so ``ph.result_valid`` and ``ph.ctl_result_valid`` each leave a flop.

After these changes ``syn/boundary_paths.py`` finds every ``xtap.end_*``
output of the checker leaving a flop with no cell after it, and every query
input of the phase unit entering a flop with at most its reset gate ahead of
it. ``make synth-ets_phase`` meets the clock by the estimate with 4 ps to
spare. ``make synth-ets_checker`` misses it by 31 ps, on the statistics
update outputs, which leave their flops straight for the port as before.
Its worst path between registers has 5 ps to spare, in the stream stage.
The alarm figures of ``make top.review_alarm_1g_busy.1``, ``make
top.alarm_1g.1``, ``make top.alarm_10g.1``, ``make top.xtap_alarm_1g.1`` and
``make top.xtap_alarm_10g.1`` are the same before and after these changes
(58 to 63, 55 to 56, 50 to 51, 55 to 56 and 50 core cycles). The other
units were not synthesized again.

Of the rows of the port queue and the merge, the same tracing found logic
on both sides of every wire from the port queue to the merge and the
merge's path from ``master.step`` to ``step_record_pending``. These
changes removed them, and none is left as an exception:

- The port queue loads ``head_valid``, ``next_valid``, ``head_key``,
  ``next_key``, ``head_ready``, ``discontinuity``, ``head_line``,
  ``head_lines`` and ``rd_gnt`` into flops from their values for the next
  cycle, so the merge sees the same values in the same cycles as before
  and its picks and ring contents are unchanged.
- The record buffer's read data leaves an output register in the port
  queue, so the merge reads it two cycles after the grant
  (``READ_LATENCY`` 2). This is on the capture path, not on the end path.
- The merge's ``step_record_pending`` leaves a flop and rises the cycle
  after ``step``. The time base counts its own step pulse when it refuses
  the next step, so a step in the cycle after a step is refused as before.

After these changes ``syn/boundary_paths.py`` finds every output of the
port queue to the merge and the merge's ``step_record_pending`` leaving a
flop with no cell after it, and no unit with a path from an input to an
output. Twelve wires with logic on both sides are left, all between the
port crossing and the port queue: ``rd.start``, ``rd.start_valid``,
``rd.end_valid``, ``rd.data_valid``, ``rd.cfg_ack``, ``rd.cfg_busy``,
``rd.drain_open`` and the pops ``rd.start_pop``, ``rd.end_pop`` and
``rd.data_pop``. Registering them needs an output stage on the crossing's
read side and a pop with look-ahead or credits in the port queue. That
adds a core cycle to the end path, and it changes how the drain finds the
crossing empty and counts its losses, so it was not made. They are listed
in the known issues of the README with the miss of the whole.

Paths that miss
---------------

The core clock of the whole has missed in two attempts on the reworked
tree, in synthesis and in placement, so the paths below are left with
their best figures.

.. list-table:: Left on the current tree
   :header-rows: 1

   * - Path
     - Slack (ps)
     - Make target
   * - ``core_clk`` of ``ets_top`` as a whole, out of reach for synthesis,
       with the DMA writer's ``u_commit.commit_timer`` to ``timer_fire_q`` behind the figure
     - -457 (release 1.0: -611)
     - ``make synth-ets_top SYN_PIN_TREES=8``
   * - ``u_xtap.g_pair[2].u_pair.tail_pos`` to ``live``, under ideal clocks,
       through gate nets of up to 28 pins that the pin trees leave alone
     - -3,604
     - ``make synth-ets_top SYN_PIN_TREES=8``
   * - ``core_clk`` of the placed whole at full size, setup at WC with
       placement wires before any setup repair, worst from the port queue's
       ``pop_lines_q`` to the merge's ``u_read.issue_addr``
     - -3,459
     - ``make pnr-ets_top`` to detailed placement (``doc/spec/layout.rst``,
       Whole design)
   * - ``rx_clk_6``, ``rx_clk_0``, ``rx_clk_2`` of the placed whole
     - -128, -39, -25
     - the same run
   * - ``ets_checker`` alone, the statistics update outputs, which leave
       their flops straight for the port
     - -35 (-69 on the tree before the checker's boundary changes, on its
       arbiter's ``take_port`` to ``xtap.end_port``)
     - ``make synth-ets_checker``
   * - ``ets_gate_engine`` alone, the ``u_control.port`` flop to its port
       ``ph.load_port`` through one inverter, at commit bf027e0
     - -56
     - ``make synth-ets_gate_engine``
   * - ``ets_xtap`` alone, the ``mrg.record_line`` flop to its port, on the
       tree before this tree's boundary changes (its RTL is unchanged)
     - -6
     - ``make synth-ets_xtap``

The port queue, merge and phase unit meet alone on the current tree by the
estimate (+3, +25 and +2 ps, ``make synth-ets_port_queue``, ``make
synth-ets_merge``, ``make synth-ets_phase``). Their registered-port lists in
``syn/ets_unit_core.sdc`` were drawn from the netlists of the tree before
their boundary changes, so the ports that now leave a flop keep the budget
of a port with logic. Drawn again by ``syn/boundary_paths.py --budget`` from
unit netlists of the RTL of commit d26a2aa, the lists of ``syn/ets_unit_core.sdc``
would gain 17 output names (the port queue's ``mrg`` outputs, the
checker's ``xtap.end_*`` outputs, the phase unit's ``result_valid``
outputs and ``time_in.step_record_pending``) and the 17 inputs that they
drive, and would lose none. Each port of a pair still keeps half the
period, so no path of the top gets more than one period. The unit misses
are figures of the estimate at a port or a macro pin under the
registered-port budgets of ``syn/ets_unit_core.sdc``. The gate engine and
the checker meet setup and hold in layout at commits bf027e0 and d26a2aa
(``doc/spec/layout.rst``).

Not run
-------

Synthesis times setup at the slow corner only. Hold and the fast corner
(BC) are timed by layout (see ``doc/spec/layout.rst`` for the figures and
the tree of each unit). Equivalence of the unit netlists with their RTL is
given there too. The whole design at full size was placed but not routed,
and its netlist was not checked for equivalence. The whole at reduced size
was routed at commit d26a2aa, and neither of its netlists has an
equivalence verdict (see ``doc/spec/layout.rst``). A static timing run without wires was tried on a netlist of
``ets_top`` and is not given here, because the unbuffered fan-out nets that
layout repairs lead it by over 20 ns.
