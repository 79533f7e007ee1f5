Top-level test plan
===================

The top-level testbench drives ``ets_top`` through its own ports only. Each
receive tap is fed by a PCS model, the AXI4-Lite slave by a host driver, and
the AXI4 write channels by a host-memory model. A host class programs the
registers by name, reads both rings from the memory model and hands every
record to a scoreboard. The scoreboard compares each record with the frame
that the PCS model sent and with a C reference model called over DPI. The
model works in exact 128-bit integer arithmetic. Traffic is built by a scapy
script, and the capture ring of a test can be written as pcapng and read back
with tshark.

Everything in this plan was written from the interface specification, the
register description and the port list of ``ets_top``. No RTL body was read.

Files
-----

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``dv/model/ets_model.c``, ``ets_model.h``
     - Reference model: time arithmetic, elapsed time, cycle-time check,
       exact phase by division and by the reciprocal method, gate list
       preprocessing and lookup, verdicts, record layouts, loss accounting,
       ring space and CRC-32
   * - ``dv/model/ets_model_dpi.c``
     - The model's calls for the testbench, with per-port schedule state
   * - ``dv/model/ets_model_frame.c``
     - Parser fields and receive error flags of a frame's bytes, and its FCS
   * - ``dv/model/ets_model_time.c``
     - Master time across rate changes and steps, and arrival times on it
   * - ``dv/model/ets_model_selftest.c``
     - Self-test of the model in C
   * - ``dv/tb/ets_tb_pkg.sv``
     - PCS model, AXI4-Lite driver, register map, host-memory model,
       scoreboard, ring reader and host class
   * - ``dv/tb/tb_top.sv``, ``tb_top.f``
     - Top-level testbench and its tests, selected with ``+TEST=name``
   * - ``dv/tb/tb_env.sv``, ``tb_env.f``
     - The models of the environment against independent checkers, with no
       design
   * - ``dv/tb/ring_pcapng.py``
     - Ring dump to pcapng, and the byte check through tshark
   * - ``dv/tb/regmap.py``
     - Register names and offsets from ``sw/ets_regs.yaml``
   * - ``dv/tb/run_tests.sh``
     - Runs a list of tests and prints ``N passed, N failed``
   * - ``dv/tb/tb.mk``
     - Make targets below
   * - ``dv/tests/cases/gen_traffic.py``
     - Generator of every ``*.frames`` file in the same folder but
       ``parser.frames``
   * - ``dv/tests/cases/gen_parser.py``
     - Generator of ``parser.frames``
   * - ``dv/tb/tests/``
     - One file of tests and one test list per group

Make targets
------------

.. list-table::
   :header-rows: 1

   * - Target
     - What it runs
   * - ``model-test``
     - Reference model self-test (C)
   * - ``env-test``, ``venv-test``
     - ``tb_env`` in the simulator of record and in Verilator
   * - ``pcap-test``
     - pcapng writer and tshark check on a synthetic ring of 144 frames
   * - ``verif-test``
     - The four targets above, none of which needs the design
   * - ``smoke``
     - Short top-level test (CI runs it first), then pcapng and tshark on its
       ring
   * - ``test-top``, ``vtest-top``
     - Directed top-level tests in the simulator of record and in Verilator
   * - ``regress``
     - Random regression, five tests on seeds 1 to 8
   * - ``target2``
     - Target 2 with random and with fixed 1 us response delay, and with every
       frame violating. Runs outside CI because of its length
   * - ``traffic``, ``traffic-parser``
     - Regenerates the traffic files
   * - ``regress-random``, ``vregress-random``
     - The random test on 16 seeds beyond those of CI, in each simulator
   * - ``run-top``, ``vrun-top``
     - The tests named in ``TOP_TESTS`` (``name`` or ``name:seed``)

Every top-level run uses the simulator's random two-state start for
``ets_top``, fixed seeds, assertions on and a core-cycle watchdog
(``+MAX_CYCLES``). A run passes only when it exits 0 and its last result line
reads ``N passed, 0 failed``.

Environment
-----------

PCS model
~~~~~~~~~

One model per port drives 64-bit XGMII words with per-lane control bits on
its own receive clock. A 1 Gb/s port sends one valid word in ten. /S/ can be
placed in any lane, followed by six preamble bytes and the SFD, and the frame
ends with /T/ and idles. Deficit idle is modelled by the per-frame idle count
of the traffic file (5 bytes or more). Errors that can be injected are a bad
FCS, an /E/ inside the frame, a runt, a jabber past the port's limit and a
missing /T/. For every SFD the model records the rising edge that samples the
word and the SFD lane, and the reference model turns them into the arrival
time ``edge - master zero + lane x byte_time - phy_latency`` on master time.
Master zero is taken as the second core edge after ``core_rst_n`` rises,
because the reset synchronizer releases there. ``+MASTER_ZERO_CYCLES``
overrides the count. Each receive clock runs at its own
offset, from -97 to +99 ppm, with its own start phase. A model can keep
driving through a reset of its port, so that the first word after the reset
carries traffic, and every frame with a word inside the reset is marked cut.

AXI models
~~~~~~~~~~

The host driver issues AXI4-Lite writes with the address first, the data
first or both together, in rotation, and reads. A transfer can start on the
clock edge that releases the reset. The memory model accepts INCR bursts of
64-byte beats with random AW and W backpressure, delays each write response by
a fixed time or a random time up to a limit (1 us in the target tests), can
answer a chosen burst with SLVERR or DECERR, and keeps its contents across a
core reset. It flags a burst that is not INCR, not 64 bytes per beat, not
beat aligned or crossing 1 KB, a wrong ``wlast``, an ID other than 0 and any
valid held high during core reset. A bound assertion in the testbench checks
that no AXI ready or valid output of the block is high during core reset.

Scoreboard
~~~~~~~~~~

Each capture record is matched with its port's next frame, after skipping
the number of frames its ``drops`` field counts. The scoreboard checks the
sequence number (from 0 after the ring is enabled), that keys are
nondecreasing across all ports with the epoch compared first, length,
captured bytes and their contents, the truncated flag, VLAN tags, VID, PCP
(the default for untagged frames), PTP flag, class from the PCP map and the
error flags, each against the model's reading of the bytes sent, the
discontinuity flag after a cut frame, the timestamp against the
arrival time when timing is checked, and the unscheduled flag, every
violation kind (frame error included) and the violation flag against the
model. A violation record must
name a capture record already seen, repeat its header and carry the model's
Q, R, entry, window kind and window. At the end of a test every frame not cut
by a reset must be in the ring or counted in a drop field.

Reference model
~~~~~~~~~~~~~~~

The model keeps time in units of 2^-16 ns in unsigned 128-bit integers. The
phase is computed by plain division, which the testbench uses, and by the
reciprocal path of the specification, which the self-test checks against it
together with the design review's error bound. Gate lists are clipped at the
cycle time, and the open window is merged over neighbouring entries and
wrapped into the next cycle. Verdicts follow the interface specification:
gate closed at the first bit, guard when the span end plus the class's guard
band passes the window close, the stream window checked on the first-bit
phase, and the schedule-change rule for a frame across the switch time.

Tests
-----

.. list-table::
   :header-rows: 1
   :widths: 16 44 40

   * - Test
     - What it checks
     - Cover points
   * - ``smoke``
     - Core reset, ID read in the first cycle after it, scratch write and
       read, then nine frames on port 0 end to end, and the ring through
       pcapng and tshark
     - AW first, W first, together; every traffic kind once
   * - ``one_port``
     - 36 frames on port 0 from 64 to 1,518 bytes with a 256-byte snap,
       every record against the model
     - lengths 64, 65, 127 to 129, 256, 512, 1,518; truncated and not
   * - ``all_ports``
     - 18 frames on each of the eight ports, ports 4 and 5 at 1 Gb/s;
       ordering across ports
     - every port; both rates; records from two ports with close keys
   * - ``errors``
     - Bad FCS, /E/, runt and jabber frames on ports 0 to 3 and their error
       flags and lengths
     - each error flag; jabber length at the limit
   * - ``reset_core``
     - Core reset in mid-traffic, ID read in the first cycle after it, the
       block brought up again and all frames after that captured; memory model
       checks no valid during reset
     - core reset with bursts outstanding
   * - ``reset_rx``
     - Reset of port 3's receive domain in mid-traffic with the tap driven
       through it, the port relocks, the next record carries the
       discontinuity flag, other ports lose nothing
     - frame cut by a reset; word in the first cycle after the reset
   * - ``target1``
     - Target 1: after lock and 50 us, SFD in each of the eight lanes on
       every port at its own ppm offset, every timestamp within 1.6 ns of the
       arrival time; worst error printed per port
     - SFD lane 0 to 7 on each port; offsets -97 to +99 ppm
   * - ``target2``
     - Target 2: eight ports of back-to-back 64-byte frames for 200 us, snap
       128, responses delayed up to 1 us, then fixed at 1 us, then with every
       frame violating; zero drops in the capture ring
     - 16 bursts outstanding; response delay 1 us
   * - ``alarm_10g``, ``alarm_1g``
     - Target 4: with every gate of class 0 closed, the alarm rises within 64
       core cycles of the last byte, for the last byte in each lane
     - last byte in lane 0 to 7 at each rate
   * - ``guard_one_byte``
     - Guard band of 100 ns against a 2 us window, verdict of every frame
       from the model
     - guard exactly on the close; one byte time past it (when the traffic
       lands there)
   * - ``boundary_sweep``
     - Q, R and entry of every frame on a grid of 125 ns entries, and lists
       that sum to more and to less than the cycle time
     - entry 0 to 7; clipped list; stretched last entry
   * - ``step_backward``
     - A 20 ns backward step under traffic, order by epoch then time, one step
       record, and an rx reset after the step with the port relocking
     - step record; two epochs live
   * - ``change_mid_frame``
     - A schedule change 700 ns into a cycle with frames across it; verdicts
       from the model with both banks
     - frame across the switch time
   * - ``cycle_333333``
     - A 333,333 ns cycle with master time stepped to 2^64 ns less 400 us,
       so that elapsed time is near the top of its 72 bits
     - elapsed time above 2^71
   * - ``ring_full``
     - A 4 KB capture ring with the tail held, then drained; lost frames
       counted in the next record of each port
     - drop field above 0; pad record
   * - ``schedule_status``
     - Commits with a zero denominator, a cycle that is not whole ns, cycles
       of 0 ns and 2 s, list lengths 0 and 257, a change time in the past and
       a commit while a change is pending, each refused with its code, and
       valid cycles of 1 ns, 2 ns, 1,024 ns, 2^20 ns, 1 ms and 2^30 - 1 ns,
       each against the model's status
     - each refusal code; power-of-two cycle times
   * - ``write_error``
     - SLVERR on the first capture-ring burst stops the ring with status
       SLVERR and raises the interrupt
     - SLVERR

   * - ``step_after_change``
     - Two completed schedule changes, an admin list write left without a
       commit, then a 60 us backward step that puts frames before the second
       switch time; every verdict must come from the second list
     - frames stamped before the switch time after the switch
   * - ``jumbo_1g``
     - 1,518-byte frames at 1 Gb/s on port 0 while ports 1 to 7 carry
       64-byte frames at line rate for about 60 us, responses delayed up to
       1 us; zero drops
     - merge held by a long frame on a slow port
   * - ``pps_in``
     - Twelve 1PPS-in edges at phases that sweep the core period, six before
       and six after a forward step. Each stamp is read through the
       ``TB_PPS`` words and must lie within half a core period (0.94 ns) of
       the model's master time of the edge, in the right epoch, with the
       ``PPS_IN`` interrupt raised and cleared
     - stamps in two epochs; edge early and late in the core period
   * - ``pps_out``
     - Steps to 30 us before a whole second, with pulse widths of 2,000 ns
       and 150 ns. One pulse must come for the step into a new second and one
       on the boundary, rising one to two core cycles after the model's whole
       second and as long as the width rounded up to core cycles (one cycle
       either side allowed)
     - pulse from a step; pulse on the second
   * - ``rate_adjust``
     - The master increment is raised by 10 ppm in mid-traffic on eight ports
       (ports 4 and 5 at 1 Gb/s). Once every loop is locked again and 50 us
       have passed, every SFD timestamp must lie within 1.6 ns of the model's
       arrival time at the new rate
     - rate change under traffic; target 1 at another master rate
   * - ``step_forward``
     - A forward step of 1.234567890 s and a fraction under traffic on eight
       ports. The step record must carry the offset, the new epoch and a
       master time inside the model's bounds, and timestamps 50 us after the
       loops lock again must lie within 1.6 ns of the model's stepped arrival
     - forward step under traffic; seconds carry in the offset
   * - ``step_busy``
     - Two step commands back to back take exactly one step. A step issued
       right after an accepted one, before any port can show the new epoch,
       is refused with BUSY. A step 10 us later goes through. Three step
       records with the right offsets, and every frame against the model
     - refusal while a step is in flight; refusal before the ports reach the
       epoch
   * - ``step_record_wait``
     - Write addresses are held until the capture FIFO is full and the merge
       stops, then a step is accepted. A second step 10,000 cycles later,
       with the first step record still in the merge, must be refused with
       BUSY. Once the writes run again a step goes through, and each
       accepted step has a step record of its own
     - step refused while its predecessor's record waits
   * - ``step_record_discard``
     - The capture ring is disabled, three frames are sent on port 0 and a
       step is taken. After the ring is enabled again, port 0's next capture
       record must count four lost records (the frames and the step record),
       port 1's none, and no step record may reach the ring
     - step record discarded and counted
   * - ``step_wrap``
     - Seventeen forward steps of 1 us under traffic on eight ports, each
       retried after 1,000 cycles while it is refused as busy, so the epoch
       wraps past 15. Every step must be accepted and every frame must be
       in the ring
     - epoch wrap under traffic
   * - ``sched_17_steps``
     - Schedules on all eight ports, a change on port 2 committed 150 us
       ahead and one on port 5 committed 30 us ahead, then seventeen steps of
       1 us under traffic. The master must end in epoch 1, both ports must
       switch, and every verdict must match the model
     - steps carrying a pending switch time; a switch time passed between
       steps
   * - ``sched_codes``
     - On ports 1 to 7, every status of the schedule controller through
       ``SCHED_STATUS``: ZERO_DENOM, NOT_WHOLE_NS and CYCLE_RANGE against the
       model, LENGTH_RANGE, CHANGE_PAST, PENDING for a pulse while busy and
       for a commit while a change is pending, and OK. Failing checks are
       combined to check the order of the checks. On port 3, two steps after
       the change time and before the commit finishes give BUSY and leave
       the oper cycle. The oper cycle, the switched and oper-valid bits and
       the schedule events are read back
     - every commit status code; check order
   * - ``sched_change_traffic``
     - Schedules and guard bands on all eight ports, then a change on port 2
       committed in mid-traffic with its change time 1,234 ns into a cycle.
       Every verdict on every port against the model
     - change on one port beside seven ports of traffic
   * - ``port_toggle``
     - Port 2 is disabled between frames and port 5 (1 Gb/s) in the middle
       of a long frame, while the other ports carry traffic. Both must go
       down and raise their down events. Frames sent to disabled port 2 must
       leave no record. Both ports are enabled again and carry traffic, and
       every frame before the disable must have a record or be counted in a
       drops field
     - disable between frames and inside a frame; traffic to a disabled port
   * - ``rx_clock_stop``
     - Port 6's receive clock stops between frames with a down timeout of
       20,000 cycles. The port must go down with its down event and
       interrupt and stay down, come back by itself with its enable
       untouched once the clock runs again, and carry traffic, while the
       other seven ports keep their records
     - clock stop; return after a timeout
   * - ``parser_fields``
     - Zero, one, two and three VLAN tags with TPIDs 0x8100, 0x88A8 and
       0x9100, IPv4 and IPv6 with UDP and TCP, PTP event and general
       messages on layer 2 and over UDP, a TCP frame to port 319, an IPv4
       fragment, IPv4 options and headers cut by a 64-byte frame, on a
       10 Gb/s and a 1 Gb/s port with their own default PCP and class map.
       The model's reading of the bytes must first agree with the generator,
       then every header with the model
     - every tag count; every TPID; PTP event and general; ports not taken
   * - ``random``
     - Eight ports at random rates, frames of 64 to 9,000 bytes with random
       headers, 10 % of them with a bad FCS, /E/, runt, missing /T/ or (at
       10 Gb/s) jabber, random lists, cycle times and guard bands on most
       ports, a random snap length, write responses delayed up to 1 us and
       random AW and W ready. Every record against the model, timestamps
       within 1.6 ns. CI runs seeds 11 and 12 and ``make regress-random``
       runs 16 more
     - every error kind; jumbo frames at both rates; lists clipped and
       stretched against the cycle

Cover points are listed above as the cases each test is built to reach. They
are not yet collected as covergroups, so no run reports them.

Design-review cases
-------------------

.. list-table::
   :header-rows: 1
   :widths: 12 44 44

   * - Case
     - Test
     - Note
   * - DR-1
     - none yet
     - needs the stream table
   * - DR-2
     - none yet
     - needs statistics
   * - DR-3
     - ``all_ports``, ``target2``
     - order checked on every record; the pick rate is not measured
   * - DR-4
     - none yet
     - needs the cross-tap matcher
   * - DR-5
     - ``alarm_10g``, ``alarm_1g``
     -
   * - DR-6
     - ``ring_full``
     - trigger discards are not tested yet
   * - DR-7
     - ``reset_rx``
     -
   * - DR-8
     - ``reset_core``
     -
   * - DR-9
     - ``step_backward``
     -
   * - DR-10
     - ``schedule_status``, ``change_mid_frame``
     - a boundary inside the commit's processing time is not forced
   * - DR-11
     - ``step_after_change``
     -
   * - DR-12
     - ``boundary_sweep``
     - also in the model self-test
   * - DR-13
     - none yet
     - needs the stream table
   * - DR-14
     - ``target2`` with every frame violating
     -
   * - DR-15
     - ``jumbo_1g``
     - 60 us of traffic, not the full 200 us
   * - DR-16
     - ``schedule_status``, model self-test
     - cycle times 1, 2, 1,024, 2^20 and 2^30 - 1 ns; only the commit
       status is checked at the top level
   * - SR-1
     - ``step_backward``
     - rx reset after a step
   * - SR-2
     - ``ring_full``
     - pad record next to the tail is not forced
   * - SR-3
     - none yet
     - triggered mode
   * - SR-4
     - ``change_mid_frame``
     - a frame ending just before the switch is reached only by chance
   * - SR-5
     - none yet
     - needs the cross-tap matcher
   * - SR-6
     - ``write_error``
     - alarms while the ring is stopped are not checked yet

Status
------

The targets that need no design (``make verif-test``) pass: 64 model checks,
10 environment checks in each simulator and 145 pcapng checks. The top-level
tests were run on RTL that was still landing, with the commands of ``make
test-top`` and ``make vtest-top``, seed 1, and a file list composed from the
unit lists. In both simulators ``smoke``, ``one_port``, ``all_ports``,
``errors``, ``reset_core``, ``reset_rx``, ``alarm_10g``, ``guard_one_byte``,
``boundary_sweep``, ``change_mid_frame``, ``cycle_333333``,
``step_after_change``, ``schedule_status``, ``write_error``, ``jumbo_1g`` and
``target1`` pass. Target 1 measured a worst timestamp error of 186 ps over
the eight ports, and ``alarm_10g`` a worst alarm latency of 44 to 51 core
cycles, depending on the RTL snapshot.
The capture rings of ``smoke`` (9 frames) and ``all_ports`` (144 frames)
were written as pcapng, and tshark read back the same bytes as the traffic.
These tests fail and stay in as known issues:

.. list-table::
   :header-rows: 1

   * - Test
     - Failure
   * - ``alarm_1g``
     - With the last byte in lane 7 the alarm rises 65 to 66 core cycles
       after the last byte (target 4 allows 64), or not at all in a later
       run; the other lanes take 38 to 40 cycles
   * - ``step_backward``
     - No step record, and every record after an accepted step keeps epoch 0
   * - ``ring_full``
     - Sequence numbers jump over the records discarded at the full ring.
       The specification does not say whether discarded records use a
       number

``target2``, ``regress`` and the cover points have not been run.

The tests of the time, schedule, port, parser and random groups were run in
the simulator of record with ``make run-top`` on seed 1 (random on seeds 11,
12 and 13, and 21 to 29 of ``make regress-random``), against the design in
this tree. ``pps_in``, ``pps_out``,
``rate_adjust``, ``step_forward``, ``step_busy``, ``sched_codes``,
``sched_change_traffic``, ``port_toggle``, ``rx_clock_stop``,
``parser_fields`` and ``random`` on seeds 11, 12 and 21 to 28 pass, and so do all
earlier tests but ``alarm_1g`` with the stricter scoreboard. In Verilator,
with ``make vrun-top`` on the same seeds, ``smoke``, ``parser_fields``,
``pps_in``, ``pps_out``, ``step_busy``, ``sched_codes``, ``port_toggle``,
``rx_clock_stop``, ``sched_change_traffic``, ``step_forward``,
``rate_adjust``, ``errors``, ``change_mid_frame``, ``guard_one_byte``,
``boundary_sweep`` and ``random`` on seed 12 pass, and
``step_record_wait``, ``step_record_discard`` and ``step_wrap`` fail as in
the simulator of record. The other top-level tests were not run in
Verilator on this tree. The 1PPS-in
stamps came out between -545 and +921 ps from the model. These fail and are
listed as known issues:

.. list-table::
   :header-rows: 1

   * - Test
     - Failure
   * - ``step_record_wait``, ``step_record_discard``
     - The design takes a second step while the first step record waits in
       the merge, and does not count a step record discarded at a disabled
       ring. Both tests pass against the time base and merge that follow
       the step-record rule
   * - ``step_wrap``, ``sched_17_steps``
     - After the ninth step under traffic every step is refused as busy and
       no more records are written
   * - ``random`` seeds 13 and 29, and seed 11 in Verilator
     - The merge's FIFO bound assertion fires after a schedule change under
       traffic. With seed 13 the capture ring then holds corrupted records,
       with seed 29 no more records are written until the watchdog ends the
       run, and Verilator stops at the assertion. Verilator draws other
       random values than the simulator of record for the same seed

Limits of the top-level tests
-----------------------------

A timestamp lands exactly on a cycle or entry boundary only by chance at the
top level, because the receive clocks and the loop set the fraction. The
exact-boundary cases are covered by the model self-test and by the phase and
gate unit tests. The stream, statistics, cross-tap and trigger checks of the
model are not written yet. The cover points are not collected as covergroups.

The parser's stream key (addresses, protocol, ports and key mode) does not
appear in any record until the stream table is built, so ``parser_fields``
checks only tags, VID, PCP, class and the PTP flag. The model compares
guard ends in exact units, while the checker rounds the remainder and the
duration down to 1/256 ns, so a guard end within 2/256 ns of a close can
disagree. The 1PPS checks rely on the testbench's estimate of master zero,
and ``pps_out`` allows one core cycle either way on the pulse width. In
``step_busy`` the two back-to-back step commands are checked by their
effect (one epoch, one offset), not by the status the refused one reported.
The random test keeps one snap length per seed and has no resets, steps or
trigger.
