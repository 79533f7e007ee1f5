Synthesis
=========

Each of the 14 units is synthesized on its own, with its own clock and a
timing budget at each of its ports, and the whole design is synthesized
once more as ``ets_top``. Synthesis maps the RTL onto the ASAP7 standard
cells of the regular threshold voltage at the slow corner (WC), together
with the Liberty views of the fakeram and fakeregfile macros. The RAM
wrappers map every array over 4,096 bits onto these macros. Every register
keeps the polarity of its source, so that the equivalence check can pair
the registers of a netlist with those of the RTL. The netlists are the
input of the layout flow (``doc/spec/layout.rst``). The tools that run
each step, and their versions, are listed in ``tools/README.rst``.

Running it
----------

.. list-table::
   :header-rows: 1

   * - Target
     - What it does
   * - ``make synth``
     - Every unit, then ``ets_top`` at full size, then the summary
   * - ``make synth-units``
     - Every unit and the summary, without ``ets_top``
   * - ``make synth-UNIT``
     - One block, such as ``make synth-ets_phase`` or
       ``make synth-ets_top``
   * - ``make synth-summary``
     - The summary of the runs that are present

.. list-table:: Variables on the make command line
   :header-rows: 1

   * - Variable
     - Default
     - Effect
   * - ``SYN_THREADS``
     - every core of the machine
     - Threads of one run
   * - ``SYN_GOAL``
     - ``balanced``
     - ``speed`` builds no path slower than it can be, at the cost of area
   * - ``SYN_PIN_TREES``
     - 0
     - Buffers every net to this many or more register and macro data
       pins, so that the estimate counts their buffer trees (see Reading
       the summary). 0 leaves these nets to the layout
   * - ``SYN_WHOLE_AIM``
     - 0.9
     - Share of each clock period that ``ets_top`` is built for. The block
       is still judged at the full period
   * - ``SYN_UNIT_AIM``
     - 1
     - The same for each unit
   * - ``ETS_SIZE``
     - ``full``
     - ``reduced`` synthesizes the reduced build (2 ports, 256 streams, 2
       cross-tap pairs) into ``build/reduced/`` instead of ``build/``
   * - ``BUILD``
     - ``build``
     - Folder of every result

Each block is synthesized into a folder of its own, ``build/syn/BLOCK/``,
which holds the log (``synth.log``), the exit code
(``exit.txt``), the netlist (``BLOCK.v``), the timing reports and the
design at the inner stages of synthesis. The stages do not change the
netlist, and the equivalence check reads them as hints. The summary is
printed and written to ``build/syn/summary.txt``. The blocks, with their
file lists and constraint files, are listed in ``syn/units.mk``, which the
layout configuration reads as well. ``make synth-ets_top ETS_SIZE=reduced``
synthesizes the whole at reduced size into ``build/reduced/syn/``, and
``make pnr`` does that for you, building it for the full period
(``PNR_WHOLE_AIM`` = 1).

On 8 cores ``make synth`` took 13.8 minutes on the tree as submitted,
about 3.5 minutes for the units together and 10.5 for ``ets_top``, and
``ets_top`` held up to 13.4 GB (12.5 GiB) of memory. A run of ``ets_top``
with ``SYN_PIN_TREES=8`` took 19 minutes and 9.2 GB at commit 3885dce.

A block meets its clock when the synthesis estimate of the layout has no
negative slack (see Reading the summary). Every block runs to its end even
when another fails, and ``make synth`` then fails when any block fails one
of these checks:

.. list-table::
   :header-rows: 1

   * - Check
     - The block fails when
   * - Run
     - its run is missing, ended with a nonzero exit (a crash, or a line of
       its constraint file that did not run), or its log holds an error
   * - Reports
     - its estimate, endpoint, clock or result report is missing, or holds
       a line that the summary cannot read
   * - Clocks
     - its clocks or their periods differ from those that ``syn/units.mk``
       lists for its constraint file (1,876 ps for the core clock and
       6,400 ps for each receive clock)
   * - Timing
     - the estimate misses the clock, or synthesis found the clock out of
       reach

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
     - ``core_clk`` at 1.876 ns and ``rx_clk`` at 6.4 ns
   * - ``syn/ets_top.sdc``
     - ``ets_top``
     - ``core_clk`` at 1.876 ns and one ``rx_clk_P`` at 6.4 ns per
       receive clock port of the netlist (8 at full size, 2 at reduced
       size)

Every clock is at its specified period, and the layout reads the same
files.

Clock crossings
~~~~~~~~~~~~~~~

The clocks of a constraint file are asynchronous to each other, and every
path between them passes through a crossing wrapper (``ets_sync_bit``, the
gray-coded pointers and the storage of ``ets_async_fifo``, or the held
value of ``ets_sync_bus`` and ``ets_sync_held``). A pointer, toggle or
flush request that enters a synchronizer has a maximum delay of one period
of its source clock (1.876 ns from the core, 6.4 ns from a receive clock),
so successive changes of a gray-coded pointer reach the destination in
order. The clocks are not declared as asynchronous clock groups, because a
group would make these paths false and override the bounds. Hold is not
checked between the domains.

The core takes a FIFO word or a held bus once its qualifier has passed two
synchronizer stages, which can be as early as two core periods after the
launching receive edge when the qualifier's own path is short. Every data
path from a receive clock into ``core_clk`` (the storage of the start,
data and end FIFOs, ``src_hold`` of the slave sample bus, and the held
drain counts ``held_sfd_q`` and ``held_cut_q``) therefore has a maximum
delay of one core period and not of the receive period. The constraints
select these cells by name, and ``syn/ets_top.sdc`` stops with an error
when a pattern matches nothing, so the bound cannot be lost to a renamed
register. The crossing's acknowledge bus holds a constant, which synthesis
removes, so it needs no bound. In the other direction the bound of one
core period lies well inside the two receive periods that the receive side
waits, for the data of the configuration and step buses as for their
toggles.

Port budgets
~~~~~~~~~~~~

A unit's input delay is the time after the clock edge at which the input
arrives, and its output delay the time that the output must leave before
the next edge. The budgets below are given as a share of the period of the
port's clock, and the minimum delays stand for hold.

.. list-table::
   :header-rows: 1

   * - Port
     - Input arrives, output leaves by
     - Minimum delay
     - Files
   * - Between two units
     - 0.5 and 0.5
     - 94 ps
     - every unit file
   * - Between two units, registered (see below)
     - 0.25 at the receiver, 0.25 at the sender
     - 94 ps
     - ``ets_unit_core.sdc``, ``ets_unit_stream.sdc``, core side of
       ``ets_unit_cdc.sdc``
   * - Reset input of a unit
     - 0.25
     - 0
     - every unit file
   * - Step handshake (``time_in.step``, ``time_in.step_record_pending``)
     - 0.15 and 0.15 before the edge
     - 94 ps
     - ``ets_unit_core.sdc``
   * - Register window (address, hit, strobe)
     - valid by 0.3, 0.5 and 0.65 of the period
     - 94 ps
     - ``ets_unit_core.sdc``, ``ets_unit_stream.sdc``
   * - AXI4 master, AXI4-Lite, ``irq``, ``alarm``, ``pps_out``
     - 0.25 and 0.25
     - 0.05 of the period
     - ``ets_top.sdc`` and the unit that holds the port
   * - Receive taps (``rx_valid``, ``rx_data``, ``rx_ctrl``)
     - 0.3 of 6.4 ns
     - 0.05 of 6.4 ns (320 ps)
     - ``ets_top.sdc``, ``ets_unit_rx.sdc``
   * - ``core_rst_n``, ``rx_rst_n``, ``pps_in`` at the top
     - 0.25 of the core period
     - 0
     - ``ets_top.sdc``

A port between two units gets half of its clock period on each side, so a
path from a flop in one unit to a flop in the next fits one period when
both units keep to their half. Note that a combinational path from an
input straight to an output has no time left under this split, and fails
by its own delay. No unit has such a path (see Paths between units).

The reset of a unit comes straight from a synchronizer flop or a stage of
the registered reset tree, with no logic before it, so it arrives by a
quarter period. The time base drives the step pulse from a flop and
registers ``step_record_pending`` on entry, so both ends of the step
handshake get the delay of a register in the merge, which keeps one gate
between them.

Every port between two units must hold its value for 94 ps after the edge
(0.05 of the core period). This holds for the receive-clock ports as well.
The margin stands for the skew between two branches of one clock tree,
which does not grow with the period, and ``syn/ets_top.sdc`` asks a path
between two units only for the hold of the receiving flop. With 0.05 of
the receive period (320 ps) instead, the receive front end missed hold on
280 outputs, because hold repair stopped at its buffer limit.

The layout counts every port delay from the clock tree once the tree is
built (``doc/spec/layout.rst``, Settings).

Registered ports between units
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A port that leaves the sending unit straight from a flop, with nothing but
wire between that flop and the receiving unit in ``ets_top``, is split a
quarter to three quarters instead of half and half. The sender must drive
it by a quarter period, and the receiver takes it at a quarter period, so
the pair still adds up to one period, and the receiver gets the time for
the whole fan-out of the input. A split of 0.15 to 0.85 left the sender
too short a window between its minimum and maximum output delay, and the
time base then missed hold on three ``master.now`` outputs.

The registered outputs and the inputs that they drive are named in lists
in ``syn/ets_unit_core.sdc``, ``syn/ets_unit_stream.sdc`` and the core side
of ``syn/ets_unit_cdc.sdc`` (165 output and 178 input names for the core
units, 9 and 5 for the stream table, 4 and 9 for the core side of the
crossing). The receive side keeps half a period on each side, because its
ports were not traced. The window addresses, strobes and hits keep the
window budget. The lists are drawn from the unit netlists of ``make
synth-UNIT`` with ``syn/boundary_paths.py``::

   syn/boundary_paths.py build/syn/UNIT/UNIT.v ... > ports.tsv
   syn/boundary_paths.py --budget ports.tsv UNIT ...

The second call prints the lists of the units of one constraint file, and
fails when a name would also select a port that is not registered. When a
unit's RTL changes which of its ports leave a flop, you must draw the
lists again, or the port keeps the budget of the old RTL. The lists in
the files were drawn from the unit netlists at commit ccf733e. Drawn again from
the netlists of commit d26a2aa, they would gain 17 output names (the port
queue's ``mrg`` outputs, the checker's ``xtap.end_*`` outputs, the phase
unit's ``result_valid`` outputs and ``time_in.step_record_pending``) and
the 17 inputs that these drive, and would lose none. Until then these
ports keep half the period on each side, which gives no path of the top
more than one period.

Register windows
~~~~~~~~~~~~~~~~

A window access leaves the register block from flops (address, write data
and strobe), and the unit behind the window answers with its hit and read
data from flops in the next cycle. The window ports are left out of the
registered lists, and keep a budget of their own that splits one period
between the address, the hit and the strobe:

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

The budget was set while the strobe was still gated by a hit that the
window unit decoded from the address in the same cycle. Each pair of budgets
adds up to one period, so no path of the top gets more time than the
clock gives.

Reading the summary
-------------------

The slack of a block is the synthesis estimate of the layout, which adds
wires, the clock tree and buffers at the ports. It is the figure by which
a block meets or misses its clock. The summary also gives the worst
register-to-register slack, the slack under ideal clocks with wires by
fan-out and no buffering (pessimistic wherever a net has a large fan-out),
the latest path of each kind (port to register, register to register,
register to port, port to port) and the worst ideal-clock path into each
clock. When a block misses several clocks, the run's log names each of
them with its own slack.

When the worst path misses by more than 15 % of the period, synthesis
finds the clock out of reach. It then builds the netlist for the period it
can reach, so every other path of that clock is built slower as well, with
ripple adders wherever that period leaves room, and the figure belongs to
the clock rather than to one path. The reports of such a run time the
paths at the longer period, and the summary marks the block as missed and
out of reach. To find the cause you must mend the paths that miss by far,
which the ideal-clock timing lists, before the slack of the estimate means
anything.

The slack of ``ets_top``, which has several clocks, is the lower of the
estimate and of a timing of the whole design under ideal clocks after
repair. A block built for a share of its period (``SYN_WHOLE_AIM``,
``SYN_UNIT_AIM``) is still judged at the full period, and the summary notes
under the block that the estimate's paths are timed at that share.
``ets_top`` is built for 0.9 of each period. At the full period synthesis
spends every picosecond that the estimate leaves on area, and builds
adders as ripple chains that the estimate accepts and the timing of the
whole finds late (see Whole design).

Synthesis also trades spare time for area, so a unit that meets its clock
does so by a few picoseconds whatever its depth of logic, and a small
slack is no sign of a tight path.

Without ``SYN_PIN_TREES`` synthesis leaves every net to many register data
pins unbuffered for the layout, and the ideal-clock timing sees each such
net as one heavy load. ``SYN_PIN_TREES=8`` builds their buffer trees, so
that they no longer decide the figure. It counts register and macro data
pins only, so a net that drives many logic gates stays unbuffered.

Results
-------

Units
~~~~~

Every unit was synthesized by ``make synth`` on the tree as submitted,
for the full period (``SYN_UNIT_AIM`` = 1).

.. list-table:: Units on the tree as submitted, measured by ``make synth``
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
   * - ``ets_port_sync``
     - 1.876 and 6.4
     - 2
     - 2
     - ``u_loop.integral`` to ``u_loop.rate_incr``
     - 11,568
     - 3,808
     - 0
     - met
   * - ``ets_timebase``
     - 1.876
     - 3
     - 3
     - ``step_offset`` to ``u_step_add.s1_ns_plain``
     - 5,232
     - 1,561
     - 0
     - met
   * - ``ets_port_queue``
     - 1.876
     - 2
     - 42
     - ``remove_valid_q`` to ``cls.start_remove``
     - 39,861
     - 10,620
     - 8
     - met
   * - ``ets_phase``
     - 1.876
     - 2
     - 2
     - ``read_recip`` to ``u_divide.mul_tile``
     - 21,399
     - 4,277
     - 0
     - met
   * - ``ets_gate_engine``
     - 1.876
     - 6
     - 6
     - ``u_control.u_schedule.hold_from_n`` to ``gt.view``
     - 78,440
     - 21,395
     - 130
     - met
   * - ``ets_checker``
     - 1.876
     - -18
     - 23
     - ``settled_n`` to ``xtap.settled``
     - 169,745
     - 54,212
     - 12
     - missed
   * - ``ets_stream_table``
     - 1.876
     - 3
     - 149
     - ``read_window`` to ``lookup.result_id``
     - 29,321
     - 5,266
     - 68
     - met
   * - ``ets_xtap``
     - 1.876
     - 1
     - 24
     - ``record_line_n`` to ``mrg.record_line``
     - 131,715
     - 34,470
     - 96
     - met
   * - ``ets_merge``
     - 1.876
     - 25
     - 60
     - ``timeout_ready`` to ``xtap.record_ready``
     - 50,761
     - 8,461
     - 6
     - met
   * - ``ets_stats`` (4,096 streams)
     - 1.876
     - 11
     - 11
     - ``u_queue.read_ptr`` to ``u_port.step_1``
     - 109,752
     - 30,071
     - 207
     - met
   * - ``ets_dma``
     - 1.876
     - 21
     - 21
     - ``u_violation_ring.position`` to ``u_space.distance_q``
     - 37,647
     - 10,325
     - 33
     - met
   * - ``ets_regs``
     - 1.876
     - 7
     - 13
     - ``u_window.write_data_q`` to ``xtap_win.write_data``
     - 40,491
     - 11,764
     - 0
     - met

Thirteen of the 14 units meet their clock alone. The checker misses by
18 ps at its outputs ``xtap.settled``, each of which leaves its flop
(``settled_n``, held inverted) through one inverter and the port buffer.
The estimate counts the clock tree (308 ps in the checker) and the port
buffer against the quarter period of a registered port, which leaves
such an output less time than its flop and inverter take. Its latest
register path meets by 23 ps, and its layout meets setup and hold at both
corners (``doc/spec/layout.rst``, Results).

Built for 0.95 of the period (``make synth-UNIT SYN_UNIT_AIM=0.95`` on the
tree as submitted), every unit met its clock by the estimate at the full
period, the checker included, with up to 3.4 % more cells and 1.6 % more
area. The units are built for the full period all the same, because
their layouts, equivalence checks and gate-level runs were made on the
netlists of the full period, and none was made on those of 0.95.

Whole design
~~~~~~~~~~~~

``ets_top`` is synthesized with the clocks as specified and the
constraints of ``syn/ets_top.sdc``.

.. list-table:: ``ets_top`` at full size
   :header-rows: 1

   * - Figure
     - ``make synth`` on the tree as submitted
     - ``make synth-ets_top SYN_PIN_TREES=8`` at commit 3885dce
   * - Built for
     - 0.9 of each period
     - the full period
   * - Cells, registers, macros
     - 1,454,875, 402,405, 616
     - 1,307,928, 367,254, 616
   * - ``core_clk`` slack
     - -384 ps, out of reach
     - -457 ps by the estimate, out of reach, built for 3,378 ps
   * - Worst ``core_clk`` path under ideal clocks
     - -5,360.5 ps, ``u_gate.u_search.placed_wr_offset`` to the write
       data of the ``u_gate.u_search.u_offset_start`` macros
     - -3,604 ps, ``u_xtap.g_pair[2].u_pair.tail_pos`` to ``live``
   * - ``rx_clk_0`` to ``rx_clk_7``
     - met
     - met
   * - Worst receive path under ideal clocks
     - -497.2 ps (``rx_clk_3``) to -1,285.7 ps (``rx_clk_0``), from
       ``u_decode.word`` to ``u_capture`` (``sig_q``,
       ``spec_sig_held_q``, ``end_q``)
     - -636 ps to -1,721 ps, from ``u_decode.word`` or
       ``u_capture.last_bytes_q`` to ``u_capture``
   * - Latest path
     - ``u_merge.u_capture_fifo.window`` to ``head_drops``
     - ``u_dma.u_violation_ring.u_commit.commit_timer`` to
       ``timer_fire_q``, timed at 3,378 ps
   * - Wall time, peak memory
     - about 10.5 min, 13.4 GB
     - 19.0 min, 9.21 GB

The core clock is out of reach, so synthesis builds the core for a longer
period and other core paths may miss by as much as the worst. The latest
path stays inside the merge. Under ideal clocks the 200 worst core
endpoints are all write data pins of the macros that hold the gate search's
run offsets (``u_offset_start``, ``u_offset_end``). The worst path runs
from ``placed_wr_offset`` through a ripple chain of 26 full adders, and its
last cell drives the write data pins of 32 macros (174 fF) with no buffer,
which alone takes 5.3 ns. Synthesis leaves the buffer tree of such a net
to the layout (see Reading the summary). The receive clocks are met, and
their ideal-clock misses lie inside the receive front ends, which meet
6.4 ns alone.

Each share of the period below was run by ``make synth-ets_top
SYN_THREADS=4 SYN_WHOLE_AIM=A`` on the tree as submitted, beside other
jobs on 8 cores.

.. list-table:: ``ets_top`` at full size under each aim, on the tree as submitted
   :header-rows: 1

   * - Aim
     - ``core_clk`` slack
     - Latest path
     - Cells
   * - 1
     - -754 ps under ideal clocks, -557 ps with clock trees, out of reach
     - ``g_port[6].u_sync.u_loop.master_before`` to
       ``u_master_minus_slave.s1_ns_plain``
     - 1,451,221
   * - 0.95
     - -426 ps, out of reach
     - ``u_merge.u_capture_fifo.window`` to ``head_drops``
     - 1,455,486
   * - 0.9
     - -384 ps, out of reach
     - ``u_merge.u_capture_fifo.window`` to ``head_drops``
     - 1,454,875
   * - 0.85
     - -492 ps, out of reach
     - ``u_xtap.g_pair[1].u_pair.op_1`` to ``u_kept.later_1``
     - 1,465,420

Every run keeps 402,126 to 402,405 registers, and no receive clock misses
in any of them. Aim 0.9 gives the best figure, so it is the default, and
the core clock stays out of reach under every aim.

Whole design at reduced size
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The reduced build of ``ets_top`` (2 ports, 256 streams and 2 cross-tap
pairs, described in ``doc/spec/layout.rst``, Whole design at reduced size)
reads every line of ``syn/ets_top.sdc``, with 2 receive clocks.

.. list-table:: Reduced ``ets_top`` on the tree as submitted, measured by ``make pnr-whole-reduced`` (part of ``make pnr``)
   :header-rows: 1

   * - Figure
     - Value
   * - Built for
     - the full period (``PNR_WHOLE_AIM`` = 1), on 4 threads
   * - Cells, registers, macros
     - 592,643, 179,337, 176
   * - Area
     - 238,422.8 µm²
   * - ``core_clk`` slack
     - -654 ps with ideal clocks, -306 ps with clock trees, out of reach
   * - Worst slack under ideal clocks
     - ``core_clk`` -3,111.7 ps, ``rx_clk_0`` -883.7 ps, ``rx_clk_1``
       -780.2 ps
   * - Wall time, peak memory
     - about 4 min, 4.7 GB

The summary marks the run as missed, because ``core_clk`` is out of
reach. The latest path is the DMA writer's
``u_violation_ring.u_commit.commit_timer`` to ``timer_fire_q``. Under
ideal clocks the worst core path runs, as in the full size, from the gate
search's ``placed_wr_offset`` to the write data of the ``u_offset_start``
macros. Built for 0.9 of the period, which ``make synth-ets_top
ETS_SIZE=reduced`` does by default, the reduced whole misses by 519 ps with
ideal clocks and 342 ps with clock trees on the same tree, out of reach as
well. The layout of the netlist of the full period meets setup and hold at
both corners on every clock (``doc/spec/layout.rst``, Whole design at
reduced size).

Paths between units
-------------------

The list below was made from the unit netlists of ``make synth-UNIT`` at
commit 513a5fc (every core unit, and the core side of ``ets_port_cdc`` and
``ets_port_sync``) by ``syn/boundary_paths.py``, which traces the cells
behind every output and ahead of every input to the first register or
macro pin, and joins the ports by their wires in ``ets_top``::

   syn/boundary_paths.py build/syn/UNIT/UNIT.v ... > ports.tsv
   syn/boundary_paths.py --join ports.tsv > wires.tsv

Buffers, inverters and tie cells are not counted. An output counts as
registered only with no cell between its flop and the port, and an input
only with at most two cells before its first flop, which leaves room for
the flop's own enable and reset gates. An input at that limit can still
hide a compare, so the list can miss a path but does not add one that has
no logic. The cell counts are the deepest of any bit of the wire. The units
whose RTL changed after that commit (gate engine, checker, port queue,
receive front end, port crossing) were traced again at commits bf027e0 and
d26a2aa, and none of their ports changed whether it leaves a flop. The
RTL of the time base, port synchronizer, gate engine, checker and
cross-tap matcher changed after commit d26a2aa, and their ports were not
traced on the tree as submitted.

Of the 59 wires with logic on both sides in the netlists of release 1.0,
the twelve below are left, all between the port crossing and the port
queue. No unit has a path from an input to an output. The ports of
``ets_top`` and the receive side are not traced.

.. list-table:: Wires with logic on both sides
   :header-rows: 1

   * - Wire in ``ets_top``
     - Sender
     - Cells before the wire
     - Receiver
     - Cells after the wire
   * - ``rd.start``, ``rd.start_valid``
     - port crossing
     - 4 to 5 (asynchronous FIFO read side)
     - port queue
     - 8 to 9 (token intake)
   * - ``rd.end_valid``, ``rd.data_valid``
     - port crossing
     - 4 (asynchronous FIFO read side)
     - port queue
     - 6 (descriptor and payload intake)
   * - ``rd.cfg_ack``, ``rd.cfg_busy``, ``rd.drain_open``
     - port crossing
     - 1 to 4 (the acknowledge, ``cfg_busy | cfg_wait_q`` and the drain
       state)
     - port queue
     - 4 to 6 (activation and drain control)
   * - ``rd.start_pop``, ``rd.end_pop``, ``rd.data_pop``
     - port queue
     - 7 to 9 (pop decisions)
     - port crossing
     - 7 to 10 (read pointer increment)

Registering these wires needs an output stage on the crossing's read side
and a pop with look-ahead or credits in the port queue. That adds a core
cycle to the end path, and it changes how the drain finds the crossing
empty and counts its losses, so it is not made. The wires are listed in
the known issues of the README.

Paths that miss
---------------

.. list-table::
   :header-rows: 1

   * - Path
     - Slack (ps)
     - Tree
     - Make target
   * - ``core_clk`` of ``ets_top``, built for 0.9 of the period, out of
       reach
     - -384, and -5,360.5 under ideal clocks
       (``u_gate.u_search.placed_wr_offset`` to the write data of the
       ``u_offset_start`` macros)
     - the tree as submitted
     - ``make synth``
   * - The same built for 1, 0.95 and 0.85 of the period, out of reach
     - -754, -426, -492
     - the tree as submitted
     - ``make synth-ets_top SYN_WHOLE_AIM=A``
   * - The same built for the full period with high fan-out nets
       buffered, out of reach
     - -457, and -3,604 under ideal clocks
       (``u_xtap.g_pair[2].u_pair.tail_pos`` to ``live``, through gate
       nets of up to 28 pins)
     - 3885dce
     - ``make synth-ets_top SYN_PIN_TREES=8``
   * - ``core_clk`` of the placed ``ets_top`` at full size, setup at WC
       with placement wires before any setup repair, worst from the port
       queue's ``pop_lines_q`` to the merge's ``u_read.issue_addr``
     - -3,459
     - 3885dce
     - ``make pnr-ets_top`` to detailed placement (``doc/spec/layout.rst``,
       Whole design)
   * - ``rx_clk_6``, ``rx_clk_0``, ``rx_clk_2`` of the same placement
     - -128, -39, -25
     - 3885dce
     - the same run
   * - ``core_clk`` of the reduced ``ets_top``, built for the full period,
       out of reach
     - -654 with ideal clocks, -306 with clock trees
     - the tree as submitted
     - ``make pnr``
   * - The same built for 0.9 of the period, out of reach
     - -519 with ideal clocks, -342 with clock trees
     - the tree as submitted
     - ``make synth-ets_top ETS_SIZE=reduced``
   * - ``ets_checker`` alone, the ``xtap.settled`` outputs through one
       inverter
     - -18
     - the tree as submitted
     - ``make synth``

Not run again
-------------

Synthesis times setup at the slow corner only. Hold and the fast corner
(BC) are timed by the layout. These synthesis figures above were not
measured again on the tree as submitted:

* The run of ``ets_top`` with ``SYN_PIN_TREES=8`` (its cells, slack,
  paths, 19 minutes and 9.2 GB) at commit 3885dce.
* The placement of ``ets_top`` at full size and its setup after detailed
  placement, at commit 3885dce.
* The registered-port lists of the unit constraints, drawn at commit
  ccf733e, and the 17 names that the netlists of commit d26a2aa would
  add.
* The wires between units, traced at commit 513a5fc, and again at commits
  bf027e0 and d26a2aa for the units named under Paths between units.
* The hold misses given as reasons for the port budgets: the receive
  front end's with a minimum delay of 320 ps, on the release 1.0 tree,
  and the time base's with the split of 0.15 to 0.85, at commit 1c03b4d.
