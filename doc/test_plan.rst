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
   * - ``dv/model/ets_model_selftest.c``
     - Self-test of the model in C
   * - ``dv/model/ets_model_trigger.c``, ``ets_model_trigger.h``
     - Capture FIFO read side: trigger hold, fire and post window, loss
       accounting per port, ring free bytes and ring fill, loss ledgers of
       a ring; self-test in ``ets_model_trigger_selftest.c``
   * - ``dv/model/ets_model_stats.c``, ``ets_model_stats.h``
     - Statistics tables, stream verdict and histogram bin, snapshot bank
       and reads; self-test in ``ets_model_stats_selftest.c``
   * - ``dv/tb/tests/tests_*.svh``, ``*.mk``
     - Top-level tests by group, and each group's test list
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
     - Generator of every ``*.frames`` file in the same folder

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
   * - ``traffic``
     - Regenerates the traffic files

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
(the default for untagged frames), PTP flag, class from the PCP map, error
flags, the discontinuity flag after a cut frame, the timestamp against the
arrival time when timing is checked, and the unscheduled flag and violation
kinds against the model when a schedule is loaded. A violation record must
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
   * - ``trigger_pre_post``
     - Triggered mode with N = 3 and M = 2 on the frame-error kind, single
       port, one frame at a time: the three records before the error frame,
       it and two after pass, the first of them carries the 3 discards, the
       trigger stops and discards the rest, arms again by command and fires
       again. Every record's outcome and drop field against the read-side
       model, ``TRIG_STATUS.ARMED`` and the trigger interrupt with its clear
     - fire on a kind; stop; arm command; discards while stopped
   * - ``trigger_kinds``
     - Kinds 0xBE selected while every record is gate closed or frame error:
       nothing fires and nothing is written; a forced trigger releases the
       last N; then the gate-closed kind selected fires on the first such
       record
     - unselected kinds; forced trigger; violation records of discarded
       capture records
   * - ``trigger_post_window``
     - Re-arm set, N = 2, M = 3: an error frame inside the post window
       neither fires again nor extends the window, and the trigger fires
       again after it
     - second trigger in the post window; re-arm
   * - ``trigger_port_drops``
     - Records of three ports discarded while armed, each counted in its
       own port's next record
     - per-port pending counts
   * - ``trigger_hold_full``
     - N = 1000, more than the capture FIFO holds: 270 records of 9 units,
       the oldest discarded whenever fewer than 54 units are free, then a
       forced trigger releases the 107 held records
     - free-space discard while armed
   * - ``trigger_hold_step``
     - As ``trigger_hold_full`` with a 1 us step after 150 records: the
       step record, queued behind held records, reaches the ring while the
       trigger stays armed (second review's case 3)
     - step record at the read side while held
   * - ``trigger_step_held``
     - As ``trigger_hold_step`` with N = 4
     - step record behind a short held window
   * - ``trigger_sfd_drops``
     - A jabber frame at 1 Gb/s on port 1 holds the merge for about 77 us
       while port 0 sends 600 short frames, so port 0 drops frames at the
       SFD while the trigger (N = 2) discards its records. After a forced
       trigger every frame is in the ring or in a drop field, and more frames
       are counted lost than records were discarded (design review DR-6)
     - drop field of a discarded record carried on
   * - ``ring_tail_chunks``
     - A 4 KB capture ring on four ports of traffic, the host freeing a
       random number of records at random times: every frame in the ring or
       counted, sequence gaps equal to the frames counted lost, at least two
       wraps and a pad record skipped
     - wrap; pad; ring full under traffic
   * - ``ring_full_counted``
     - 24 records of 128 bytes into a 2 KB ring with the tail held: head
       where the model's fit rule leaves it (15 records), and the drop field
       of every later record from the model's ledger
     - head never equal to tail when full
   * - ``ring_violation_full``
     - 40 violating frames into a 2 KB violation ring with its tail held
       while the capture ring runs: 31 violation records, the capture ring
       loses nothing, and the next violation record counts the 9 refused
     - violation ring full alone
   * - ``ring_error_restart``
     - SLVERR on the first capture burst, then DECERR on a violation burst:
       stop, status, the error interrupt and its clear, restart, and every
       lost record counted after the restart in its own ring
     - restart of each ring after an error
   * - ``ring_coalesce_count``
     - Counts of 5 (capture) and 3 (violation) over 16 records, each event
       against the heads read, the capture event masked for a while and then
       seen through ``IRQ_STATUS``, and every clear
     - count threshold; mask; clear
   * - ``ring_coalesce_timer``
     - Timers of 3,000 and 1,500 cycles: the interrupt no earlier than the
       timer after the last byte and no later than the timer plus 64 cycles
       after the last write response, no second event without records, and
       an event at every commit with count and timer both zero
     - time-out; both settings zero
   * - ``stats_mixed``
     - Four ports of mixed traffic with CRC errors and gate-closed frames,
       eight records under a held trigger, and a 4 KB capture ring filled
       with its tail held; then a snapshot, every port and class counter,
       the FRAMES counter of every stream and the other counters and bins of
       17 streams against the statistics model, and on every port the drop
       identities of the specification
     - every drop cause that the traffic reaches
   * - ``stats_snapshot_rules``
     - A snapshot refused as busy during its sweep, frames after the flip
       kept out of the bank, an idle port read correctly two snapshots later
       (DR-2), and selections past a table reading zero
     - busy refusal; snapshot count
   * - ``stats_streams``
     - Two L2 streams on port 0 under a 10 us schedule, one with a 3 us
       window and 256 ns bins at id 5, one with an empty window and 1 us
       bins at id 4,000, and frames of no stream, sent with random gaps.
       The stream hit, id and stream kinds of every record, then every
       counter and bin of both streams and all the counters of the other
       tests, against the model. The remainder of each frame comes from the
       model for the timestamp in its record, as for the verdict checks
     - bins clamped at 0 and 31; window never met; stream id near the top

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
     - ``stats_snapshot_rules``
     - fails until the statistics unit is built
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
     - ``ring_full``, ``ring_full_counted``, ``trigger_port_drops``,
       ``trigger_sfd_drops``
     - SFD drops are forced together with trigger discards, not with
       ring-full discards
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
     - ``trigger_hold_step``, ``trigger_hold_full``, ``trigger_step_held``
     - the first two fail, see the known issues
   * - SR-4
     - ``change_mid_frame``
     - a frame ending just before the switch is reached only by chance
   * - SR-5
     - none yet
     - needs the cross-tap matcher
   * - SR-6
     - ``write_error``, ``ring_error_restart``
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

The trigger, ring and statistics tests were run with ``make test-top``, seed
1, on the RTL of this tree. ``trigger_pre_post``, ``trigger_kinds``,
``trigger_post_window``, ``trigger_port_drops``, ``trigger_step_held``,
``trigger_sfd_drops``,
``ring_tail_chunks``, ``ring_full_counted``, ``ring_violation_full``,
``ring_error_restart``, ``ring_coalesce_count`` and ``ring_coalesce_timer``
pass, and ``ring_tail_chunks`` also passes with seeds 2, 3 and 5. In Verilator
(the ``make vtest-top`` build, seed 1) the same tests pass. These fail in
both simulators and stay in as known issues:

.. list-table::
   :header-rows: 1

   * - Test
     - Failure
   * - ``trigger_hold_full``, ``trigger_hold_step``
     - With a pre-trigger count above what the capture FIFO holds, a bound
       assertion of the merge on the FIFO fails from about the 230th record
       of 9 units on, and from then on no record reaches the capture ring,
       not even after a forced trigger and a return to continuous mode. With
       N = 4 the step record passes (``trigger_step_held``)
   * - ``stats_mixed``, ``stats_snapshot_rules``, ``stats_streams``
     - The statistics unit (and for ``stats_streams`` the stream table) is
       not built, so the tests stop at the missing registers

``stats_mixed`` and ``stats_snapshot_rules`` were also run, seeds 1 and 2, on a
copy of the design with the statistics unit in place, and both passed
(36 and 13 checks). ``stats_streams`` has not been run, because no tree has
both the stream table and the statistics unit yet.

Limits of the top-level tests
-----------------------------

A timestamp lands exactly on a cycle or entry boundary only by chance at the
top level, because the receive clocks and the loop set the fraction. The
exact-boundary cases are covered by the model self-test and by the phase and
gate unit tests. The cross-tap checks of the model are not written yet. The
statistics model has no stream table of its own: ``stats_mixed`` sends no
frame that hits a stream and expects every stream counter and bin to be zero,
and ``stats_streams`` takes each frame's stream from the test's own traffic. Reading all 32 bins of all 4,096 streams would take about 5 million
core cycles, so only the bins of 17 streams are read. The cover points are not collected as covergroups.
