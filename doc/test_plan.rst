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
   * - ``dv/model/ets_model_trigger.c``, ``ets_model_trigger.h``
     - Capture FIFO read side: trigger hold, fire and post window, loss
       accounting per port, ring free bytes and ring fill, loss ledgers of
       a ring, and a read-side hold for a read side that trails; self-test
       in ``ets_model_trigger_selftest.c``
   * - ``dv/model/ets_model_stats.c``, ``ets_model_stats.h``
     - Statistics tables, stream verdict and histogram bin, snapshot bank
       and reads; self-test in ``ets_model_stats_selftest.c``
   * - ``dv/model/ets_model_stream.c``, ``ets_model_stream.h``
     - Stream model: the parser's stream key and cross-tap signature from the
       frame bytes, the stream table kept by key, and the stream window
       verdict
   * - ``dv/model/ets_model_xtap.c``, ``ets_model_xtap.h``
     - Cross-tap model: pairs, pending source frames, matching, latency
       verdicts and timeouts
   * - ``dv/model/ets_model_stream_selftest.c``
     - Self-test of the stream and cross-tap models in C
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
   * - ``dv/tb/tests/tests_*.svh``, ``*.mk``
     - Top-level tests by group, and each group's test list
   * - ``dv/tests/cases/gen_traffic.py``
     - Generator of the ``*.frames`` files in the same folder, except
       ``parser.frames`` and the stream and cross-tap cases
   * - ``dv/tests/cases/gen_parser.py``
     - Generator of ``parser.frames``
   * - ``dv/tests/cases/gen_match.py``
     - Generator of ``stream_*.frames`` and ``xtap_*.frames``. A cross-tap
       case is a source file and a sink file of the same length, whose copies
       keep the signature and untagged length but may have VLAN tags added or
       removed

Make targets
------------

.. list-table::
   :header-rows: 1

   * - Target
     - What it runs
   * - ``model-test``
     - Reference model self-tests (C), the stream and cross-tap models
       included (``model-test-stream``)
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
     - Every top-level test in the simulator of record and in Verilator: each
       test of ``DIRECTED_TESTS`` on seed 1 and ``random`` on seeds 11 and
       12. Each run is a make target of its own (``top.NAME.SEED``,
       ``vtop.NAME.SEED``), so ``make -j`` runs them side by side
   * - ``vtest-top-ci``
     - Every run of ``vtest-top`` but the fourteen of ``vtest-top-extra``. CI
       runs it and ``test-top``, so a test added to a group's list joins CI
       in both simulators
   * - ``vtest-top-extra``
     - The fourteen long Verilator runs that CI leaves out: ten that add no
       coverage (see CI wall time), three boundary review runs and
       ``late_key_removals``, whose share of the coverage was not measured
   * - ``test-top-reduced``, ``vtest-top-reduced``
     - The tests run in the reduced build (``defect_reduced_ids``,
       ``defect_reduced_events``, ``defect_clock_restart``,
       ``late_key_sweep_1g``, ``late_key_streams`` and
       ``late_key_removals``) in the
       simulator of record and in
       Verilator. Each run is a make of its own with ``ETS_SIZE=reduced``
       into ``BUILD/reduced`` (``top-reduced.NAME.SEED``,
       ``vtop-reduced.NAME.SEED``). ``test-top`` and ``vtest-top-ci`` run
       them too
   * - ``regress``
     - Random regression, five tests on seeds 1 to 8
   * - ``target2``
     - Target 2 with random and with fixed 1 us response delay, and with every
       frame violating. Each of the three is a target of its own
       (``target2-random``, ``target2-fixed``, ``target2-violate``), so that
       CI runs them side by side
   * - ``coverage``
     - Runs ``vtest-top-ci`` and ``vunit-tests``, then ``coverage-report``
   * - ``coverage-report``
     - Merges the coverage data already in the build folder and judges it
       (see Coverage)
   * - ``regress-random``, ``vregress-random``
     - The random test on 21 seeds beyond those of CI (13 and 21 to 40), in
       each simulator. Every seed is a target of its own
       (``top.random.SEED``, ``vtop.random.SEED``), so ``make -jN`` runs N
       seeds side by side
   * - ``load-long``
     - The four tests under load with 16 copies of the burst per port (2,048
       frames) and every stream counter read, outside CI
   * - ``late-key-load-long``
     - ``late_key_load`` over the 200 us of target 2 (187 rounds), outside CI
   * - ``run-top``, ``vrun-top``
     - The tests named in ``TOP_TESTS`` (``name`` or ``name:seed``)
   * - ``traffic``
     - Regenerates the traffic files of both generators
   * - ``formal``
     - Every formal proof, each also a target of its own
       (``formal.FILE.TASK``), described under Formal proofs
   * - ``formal-long``
     - The proofs and cover runs that take longer than CI allows, also
       described under Formal proofs, outside CI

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
FCS, an /E/ inside the frame, a runt, a jabber past the port's limit, a
missing /T/, a start cancelled by an idle in the preamble and a missing SFD
(a data byte other than 0xD5 in the SFD position, which the reference model
turns into the no-SFD flag). For every SFD the model records the rising edge that samples the
word and the SFD lane, and the reference model turns them into the arrival
time ``edge - master zero + lane x byte_time - phy_latency`` on master time.
Master zero is taken as edge 4 of the core reset's release, as the reset
latency table of the interface specification gives. ``+MASTER_ZERO_CYCLES``
overrides the count. The model also records the rising edge that samples
the word holding a frame's last byte. The alarm tests measure target 4 from
that edge to the rise of ``alarm[p]`` in ps and fail above 64 periods of
the testbench's core clock (1,876.1726 ps), which is 120,076 ps once rounded
up to the whole ps on which every edge lies. They print each latency in core
cycles with one decimal. Each receive clock runs at its own
offset, from -100 to +100 ppm, with its own start phase. A model can keep
driving through a reset of its port, so that the first word after the reset
carries traffic. Edge R of a receive reset is edge 4 of its assertion, and
words sampled in edges 1 to 3 count as before the reset. Every frame with a
word sampled from edge R until the receive side runs again (edge 5 of the
release) is marked cut, with edge R. ``+RX_RESET_TAKE_EDGE`` and
``+RX_RESET_RUN_EDGE`` override the two edges, so that 1 and 1 (with
``+MASTER_ZERO_CYCLES=2``) give the release 1.0 timing. For every frame the
model also notes how many receive resets of its port had reached edge R
before its SFD word.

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
discontinuity flag, the timestamp against the arrival time when timing is
checked, and the unscheduled flag, every
violation kind (frame error included) and the violation flag against the
model. A violation record must
name a capture record already seen and repeat its header.

The discontinuity flag is checked on every capture record of every test. It
must be set on a port's first record after the core reset, on the first
record whose frame came after a receive reset of the port, and on the first
record after a forced flush of the port's crossing, and clear on every
other record. The tests that force a flush tell the scoreboard the rx edge
from which the port was up again. Because a discarded record passes its flag
to the next record of its port, the rule is taken between the records that
reached the ring, and a violation record's flag is compared with its
capture record's only where neither record carries a loss. The report line
``discontinuity flag checked`` gives the number of records checked and how
many carried the flag. Its words 4 to 7
are taken apart at the bit positions of the interface specification, not
through the package type, and every field is compared with the model: Q, R,
window kind, open and close for every kind (the closed run for kind 1, 0 and
the cycle time for a whole cycle, zeros for kind 3), entry, guard band, and
the last window, last entry and last close.

A frame cut on the tap by a receive reset is sorted by the rule at the tap
in the interface specification. When its SFD word was sampled before edge R
the frame was received, and it must be counted in a drops field like any
other lost frame. When its SFD word came at edge R or later, or never, it
was not received and leaves the scoreboard. No test can pass a received
frame that has neither a record nor a count. At the end of a test every
frame received must have a record or be counted in a drops field, and a
drops field that counts more frames than the port received is a mismatch.

The tests that reset a port, stop its receive clock or take it down close
with a check of the frame identity on every port that carried traffic
(``identity_check`` in ``dv/tb/tests/tests_drain.svh``). After a statistics
snapshot, the frames received must equal the records plus the drops fields,
and also FRAMES + DROP_SFD + DROP_QUEUE + DROP_RESET. FRAMES must equal the
records plus DROP_TRIGGER, DROP_CAPTURE_FULL and DROP_STOPPED, and these
three must be 0 when no sequence number was skipped. DROP_RESET must equal
the frames that the drain model's rule cuts off at the first receive reset
after their SFD words. DROP_QUEUE is compared wherever the test knows it.
Around a receive reset the interface specification leaves open whether a
frame whose end descriptor was written before edge R gets its record or is
counted in DROP_QUEUE, so on a port reset in traffic only the sum of the two
is checked, and with it DROP_SFD.

The drops field of every violation record is compared too, at the end of
each test. The scoreboard walks the sequence numbers read since the rings
were enabled in merge order. A capture record with a violation whose
violation record never arrived was lost from the violation ring, and the
model's loss ledger gives the count that the port's next violation record
must carry. A frame's own drops field (SFD drops, trigger and capture ring
losses) never enters it. A sequence number that reached neither ring may
have been a violating frame of any port, so each one widens the accepted
range by one for every port until its next violation record. A port with
cross-tap timeout records is checked from below only, because a lost
timeout record leaves no trace in the capture ring. The report line
``violation drops fields compared`` gives how many were compared and how
many of them exactly.

Reference model
~~~~~~~~~~~~~~~

The model keeps time in units of 2^-16 ns in unsigned 128-bit integers. The
phase is computed by plain division, which the testbench uses, and by the
reciprocal path of the specification, which the self-test checks against it
together with the design review's error bound. Gate lists are clipped at the
cycle time, and the open window is merged over neighbouring entries and
wrapped into the next cycle. Verdicts follow the interface specification:
gate closed at the first bit, guard when R + D + G passes the window close
with R and D rounded down to 1/256 ns as the checker rounds them, the stream
window checked on the first-bit phase, and the schedule-change rule for a
frame across the switch time. Closed runs get their bounds like open ones,
and an entry with a zero interval does not split a run. The last bit is
taken at E + D in the first bit's bank, with its phase by plain division in
128 bits and its own lookup, also past a pending switch.

The stream model builds each frame's key from its bytes as the receive
parser does, and keeps the streams by key, independent of the table's hash.
An insert or delete carries the master times read just before the command
and just after it finished. A frame whose last byte came before the first
sees the table as it was, one whose SFD came after the second sees the
change, and any frame in between may see either. The scoreboard takes
whichever of the two its record shows, but a port that has shown the change
must not show the old entry again. The stream kinds follow the rule of the
stream table specification (section Stream verdict) on the first-bit
remainder of the bank the frame was checked in. Beside the entries by key,
the model places each stream in the two ways by the hash and placement rule
of the stream table specification, so it predicts TABLE_FULL and the moves,
and it builds destination addresses that put a key in chosen buckets.

The trigger model takes records in merge order and marks each as it is
written: released, marked for discard by a fire, or held in the armed period
it was written in. A fire releases the newest N held records of its period
and marks the older ones. Its read side applies these marks when it reaches a
record, so the model predicts every record's outcome and drop field exactly
however far the read side trails, with N records held again after a re-arm.
Two cases depend on the read side. Clearing triggered mode passes every
record not yet decided. A test that clears it while the read side trails
sets the model's read-side hold while it knows the ring writer to be
stalled ahead of the records in question, and the model then decides
nothing past its next record to pass (``trigger_trail_clear``). Without the
hold the model decides as if the read side kept up, so the other tests clear
triggered mode only after the burst has settled. The free-space rule (fewer
than 54 free units) is applied to the records that the model holds, which
equal the FIFO's contents only while the read side keeps up, so every test
keeps its held records far below that limit. The model has no window list.
The specification does not give the order between a FORCE or ARM that waited
for the window list and the records the merge picks when it resumes, so the
tests give such a command only where both orders have the same outcome. The
testbench cannot tell which frames of a burst are dropped at the SFD, so
``trigger_trail_sfd_drops`` gives the model the burst's record count from the
sequence numbers in the ring and checks the SFD drops through their sum. The
merge
order of a burst is rebuilt from the ring: each record seen sits at its
sequence number, the frames not seen fill the gaps in arrival order, and the
result must agree with the arrival times within two timestamp tolerances
(3.2 ns) and with each port's own order. The statistics model logs its
updates. A snapshot taken under load is rebuilt from a prefix of each port's
frames, the count read from the snapshot's FRAMES counter, which must lie
between the frames that ended 200 core cycles before the snapshot command
and those that had ended by its write response. Every other counter of the
port and of its classes must then be the prefix's.

The cross-tap model takes the capture records in ring order, which is
timestamp order, so a source frame always comes before its copy. A sink frame
looks up the oldest pending source frame of its pair with an equal signature
and untagged length, and matches it when ``t_src <= t_sink <= t_src +
timeout``. The sink frame's timestamp, with or without an error flag, then
becomes the pair's expiry time, and every pending entry whose ``t_src +
timeout`` is below it expires. An entry that the sink frame's own timestamp
makes due is therefore still seen by its lookup, and the frame is not matched
to a younger entry with the same key. The rest expire at the end of the
test. When the block classified the copy first, the verdict is on
the source frame's record. The scoreboard then accepts the latency kind on
the source record and checks it when the copy's match is made. Frames with an
error flag take no part. Every timeout record must name an expired source
frame of its pair, through the capture record of its sequence number, and
every expired source frame must have a timeout record by the end of the
test.

The model does not follow ticks, so it accepts a timeout record for an entry
that it still holds and fails it only when a later sink frame matches that
entry. A timeout record that comes too early but names an entry no sink frame
would match is not caught. The model also removes an entry as soon as a sink
frame makes it due, while the block removes one every 4 cycles and only once
its sequence number is attached, and ticks can make it due before the next
sink frame. When a later sink frame has the same key, whether the block still
holds the old entry at its lookup is not fixed by the model, so no test sends
a key twice to a pair whose entries fall due.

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
     - Bad FCS, /E/, runt and jabber frames on ports 0 to 3, and on port 4
       every second frame without its SFD (0x55, 0xD4, 0xFD as data or 0x00
       in the SFD position), and their error flags, lengths and frame error
       verdicts
     - each error flag; jabber length at the limit; a data byte of a control
       character's value in the SFD position
   * - ``reset_core``
     - Eight ports of back-to-back 64-byte frames with every write response
       2 us late, so that all 16 write slots fill. Five times over, the core
       reset asserts in a cycle with a burst in mid-data and 16 bursts
       waiting for responses, and one register is read in the first cycle
       after it: ID, STREAM_STATUS (BUSY while the table clears),
       XTAP_MAX[0], STATS_STATUS (BUSY while the sweep clears) and
       STATS_INFO in turn. From the edge on which the reset asserts until a
       ring is enabled again, no AXI transfer completes, the memory model
       sees no address, beat or response, ``bready`` stays low until the
       first new burst, and the capture ring's head reads 0. After each
       enable the first burst starts at the capture ring's base. The block is
       then brought up again, every frame of new traffic is captured, every
       burst is answered and the first record of each port carries the
       discontinuity flag. The frame identity is then checked on all eight
       ports, with DROP_QUEUE and DROP_RESET 0
     - core reset with 16 bursts outstanding and one in mid-data; access in
       the first cycle after a core reset, in each unit window
   * - ``reset_rx``
     - Back-to-back 64-byte frames on every port. Port 3's rx reset asserts
       320 bytes into a 1,518-byte frame with the tap driven through the
       reset, and the stream table, cross-tap and statistics windows are
       read right after it. The frames of port 3 are sorted by the drain
       model's rule at edge R, which must cut off the long frame alone. The
       port relocks, the next record carries the discontinuity flag and the
       cut frame in its drops field, no other drops field counts a frame,
       DROP_RESET equals the model's count of 1, and frames received equal
       FRAMES plus the drop counters. The flag is
       set on each port's first record after the core reset and on port 3's
       first record after the cut, and on no other record. Other ports lose
       nothing. The frame identity is checked on every port, with DROP_QUEUE
       0 on the seven ports not reset
     - frame cut by a reset; word in the first cycle after the reset
   * - ``target1``
     - Target 1: after lock and 50 us, SFD in each of the eight lanes on
       every port at its own ppm offset, every timestamp within 1.6 ns of the
       arrival time; worst error printed per port
     - SFD lane 0 to 7 on each port; offsets -100 ppm (port 0) to +100 ppm
       (port 7)
   * - ``target2``
     - Target 2: eight ports of back-to-back 64-byte frames for 200 us, snap
       128, responses delayed up to 1 us, then fixed at 1 us, then with every
       frame violating; zero drops in the capture ring
     - 16 bursts outstanding; response delay 1 us
   * - ``alarm_10g``, ``alarm_1g``
     - Target 4: with every gate of class 0 closed, the alarm rises within 64
       core cycles of the last byte, for the last byte in each lane
     - last byte in lane 0 to 7 at each rate
   * - ``alarm_lane7_one_SNAP``
     - Target 4 at 1 Gb/s on port 0 alone, for SNAP 64, 128, 192 and 256,
       with every class closed and ``ALARM_HOLD`` 0. Every frame has its
       last byte in lane 7, with /S/ in each of lanes 0 to 7. For /S/ lane s
       and r = (8 - s) mod 8 the lengths are 64 + r, the last length at or
       under the snap, the first over it and 1,024 + r, and at snap 256 also
       1,032 + r and 1,040 + r up to 1,044 bytes. Each frame is sent alone
       and its alarm measured. The records and verdicts come from the model,
       and the worst latency of each /S/ lane is printed
     - /T/ alone in the next valid word; snap 64 to 256; frames shorter and
       longer than the snap
   * - ``alarm_lane7_all_SNAP``
     - As ``alarm_lane7_one_SNAP``, but every round sends the same frame
       length and /S/ lane on all eight ports at 1 Gb/s, with the valid
       words aligned, so the eight last bytes fall in lane 7 of the same rx
       cycle
     - eight end descriptors meeting at the classifier
   * - ``alarm_lane7_busy_SNAP``
     - ``review_alarm_1g_busy`` over the lengths and /S/ lanes of
       ``alarm_lane7_one_SNAP``: four pairs (0 to 1, 2 to 3, 4 to 5, 6 to 7,
       maximum 50 ns), every class closed on the source ports, valid words
       aligned. Each case runs two rounds, in which the even ports send new
       sources and the odd ports the copies of the round before, so the
       second round has every port sending the same length and /S/ lane. A
       last round sends the remaining copies. Every copy must be late by the
       model
     - target 4 with every port requesting and the cross-tap verdict on the
       end path; /S/ lane 0 to 7; snap 64 to 256
   * - ``alarm_10g_snap256``
     - Target 4 at 10 Gb/s on port 0 alone with snap 256 and every class
       closed: every /S/ lane against every last-byte lane, each with 64 to
       71, 257 to 264 and 1,024 to 1,031 bytes (192 frames)
     - /S/ lane and last lane 0 to 7 at 10 Gb/s
   * - ``alarm_1g_snap256``
     - ``alarm_1g`` at snap 256 with /S/ in every lane, each port in turn.
       For each /S/ lane s, port p sends a frame of 257 to 264 bytes with its
       last byte in lane (s + p) mod 8, so the eight ports take every pair of
       lanes, and port p also sends one frame of 1,024 to 1,031 bytes with
       /S/ in lane p and its last byte in lane 7
     - /S/ lane and last lane 0 to 7 at 1 Gb/s; snap 256
   * - ``xtap_alarm_1g_snap256``
     - ``xtap_alarm_1g`` at snap 256 with the frames of
       ``alarm_1g_snap256`` on the source ports (pair i shifts the last lane
       by i and sends long frames with /S/ in lanes i and i + 4). Each
       source is followed by its copy on the sink port, late against a
       50 ns maximum
     - cross-tap verdict on the end path at snap 256; /S/ lane 0 to 7
   * - ``alarm_late_key_1g``
     - Target 4 at 1 Gb/s on port 0 keyed by IP five-tuple (``KEY_MODE``
       1), with every class closed, ``ALARM_HOLD`` 0 and snap 64. Every
       frame has two VLAN tags and its last byte in lane 7, with /S/ in each
       of lanes 0 to 7. Three kinds end before the parser has the stream
       key: IPv6/TCP of 64 to 71 bytes (ports past the end), IPv4 with a
       60-byte header and UDP of 64 to 71 bytes, and IPv6/UDP runts of 56 to
       63 bytes cut in the addresses. IPv6/TCP of 128 to 135 bytes, with the
       key before the end, is the control. Each frame is sent alone. The
       records, stream misses, error flags and verdicts come from the model
     - start token written at the frame's end, first-bit path after the
       last byte
   * - ``alarm_late_key_10g``
     - ``alarm_late_key_1g`` at 10 Gb/s with the last byte in every lane
       (256 frames)
     - front end write latency of 3 and 4 rx cycles with a late key
   * - ``alarm_late_key_10g_all``
     - ``alarm_late_key_10g`` on all eight ports at once, each keyed by IP
       five-tuple, with the last byte in lanes 6 and 7 (512 frames)
     - late key with every port requesting
   * - ``alarm_near_switch_1g``, ``alarm_near_switch_10g``
     - Target 4 on port 0 with every class closed in every list, around
       commits. Each commit writes a two-entry list closing every class,
       with its change time 6 us after the master time read before
       ``SCHED_CMD.COMMIT``, so it must be refused with CHANGE_NEAR. A quiet
       commit first gives the time from the COMMIT response to
       ``SCHED_STATUS.BUSY`` falling, polled without a pause, and eight
       frames without a commit give each /S/ lane's time from hand-over to
       last byte and the control alarms. Then each of 24 commits carries one
       frame of 64 to 71 bytes, placed 60 to 14 core cycles before the
       commit ends in steps of 2. The last byte is in lane 7 at 1 Gb/s,
       and in lane 3s mod 8 for /S/ lane s at 10 Gb/s. The model is told of
       no refused commit
     - end descriptor around the end of a refused commit
   * - ``alarm_near_switch_held_1g``, ``alarm_near_switch_held_10g``
     - As ``alarm_near_switch_1g``, with the change time 1 us ahead, and the
       last bytes of 20 frames placed 200 to 3,050 cycles after the COMMIT
       response in steps of 150, over the time an accepted commit would
       take. A last frame without a commit carries in its drops field any
       frames dropped at the SFD, which the model accounts for
     - frames stamped after a refused change time
   * - ``late_key_sweep_1g``, ``late_key_sweep_10g``,
       ``late_key_sweep_10g_all``, ``late_key_sweep_l2_1g``
     - Target 4 for frames keyed by IP five-tuple whose key completes late,
       with every class closed and snap 64: IPv4 with 20 option bytes and TCP
       (one tag, 56 to 71 bytes), IPv4 with a 60-byte header and UDP (two
       tags, 64 to 104 bytes, and untagged, 64 to 100), IPv6/TCP and IPv6/UDP
       with two tags (56 to 71 and 56 to 79 bytes, runts included) and
       IPv4/UDP with one tag from 20 to 55 bytes. Every length is sent with
       its last byte in lane 7 at 1 Gb/s and in lanes 6 and 7 at 10 Gb/s, so
       /S/ takes every lane. Port 0 alone, and every port at once at 10
       Gb/s. ``late_key_sweep_l2_1g`` sends the 1 Gb/s frames to a port
       keyed by L2 key, where tags and the PTP flag still come late. The log
       gives the worst alarm of each length, the shortest length whose
       alarms are on time and every miss
     - key item at the end, in the last word and before it
   * - ``late_key_streams``
     - IP-keyed streams for six flows of late-key shapes (one not in the
       table) on port 0 at 1 Gb/s and port 1 at 10 Gb/s, every class open in
       a 4 us cycle, windows that frames meet or miss early or late, one of
       length 0. Every second round puts the last byte in lane 7. A frame with
       a kind must raise its alarm within 64 cycles and a frame without one
       must raise none. Stream hits, ids, kinds, the stream counters, the
       histogram bins and both ports' counters come from the model
     - stream verdict of a late key; stream window as the only violation
   * - ``late_key_busy``
     - ``alarm_lane7_busy_64`` with late-key frames: every port at 1 Gb/s
       keyed by IP five-tuple, four pairs, even ports sending into closed
       gates and odd ports the copies, late against 50 ns, /S/ in every lane
     - late key with four pairs and every port requesting
   * - ``late_key_stream_busy_1g``, ``late_key_stream_busy_10g``
     - Every port keyed by IP five-tuple with every class open, and a stream
       whose window is never met for every key, so that the stream window is
       the only violation. At 1 Gb/s four pairs match every copy within
       bounds and the last byte is in lane 7. At 10 Gb/s every port sends at
       once with the last byte in lanes 6 and 7. The shapes have the key at
       the end, in the last word and in mid-frame (IPv4/UDP)
     - stream-only alarm with every port requesting
   * - ``late_key_runts_1g``, ``late_key_runts_10g``
     - IPv4/UDP runts of 6 to 21 bytes, untagged and with one tag, on port 0
       keyed by IP five-tuple, so some end before their class is known
     - frames that end before the class is known
   * - ``late_key_order``
     - At 10 Gb/s, a two-tag IPv6/TCP frame of 64 or 70 bytes with /S/ in
       each lane, followed 1 or 5 idle bytes later by an IPv4/UDP frame with
       /S/ in each lane. Each key has its own stream, so a key item given to
       the wrong frame shows as a wrong stream id
     - key item and the next start token in one rx cycle
   * - ``late_key_provisional``
     - Port 0 at 1 Gb/s and port 1 at 10 Gb/s keyed by IP five-tuple, every
       class open. Each frame's final key has a stream whose window is never
       met, and the key of every 8-byte prefix that differs from it has a
       stream of its own whose window covers the cycle. Five shapes from
       every /S/ lane. Every record must show its final key's stream and a
       stream kind, and every alarm must come within 64 cycles
     - provisional key items that differ from the final key
   * - ``late_key_load``
     - ``target2`` traffic (64-byte IPv4/UDP frames back to back on every
       port, snap 128, write responses delayed up to 1 us) with every port
       keyed by IP five-tuple, for 19 rounds of 16 frames (about 20 us). No
       frame may be dropped. ``make late-key-load-long`` runs the 200 us of
       target 2
     - two start FIFO entries per frame at line rate
   * - ``late_key_removals``
     - Receive resets of port 0 at 10 Gb/s at 16 rx phases from the SFD of
       a frame in mid-train to past the next SFD, each late-key shape in turn
       and every fourth time a dense train of tagged runts five idle bytes
       apart, then port 1 at 1 Gb/s disabled at points over the last frame of
       a train. Every port is keyed by IP five-tuple and the other six ports
       carry late-key trains meanwhile. Each key has its own stream. The
       frame identity and the drop counters are checked as in the drain
       tests
     - removal between a start token and its key item
   * - ``guard_one_byte``
     - Guard band of 100 ns against a 2 us window, verdict of every frame
       from the model
     - guard near the close (placed exactly by ``sched_exact_placed``)
   * - ``boundary_sweep``
     - Q, R and entry of every frame on a grid of 125 ns entries, and lists
       that sum to more and to less than the cycle time
     - entry 0 to 7; clipped list; stretched last entry
   * - ``step_backward``
     - A 20 ns backward step under traffic, order by epoch then time, one step
       record, and an rx reset of port 2 after the step with the port
       relocking, its next record flagged. The frame identity is checked on
       every port, with DROP_RESET by the drain rule (port 2's last frame can
       still be in the crossing at the reset) and DROP_QUEUE 0 on the ports
       not reset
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
   * - ``trigger_clear_held``
     - Re-arm set, N = 5, M = 1, frames alternating on ports 0 and 1: an
       error frame fires the first window, and of the next nine records the
       newest five are held. One apply then clears triggered mode with N and
       M of 0, and every held record must pass with its port's drops
     - held records passed when triggered mode is cleared
   * - ``trigger_trail_rearm``
     - Every write response 40 us late, so that 80 records of 9 units sent
       in continuous mode fill the 16 bursts and the staging buffer and the
       read side stands behind them. Then triggered mode with re-arm, N = 2
       and M = 1, and 20 frames one at a time, four of them with a CRC
       error. Each of the last three fires must come before any record of the
       previous window has reached the ring. Once the ring writer moves again
       a forced fire releases the two held records and one after them. Every
       record's outcome and drops field against the trigger model, and
       DROP_TRIGGER and DROP_SFD of the port
     - fire and re-arm while the read side trails by several windows
   * - ``trigger_trail_window_list``
     - As ``trigger_trail_rearm`` with responses 60 us late, N = M = 0 and
       every record a trigger record. ``TRIG_STATUS.FIRED`` is read after each
       frame. Exactly four records must fire, because the switch to
       triggered mode uses no window, and no later one may fire while the
       ring writer stands. A FORCE written then must not fire
       before the first response. Once the read side has caught up, every record passes with no
       drops, and two records written while armed are discarded and counted in
       the next
     - window list at four entries; merge stopped; FORCE waiting
   * - ``trigger_trail_sfd_drops``
     - Responses 100 us late, N = 1, M = 1, re-arm. Four trigger records,
       each between plain records, hold the window list at four, and 400
       back-to-back 64-byte frames arrive while the merge stands, so the port
       queue fills (102 records at a 256-byte snap) and the rest are dropped
       at the SFD. The burst's records are held and all but the newest
       discarded, and a forced fire releases it. Every record's outcome
       against the trigger model, the drops fields beyond the model's summed
       against the SFD drops that the sequence numbers give and against
       DROP_SFD, DROP_TRIGGER exactly, and every frame in a record or a drops
       field
     - merge stopped by trailing windows long enough to drop at the SFD
   * - ``trigger_trail_clear``
     - Responses 60 us late, N = 1, M = 0, re-arm: four held records, a
       trigger record that marks three of them for discard, and three more
       held. Triggered mode is cleared before the first response, while the
       read side still stands behind the continuous records, and all eight
       must pass with no drops
     - triggered mode cleared while the read side trails
   * - ``load_trigger``
     - 64 back-to-back 64-byte frames on each of the eight ports with the
       trigger armed on a frame error (N = 24, M = 40), one CRC error on
       port 5. The merge order is rebuilt from the ring and the arrival
       times, and every record's outcome and drop field, the flush records
       after the window included, must be the trigger model's. The trigger
       must be stopped after its window
     - trigger firing at line rate on eight ports
   * - ``load_stats``
     - The same burst with port 1's class 0 closed and a CRC error on every
       seventh frame of ports 2 and 3. A snapshot halfway through the burst:
       each port's frame count within its timing bounds, and every port and
       class counter, the FRAMES counter of every 64th stream and the other
       counters and bins of 17 streams against the model's cut. After the
       burst a second snapshot against the whole traffic, and the drop
       identities on every port
     - snapshot in mid-traffic at line rate
   * - ``load_sfd_ring_full``
     - A jabber frame at 1 Gb/s on port 1 holds the merge while port 0 sends
       600 64-byte IPv4 frames with a 64-byte snap. Port 0 holds 260 of them
       (256 record queue slots and 4 frames in its crossing, two start
       entries each with its key item, as the drain model gives) and drops
       340 at the SFD. The 261 records then meet a 4 KB capture ring whose
       tail is held: the ring's head, which records fit and which are
       discarded, the drop field of every record (the next record of port 0
       carries the 340 SFD drops and every discarded record), and every port and class
       counter with DROP_SFD and DROP_CAPTURE_FULL against the model
     - SFD drops and ring-full discards in one drop field
   * - ``load_exact_boundaries``
     - A 2 ns cycle of two 1 ns entries, class 0 open in the first, on every
       port, and 256 back-to-back 64-byte frames per port. Every frame
       violates (guard in entry 0, gate closed in entry 1), so its Q, R,
       entry and window are compared in its violation record. The loop gains
       are set to 2^-31 and three stamps per port read back first, as in
       ``sched_exact_placed``. Each port's PHY latency is then set and its
       burst started on a planned receive edge, so that frame 100 of ports 0
       to 3 has its first bit exactly on the cycle boundary (R = 0) and that
       of ports 4 to 7 exactly on the entry boundary (R = 256). The test
       checks each placed frame's edge, lane and remainder, and counts the
       other first bits that land on a boundary by chance (about one in 512
       each)
     - first bit exactly on a cycle and on an entry boundary, under load on
       all eight ports
   * - ``load_first_switch``
     - Ports 0 to 3 carry 2,720 back-to-back 64-byte frames each while each
       commits its first list (class 0 open for 3 us of a 10 us cycle, change
       152 us ahead, commits about 5 us apart), so frames are taken just
       before and just after each port's first switch. Every record against
       the model
     - first switch under line-rate traffic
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
   * - ``stats_losses``
     - Four ports with CRC errors, gate-closed frames on port 1 and trigger
       discards, then one loss of each cause: port 3 disabled and port 2's
       receive side reset in the middle of a 1,500-byte frame, a SLVERR that
       stops the capture ring and one that stops the violation ring (both
       restarted), and a 4 KB capture ring filled with its tail held. A
       last frame per port carries the counts that ride in drops fields.
       Then every port and class counter against the model, and on every
       port both identities of the specification and their sum (frames
       received = capture records written + DROP_SFD, DROP_QUEUE,
       DROP_RESET, DROP_TRIGGER, DROP_CAPTURE_FULL and DROP_STOPPED)
     - DROP_QUEUE, DROP_RESET, ring-writer losses in DROP_STOPPED and
       DROP_VIOLATION
   * - ``stats_snapshot_rules``
     - A snapshot refused as busy during its sweep, frames after the flip
       kept out of the bank, an idle port read correctly two snapshots later
       (DR-2), and selections past a table reading zero
     - busy refusal; snapshot count
   * - ``stats_streams``
     - Two L2 streams on port 0 under a 10 us schedule, one with a 3 us
       window and 256 ns bins at id 5, one with an empty window and 1 us
       bins at id 4,000, and frames of no stream, sent with random gaps
       into a 16 KB capture ring that holds all 70 records. The log gives
       the model's bin of every frame, and the remainder in the violation
       record of every early or late frame must equal the model's.
       The stream hit, id and stream kinds of every record, then every
       counter and bin of both streams and all the counters of the other
       tests, against the model. The remainder of each frame comes from the
       model for the timestamp in its record, as for the verdict checks
     - bins clamped at 0 and 31; window never met; stream id near the top
   * - ``stats_ring_stop``
     - Two ports with gate-closed frames on port 1, a SLVERR on the first
       capture burst and a DECERR on the next violation burst, each ring
       restarted. After a snapshot, both drop identities of the
       specification on every port, the counters of classified frames
       against the statistics model, and DROP_STOPPED and DROP_VIOLATION
       both above zero
     - records lost in failed bursts, in given-up buffers and at the
       stopped ring's input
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
       record must count its three lost frames, port 1's none, the lost step
       record must be counted in ``TRIG_STEPS_LOST`` and flagged by the step
       lost bit of the next record, and no step record may reach the ring
     - step record discarded and counted
   * - ``step_wrap``
     - Seventeen forward steps of 1 us under traffic on eight ports, each
       retried after 1,000 cycles while it is refused as busy, so the epoch
       wraps past 15. Every step must be accepted and every frame must be
       in the ring
     - epoch wrap under traffic
   * - ``sched_17_steps``
     - Schedules on all eight ports, a change on port 2 committed 400 us
       ahead and one on port 5 committed 157 us ahead, then seventeen steps
       of 10 us under traffic, which pass port 5's change time. The master must end in epoch 1, both ports must
       switch, and every verdict must match the model
     - steps carrying a pending switch time; a switch time passed between
       steps
   * - ``sched_codes``
     - On ports 1 to 7, every status of the schedule controller through
       ``SCHED_STATUS``: ZERO_DENOM, NOT_WHOLE_NS and CYCLE_RANGE against the
       model, LENGTH_RANGE, CHANGE_PAST, PENDING for a pulse while busy and
       for a commit while a change is pending, and OK. Failing checks are
       combined to check the order of the checks. On port 3, a change time
       5 us ahead gives CHANGE_NEAR, and a step of 200 us past a change time
       152 us ahead while the commit is busy gives CHANGE_NEAR, both leaving
       the oper cycle. The oper cycle, the switched and oper-valid bits and
       the schedule events are read back
     - every commit status code; check order
   * - ``sched_change_traffic``
     - Schedules and guard bands on all eight ports, then a change on port 2
       committed in mid-traffic with its change time 1,234 ns into a cycle.
       Every verdict on every port against the model
     - change on one port beside seven ports of traffic
   * - ``sched_last_close``
     - Ports 3 and 4 each carry 130 frames of 64 bytes, 126 bytes apart,
       against a 100 ns cycle with class 0 open for 80 ns, so each frame ends
       one byte time later in the cycle than the one before. Port 3 has no
       guard band and port 4 one of 10 ns. Every frame has a bad FCS, so it
       has a violation record, and every detail is compared with the model
     - last bit less than a byte time before and after a close; guard end
       less than a byte time before and past a close; last bit in the next
       cycle
   * - ``sched_last_on_close``
     - Port 4, whose receive clock is 13 ppm slow, carries 3,000 frames
       100 ns apart against a 100 ns cycle, so each frame moves less than
       1/256 ns later in the cycle. A second schedule's base is set from a
       least-squares line through the stamps of the first 60 us of the
       running burst, so that the frames slide across the close at 80 ns
       after the switch
     - last bit and guard end exactly on a close
   * - ``sched_last_short_cycle``
     - A 300 ns cycle of five entries on port 2 (10 Gb/s) with frames of
       classes 0 to 2 from 300 bytes to 9,000 bytes, and on port 5 (1 Gb/s)
       with frames of 700 to 1,522 bytes
     - frames spanning several cycles; last bit in open and closed runs
   * - ``sched_last_open_none``
     - Port 0 with class 0 always open and class 3 always closed, port 1
       without a schedule and port 2 with its base time 10 s ahead
     - last window always open, closed for the whole cycle, and none
   * - ``sched_last_switch``
     - 34 frames of 1,200 to 2,421 bytes back to back on port 0 across a
       schedule change 430 ns into a cycle, with a guard band of 40 ns
     - last bit past a pending switch, reported from the old list; guard
       verdict under the switch rule
   * - ``sched_last_saturate_zero``
     - Port 3 with a 10 ms cycle, class 0 open for 9 ms, class 1 closed for
       9 ms and class 3 closed all cycle, and port 6 with a 300 ns list whose
       second entry has a zero interval between two entries that open
       class 0
     - last close saturated at 2^22 - 1 ns in open, closed and whole-cycle
       closed runs; a zero-interval entry inside a run
   * - ``sched_exact_placed``
     - Seven ports with a 250 ns cycle of a 100 ns and a 150 ns entry. The
       loop gains are set to 2^-31, so each slave counter then advances by
       a fixed increment per receive edge. Three frames per port, read back
       from the ring 30 us apart, give that increment. Each port's PHY latency is then set, and the port disabled
       and enabled to take it, so that a frame sent on a planned receive
       edge 15 us on has its first bit exactly where its case needs it, in
       the middle of a 1/256 ns step. The test checks that each frame met its
       edge and that the model's remainder, entry and kinds for its record
       are the planned ones, and the scoreboard compares the record and its
       violation record with the model
     - first bit exactly on a cycle boundary (R = 0) and 1/256 ns before
       one; exactly on an entry boundary and 1/256 ns before it; guard band
       that exactly meets the close, that misses it by one byte time and by
       1/256 ns
   * - ``port_toggle``
     - Port 2 is disabled between frames and port 5 (1 Gb/s) in the middle
       of a long frame, while the other ports carry traffic. Both must go
       down and raise their down events. Frames sent to disabled port 2 must
       leave no record. Both ports are enabled again and carry traffic, and
       every frame before the disable must have a record or be counted in a
       drops field. The frame identity is checked on every port, with
       DROP_QUEUE 1 on port 5 (the frame past its SFD at the disable) and 0
       on the other seven. Port 2 is disabled 1,000 core cycles after its
       last frame has left the tap, so by the port disable timing of the
       interface specification that frame's end descriptor was finished
       long before cycle 0 and the frame has its record
     - disable between frames and inside a frame; traffic to a disabled port
   * - ``rx_clock_stop``
     - Port 6's receive clock stops between frames with a down timeout of
       20,000 cycles. The port must go down with its down event and
       interrupt and stay down, come back by itself with its enable
       untouched once the clock runs again, and carry traffic, while the
       other seven ports keep their records. The frame identity is checked on
       every port, with DROP_RESET 0 and DROP_QUEUE 0 on the other ports.
       Port 6's last frame left the tap just before its clock stopped. When
       the rx edge that writes its end descriptor (by the front end's write
       latency) had not come before the stop, the end descriptor is written
       once the clock runs again, meets a port that is down and must be
       counted in DROP_QUEUE, and otherwise the frame must have its record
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
       headers, 10 % of them with a bad FCS or no SFD, /E/, runt, missing /T/
       or (at 10 Gb/s) jabber, random lists, cycle times and guard bands on most
       ports, a random snap length and key mode per port, write responses
       delayed up to 1 us and random AW and W ready. First a line-rate burst
       under a trigger with random N, M and re-arm, checked as in
       ``load_trigger`` before any list is loaded. Every first list takes
       effect before the main traffic. During the 200 us of
       traffic that follow, streams are inserted and deleted, master time is
       stepped up to 10 us either way, one port's list changes and another
       port's receive domain is reset. The frames of the reset port are
       sorted by the drain model's rule at edge R into not received, whole
       and cut off, and the port then sends four more frames, so the next
       record can carry what the reset cost. Last a core reset in
       mid-traffic, followed by new traffic at new snap lengths, during which
       another port's receive domain is reset under the same rule. Every
       record against the model, timestamps within 1.6 ns until the step.
       After each of the three phases (trigger burst, main traffic, traffic
       after the core reset) a statistics snapshot is read, and for every
       port the frames received in the phase must equal its capture records
       plus its drops fields, and FRAMES + DROP_SFD + DROP_QUEUE +
       DROP_RESET, with FRAMES equal to the records plus DROP_TRIGGER,
       DROP_CAPTURE_FULL and DROP_STOPPED. DROP_RESET must equal the frames
       the drain rule cuts off, DROP_TRIGGER the trigger model's discards,
       DROP_STOPPED zero and DROP_QUEUE zero on a port that was not reset.
       On a reset port only the sum of DROP_SFD and DROP_QUEUE can be
       predicted. The sequence numbers the ring skips must equal the
       discarded capture records plus the lost step records, the violation
       records plus DROP_VIOLATION the violating frames (a range when
       records were lost at the ring), and each error counter the records
       with its flag when no classified frame was lost. CI runs seeds 11
       and 12 and ``make regress-random`` runs 21 more
     - every error kind; jumbo frames at both rates; lists clipped and
       stretched against the cycle
   * - ``stream_window``
     - One stream on port 0 with the window [30, 55) ns in a 100 ns cycle
       that is open throughout. 240 back-to-back 64-byte frames from lane 0
       step the first bit by 70.4 ns, so it sweeps the cycle in 0.8 ns steps.
       Stream hit, id and kinds of every header against the model, and at
       least one frame within one byte time on each side of each window edge
     - early, in window and late by up to one byte time at both edges
   * - ``stream_wrap``
     - As ``stream_window`` on port 1, with offset 285 ns and length 30 ns,
       so the window runs from 85 ns into the next cycle
     - window across the cycle boundary; offset above the cycle time
   * - ``stream_two_taps``
     - DR-1: the same frames on ports 2 and 3, with an entry each (ids 20
       and 21, windows [0, 500) and [500, 1000) ns); port 4 without a
       schedule gets hit and id but no stream kind; port 5 keys by five-tuple,
       six of its IPv4 and IPv6 flows are inserted, and its PTP frames, which
       have no IP key, never hit
     - same key on two ports; unscheduled hit; IPv4, IPv6 and tagged keys;
       key kind none
   * - ``stream_churn``
     - Every port at line rate with 64-byte frames, ports 0 to 3 keyed by
       L2 and 4 to 7 by five-tuple, 32 streams inserted before the traffic,
       then two inserted and two deleted under it; every header against the
       model, and ``STREAM_COUNT`` at the end
     - frames in flight across an insert and a delete
   * - ``stream_commands``
     - Insert; a duplicate key and a duplicate id refused with DUPLICATE;
       delete of an absent key and a second delete refused with NOT_FOUND;
       read by key and by id with every read-back word; read of an absent id;
       ``STREAM_COUNT`` against the model
     - each command and status code but TABLE_FULL and BUSY
   * - ``stream_full``
     - Nine keys built for the same two buckets (100 in way 0, 200 in
       way 1): eight fill them and the ninth is refused with TABLE_FULL and
       not found. Then four keys fill way 0's bucket 300 and four more way
       1's bucket 500, and an insert into both moves the stream in slot 0 to
       its other bucket while that stream's frames arrive at line rate. Every
       frame must hit, and both keys read back. The other stream of the
       traffic is then deleted, and some of its frames must meet the delete.
       A delete then makes room for the refused key
     - TABLE_FULL; a move under traffic; frames that may see either table
   * - ``stream_fill``
     - DR-13: 4,096 inserts of random L2 keys over the eight ports, each
       status against the model's placement, and ``STREAM_COUNT``. The
       design review expects none refused
     - a full table's worth of streams
   * - ``xtap_forward``
     - 240 frames of 64 to 1,518 bytes with 0 to 2 tags at line rate on
       port 0. A device model forwards each to port 1 in order, after a
       latency that drifts between 2 and 8 us, and adds or removes tags on
       about half. Pair window [1, 12] us, timeout 30 us. Every frame matches
       with no verdict and no timeout record, and the pair's counters and
       status end at zero. A pair with equal ports is enabled and must stay
       inactive
     - retagged copies; line rate; copies queued behind each other
   * - ``xtap_inject``
     - 48 spaced frames from port 2 to port 3, window [2, 6] us, timeout
       40 us. The other copies leave 3 to 4 us after their source frames,
       so a copy held behind another on port 3 (up to 0.8 us) stays inside
       the window, and the test checks the side of the window every copy
       lands on. Copies 9,000 and 6,300 ns late, 800 and 1,500 ns early, two
       lost, and one source frame with a bad FCS whose copy arrives. Each
       latency kind on its sink record with floor(L) in the violation record,
       a timeout record for each lost copy naming its source frame's capture
       record, pair number and timestamp, and ``XTAP_TIMEOUTS``
     - late, early, lost; error frame left out of matching
   * - ``xtap_sr5``
     - SR-5: a 3,000-byte frame at 1 Gb/s on port 4 holds the merge for
       24 us while port 0 sends 200 64-byte frames at line rate. Port 0's
       record buffer fills after about 170 frames, the next few wait
       unclassified in its crossing and the rest are dropped at the SFD.
       Every third frame from 160 on is copied to port 1 500 ns later (one
       3,000 ns later), timeout 5 us. No false timeout, the copies must be
       seen in the kept list (``XTAP_STATUS``), and every frame without a copy
       times out
     - sink copy classified before its source frame, past the timeout;
       verdict on the source record
   * - ``xtap_long_frame``
     - DR-4: six 1,500-byte frames from port 0 to port 1, window [0, 5] us,
       timeout 5 us, copies 4,900 or 5,100 ns after their source frames.
       The four inside the timeout match without a verdict although their
       end descriptors come after it, and the two past it time out
     - sink end descriptor after the source frame's timeout
   * - ``xtap_alarm_10g``, ``xtap_alarm_1g``
     - Target 4 with four pairs active (0 to 1, 2 to 3, 4 to 5, 6 to 7,
       maximum 50 ns). Sources have every gate of class 0 closed, and each
       copy on its unscheduled sink violates the latency maximum. Every
       alarm, of source and of sink, within 64 core cycles of the last byte,
       for the last byte in each lane
     - cross-tap match on the alarm path; last byte in lane 0 to 7 at each
       rate
   * - ``xtap_untracked``
     - Pair 0 from port 0 (1 Gb/s) to port 1, timeout 2 s. Ten frames of one
       key on port 0 fill the key's two index buckets, then 20 distinct
       frames on port 1 arrive while a 1,500-byte frame on port 0 holds its
       settled time, and fill the 16-entry kept list. ``XTAP_STATUS`` and
       ``XTAP_UNTRACKED`` after each step, the XTAP interrupt, and port
       counter 21 (XTAP_UNTRACKED) with every other port counter of both
       ports against the model. Every frame is still captured
     - full index; full kept list; untracked frame counted once per port

   * - ``review_bank_release``
     - Back-to-back 64-byte frames on port 0, about 40 us from before the
       first commit and again from 20 us before each switch, while three
       lists are committed (class 0 closed, open, closed on three entries),
       the second and third right after the switch before them. The time
       from each command to the end of busy must stay within the 3,000
       cycles of the gate engine's release and commit bound. No frame is
       dropped, and
       every record is checked against the list in force at its time, kept
       by the model for each switch
     - commit waiting for the old bank under line-rate traffic; frames
       within 1 us of a switch
   * - ``review_bank_rx_reset``
     - CR-1: a commit under back-to-back 64-byte frames on port 0, then an
       rx reset of port 0 in mid-frame about 1 us before its switch. Once
       the port relocks and traffic resumes, a further commit into the old
       bank must complete within the same 3,000 cycles, and every record is
       checked against its list. The frame identity is checked on port 0,
       with DROP_RESET by the drain rule
     - frame removed from a counted bank
   * - ``review_discard_reset``
     - Port 0 without ticks and with a 4,000-cycle down timeout. A 64-byte
       frame, then a 1,518-byte frame started just after the timeout, so
       its start token meets a port that is no longer up and is discarded.
       An rx reset then cuts that frame before its end descriptor. The
       port's state is checked at the second frame's SFD, and the frame
       identity is checked on port 0, with DROP_RESET 1 by the drain rule
       and DROP_QUEUE 0
     - start token discarded while down, end descriptor removed by a reset
   * - ``review_step_lost``
     - Port 0 disabled and port 1 up. A step with the capture ring
       disabled counts one in TRIG_STEPS_LOST and sets the step lost bit of
       the next capture record of port 1 only. A second lost step sets it in
       the next step record. No drop field counts either
     - step record lost at a disabled ring
   * - ``review_ring_disable``
     - Five 64-byte frames on port 0 held in the capture ring's staging
       buffer by a long flush time when the ring is disabled. After the
       ring is enabled again, the next record of port 0 carries them in its
       drops field, DROP_STOPPED counts them, and frames received equal
       FRAMES plus the drop counters
     - records in the staging buffer at a disable
   * - ``review_timeout_lost``
     - Pair 0 from port 0 to port 1 with a 2 us timeout and the violation
       ring disabled. Twelve source frames with no copy each time out, and
       XTAP_TIMEOUTS and DROP_VIOLATION of port 0 both count twelve
     - timeout records lost at a disabled violation ring
   * - ``review_stream_load``
     - Back-to-back 64-byte frames on all eight ports, each port sending its
       keys in eight segments of 96 copies, all ports in step. In each
       segment one command changes the key that each port is sending at that
       moment: on port 0 an insert whose two buckets are full, which moves a
       stream that port 0 is sending to its other bucket, or a delete, and on
       every other port an insert or a delete, 64 commands in all. Every
       lookup must see the old or the new entry, every frame of the four
       moved streams must hit, at least one lookup per command must meet a
       command, and the worst command latency of each kind (from the command
       write to the end of the status read that shows it done) is printed
       and checked against the table's bound of 760 cycles plus one status
       read
     - inserts, moves and deletes meeting lookups of their own key at full
       load
   * - ``drain_full_tokens``
     - CR-5: port 1 comes up without ticks before port 0, so the merge
       holds port 0's records. Port 0 (snap 64, no ticks, no down timeout)
       sends 64-byte IPv4 frames with gaps: 256 fill its record queue, the
       drain model's admission rule puts 4 whole in the crossing (each holds
       a start token and its key item), and 7 are dropped at the SFD, the
       last a 1,518-byte frame still on the tap when an rx reset of 12 rx
       cycles ends. A register read in the first core cycle after the reset
       must find the port not up. Once the merge runs again the 256 records
       leave, the port relocks and 16 frames follow. The first of them must
       carry the 11 frames and the discontinuity flag, and the model checks
       the frame identity, every flag, FRAMES, DROP_QUEUE 4, DROP_SFD 7 and
       DROP_RESET 0
     - frames whole in the crossing at an rx reset; first word after the
       reset carries traffic
   * - ``drain_sfd_pending``
     - CR-4: as ``drain_full_tokens``, with a cancelled start before each
       of the 4 frames in the crossing, so that each end descriptor there
       carries one drop, and 6 frames dropped at the SFD whose count waits
       in the front end when the reset asserts. The next record carries 14
     - drops in drained end descriptors; SFD drops pending at a reset
   * - ``drain_split_fifos``
     - As ``drain_full_tokens`` with 3 whole frames and 3 cancelled starts
       in the crossing and a 1,518-byte frame admitted as the fourth, whose
       start token is in the crossing and whose end descriptor is never
       written when the reset asserts 40 rx cycles after its SFD. DROP_RESET
       must be 1 and DROP_QUEUE 3
     - start token drained without its end descriptor
   * - ``drain_second_reset``
     - As ``drain_split_fifos`` without cancelled starts, with the rx reset
       2 rx cycles after the long frame's SFD (before its start token is
       written) and a second rx reset 2 rx cycles after the first ends.
       Nothing may be counted twice: DROP_RESET 1, one flagged record
     - second rx reset before the drain ends; frame accepted without a
       start token written
   * - ``drain_core_reset``
     - CR-6: the held port of ``drain_full_tokens`` with a full
       crossing, reset by a core reset, then again with the core reset
       20 core cycles into an rx reset of the port. ID is read in the first
       cycle after each core reset. Afterwards 24 frames on each of ports 0
       and 1 must give exactly 24 records each, the first with the flag and
       no drops, and every drop counter 0
     - core reset with a full crossing; core reset during an rx reset's
       drain
   * - ``drain_clock_stop``
     - CR-8: port 0 held with 4 frames in the crossing and 2 SFD drops. Its
       rx clock stops between frames and its rx reset asserts while the
       clock stands. The port must leave up, its 256 complete records must
       still leave, and it must read down. The clock then runs, the reset
       ends between edges, and the next record carries 6 drops and the
       flag. Then the port is held and filled again and the clock stops
       with no reset: all 260 records (the 4 from the crossing included)
       must leave while the clock stands, and after it runs the next record
       carries the 2 SFD drops without the flag
     - rx clock stopped with frames in the crossing, with and without its
       reset
   * - ``drain_phase_sweep``
     - CR-7, on seeds 1 to 4 in CI: eleven rx resets of port 0 under
       back-to-back 64-byte frames, each 0 to 10 rx cycles (one frame time)
       after an SFD, starting at a phase the seed picks, with reset lengths
       of 2 to 16 rx cycles and the core clock's phase also from the seed.
       A read in the first core cycle after each reset, and the tap keeps
       sending through it. The model takes each frame at the tap as not
       received, whole, or cut off by the end descriptor's write latency,
       checks the identity and every flag, and predicts DROP_RESET exactly
       and DROP_SFD 0
     - rx reset at every rx phase of a frame's writes
   * - ``drain_end_write``
     - CR-7 at the end descriptor: port 0 at 10 Gb/s, frames of 64 bytes
       (closing bytes in one realigned word) and 65 bytes (split over two)
       from lane 4. A copy of each measures the SFD to closing word
       distance, then an rx reset of 6 rx cycles is placed so that its first
       edge falls 2, 3, 4 and 5 rx cycles after the next copy's closing
       word, and the placement is checked. By the write latency that end
       descriptor is written before, on or after the reset's first edge,
       and the model predicts the frame whole or cut off. The identity,
       every flag, DROP_RESET and DROP_SFD 0 are checked at the end, and
       any frame left unaccounted is printed
     - end descriptor written on the first edge of an rx reset
   * - ``drain_idle_flush``
     - RV-2: the idle check's forced flush through ``ets_top``, by fault
       injection: a testbench module (``dv/tb/ets_tb_crossing_fault.sv``)
       keeps one chosen start token (with its key items) or end descriptor
       of port 0 out of its crossing FIFO, and the port is then disabled and enabled so that the
       idle check runs. Three cases, each after 8 whole frames: an end
       descriptor never written while the port is up, a start token never
       written, and, with the merge held and 256 records and 4 frames in the
       crossing, the last end descriptor never written and the port disabled,
       so that its start token is discarded while the port goes down. The
       model predicts DROP_RESET 2, DROP_QUEUE 4 and DROP_SFD 0, the next
       record after each flush must carry 1, 1 and 4 drops with the
       discontinuity flag, and the frame identity and every flag are
       checked
     - start token without its end descriptor at the idle check, taken and
       discarded; end descriptor without its start token

   * - ``spec_violation_drops``
     - A jabber frame at 1 Gb/s on port 1 holds the merge while port 0 sends
       600 short frames into a closed class-0 gate, so port 0 drops frames
       at the SFD and every record it keeps is violating. The capture
       record after the drops carries them, its violation record and every
       other one carries 0, and port 0 has one violation record per
       violating capture record
     - violating record with SFD drops, no violation record lost
   * - ``spec_violation_drops_full``
     - The same with a 2 KB violation ring read only after the traffic, so
       violation records are lost as well. Each violation record's drops
       field is the model's count of lost violation records alone, and
       violation records plus their drops fields equal port 0's violating
       capture records
     - violation ring full with SFD drops in the same record
   * - ``spec_restart_running``
     - ``RING_CMD.RESTART`` written to each ring while it runs, then SLVERR
       (capture ring) and DECERR (violation ring) on the next burst: the
       ring stops with the error's status and the error interrupt, and
       stays stopped, head unmoved, with six more records and 20,000 cycles.
       A restart of the stopped ring then runs it again, and every lost
       record is counted
     - restart while running; error after it
   * - ``spec_commit_refused``
     - Ports 0 and 1 under back-to-back frames. Port 1 commits, then port 0
       commits A (two entries, 1,000 ns cycle), which waits for the
       schedule controller. While A is busy, port 0's cycle time, length,
       base and change time are written again and COMMIT B is pulsed: B is
       refused with PENDING and a SCHED event, A reports OK, switches at its
       own change time with a 1,000 ns oper cycle, and every later frame is
       checked against A's list by the model
     - COMMIT while busy and waiting
   * - ``spec_gcl_busy``
     - Port 0 under back-to-back frames commits A right after a switch.
       While A is busy, ``GCL_ENTRY`` is set to entry 0 with every gate open
       and ``GCL_INTERVAL`` is written: the write is answered OKAY, sets
       ``SCHED_STATUS.LIST_REFUSED`` and leaves ``GCL_ENTRY`` at index 0.
       The bit is held past the end of busy, cleared by writing one, and the
       same write once idle steps the index. Every frame after the switch
       is checked against A's list
     - list write while busy
   * - ``spec_trig_fired``
     - Triggered mode with re-arm, gate closed selected. ``TRIG_STATUS.FIRED``
       is 0 until a gate-closed record fires, then stays 1 through the
       post window, the re-arm and 20,000 cycles, and a write of one to
       ARMED alone. A write of one to FIRED clears it. FORCE sets it again.
       Without re-arm a fire stops the trigger, and an ARM leaves FIRED
       set. ARMED follows the model throughout, and every record passes or
       is discarded as the model predicts
     - FIRED held across a re-arm and an ARM
   * - ``review_alarm_1g_busy``
     - CR-9: all eight ports at 1 Gb/s, pairs 0 to 1, 2 to 3, 4 to 5 and 6
       to 7 active with a 50 ns latency maximum, class 0 closed on the
       source ports. The valid words of the eight taps are aligned to one rx
       cycle, and in each of seven rounds every port starts a 64-byte frame
       in lane 0 in the same word, so every last byte is in lane 7 and every
       port's end descriptor meets the others at the classifier. Even ports
       send new sources (gate closed) and odd ports the previous round's
       copies (late). The alarm of every frame must rise within 64 core
       cycles of its last byte, and the worst figure with every port
       requesting is printed
     - target 4 at 1 Gb/s with every port requesting; last byte in lane 7;
       cross-tap verdict on the end path
   * - ``review_reset_pop_phase``
     - CR-10, on seeds 1 and 2 in CI and 1 to 24 in ``make
       review-pop-sweep`` (16 rx and 4 core rounds a seed): ports 0 and 1
       under back-to-back 64-byte frames. Port 0's rx reset asserts 0 to 40
       core cycles after an SFD and at one of sixteen phases of the core
       period, which the seed rotates, kept 300 ps from an rx edge, for 2 to
       16 rx cycles (six rounds in CI). Then the core reset asserts the same
       way, off the core edge. The drain model predicts the identity,
       DROP_RESET and every discontinuity flag, and after the core reset
       nothing from before it may appear or be counted
     - rx reset and core reset at every core phase against a pop
   * - ``review_abort_waiting_token``
     - CR-11: every port starts a frame in the same rx cycle, so eight start
       tokens meet at the classifier, and port 7's rx reset asserts 0 to 20
       core cycles after the SFD of its 1,518-byte frame, three times. After
       each reset port 7 commits twice under traffic, the second into the
       bank that the first switch released. Each commit must end with OK
       within 3,000 cycles and each change take effect, and the frame
       identity is checked on all eight ports
     - rx reset with a start token waiting; commit after the removal
   * - ``review_xtap_sink_back_to_back``
     - CR-12: pair 0 to 1 with a 1,000 ns timeout and a 500 ns maximum.
       Four times, source A goes out on port 0, its copy B follows on port 1
       990 ns after it and another frame C back to back behind B (about
       1,057 ns). The release time is corrected from round to round, and at
       least one round must put B within 25 ns under the timeout with C past
       it. Every B must match its A late with its latency in the violation
       record, no A may get a timeout record, and ``XTAP_TIMEOUTS`` must
       read 0
     - sink frame just inside the timeout, then a sink frame past it
   * - ``axil_first_cycle``
     - Three core resets, each followed by an access whose valid is
       sampled on the first core edge after the reset ends: an ID read then
       a SCRATCH write, a SCRATCH write alone, and a read of the statistics
       window, each with a window read (stream table, cross-tap, statistics)
       after it. Then rx resets of ports 0 to 3, each followed on the first
       core edge by a PORT_STATUS read of that port (not up) and a
       PORT_PHY_LATENCY write that must read back. Traffic on the four ports
       then arrives whole
     - access in the first cycle after a core reset and after an rx reset
   * - ``ring_fill_one_record``
     - A 2 KB capture ring with the tail held at 0 takes one 192-byte and
       fifteen 128-byte records one at a time, whole beats each so that no
       pad comes between them, planned by the model's free-space rule so
       that the 15th record starts at 1,856 with 128 bytes free and fits
       exactly, and the 16th does not. Head must stop at 1,984,
       DROP_CAPTURE_FULL must read 1, and once the ring is read the next
       record carries the lost one
     - record that fits the ring exactly; the next one dropped
   * - ``lead_straddle_1g``
     - Port 0 at 1 Gb/s under a one-entry list that keeps every class open
       (1 us cycle), guard band 100 ns on every class, and a 1,518-byte
       frame with PCP 5. COMMIT of a list closing every class 2.5, 2.8 and
       3.1 us before the rx edge that samples the last byte, each with its
       change time 1 us after the master time read before it, must end with
       CHANGE_NEAR, and the frame keeps the old list's verdict with no
       violation record and no alarm. Then a commit 152 us ahead is accepted,
       and a frame ending 6 us after its T_switch gets the guard verdict of
       the switch rule, a violation record and its alarm within 64 core
       cycles. Verdicts from the model, told of accepted commits only
     - refused change time in a frame's last microseconds; straddling frame
       under an accepted far commit
   * - ``lead_held_10g``, ``lead_held_1g``
     - Port 0 alone under a list closing every class (250 ns cycle),
       ``PORT_TICK`` at reset. For d of 200, 657, 1,114, 1,571, 2,029,
       2,486, 2,943 and 3,400 ns, a commit with its change time 1 us ahead
       must end with CHANGE_NEAR, and one 64-byte frame with its SFD d after
       that change time is recorded, with its alarm within 64 core cycles
       and no frame dropped. Then two commits 152 us ahead (cycles 300 ns and
       250 ns) are accepted, each with eight frames whose SFDs lie d before
       or after the change time, each d once per side over the two commits.
       Every record against the list the model gives it
     - SFD after a refused change time; frames on both sides of an
       accepted one
   * - ``lead_end_1g``
     - As ``alarm_near_switch_1g`` with the change time 5.3 us ahead, /S/ in
       lane 0 and the last byte in lane 7, swept from 2,555 to 2,625 core
       cycles after the COMMIT response in steps of 5. Every commit must end
       with CHANGE_NEAR. Then the same with the change time 152 us ahead,
       accepted, and eight last bytes swept from 70 to 7 core cycles before
       the moment a quiet commit showed (``SCHED_STATUS.BUSY`` falling), in
       steps of 9. Every alarm within 64 core cycles
     - last byte where an accepted commit would show; last byte around the
       show of an accepted commit
   * - ``lead_boundary``
     - Eight ports at 10 Gb/s. On port 0, a change time 30 us ahead must
       end with CHANGE_NEAR within 100 core cycles and leave the oper
       cycle, and one 200,123 ns ahead is accepted, switches at the first
       1 us boundary at or after it (``SCHED_STATUS.PENDING`` never falls
       while the master time is before it) and places frames ending about 250 ns
       before it and starting 24 ns after it on either list. COMMIT on ports
       1 to 7 in a row, ports 1 and 2 200 us ahead and ports 3 to 7 143 us
       ahead: ports 1 and 2 are accepted and ports 3 to 7, which wait
       behind two commits of about 2,630 cycles each, end with CHANGE_NEAR.
       On port 0, a forward step of 5 us while a commit 200 us ahead is busy
       leaves it accepted with the same T_switch, and one of 70 us ends it
       with CHANGE_NEAR
     - lead at the pulse; lead run out while waiting; step while busy

The cases in the last column are those each test is built to reach. The
testbench collects those it can see at the ports of ``ets_top`` and in the
records, as listed under Coverage.

Coverage
--------

You measure coverage with ``make coverage``, which CI runs last. The
Verilator build of the top-level testbench carries line, branch and
cover-point counters (``--coverage-line --coverage-user``), so it is built
once, and every Verilator top-level run writes its own data file. ``make
coverage`` runs the top-level tests of CI in Verilator (``vtest-top-ci``)
and every unit testbench (``vunit-tests``), merges the data of all of them,
writes a report per file into ``build/coverage/report.txt`` and annotated
sources into ``build/coverage/annotated``, and prints the totals. ``make
coverage-report`` does the same on the data already in the build folder.
Both apply the rules below.

.. list-table::
   :header-rows: 1

   * - Item
     - Rule
   * - Lines
     - At least 90 % of Verilator's line points (statement blocks and case
       items) in every file under ``rtl/`` but ``rtl/sva``
   * - Branches
     - At least 90 % of the branch points (both arms of every ``if`` and of
       every conditional operator) in the same files
   * - Cover points
     - Every cover point of ``dv/tb/ets_tb_cover.sv`` hit at least once
   * - Exclusions
     - Listed in ``dv/coverage/exclusions.tsv``, each with the source text
       its line must still hold and a reason

A point counts as hit when any run or any instance reached it. The bound
assertion modules in ``rtl/sva`` are reported apart and not counted,
because they are checker code that is never taped out and most of their
lines run on every clock, which would raise the design figure without
running a line of the design. Every unit testbench is built with
coverage in Verilator, and every run of ``vunit-tests`` is counted.

The check fails when a data file, the exclusion list or
``verilator_coverage`` is missing, when a line of the data or of the
exclusion list cannot be parsed, when an exclusion no longer matches its
source line or any point, when the data holds no cover point, when lines or
branches fall below 90 %, and when a cover point is unhit. Lines and
branches have no waiver. A cover point that no test reaches yet is listed
in ``dv/tb/known_issues.txt`` as ``cover:NAME`` with its reason, and the
check then reports it as a known issue, while every other shortfall still
fails. A test that fails stops with ``$fatal``, which leaves no data. Its
run is reported and not counted when the test is listed in the known
issues, and fails the check otherwise.

The cover points are seen at the ports of ``ets_top`` and in the first unit
of every record that a ring reader drains. The tap and record points are
counted in Verilator only. The simulator of record compiles the cover
module and runs its cover statements but writes no count of them.

.. list-table::
   :header-rows: 1
   :widths: 40 40 20

   * - Cover point
     - Case
     - Tests
   * - ``c_frame_10g``, ``c_frame_1g``, ``g_port[p].u_port.c_frame``
     - both rates; every port
     - ``all_ports``
   * - ``c_length_64``, ``_65``, ``_127``, ``_128``, ``_129``, ``_256``,
       ``_512``, ``_1518``
     - frame lengths at the tap
     - ``one_port``
   * - ``c_jumbo_10g``, ``c_jumbo_1g``
     - jumbo frames at both rates
     - ``random``, ``sched_last_short_cycle``
   * - ``c_runt``, ``c_jabber``, ``c_code_error``, ``c_no_terminate``
     - runt, jabber, /E/ and missing /T/ at the tap
     - ``errors``, ``random``
   * - ``c_rx_reset_in_frame``, ``c_rx_word_after_reset``
     - frame cut by a reset; word in the first cycle after the reset
     - ``reset_rx``
   * - ``g_port[p].u_sfd.c_lane_0`` to ``_7``
     - SFD in lane 0 to 7 on each port
     - ``target1``
   * - ``u_last_10g.c_lane_0`` to ``_7``, ``u_last_1g.c_lane_0`` to ``_7``
     - last byte in lane 0 to 7 at each rate
     - ``alarm_10g``, ``alarm_1g``
   * - ``g_port[p].u_port.c_alarm``
     - alarm rising on each port
     - alarm and cross-tap alarm tests
   * - ``c_axil_aw_first``, ``c_axil_w_first``, ``c_axil_together``
     - AW first, W first, together
     - ``smoke``
   * - ``c_axil_after_core_reset``
     - access in the first cycle after a core reset
     - ``smoke``, ``reset_core``
   * - ``c_core_reset_bursts_outstanding``
     - core reset with bursts outstanding
     - ``reset_core``
   * - ``c_bursts_outstanding_16``
     - 16 bursts outstanding
     - ``jumbo_1g``, ``target2``
   * - ``c_bresp_slverr``, ``c_bresp_decerr``
     - SLVERR; DECERR
     - ``write_error``, ``ring_error_restart``
   * - ``c_irq``, ``c_pps_in``, ``c_pps_out``, ``c_rx_clock_stop``
     - interrupt; 1PPS in and out; receive clock stopped
     - ring, 1PPS and ``rx_clock_stop`` tests
   * - ``c_record_capture``, ``_violation``, ``_step``, ``_pad``
     - every record type; step record; pad
     - ``step_backward``, ``ring_full``
   * - ``c_record_drops``, ``c_record_discontinuity``
     - drop field above 0; discontinuity flag
     - ``ring_full``, ``reset_rx``
   * - ``c_record_truncated``, ``c_record_whole``
     - truncated and not
     - ``one_port``
   * - ``c_error_crc``, ``_runt``, ``_jabber``, ``_code``, ``_no_sfd``
     - each error flag
     - ``errors``, ``random``
   * - ``c_kind_gate_closed``, ``_guard``, ``_stream_early``,
       ``_stream_late``, ``_xtap_latency``, ``_xtap_timeout``,
       ``_frame_error``
     - each violation kind
     - schedule, stream and cross-tap tests; ``_guard`` by
       ``sched_last_close`` and ``load_exact_boundaries``
   * - ``c_stream_hit``, ``c_unscheduled``
     - stream hit; unscheduled hit
     - ``stream_two_taps``
   * - ``c_tags_0``, ``_1``, ``_2``, ``c_ptp``
     - tag counts; PTP event
     - ``parser_fields``
   * - ``c_new_epoch``, ``c_epoch_wrap``
     - two epochs live; epoch wrap under traffic
     - ``step_backward``, ``step_wrap``

The other cases in the table of tests are checked by the tests themselves
and are not collected as cover points: the status codes of schedule
commits and stream commands, values inside the block (elapsed time above
2^71, entry numbers, switch times, ring head and tail, coalescing events,
snapshot state) and the response delays of the memory model.

Coverage measured
-----------------

The figures below come from ``make coverage`` in the run of ``.ci/run`` on
the tree as submitted for release 1.0, over the data of the 100 Verilator
top-level runs that CI makes and every unit run. ``random`` on seed 12
failed in Verilator and left no data, so 99 top-level runs count. The ten
runs of ``vtest-top-extra`` (see CI wall time) were left out.

.. list-table::
   :header-rows: 1

   * - Item
     - Target
     - Measured
   * - Lines of the RTL
     - 90 %
     - 98.1 % (1,508 of 1,537 points)
   * - Branches of the RTL
     - 90 %
     - 98.3 % (2,038 of 2,074)
   * - Cover points
     - every one
     - 154 of 154 hit
   * - Bound assertion modules, not counted
     - none
     - lines 100 %, branches 88.8 %

The figures of the earlier tree, below, were measured by ``make
coverage-report`` over the data of 89 Verilator top-level runs, before the
statistics unit testbench passed in Verilator and before ``errors`` sent
frames without their SFD.

The figures below come from ``make coverage-report`` over the data of the
89 Verilator top-level runs that CI now makes and every unit run. The data
of 87 of those runs and of the unit runs comes from a run of CI's goals on a
clean clone of the tree as submitted, every run of which passed. The data of
``random`` on seeds 11 and 12 comes from ``make vtop.random.11`` and ``make
vtop.random.12`` on the same sources. The ten runs of ``vtest-top-extra``
(see CI wall time) were left out. With them the figures are the same.

.. list-table::
   :header-rows: 1

   * - Item
     - Target
     - Measured
   * - Lines of the RTL
     - 90 %
     - 98.1 % (1,494 of 1,523 points)
   * - Branches of the RTL
     - 90 %
     - 98.2 % (2,023 of 2,060)
   * - Cover points
     - every one
     - 153 of 154 hit, ``c_error_no_sfd`` listed as a known issue
   * - Bound assertion modules, not counted
     - none
     - lines 100 %, branches 88.0 %

Each run of ``random`` reaches a point that no other run reaches. Seed 11
takes a branch of the DMA writer's loss sums (``ets_dma_ring_losses``), and
seed 12 hits the cover statement ``abort_c`` of port 5's bound queue
assertions, which the figures above do not count.

When these figures were measured, the statistics unit testbench failed in
Verilator and left no data, so the statistics RTL was counted from the
top-level runs only. It passes since the snapshot flip no longer holds the
update queue back, and ``make coverage`` has not been run again since.

Before this set-up, CI's 29 Verilator runs left ``c_error_no_sfd``,
``c_jumbo_1g``, ``c_kind_guard`` and ``c_no_terminate`` unhit. The runs
added since reach three of them: ``sched_last_short_cycle`` sends a 1 Gb/s
frame longer than 1,518 bytes (``c_jumbo_1g``), which ``jumbo_1g`` does
not, ``sched_last_close``, ``load_exact_boundaries`` and seven others read
records with the guard kind (``c_kind_guard``), and a run of CI now sends a
frame without /T/ (``c_no_terminate``). ``c_error_no_sfd`` stayed unhit,
because the PCS model had no frame without its SFD. It has one now, and
``errors`` sends nine such frames: its Verilator run (``make
vtop.errors.1``) hit the cover point nine times in its coverage data. The
figures in the table above were measured before that, and ``make
coverage-report`` has not been run on the whole data since.

CI wall time
------------

``make ci`` must end within 45 minutes on 8 cores, and the team keeps it
under 40. It runs ``smoke`` first and then every other goal with ``make
-j8``. The Verilator top-level build and the runs that wait for it are the
longest chain, so ``vtest-top-ci`` is the first goal, and under ``make ci``
every other goal runs at nice 10 (``CI_BACKGROUND`` in the ``Makefile``).
Those goals then fill the cores that the chain leaves free rather than
slowing it down. The build and runs are arranged as follows:

On the tree as submitted for release 1.0, ``.ci/run`` took 2,517 s on a
clean clone with an empty HOME on 8 cores, within the 45 minutes but over
the 40 the team aims for. The Verilator top-level build ended about 31
minutes after the start, of which the compile of the file that holds the
tests took the most, and the Verilator runs and ``make coverage`` took the
last 11 minutes. Every other goal had ended before the build. A unit
gate-level run at the lowest priority shared the machine for about ten
minutes, and another Verilator build started in its last two minutes. The
build is therefore the chain to shorten, for example by splitting the
tests file, and not the number of runs.

On the tree with the registered boundaries, the reset tree and the boundary
review tests, ``.ci/run`` stopped after 3,037 s, over the 45 minutes, at a
proof whose harness had not followed a renamed port (fixed since). The
Verilator build took 47 minutes of it, and the compile of the tests file
(30 MB of C++, up from 28.5 MB) 38 minutes at -O0, while every other goal
and a seed sweep at the lowest priority shared the machine. Three of the
new runs were moved out of CI into ``make vtest-top-extra`` before that
run, and the build is still the chain to shorten.

- One Verilator top-level build is shared by every run, and its compile
  takes jobs of its own, one per core. The design is kept in a class of
  its own (``dv/tb/tb_top.vlt``), and the compiler options are set per file
  in ``dv/tb/vtop_opt.mk``. The design's eval code is compiled at -O1. The
  scheduler, the testbench classes and interfaces, the rest of the
  testbench module and the Verilator runtime library are compiled at -O2.
  Constructors and initial values stay at -O0, and so does the one file
  that holds the testbench module's tests (23 MB of C++), which takes gcc
  560 s to 870 s of CPU time even at -O0. The eight largest files are
  compiled first, so that file never waits.
- The runs that take longest in Verilator are started first
  (``LONG_RUNS`` in ``dv/tb/tb.mk``, in both simulators). A test that is
  not listed there starts after them.
- CI runs every top-level run in Verilator, ``random`` on seeds 11 and 12
  included, except fourteen long runs (``VTOP_OUTSIDE_CI``): ten that add
  no line, branch or cover point, and ``review_reset_pop_phase`` on seeds 1
  and 2, ``review_abort_waiting_token`` and ``late_key_removals``, whose
  share of the coverage was not measured. ``make vtest-top-extra`` runs
  those fourteen. Each of them
  runs in CI in the simulator of record.
- The unit testbenches count lines, branches and cover points but no
  toggles, which no report reads. That halved their build time.
- The statistics unit testbench leaves loops of more than 100 statements
  rolled (``--unroll-stmts 100``) and compiles only the design and the
  model at -O1 (``dv/unit/stats/tb_stats.vlt``, ``vstats_opt.mk``). Its
  generated C++ fell from about 210 MB (147 MB without toggle counters) to
  43 MB.

Why Verilator runs were slow
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A profile of ``smoke`` (``perf record`` on the top-level binary, 9,527
samples) with the old options, in which everything but the design's eval
code was compiled at -O0, spent 30 % of its time in the design, 17 % in the
scheduler's own code (assertion sampling, triggers), 5 % in the runtime
library and 4 % in the testbench classes. The other 42 % went to calls of
small library templates (shared pointers of the coroutine scheduler, array
and wide-word accessors), which -O0 leaves as calls. The design is not the
main cost, so compiling the rest at -O2 halves every run:

.. list-table::
   :header-rows: 1

   * - Run, Verilator
     - Old options (s of CPU time)
     - New options (s of CPU time)
   * - ``vtop.smoke.1``
     - 45.6
     - 21.4
   * - ``vtop.reset_rx.1``
     - 147.8
     - 67.4

The runs of each row ran side by side on the same load. A build with -O1
in place of -O2 took 26.5 s for ``smoke`` alongside them, and the build of
this tree with the new options 23.0 s on its own. Unpaired, the ten runs of
``vtest-top-extra`` with the new options on this machine took 0.51 of
their CPU time in the CI run with the old options, and ``random`` on seed
11 took 0.44 of its time with the old options on this machine.

Measured CPU times
~~~~~~~~~~~~~~~~~~

The figures below were measured with ``/usr/bin/time`` or taken from
Verilator's own report, on this tree or on a tree with the same RTL,
testbench and model. The rows marked "this machine" were measured on the
shared 8-core machine at a load average of 25 to 45, where CPU time is
inflated, so they are upper bounds. The rows marked "CI run" come from the
logs of a run of ``make -k ci`` on a clean clone with nothing else
running, with the old build options and the old set of runs (3,080 s wall).

.. list-table::
   :header-rows: 1
   :widths: 30 22 48

   * - Part
     - Make target
     - Measured
   * - Top-level testbench build, Verilator, old options
     - ``vtest-top`` (its first step)
     - This machine: 1,848 s of CPU time with three jobs, 34 minutes
       wall. Verilating took 288 s on one core, the file with the tests
       about 870 s alone, the other 218 files about 690 s. CI run:
       verilating 382 s, compiling 1,002 s wall
   * - Top-level testbench build, Verilator, new options
     - ``vtest-top``
     - This machine: verilating 486 s of CPU time (24 minutes wall at a
       load average of 43). The other 108 files (the design and the model
       at -O1, the rest at -O2) took 475 s of CPU time with two jobs,
       11 minutes wall. The file with the tests and the
       constructors, whose C++ and options are those of the old build,
       were taken from it, so the new build was not timed whole. It adds
       about 200 s of CPU time to the old one, off the chain
   * - ``random`` on seeds 11 and 12, Verilator
     - ``vtop.random.11``, ``vtop.random.12``
     - This machine, old options: both pass (65 checks each), 316 s and
       319 s of CPU time, 598 us and 602 us simulated. New options: seed
       11 passes in 139 s
   * - Top-level runs, Verilator, old options
     - ``vtop.NAME.SEED``
     - CI run: 97 runs, 12,649 s of CPU time, 8 s to 623 s each. The four
       ``drain_phase_sweep`` runs took 602 s to 623 s each, then
       ``schedule_status`` 462 s and ``drain_end_write`` 455 s
   * - The ten runs of ``vtest-top-extra``, Verilator
     - ``vtest-top-extra``
     - CI run, old options: 2,479 s of CPU time, each passed. This
       machine, new options: each passed, 1,261 s of CPU time in all
       (``schedule_status`` 239 s, ``stats_losses`` 180 s,
       ``stats_streams`` 165 s, ``stats_mixed`` 135 s, ``stream_fill``
       125 s, the other five 69 s to 101 s)
   * - Top-level runs, simulator of record
     - ``test-top``
     - CI run: 99 runs, 7,517 s wall in all under CI's load. This
       machine: ``alarm_10g`` 46 s and ``stats_losses`` 117 s of CPU time
       (69 s and 132 s wall in the CI run)
   * - Unit testbenches, simulator of record
     - ``unit-tests``
     - This machine: 66 s of CPU time for all 15
   * - Unit testbenches, Verilator, build and run
     - ``vunit-tests``
     - Measured before this work: 1,265 s for the 14 other than
       statistics, 151 s for statistics (``vtest-stats``, 146 s of it the
       build), which passes since the snapshot flip was changed
   * - Formal proofs
     - ``formal``
     - CI run: 281 s of proof time in all (the proofs' own reports)
   * - Lint and elaboration
     - ``lint``, ``elab``
     - This machine: 30 s and 2 s of CPU time
   * - Mutants, target 2
     - ``mutants``, ``target2``
     - Not timed. A mutant runs one unit testbench in the simulator of
       record, at most 17 s of CPU time each here. The three target-2
       runs took 47 s to 50 s wall each in the CI run

Estimate of make ci
~~~~~~~~~~~~~~~~~~~

``make ci`` was not run whole on the new set-up. Its wall time was
estimated from the CPU times above by replaying CI's goals in their order
on 8 cores with 8 make jobs, the build's own 8 compile jobs, and the
shares that nice 0 and nice 10 get under Linux. The Verilator runs were
scaled by the measured 0.47, the runs of the simulator of record by 0.78
(the mean of their CPU time against their wall time in the CI run, for
the two runs timed here), and the mutants taken as one unit run each plus
5 s. Replayed with the old options, the old priorities and the old set of
runs, the same model gives 21.8 minutes for the build and 49.4 in all,
against 23.6 and 51.3 measured in the CI run. It is about 2 minutes
optimistic, mostly in the build, because it does not see the compile jobs
of the unit builds.

.. list-table::
   :header-rows: 1

   * - Case
     - Build ends
     - Last Verilator run ends
     - ``make ci`` ends
   * - Verilating 382 s, the file with the tests 870 s, runs at 0.47
     - 21.8 min
     - 32.8 min
     - 33.3 min
   * - Verilating 288 s, the file with the tests 560 s, runs at 0.47
     - 15.1 min
     - 26.2 min
     - 33.3 min
   * - As the first, runs at 0.6
     - 21.8 min
     - 35.8 min
     - 36.3 min
   * - As the first, ``vtest-top-extra`` kept in CI
     - 21.8 min
     - 35.3 min
     - 35.8 min

So ``make ci`` should take about 35 minutes on 8 cores with nothing else
running, and 38 at worst, with the model's 2 minutes added. The chain is
the build (15 to 22 minutes, mostly verilating and the file with the
tests, both on one core) and then the 89 Verilator runs, about 5,100 s of
CPU time. With a short build the other goals (about 8,100 s of CPU time at
nice 10, 5,900 s of it ``test-top``) end last. Each test added to a
group's list adds its own run time in both simulators.

Design-review cases
-------------------

.. list-table::
   :header-rows: 1
   :widths: 12 44 44

   * - Case
     - Test
     - Note
   * - DR-1
     - ``stream_two_taps``, ``test-stream`` (unit)
     -
   * - DR-2
     - ``stats_snapshot_rules``, ``dr2_alias`` in ``make test-stats``
     -
   * - DR-3
     - ``all_ports``, ``target2``
     - order checked on every record; the pick rate is not measured
   * - DR-4
     - ``xtap_long_frame``, ``make test-xtap`` (unit)
     -
   * - DR-5
     - ``alarm_10g``, ``alarm_1g``, ``alarm_lane7_one_SNAP``,
       ``alarm_lane7_all_SNAP``, ``alarm_1g_snap256``
     - misses target 4 with the last byte in lane 7 and /S/ in lanes 1 to 7
       or a snap over 64 (known issues, see Target runs)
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
     - ``stream_fill``, ``stream_full``, ``test-stream`` (unit)
     - 4,096 random inserts; TABLE_FULL and a move under traffic at the top
       level, and a relocation case ending in table full in the unit test
   * - DR-14
     - ``target2`` with every frame violating, ``test-merge`` (unit)
     - the drops field of every violation record is compared with the
       model, and the unit test checks that records lost at the violation
       FIFO's input go to the port's next record written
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
     - ``trigger_hold_step``, ``trigger_hold_full``, ``trigger_step_held``,
       ``hold_large`` and ``hold_large_step`` in ``make test-merge``
     -
   * - SR-4
     - ``change_mid_frame``
     - a frame ending just before the switch is reached only by chance
   * - SR-5
     - ``xtap_sr5``, ``make test-xtap`` (unit)
     -
   * - SR-6
     - ``write_error``, ``ring_error_restart``
     - alarms while the ring is stopped are not checked yet
   * - CR-1
     - ``review_bank_rx_reset``
     -
   * - CR-2
     - ``make test-stats``
     - not run at the top level
   * - CR-3
     - ``alarm_10g``, ``alarm_1g``, ``xtap_alarm_10g``, ``xtap_alarm_1g``,
       ``xtap_alarm_1g_snap256``, ``alarm_lane7_busy_SNAP``
     - the four tests of release 1.0 pass, and the new ones miss (see Target
       runs)
   * - CR-4
     - ``drain_sfd_pending``
     -
   * - CR-5
     - ``drain_full_tokens``, ``drain_split_fifos``
     -
   * - CR-6
     - ``drain_core_reset``
     -
   * - CR-7
     - ``drain_phase_sweep`` (seeds 1 to 4), ``drain_end_write``,
       ``drain_second_reset``
     - eleven phases per seed
   * - CR-8
     - ``drain_clock_stop``
     -
   * - RV-1
     - ``review_bank_release``
     -
   * - RV-2
     - ``review_discard_reset``, ``drain_idle_flush``
     - the flush is reached by fault injection in the testbench
   * - RV-3
     - none
     - fix not landed
   * - RV-4
     - ``review_step_lost``
     -
   * - RV-5
     - ``review_ring_disable``
     -
   * - RV-6
     - ``review_timeout_lost``
     - no top-level test of the idle-check flush
   * - RV-7
     - ``reset_core``, ``reset_rx``
     -
   * - RV-8
     - ``review_stream_load``
     -

Formal proofs
-------------

The formal proofs take one unit at a time at a small size, drive its inputs
freely within a few stated assumptions and check immediate assertions in a
harness of ``dv/formal``. You run them all with ``make formal`` (add
``-j`` to run them side by side). Each proof is a make target of its own
(``formal.FILE.TASK``) and prints its result, mode, depth, engine and run
time. Only a pass counts: a failed, undecided or timed-out proof (each
proof file sets its own budget, 600 s or 3,000 s) and a missing tool fail
the target. An unbounded proof was closed either by property-directed
reachability (``abc pdr``) or by k-induction (``smtbmc``, ``mode prove``),
which checks the base case and the induction step to the depth given and
so holds for every trace. A bounded proof states its depth in solver steps
from reset. In the asynchronous FIFO proofs either clock can change at each
step.

The times below were measured by ``make -j8 formal`` on an 8-core machine
whose load average was about 28 at the time, so most of each time was
spent waiting for a core. The whole target took 8 min 14 s, and the
slowest proof came within 46 s of its time-out. The rows of the
asynchronous FIFO and of the cross-tap join give the times of a later run
of ``make formal`` one proof at a time, on a machine at a load average of
30 to 40, in which all 12 proofs passed in about 10 minutes. ``sync_loop.prove``
joined afterwards. On the tree merged with the crossing drain, ``make
formal`` passed all 13 proofs in about 5 minutes. With the reduced-size
ring writer proof and the unbounded four-row statistics proof, all 14 proofs
of ``make formal`` passed, run as two proofs at a time at a load average of
33 to 40, in about 18 minutes. The longest were ``dma.bmc_small`` (736 s,
348 s of process time as sby reports it) and ``stats_rmw.tags_rows4``
(406 s, 207 s).

.. list-table::
   :header-rows: 1

   * - Proof
     - Unit and size
     - Properties
     - Result (``make formal``)
   * - ``merge_pick.ports2``, ``merge_pick.ports3``
     - ``ets_merge_pick`` with two and with three active ports (the others
       down), two queued records per port, keys of 3 bits
     - A pick is never a record being read or one not yet ready, and its key
       is at or below every key any other port can still offer, so the picks
       are in nondecreasing key order. A port that drains keeps its records
       in that order. A ready record below every other offer is picked
       within 3 cycles in which the reader is ready
     - Pass, unbounded, 201 s and 403 s
   * - ``async_fifo.depth2``, ``async_fifo.depth4``, ``async_fifo.depth8``
     - ``ets_async_fifo`` with 2, 4 and 8 entries of 2 bits, two
       free-running clocks
     - Pushes and pops come at any time. Tracked entry: the word shown at
       the read side is the tracked word whenever all earlier words have
       been popped, and no word is shown that was not written. No push is
       accepted while full, so occupancy stays within the depth, and the free
       count never exceeds the real room. A written word is shown within 4
       read clock edges once the read side is ready
     - Pass, unbounded (k-induction, depth 4), 3 s, 4 s and 10 s
   * - ``xtap_untracked.prove``
     - ``ets_xtap`` with all four pairs and every input free: end
       descriptors of any port in any cycle, settings, applies and register
       accesses at any time, and the reset at any time after the first
       cycle. The index, kept list, pending ring, sequence attach, register
       block, bounds and latency arithmetic are cut, so their outputs are
       free in every cycle and the untracked decision itself is free
     - Every pair's untracked event names the port of the end descriptor
       granted ``XTAP_LATENCY`` (7) cycles earlier (``a_pair_frame``), and
       the joined ``untracked`` vector is that port alone when any pair
       flags the frame and zero otherwise (``a_join``). So no two frames
       share a cycle, and each untracked frame counts once in
       ``XTAP_UNTRACKED``
     - Pass, unbounded (k-induction, depth 10), 19 s
   * - ``sync_bus.prove``
     - ``ets_sync_bus`` of one data bit, two free-running clocks, each side
       reset in its first edge and then at any time
     - The destination never shows ``dst_valid`` in two consecutive
       destination cycles (``a_valid_spacing``)
     - Pass, unbounded, 9 s. A copy whose destination toggle does not flip on
       a capture fails it
   * - ``sync_loop.prove``
     - ``ets_sync_loop`` with every input free (master time, steps,
       settings, receive reset, link, samples and bus busy), reset in the
       first cycle and at any time after it. Samples never come in two
       consecutive cycles, which ``sync_bus.prove`` shows of the sample bus
       that drives this input
     - Tracked pairs never come in consecutive cycles (``a_track_spacing``).
       The integrator, added in two halves over two cycles, equals a
       reference that adds each tracked pair's step in one saturating add
       and is read a cycle later (``a_integral``), and it stays within
       ±2^34 (``a_integral_bound``)
     - Pass, unbounded (k-induction, depth 14), 7 s
   * - ``sync_loop.clamp``
     - As ``sync_loop.prove``, with samples in any cycle
     - ``a_integral_bound``: the two limit tests are taken on the same mixed
       sum that is stored, so the clamp holds even when tracked pairs follow
       each other
     - Pass, unbounded (k-induction, depth 14), 7 s
   * - ``record_fifo.bmc``
     - ``ets_record_fifo`` of 8 units, capture records of 1 to 4 units,
       free ring room, trigger hold and discard, ring stop and losses
     - Each record leaves once, sent or discarded, in write order, and every
       unit of a sent record comes out in place. The room never exceeds the
       depth
     - Pass, bounded, depth 12, 358 s
   * - ``stats_rmw.tags``
     - ``ets_stats_rmw`` with two rows of one 2-bit field and 1-bit steps,
       its own tag and two group tags. Updates, clears, epochs, group
       choices, snapshot reads and resets come at any time the slot rules
       allow, so every sequence of frame updates, snapshots and sweep steps
       is covered
     - Each result, copy decision, copied value and index equals that of a
       reference that applies the same updates one at a time, and so does
       every snapshot read. The group copy decision equals the reference's
     - Pass, unbounded, 184 s
   * - ``stats_rmw.tags_rows4``
     - As ``tags``, with four rows
     - As above
     - Pass, unbounded, 263 s (165 s of process time as sby reports it),
       run with ``make formal.stats_rmw.tags_rows4`` beside one other proof
       at a load average of about 4
   * - ``stats_rmw.bins``
     - ``ets_stats_rmw`` with four rows, no tags, saturating fields, and the
       copy decision free in every cycle, as the histogram table takes it
       from the stream table
     - As above, without the group copy
     - Pass, unbounded, 452 s
   * - ``gate_bank.slots3``
     - ``ets_checker_bank`` (all eight ports, port 0 driven) with up to
       three frames of port 0 in flight, and the gate engine's commit,
       switch and release rule of one port modelled in the harness
     - No commit or host write reaches the bank that is not the oper bank
       while a frame that has sampled the view may read it
       (``a_owned``). Each bank's count equals the frames held in it, which
       covers the frames dropped after an abort (``a_count_0``,
       ``a_count_1``), and ports without frames count nothing
       (``a_others_idle``)
     - Pass, unbounded, 23 s (run alone with ``make formal.gate_bank.slots3``
       on a machine at load average 92). A copy of ``ets_checker_bank`` in
       which a frame still choosing its bank does not hold ``inflight``
       fails ``a_owned``
   * - ``dma.bmc``
     - ``ets_dma`` with the capture ring of 2 KB at base 0, records of one
       beat (two units) from any port, any flush time and coalescing count,
       write responses OKAY or SLVERR at any time after the last beat, free
       ``awready`` and ``wready``, violation ring off
     - At most 16 bursts between address and response, no burst across a
       4 KB boundary, every burst inside the ring and inside the space from
       head to the host's tail, head on a beat inside the ring and moving
       only forward within that space and never onto the tail, no record
       lost while the ring has not stopped, never more records committed
       and lost than taken, and once the ring has stopped and every burst
       has its response, records committed plus records lost equal records
       taken
     - Pass, bounded, depth 30, 145 s, and 84 s on the tree merged with
       the ring disable of the DMA writer. With the block and outstanding
       parameters at their defaults, 65 s, run alone
   * - ``dma.bmc_small``
     - ``ets_dma`` at a reduced size: blocks of 128 bytes (``BLOCK_LOG2`` 7,
       bursts of two beats) and a capture ring of 256 bytes, otherwise as
       ``bmc``
     - As ``bmc``
     - Pass, bounded, depth 32, 555 s (267 s of process time as sby
       reports it), run beside one other proof at a load average of about 4

At its full size the ring writer proof does not reach a write response.
``dma.cover`` (``make formal.dma.cover``, depth 60) reached the first
commit of head at step 46 and had reached neither a stop with lost records
nor the exact loss count after 1,200 s. Depth 30 covers the filling of the
first 1 KB block and the acceptance of its burst address (step 25), but not
the burst's response, so ``dma.bmc`` checks the properties on head and on
lost records only before the first commit. A run of depth 48 was stopped
undecided after 2,700 s.

The ring writer is therefore also proved at a reduced size, through two
parameters of ``ets_dma`` that change nothing at their defaults: the burst
block (``BLOCK_LOG2``, 10 by default, so 1 KB) and the number of bursts
outstanding (``OUTSTANDING``, 16 by default). The block size sets only the
width of the slot field in the write position, the slot that closes a
buffer, the alignment of a closed buffer's end and the first beat handed to
the write channel. Buffer states, issue, the outstanding count and its entry
memory, the write jobs, the responses, the commit of head, the stop, the
giving up of buffers and the loss counts depend on a buffer being closed and
not on how many beats it holds, and they run unchanged. A ring of 256 bytes
holds two 128-byte blocks, as the 2 KB ring of ``dma.bmc`` holds two 1 KB
blocks, so one block is outstanding while the next fills, a commit frees
space and head wraps after the second block, all within 33 steps. The
outstanding limit changes only the width of the count and of the entry
pointers and the depth of the entry memory. Note that the loaded flush
floor is taken at half of 16 bursts whatever the limit, so at a limit of 4
only the unloaded floor of 64 cycles applies.

The cover runs show how deep each case lies. They are part of ``make
formal-long``, not of ``make formal``.

.. list-table::
   :header-rows: 1

   * - Run
     - Size
     - Step at which each case is first reached
     - Result
   * - ``dma.cover_small``
     - 128-byte blocks, 256-byte ring, 16 outstanding, depth 40
     - burst address taken 11, first commit of head 18, a stop with records
       lost 19, the exact loss count with records lost (the condition of
       ``a_loss_exact``) 22, a wrap of head 33
     - All five reached within 6 minutes, beside other proofs. The run was
       stopped while it wrote its traces, which take minutes each at this
       width, so the target has not ended in a pass
   * - ``dma.cover_limit``
     - 128-byte blocks, 1 KB ring, 4 outstanding, depth 50
     - as above up to the exact loss count, and 4 bursts between address and
       response at step 36
     - Pass, 1,003 s (411 s of process time as sby reports it), of which
       about 9 minutes went to writing the traces
   * - ``sync_bus.cover``
     - one data bit, two free-running clocks
     - a value delivered after both resets (``c_valid``) 30
     - Pass, 297 s at a load average near 65 (``make
       formal.sync_bus.cover``). An earlier run reached its 600 s budget
       undecided at a load average near 75, which is a fail, so its budget
       was raised to 1,800 s

``dma.bmc_small`` checks every property to depth 32, so ``a_loss_exact`` and
the properties on head are checked after the first commit, after a stop and
once the loss count is exact, in every trace of that length. The wrap of
head at step 33 lies just beyond it, and ``dma.bmc_wrap`` (depth 36, ``make
formal.dma.bmc_wrap``) takes it in: it passed in 1,523 s (724 s of process
time as sby reports it), too long for ``make formal``. Sixteen bursts
outstanding are not reached by any run: with 128-byte blocks a buffer
returns to filling only after the last beat of its burst, about 7 cycles per
block, so 16 bursts would need about 120 steps, and with 1 KB blocks 256
records. The limit itself is reached at 4 outstanding instead. The 16-beat
block, its 4-bit slot field and the 4 KB boundary (``a_4k`` holds trivially
for 128-byte blocks) are checked only in ``dma.bmc`` to depth 30 and in
simulation by the bound checker below.

Property-directed reachability left the asynchronous FIFO of 4 entries
undecided after 1,200 s, and again after 900 s on this tree. The FIFO is
proved instead by k-induction, with strengthening invariants in its
harness that are asserted like the properties, so the proof checks them
too. Ghost flags in the harness follow each synchronizer stage: whether it
has sampled since its own reset, after the peer's reset, and after the
peer's first pointer clear. The harness also keeps each side's flop values
from before its reset and its pointer from before its first clear, which
hold still until then and which a stage may still show. The invariants tie
the pointers to the harness's word counts once cleared, put the samples
taken after the clear in order between the two pointers, show that an
acknowledge or an alive level in a sample means the sample came after the
peer's clear, and bound the registered free count by the room that its
sample shows. With them the induction closes at depth 4 for 2, 4 and 8
entries. A copy of the FIFO whose free count is one too high fails the
induction (``a_free``), so the proof is not empty.

Property-directed reachability did not close the ring writer or the record
FIFO. ``dma.prove_small_port`` (the size of ``bmc_small``, records of port 0
only) was stopped undecided after 15 minutes with two of its ten properties
proved, and the full-size ``dma.prove`` was undecided after 1,200 s in an
earlier round. ``record_fifo.prove`` (8 units) was stopped undecided after
18 minutes in this round and after 640 s before, and
``record_fifo.prove_depth4`` (4 units) after 31 minutes with two properties
proved. K-induction with strengthening invariants was not tried for either.
For the ring writer the invariants would have to tie head, the write
position, both buffers, the outstanding entries and the harness's counts
together, and for the record FIFO the RAM rows, the prefetch window, the
output beats and the harness's tags. On the tree that added the sample bus
proof, plain k-induction of the record FIFO of 4 units (``smtbmc yices``,
depth 16, no strengthening invariants) was tried once, at a load average
near 75: after its 1,500 s budget the base case had reached step 8 and the
induction step had worked down to step 12, undecided. The ring writer was
not tried again. Both units stay bounded, and their unbounded proofs are
open.

A bounded proof stands for all time only if its depth reaches every state
the harness can reach. Neither depth does that, and the two cases differ:

* Ring writer. At the reduced size, a commit of head and a wrap of head are
  the deepest cases that the properties on head and on lost records depend
  on. ``dma.cover_small`` searches the RTL for the shortest trace to each and
  found the first commit at step 18 and the first wrap at step 33. The first
  block of two one-beat records closes and its burst address is taken at
  step 11, and head commits at 18 after its two beats and the response. Head
  wraps (back to 0 after 256 bytes) when the second block commits, at 33.
  These steps come from the shortest cover traces and were not counted cycle
  by cycle in the RTL. Depth 36 therefore covers one commit and one wrap, and
  ``dma.bmc_wrap`` checks every property to that depth. It takes 1,523 s, so
  it runs in ``make formal-long`` and not in ``make formal``, whose
  ``dma.bmc_small`` (depth 32) covers the first commit, a stop with records
  lost and the exact loss count, but not the wrap. Depth 36 is still not the
  sequential depth of the harness: a second wrap, more than four bursts
  outstanding at this size and the harness's 16-bit record counts lie deeper.
* Record FIFO. Depth 12 does not cover the FIFO's sequential depth, counted
  from the RTL. A record is written in one cycle at the least, so the 4-bit
  tag of the harness wraps only after 16 records, at step 17 or later. The
  per-port loss counts behind the read side are 32 bits wide and saturate
  only after 2^32 − 1 discards, so no depth reaches every state. The
  properties do not read the loss counts, but a bounded run cannot show that
  they never influence order or placement. ``record_fifo.bmc`` is a bounded
  check to depth 12 and no more.

The harnesses assume what the units around the block guarantee. Records are
pushed only with room, and a port's new record and watermark are never below
its watermark (the watermark rule of the port queue). A record is popped only
while the merge reads it, as ``a_pop_busy`` checks in simulation. A record
FIFO write starts only with room for the whole record. Each side of the
asynchronous FIFO is reset once at the start, in its first clock edge, and
the other side may then be in reset or running for any number of edges.
The cross-tap proof assumes only that the reset is asserted in the first
cycle. The statistics proof issues
updates only in the first cycle of a slot and snapshot reads only in the
second, as the unit's slot phase does, and a group tag only where the row
holds one.
The ring writer harness
offers a record only while the ring is not stopped and while 64 bytes for
the record and for each beat taken in the two cycles before fit in
``free_bytes``, the rule of the capture FIFO. The host moves the tail
forward in steps of 32 bytes, never past head, and the memory answers a
burst only after its last beat. The settings are chosen freely in reset and
then held. ``dma.prove_small_port`` takes records of port 0 only.

The proofs leave these cases out. The merge proof has no step, no epoch
change, no activating port and no port that comes up again after draining.
The asynchronous FIFO proof has no reset in mid-traffic, and its
synchronizers are plain flops, so metastability is not modelled. It is
proved for 2, 4 and 8 entries, not for the 16, 64 and larger FIFOs that the
design builds, whose logic differs only in the widths. It builds the FIFO
with ``DRAIN`` off. With ``DRAIN`` on, which drains the words of a write side
reset alone, the induction fails on its invariants, which do not describe the
drain, and a write side reset in mid-traffic is outside the harness anyway,
so the drain is checked in simulation only. The cross-tap proof
says when and on which port an untracked event arrives, not whether the
frame should have been untracked, which depends on the index, the kept list
and the ring that it cuts away and which ``make test-xtap`` checks against
its model. It stops at the ``untracked`` output of ``ets_xtap``, and the
statistics unit's counter of ``XTAP_UNTRACKED`` is checked in simulation
only. The record
FIFO proof sends no step, violation or pad records and keeps ``wr_hit`` low.
The gate bank proof assumes that the checker samples the view two cycles
after a grant and claims the bank two cycles later, that a frame choosing
before the switch may take either bank and one choosing after it takes the
oper bank, and that at most one frame is granted, retired and dropped per
cycle. It models the schedule controller by its release rule and leaves out
its timing, the time compares, steps and the table writes themselves, which
``ets_gate_sva`` checks in simulation.

The statistics proofs check a value only on rows
cleared since the last reset, as the reference knows no others, and take
one table at a time: the copy decision that the stream table hands to the
histogram table is proved in ``tags`` and taken as free in ``bins``. The
tagged table is proved unbounded at two and at four rows, so no depth needs
to be argued for it. They run the behavioural RAM model, so the macro build's row select
and group copies are covered by simulation only. The slot choice of
``ets_stats`` (frames, events, sweep) and the epoch stamping are outside
them. The runs of ``tags`` and ``bins`` were started side by side on an 8-core
machine whose load average was above 60, so their times are mostly waiting.
The same property-directed reachability run of ``tags_rows4`` took 1,457 s
on that machine, so its time depends on the load more than that of the
bounded run it replaced (depth 60). K-induction of the same harness
(``smtbmc``, depth 16, no strengthening invariants) was undecided when its
900 s budget ran out and is not used.
The ring writer proof has no restart, no disable, no violation records, no
records of one or of more than two units (so no pad, no half beat and no
record split across two bursts) and one ring base, and it checks neither the
data nor the strobes of the bursts. Its reduced sizes are described above.

Each proved property is also a concurrent assertion in a bound checker, which
runs in every top-level simulation:

.. list-table::
   :header-rows: 1

   * - Harness assertion
     - Bound assertion
   * - ``a_pick_idle``, ``a_pick_ready``, ``a_pick_lowest``, ``a_pick_order``
     - ``ets_merge_pick_sva``: ``a_pick_idle``, ``a_pick_ready``,
       ``a_pick_lowest``. ``ets_merge_sva``: ``a_order`` on the capture FIFO
       input
   * - ``a_progress`` (merge)
     - ``ets_merge_pick_sva``: ``a_progress``, counted only while no step
       record waits and no newly offering port awaits its comparison.
       ``a_progress_total`` counts those cycles too, with two more allowed
       per port
   * - ``a_tracked``, ``a_no_phantom``
     - ``ets_async_fifo_sva``: the scoreboard assertion (word out of order)
   * - ``a_occupancy``, ``a_free``
     - ``ets_async_fifo_sva``: free count at most the depth, push only with
       room
   * - ``a_shown``
     - ``ets_async_fifo_sva``: written word shown within ``STAGES`` + 2 read
       edges
   * - the strengthening invariants of the FIFO harness (``i_*``)
     - none. They state the ghost flags of the harness and have no
       meaning outside it
   * - ``a_valid_spacing`` (sample bus)
     - ``ets_sync_bus_sva``: ``a_valid_spacing``, in every instance
   * - ``a_track_spacing``, ``a_integral``, ``a_integral_bound``
       (synchronizer)
     - ``ets_port_sync_sva``: the assertions of the same names, against the
       same one-add reference
   * - ``a_pair_frame``, ``a_join`` (cross-tap)
     - ``ets_xtap_grant_sva``: ``a_untracked_frame`` (one per pair) and
       ``a_untracked_join``, with ``$past`` over ``XTAP_LATENCY`` cycles.
       ``ets_xtap_sva``: ``a_untracked_taken`` on each pair alone
   * - record FIFO order and unit assertions
     - ``ets_record_fifo_sva``: ``a_seq_order`` (capture records leave in
       rising sequence number) and ``a_discard_taken``
   * - ``a_space``
     - ``ets_record_fifo_sva``: ``a_space_bound``. ``ets_merge_sva``:
       ``a_fifo_bound``, ``a_space_bound``
   * - ``a_stage_4``, ``a_copy_idle``, ``a_result``, ``a_copy``,
       ``a_copy_data``, ``a_copy_index``, ``a_group_copy``, ``a_fetch``
       (statistics)
     - ``ets_stats_rmw_sva``: the assertions of the same names (the index
       is checked within ``a_copy_data``), against the same reference
       (``ets_stats_rmw_shadow``). It is loaded by ``make test-stats`` and by
       every top-level test
   * - ``a_owned`` (gate bank)
     - ``ets_gate_sva``: no table or reciprocal write of a port from its
       switch until ``inflight`` has been low for a cycle.
       ``ets_checker_sva``: ``a_bank_phase``, ``a_bank_first`` and
       ``a_bank_last`` (every query and lookup reads a bank that counts its
       frame)
   * - ``a_count_0``, ``a_count_1``, ``a_others_idle``
     - ``ets_checker_sva``: ``a_bank_drop``, ``a_bank_idle`` (a port with no
       frame between grant and last-bit result counts none in either bank)
       and ``a_bank_busy``
   * - ``a_outstanding``, ``a_4k``, ``a_ring``, ``a_released``,
       ``a_head_align``, ``a_head_forward``, ``a_no_loss`` (ring writer)
     - ``ets_dma_ring_checker`` (``dv/formal``), for both rings and any
       ring size and base, bound into ``ets_dma`` by ``make
       formal-checkers``, which runs the DMA unit test with it (42 passed,
       0 failed, and 62 passed, 0 failed on the tree merged with the ring
       disable, and 73 passed, 0 failed with the block and outstanding
       parameters). It is not in the top-level runs. ``a_lost_bound`` and
       ``a_loss_exact`` count committed records from the head, which holds
       only for the harness's records of one beat, and have no concurrent
       form

The bound assertions ran in ``make test-merge`` (79 passed, 0 failed) and
in the top-level tests ``smoke``, ``all_ports``, ``reset_rx``,
``reset_core``, ``step_backward``, ``ring_full_counted``,
``trigger_pre_post`` and ``trigger_port_drops`` (seed 1, each run as
``make top.NAME.1``), which all passed. The record FIFO checker's ports were
narrowed to the first word of a beat afterwards, and ``make test-merge``,
``smoke`` and ``ring_full_counted`` passed again with it. In Verilator,
``make vtest-merge`` (79 passed, 0 failed) and the top-level ``smoke`` and
``reset_rx`` passed with the new checkers. The rest of the top-level suite
has not been run with them.

The cross-tap join assertions ran in ``make test-xtap`` (2,989 passed, 0
failed) and in the top-level tests ``xtap_untracked``, ``xtap_forward`` and
``xtap_inject`` (seed 1, ``make top.NAME.1``), which passed. The rest of the
top-level suite has not been run with them.

Two more bound assertions check in simulation what the design relies on
where no proof covers it:

.. list-table::
   :header-rows: 1

   * - Assertion
     - Checker
     - What it checks
   * - ``quiet_after_rx_reset_a``
     - ``ets_port_cdc_sva``, one per port
     - From a receive reset until the front end applies an enabling
       configuration from the core, nothing is pushed into the start, data
       or end FIFO of the crossing. Only an applied pulse that the crossing
       acknowledges counts, not one in the cycle after a new value arrives.
       A core reset that closely follows a receive reset clears the crossing
       instead of draining it, and loses no count only because of this.
   * - ``a_slave_load_held``
     - ``ets_port_sync_sva``, one per port
     - A slave counter's load value (seconds) is the same in the cycle
       before a load as in the cycle of the load, because the counter forms
       the next second from the earlier value. ``a_load_held`` in
       ``ets_timebase_sva`` checks the same in the master counter.

Both ran, with the rest of the bound checkers, in the unit tests of the
crossing and the time base in both simulators and in the top-level tests
that reset a port or step the time in the simulator of record, and neither
fired:

.. list-table::
   :header-rows: 1

   * - Run
     - Result
   * - ``make test-queue`` (seed 1, and seed 1 from a random start state)
     - 32,165 passed, 0 failed, in each run
   * - ``make vtest-queue``
     - 32,165 passed, 0 failed
   * - ``make test-rx-queue``, ``make vtest-rx-queue``
     - 2,997 passed, 0 failed, in each simulator
   * - ``make test-time``
     - time base 13,073 passed, port synchronizer 209 passed, 0 failed
   * - ``make vtest-time``
     - time base 13,175 passed, port synchronizer 209 passed, 0 failed
   * - ``make run-top`` with ``reset_rx``, ``reset_core``,
       ``step_backward``, the eight directed ``drain_*`` tests,
       ``review_bank_rx_reset`` and ``review_discard_reset`` (seed 1), and
       ``drain_phase_sweep`` on seeds 1 to 4
     - 17 passed, 0 failed

The top-level tests have not been run in Verilator with these two
assertions. Each assertion fails when it is given a fault to find, on a
copy of the tree: ``quiet_after_rx_reset_a`` in ``test-queue`` and
``test-rx-queue`` when the activation is never counted, and
``a_slave_load_held`` in ``test-time`` when the slave loads two cycles
earlier than the design does.

Status
------

On the tree as submitted for release 1.0, ``.ci/run`` ran once on a clean
clone with an empty HOME on 8 cores and passed in 2,517 s. Every top-level
test passed in the simulator of record (every directed test on seed 1,
``drain_phase_sweep`` on seeds 1 to 4, ``random`` on seeds 11 and 12), and
so did the three ``target2`` runs, every unit test in both simulators, the
14 proofs of ``make formal``, ``make lint`` and ``make elab``. Of the 100
Verilator top-level runs, every one passed but ``random`` on seed 12, whose
count of received frames the testbench then fixed; with the fix, ``make
top.random.12`` (330 checks) and ``make vtop.random.12`` (328 checks)
pass. ``make mutants`` killed 37 of the 40
mutants, with M24 and M34 waived and M46 a known issue, and ``make
coverage`` passed with lines at 98.1 % (1,508 of 1,537), branches at
98.3 % (2,038 of 2,074) and 154 of 154 cover points hit. The worst
timestamp error was 186 ps (``target1``), and the worst alarm latencies 49
to 51 core cycles at 10 Gb/s and 62 to 63 at 1 Gb/s, with and without
cross-tap pairs. The paragraphs below record the runs on earlier trees.

The top-level tests ran with ``make test-top`` and ``make vtest-top`` on
this tree, seed 1, random on seeds 11 and 12.
In the simulator of record every top-level test passed except
``stats_streams``, ``xtap_inject`` and ``xtap_alarm_1g``, and
``step_wrap`` and ``sched_17_steps`` passed after the receive front end fix.
In Verilator (the unoptimized build of ``make vtest-top``) the results
were the same: every test passed but those three. The self-tests of the models (``make model-test``) and of the
environment (``make env-test``, ``make venv-test``, ``make pcap-test``)
pass. Target 1 measured a worst timestamp error of 186 ps over the eight
ports (``target1``). The worst alarm latencies were 49 to 51 core cycles at
10 Gb/s (``alarm_10g``), 49 to 52 with four cross-tap pairs active
(``xtap_alarm_10g``), 62 to 63 at 1 Gb/s (``alarm_1g``) and 65 to 66 on the
sink ports of active pairs at 1 Gb/s (``xtap_alarm_1g``, a miss).

The cross-tap verdict then moved beside the other verdicts, and only the
tests it touches ran again: every ``xtap_*`` test with ``make run-top`` and
``make vrun-top``, and ``alarm_10g`` and ``alarm_1g`` with ``make run-top``
alone. Every one passed but ``xtap_inject``, whose failure is unchanged.
In both simulators the worst alarm latencies with four cross-tap pairs
active are now 49 to 50 core cycles at 10 Gb/s (``xtap_alarm_10g``) and 62
to 63 at 1 Gb/s (``xtap_alarm_1g``), so ``xtap_alarm_1g`` passes. Without
pairs they stay 49 to 51 and 62 to 63.

With the last-bit result in the violation details, the scoreboard compares
every field of words 4 to 7. On this tree, with seed 1 in the simulator of
record, every test of the sched group (the six last-bit tests among them)
passed, and so did these tests that compare violation details:
``guard_one_byte``, ``boundary_sweep``, ``change_mid_frame``,
``cycle_333333``, ``alarm_10g``, ``alarm_1g``, ``step_after_change``,
``errors``, ``trigger_pre_post`` and ``trigger_kinds``. The alarm latencies
did not move (49 to 51 core cycles at 10 Gb/s, 62 to 63 at 1 Gb/s). The
other trigger tests and ``pps_in``, ``step_forward``, ``step_busy``,
``step_record_wait``, ``step_record_discard`` and ``step_wrap`` passed on
an earlier state of the last-bit path and were not run again. In Verilator
the six last-bit tests passed on the state before the last change of the
last-bit path (the header delay RAM's enable and the count of ports in
flight), and ``sched_last_close`` and ``sched_last_saturate_zero`` passed
again in Verilator on this tree. The other tests were not run again.

``stats_streams`` failed on its histogram bins in the runs below, because
the checker handed the statistics each frame's bin three cycles out of step
with its header line. With the bin carried through the cross-tap join beside
its line, it passes (``make run-top TOP_TESTS="stats_streams stats_mixed"``),
and the checker's unit test ``stream_bins`` checks the bin of every update.
No top-level test is listed in ``dv/tb/known_issues.txt``.

``target2`` passed with random response delays up to 1 us and with every
response delayed 1 us (23,936 frames, none dropped). ``regress`` has not
been run on this tree, and ``regress-random`` ran later (see Runs outside
CI).

The statistics and cross-tap tests, and the random test on seeds 11, 12, 13
and 29, ran again after the statistics feeds joined the tree, with ``make
run-top`` and ``make vrun-top`` (seed 1 for the directed tests). Those
results are in the table below, and the list above holds for the other
tests from the earlier full runs. The copies of ``xtap_inject`` had been
drawn 2.5 to 5.5 us after their source frames, and one held behind another
copy on the sink port left the window, so the test now draws 3 to 4 us.
``stats_streams`` had sent its 70 records into a 4 KB ring that the test
did not read, and now takes a 16 KB ring.

.. list-table::
   :header-rows: 1

   * - Test
     - Simulator of record
     - Verilator
   * - ``stats_losses``
     - passed, 53 checks
     - passed, 53 checks
   * - ``stats_ring_stop``
     - passed, 46 checks
     - passed, 46 checks
   * - ``stats_mixed``
     - passed, 44 checks
     - passed, 44 checks
   * - ``stats_snapshot_rules``
     - passed, 13 checks
     - passed, 13 checks
   * - ``stats_streams``
     - failed, 18 of 27 checks (histogram bins, above)
     - failed, 16 of 25 checks (other random gaps, and again a frame of stream 4,000 in a bin it cannot reach, bin 30)
   * - ``xtap_untracked``
     - passed, 11 checks
     - passed, 11 checks
   * - ``xtap_inject``
     - passed, 8 checks
     - passed, 8 checks
   * - ``xtap_forward``, ``xtap_long_frame``, ``xtap_sr5``
     - passed, 7, 7 and 6 checks
     - not run
   * - ``random`` seeds 11, 12, 13, 29
     - passed, 24 or 25 checks each
     - not run

Specification cases
~~~~~~~~~~~~~~~~~~~

The ``spec_*`` tests were written from the interface specification and
the register description for five cases where the RTL did not follow
them. Each ran with ``make top.NAME.1`` in the simulator of record, first
on the RTL before the fixes and then with the fixes. Before the fixes all
six failed: a violation record carried its frame's SFD drops (336 where
the model expects 0, and 570 where it expects 234 lost violation records),
a RESTART written while a ring ran restarted the ring at once after a later
SLVERR or DECERR, a refused COMMIT B gave the waiting commit A its 700 ns
cycle and change time, a GCL_INTERVAL write while busy reached A's list,
and ``TRIG_STATUS.FIRED`` read 0 after a fire. With the fixes all six pass.
These tests also ran in the simulator of record with the fixes and the
violation drops comparison, and passed: ``ring_error_restart``,
``ring_violation_full``, ``trigger_pre_post``, ``trigger_kinds``,
``trigger_sfd_drops``, ``review_timeout_lost``, ``review_ring_disable``,
``xtap_forward``, ``xtap_untracked``, ``errors``, ``alarm_10g`` and
``stats_ring_stop``. The other tests were not run again after the
comparison was added.

A wait of a commit for its old bank is too short to reach from the ports
under back-to-back 64-byte frames: a commit pulsed as soon as the change
before it took effect was busy 2,649 cycles against 2,632 for one that did
not wait, so ``spec_commit_refused`` makes commit A wait for port 1's
commit instead.

Tests under load
~~~~~~~~~~~~~~~~

The tests under load and the extended random test ran in the simulator of
record on the vload branch, seed 1 (``random`` on seed 11), on a machine
whose load average stood between 50 and 90, so the run times below are
several times those of an idle machine.

.. list-table::
   :header-rows: 1

   * - Test
     - Result
     - Run time
   * - ``load_trigger``
     - passed, 13 checks, exactly N records before the trigger record
       (rerun after the read-side lag search was taken out of the model)
     - 41 s
   * - ``load_stats``
     - passed, 51 checks, also on a merge with the re-timed statistics unit
     - 338 s, 455 s on the merge
   * - ``load_sfd_ring_full``
     - passed, 40 checks: 41 records fit the held ring, 224 discarded,
       336 dropped at the SFD, also on a merge with the re-timed statistics
       unit
     - 326 s, 529 s on the merge
   * - ``load_exact_boundaries``
     - passed, 19 checks, 5 first bits on a cycle boundary and 5 on an entry
       boundary of 2,048
     - 223 s
   * - ``load_first_switch``
     - failed, one frame of each of ports 1 to 3 at its first switch
       (known issue)
     - 70 s
   * - ``random`` seeds 11 and 12
     - rerun with the trigger fix: seed 11 passed, 47 checks. Seed 12
       failed at the cycle watchdog, because one frame around a receive
       reset was neither in the ring nor counted (known issue
       ``random:12``). The trigger phase of both matched the model exactly
     - 260 s and 469 s

``make regress-random`` ran 21 seeds in two halves (seeds 33 to 39 of the
odd half as ``make run-top``), on the same machine. Seed 22 passed. Seeds
13, 21, 24 to 30, 32 to 40 failed, each with a frame taken at a first
switch, and seven of them (13, 25, 30, 34, 37, 38, 40) also with the
trigger after a re-arm. Seeds 29 and 30 also lost one frame around a
receive reset, neither in the ring nor counted, and ran into the cycle
watchdog. Seed 23 was stopped at a wall-clock time-out of 2,344 s waiting for a record
that never came. Seed 31 did not run. Every failing seed is listed in the
known issues with its reason. After the fixes of the first-switch bank and
of the trigger, seeds 13, 21, 24 to 26, 28 to 30, 32, 34, 37, 38 and 40
were rerun (``make top.random.SEED``) and passed, each in 70 s to 188 s.
Seeds 22, 23, 27, 31, 33, 35, 36 and 39 were then rerun the same way, two at
a time, each under a time-out of 2,400 s that none reached, and passed:
seed 22 in 114 s, 23 in 366 s, 27 in 200 s, 31 in 219 s, 33 in 113 s, 35 in
188 s, 36 in 193 s and 39 in 391 s.

The failures of the random test come from frames taken while a port's
first list takes effect, which the random test reaches now that its
traffic starts as the lists are loaded: their violation records give the
phase of a 1 ns cycle, and some their verdict. ``load_first_switch``
reproduces this in 70 s. Several seeds also lost one held record after a
re-arm. Seed 11 showed the cause: an apply that left triggered mode with a
lower N discarded one held record. The trigger is fixed, and seed 11 passes
with the fix.

The Verilator build of the top-level testbench was not run, because the
machine was loaded throughout. Verilator's lint of the testbench with the
new files (``--lint-only`` with the options of ``vtest-top``) passed with no
warning.

Review, reset and exact-boundary tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The review tests, both reset tests and the two tests that place first bits
exactly ran on the review branch, seed 1, in both simulators (``make
top.NAME.1`` and ``make vtop.NAME.1``), on a machine whose load average
stood near 40.

.. list-table::
   :header-rows: 1

   * - Test
     - Simulator of record
     - Verilator
   * - ``reset_core``
     - passed, 93 checks, 16 bursts outstanding at each of the five resets
     - passed, 93 checks
   * - ``reset_rx``
     - passed, 20 checks
     - passed, 20 checks
   * - ``review_stream_load``
     - passed, 168 checks: 64 commands under load, 152 lookups met one,
       worst latency 32 cycles (insert with a move 32, insert 24, delete 24,
       one idle status read 8)
     - passed, 168 checks, the same figures
   * - ``review_bank_release``
     - passed, 14 checks, commit to done 2,625 to 2,632 cycles
     - passed, 14 checks
   * - ``review_bank_rx_reset``
     - passed, 11 checks
     - passed, 11 checks
   * - ``review_discard_reset``
     - passed, 8 checks
     - passed, 8 checks
   * - ``review_step_lost``
     - passed, 10 checks
     - passed, 10 checks
   * - ``review_ring_disable``
     - passed, 7 checks
     - passed, 7 checks
   * - ``review_timeout_lost``
     - passed, 5 checks
     - passed, 5 checks
   * - ``sched_exact_placed``
     - passed, 40 checks, every placed stamp within 2/65536 ns of its
       prediction
     - failed, 21 of 47 checks: port 6, the last port whose sender is
       forked, has records of frames the test did not send it (known issue)
   * - ``load_exact_boundaries``
     - passed, 54 checks, the eight placed stamps within 16/65536 ns of
       their prediction, 24 first bits on a cycle boundary and 5 on an entry
       boundary of 2,072
     - failed: port 7, the last port whose burst is forked, has records of
       frames the test did not send it, and the run had not ended when these
       results were taken (known issue)

Verilator 5.052 stops a whole run at its start (Null pointer dereferenced)
when an automatic task waits on an expression of its own variables, so the
placement tests poll a count instead. It also gives an event control indexed
by a forked task's own variable (``@(negedge rx_clk[port])``) the index of
the last forked process, which is why the two placement tests failed there.
Their senders are now timed from the edge arithmetic alone, and both pass
in both simulators in the CI run of the tree as submitted
(``sched_exact_placed`` 40 checks, ``load_exact_boundaries`` 54 checks).
The failures in the table above are those of the earlier senders.

Unit boundary review tests
~~~~~~~~~~~~~~~~~~~~~~~~~~

The new tests ran in the simulator of record on seed 1, each with ``make
top.NAME.1``, on two trees: the release 1.0 RTL, and a trial merge of the
tests with the RTL changes of the same landing (registered
unit boundaries, the reset tree, the exact fit check, the removal channel
and the expiry rule). The machine's load average stood between 50 and 85,
so each run took 10 to 45 minutes. None of them ran in Verilator, because
the Verilator build of the top-level testbench did not get far enough
under that load in the time there was, and ``make review-pop-sweep`` was
not run.

.. list-table::
   :header-rows: 1
   :widths: 26 37 37

   * - Test
     - Release 1.0 RTL
     - Trial merge
   * - ``review_alarm_1g_busy``
     - not run
     - passed, 19 checks, worst alarm 63 core cycles with every port
       requesting (58 to 63 by port), limit 64
   * - ``review_reset_pop_phase``
     - not run
     - passed, 48 checks: six rx resets and one core reset, port 0
       received 142 = 135 records + 7 in drops fields
   * - ``review_abort_waiting_token``
     - not run
     - passed, 77 checks, every commit done in 2,625 cycles and every
       change in effect, DROP_RESET 3 as the drain rule gives
   * - ``review_xtap_sink_back_to_back``
     - passed, 6 checks, sink B 989.8 to 991.1 ns and sink C 1,060.2 to
       1,061.5 ns after source A in all four rounds. The hazard of CR-12 did
       not show on this RTL
     - passed, 6 checks, the same placement
   * - ``axil_first_cycle``
     - failed (known issue): the three core resets pass, and the PORT_STATUS
       read raised for the first core edge after each rx reset times out
     - passed, 32 checks, with the host driver fixed as described below
   * - ``ring_fill_one_record``
     - passed, 7 checks, head 1,984 and DROP_CAPTURE_FULL 1
     - passed, 7 checks (seed 2), the same figures
   * - ``trigger_trail_window_list``
     - not run
     - passed, 12 checks, four fires
   * - ``port_toggle``
     - not run
     - passed, 64 checks, port 2's DROP_QUEUE 0
   * - ``reset_rx``
     - see below
     - passed, 70 checks, with edge R at edge 4 of the rx reset

With the discontinuity flag checked on every record, these ran again on
the release 1.0 RTL, with the receive reset taken at its first edge as
that RTL does, and passed on seed 1: ``smoke`` (4 checks), ``reset_rx``
(70), ``reset_core`` (142), ``drain_full_tokens`` (17),
``drain_sfd_pending`` (17), ``drain_split_fifos`` (17),
``drain_second_reset`` (18), ``drain_idle_flush`` (23),
``drain_core_reset`` (50), ``drain_end_write`` (32),
``review_bank_rx_reset`` (20), ``review_discard_reset`` (15),
``review_ring_disable`` (7), ``ring_full`` (6), ``ring_full_counted``
(4), ``ring_violation_full`` (7), ``ring_error_restart`` (11),
``write_error`` (5), ``port_toggle`` (63, before its change), ``rx_clock_stop``
(63), ``drain_clock_stop`` (31), ``review_step_lost`` (10),
``review_timeout_lost`` (5), ``stats_losses`` (53), ``trigger_pre_post``
(14), ``trigger_port_drops`` (7), ``trigger_sfd_drops`` (5),
``spec_violation_drops`` (8), ``spec_violation_drops_full`` (8) and
``all_ports`` (9). The rest of
``make test-top`` was not run on this change, for lack of time under the
load. A first version of ``ring_fill_one_record`` planned 96-byte records
and missed the pad that the ring writer adds after a record ending in
mid-beat, so it expected a head of 1,984 where 1,920 is right. The test now
uses whole-beat records.

The rx reset part of ``axil_first_cycle`` failed in the testbench, not in
the block. The test raises the PORT_STATUS read from a process woken by the
core clock edge, and in the simulator of record such a process can run
before that edge's clocking event. The host driver's first wait then
returned on the same edge and took the idle ``arready``, sampled before the
valid rose, as a handshake. It dropped ``arvalid`` in the same time step, so
the valid never reached the block and the read timed out waiting for its
data. The driver now samples ready only from the first edge after the one
on which a transfer starts. With that change, ``make run-top`` on the
merged tree passed ``axil_first_cycle`` (32 checks), ``reset_rx`` (70),
``reset_core`` (142) and ``smoke`` (4) on seed 1, and ``make env-test``
and ``make venv-test`` passed.

Target runs
~~~~~~~~~~~

These runs measured targets 1 and 4 on the tree with the receive clocks at
-100 to +100 ppm and every alarm latency checked in ps. Each ran in the
simulator of record on seed 1 with ``make top.NAME.1``. Latencies are in
core cycles from the edge that sampled the last byte, and the limit is 64.
Every run that missed is listed in ``dv/tb/known_issues.txt``, and in every
run the records and verdicts matched the model.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Result
   * - ``target1``
     - passed, 9 checks, 256 timestamps. Worst error 91 ps (port 3, 0 ppm),
       42 ps at -100 ppm (port 0) and 23 ps at +100 ppm (port 7)
   * - ``alarm_10g``, ``alarm_1g``
     - passed, 25 checks each, worst 50.9 and 56.5
   * - ``xtap_alarm_10g``, ``xtap_alarm_1g``
     - passed, 19 checks each, worst 52.6 and 56.4
   * - ``review_alarm_1g_busy``
     - passed, 19 checks, worst 62.8 with every port requesting (64-byte
       frames, /S/ in lane 0, snap 64)
   * - ``alarm_10g_snap256``
     - passed, 192 frames, worst 56.6
   * - ``alarm_lane7_one_64``
     - passed, 17 frames, worst 63.3 (1,025 bytes, /S/ lane 7)
   * - ``alarm_lane7_one_128``
     - failed, 29 of 32 late, worst 71.3. /S/ lane 0 reaches 64.2
   * - ``alarm_lane7_one_192``
     - failed, 31 of 32 late, worst 79.3. /S/ lane 0 reaches 72.4
   * - ``alarm_lane7_one_256``
     - failed, 44 of 45 late, worst 87.3. /S/ lane 0 reaches 80.3 (1,024
       bytes)
   * - ``alarm_lane7_all_64``
     - failed, 69 of 136 late, worst 69.2. /S/ lane 0 passes (61.9)
   * - ``alarm_lane7_all_128``
     - failed, 244 of 256 late, worst 78.2
   * - ``alarm_lane7_all_192``
     - failed, 248 of 256 late, worst 85.8
   * - ``alarm_lane7_all_256``
     - failed, 352 of 360 late, worst 93.5
   * - ``alarm_lane7_busy_64``
     - failed, 94 of 272 late, worst 70.8. /S/ lane 0 passes (63.2)
   * - ``alarm_lane7_busy_128``
     - failed, 486 of 512 late, worst 79.3
   * - ``alarm_lane7_busy_192``
     - failed, 496 of 512 late, worst 87.3
   * - ``alarm_lane7_busy_256``
     - failed, 704 of 720 late, worst 94.7
   * - ``alarm_1g_snap256``
     - failed, 16 of 72 late (every frame with its last byte in lane 7),
       worst 87.3. The last byte in lanes 0 to 6 passes (56.6)
   * - ``xtap_alarm_1g_snap256``
     - failed, 24 of 80 late (every frame with its last byte in lane 7),
       worst 88.1 on a sink. The last byte in lanes 0 to 6 passes (57.5)

With the new clock table ``smoke`` (4 checks), ``all_ports`` (9),
``drain_phase_sweep`` on seed 1 (30) and ``random`` on seed 12 (328) passed.
The other tests that depend on the clock table were not run on it.

The fifteen new runs took 11 to 133 s of wall time each, 720 s in all, in
the simulator of record on a machine with a load average of 20 to 60.

In Verilator, ``make vtop.NAME.1`` ran ``target1``, ``alarm_1g``,
``xtap_alarm_1g``, ``review_alarm_1g_busy``, ``alarm_lane7_one_64``,
``alarm_lane7_one_128``, ``alarm_10g_snap256`` and ``alarm_lane7_busy_256``
and gave the same results and figures as above, in 26 to 135 s each. The
binary was built before the last change to the alarm test file, which
rewrote one loop of the measurement without changing what it does. The
other new runs were not run in Verilator, so their share of the CI time is
not known.

Port defect tests
~~~~~~~~~~~~~~~~~

These tests drive ``ets_top`` at its ports into cases where the block was
seen to lose a frame, give a wrong verdict or break its own crossing rule.
Each one failed on the tree before the mends and passes on the tree
with them. Records, verdicts
and counters come from the reference model and the scoreboard, as in every
other test.

.. list-table::
   :header-rows: 1
   :widths: 22 43 35

   * - Test
     - Stimulus
     - Expected
   * - ``defect_clock_restart``
     - Port 0 at 10 Gb/s, ``PORT_DOWN_TIMEOUT`` 4,000. Five frames, then
       500 core cycles later its receive clock stops low with the reset
       high. The port times out, and 2,000 core cycles later the clock runs
       again. As soon as the port reads up, 30 back-to-back 64-byte frames
     - Every frame in a record or counted in the next record's drops field
       and in DROP_SFD, DROP_QUEUE or DROP_RESET, records in timestamp
       order, and no record with the unlocked flag clear stamped more than
       100 ns from its arrival time
   * - ``defect_clock_restart_up``
     - As above with ``PORT_DOWN_TIMEOUT`` 0, so the port stays up while its
       clock is stopped for 6,000 core cycles
     - As above
   * - ``defect_cfg_reset_enable``
     - Port 0 up, then disabled. ``PORT_CTRL.ENABLE`` and
       ``PORT_CMD.APPLY`` are written, and ``rx_rst_n[0]`` is held low for 1
       or 2 rx cycles, asserted at least 0.8 ns from a rising rx edge and
       released mid-cycle. The reset comes every core cycle from 15 to 19
       and from 28 to 35 after the write response, with the write started
       at four phases of the receive clock (104 rounds)
     - No bound assertion fails (the crossing wrapper's send while busy
       among them), the port is up again after every round, and every frame
       sent between rounds is accounted as above
   * - ``defect_cfg_reset_disable``
     - Port 0 up and sending 64-byte frames. As the last of each group
       leaves the wire, ``PORT_CTRL`` 0 and ``PORT_CMD.APPLY`` are written,
       and the receive reset comes 22 to 32 core cycles after the response,
       for 1 and 2 rx cycles at four write phases (88 rounds). The port is
       enabled again after each round
     - As above. The frame whose end descriptor reaches a disabled port is
       counted in DROP_QUEUE
   * - ``defect_switch_closed``
     - Port 0 at 1 Gb/s with a list that keeps every class open (1 us
       cycle) and a jabber limit of 16,383 bytes. A list closing every class
       is committed with its change time 152 us after master time, and a
       16,000-byte frame starts 122 us before that change time, so T_switch
       falls inside the frame. A frame taken before its commit shows cannot
       reach T_switch on a locked port, because it would have to last longer
       than CHANGE_LEAD_NS
     - Kinds 0x02 by the switch rule, a violation record, and the alarm
       within 64 core periods (120,075 ps) of the rx edge that samples the
       last byte
   * - ``defect_switch_window``
     - As above, with a new list open for 300 ns from each 1 us boundary,
       so the window at T_switch is open and closes inside the frame
     - As above
   * - ``defect_reduced_ids``
     - Reduced build. Ids 44 and 300 inserted for two keys of port 0, both
       read back, 16 frames of the id-300 key. Then the id-300 key alone,
       read back, and 16 more frames
     - Both inserts OK, both ids read back, every record of the key carries
       stream id 300, and every counter of stream 44 stays 0
   * - ``defect_reduced_events``
     - Reduced build. Ports 0 and 1 locked, a refused commit on port 0, port
       1 disabled, each event bit cleared alone. Then refused commits on
       both ports, port 0 disabled, and the value read written back
     - 0x30000, 0x30100 and 0x30102 in turn, each clear removing only its
       bit, then 0x301 beside any lock events, and 0 after the write-back

The specification gives no gate-closed verdict from the switch rule, which
sets guard only, so no test asks for one. The check of locked stamps in the
two restart tests uses a limit of 100 ns rather than the 1.6 ns of target 1,
because target 1 holds only 50 us after lock.

The send into a busy crossing was first reported with the reset 15 to 19
cycles after the write response. With the response counted at the edge
where ``bvalid`` and ``bready`` are both high, the sweep of 15 to 19 alone
(40 rounds) passed
on the tree before the mends. Sweeps with ``+CFG_RESET_FIRST`` and ``+CFG_RESET_LAST``
showed the send while busy only with the reset 28 to 40 cycles after the
response, and only at some phases of the receive clock, so the test adds
28 to 35. The disable case fails with the reset 22 to 25 cycles after the
response.

On the tree before the mends each test ran once on seed 1 in the
simulator of record (``make top.NAME.1``, and ``make top-reduced.NAME.1``
for the reduced build), and each failed as follows. On the tree with the
mends each passes in both simulators (``make top.NAME.1`` and ``make
vtop.NAME.1``, and the same with ``-reduced``), the switch tests with the
alarm 64.0 cycles or less after the last byte:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Run
     - Result
   * - ``defect_clock_restart``
     - 35 frames sent, 29 records, drops fields 0, FRAMES 29 and every drop
       counter 0: the first 6 frames after the restart are lost silently.
       The same in the reduced build
   * - ``defect_clock_restart_up``
     - 35 records, identity holds, but 8 records after the restart have the
       unlocked flag clear and stamps 11,270 ns before their arrival
   * - ``defect_cfg_reset_enable``
     - Send while busy in 10 of 104 rounds (reset 30 to 35 cycles after the
       response), port up after every round, 424 frames, 424 records
   * - ``defect_cfg_reset_disable``
     - Send while busy in 14 of 88 rounds (22 to 25 cycles), port up after
       every round, 360 frames, 272 records and 88 in drops fields and
       DROP_QUEUE
   * - ``defect_switch_closed``, ``defect_switch_window``
     - Kinds 0x00 where the model gives 0x02, no violation record, no alarm
   * - ``defect_reduced_ids``
     - The insert of id 300 is refused as DUPLICATE. Inserted alone it reads
       back as another id, its 16 records carry id 44, and stream 44 counts
       them
   * - ``defect_reduced_events``
     - 0x30, 0x34 and 0x36 where the map gives 0x30000, 0x30100 and
       0x30102, and writing back 0xD leaves 0xC

``make vtest-top-reduced`` gave the same results in Verilator for its three
runs. The other five tests were not run in the full-size Verilator build.
They ran by hand on seed 1 in the reduced Verilator binary, where port 0 is
the same, and failed as in the simulator of record, with the same
timestamps. In Verilator a failed bound assertion stops the run, so the two
configuration reset tests end there at their first failing round.
``vtest-top-ci`` now builds the testbench in Verilator a second time, at
the reduced size, which took 4 to 5 minutes on 8 cores at a load average
of about 20 to 50.

Alarm latency at a late key and a near switch
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These runs measured target 4 in two cases outside the alarm budget of the
checker chapter: a frame whose stream key is complete only at its end, and
a frame that ends while a commit with a near change time is processed. Each
ran in the simulator of record on seed 1 with ``make top.NAME.1``.
Latencies are in core cycles from the edge that sampled the last byte, and
the limit is 64. In every run the records, drops fields and verdicts
matched the model. Every run that missed is listed in
``dv/tb/known_issues.txt``.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Run
     - Result
   * - ``alarm_late_key_1g``
     - failed, 24 of 32 late: every frame with a late key, 91.0 to 91.9.
       The control frames pass (48.5)
   * - ``alarm_late_key_10g``
     - passed, 256 frames, worst 61.2. The control frames reach 33.9
   * - ``alarm_late_key_10g_all``
     - failed, 109 of 384 frames with a late key late, worst 67.2. The
       control frames pass (39.4)
   * - ``alarm_near_switch_1g``
     - failed, 5 of 24 late, 68.1 to 71.5, for last bytes 40 to 43 cycles
       before the commit showed. The control frames reach 48.5
   * - ``alarm_near_switch_10g``
     - passed, worst 58.5 (last byte 30 cycles before the commit showed),
       against 37.3 without a commit
   * - ``alarm_near_switch_held_1g``
     - failed, 15 of 20 without a timely alarm: 4 frames with their first
       bit 88 to 957 ns after the change time at 1,446 to 1,872, and 11
       frames with their first bit 1,253 to 4,012 ns after it dropped at
       the SFD (counted in the next record, no alarm)
   * - ``alarm_near_switch_held_10g``
     - failed, 15 of 20: 5 frames at 1,602 to 2,169, and 10 dropped at the
       SFD

The quiet commit showed 2,625 to 2,632 cycles after the COMMIT response in
every run, and so did every commit of the sweeps. These runs took 9 to
76 s of wall time each in the simulator of record, at load averages of 12
to 17 on 8 cores. In Verilator, ``make vtop.NAME.1`` gave the same results
and figures for all seven runs, in 24 to 51 s each.

Late stream keys
~~~~~~~~~~~~~~~~

These runs measured the late stream key group on the tree before the front
end writes its start token ahead of the key, each in the simulator of record
on seed 1 with ``make top.NAME.1``. Latencies are in core cycles from the
edge that sampled the last byte. Every run's records, drops fields, stream
hits, ids and verdicts matched the model, and every run that missed target
4 is listed in ``dv/tb/known_issues.txt``.

.. list-table::
   :header-rows: 1
   :widths: 30 55 15

   * - Run
     - Result
     - Wall time
   * - ``late_key_sweep_1g``
     - failed, 124 of 170 late at up to 91.9. A frame is late when it ends
       before the 8-byte word holding its last key byte is full. The
       shortest frame with its alarm on time has 48 bytes, and every length
       from 96 bytes up is on time
     - 10 s
   * - ``late_key_sweep_10g``
     - passed, 340 frames, worst 61.2, every length from 20 bytes on time
     - 18 s
   * - ``late_key_sweep_l2_1g``
     - failed as ``late_key_sweep_1g``, 124 of 170 late at up to 91.9,
       because the start token also waits for the PTP flag in L2 key mode
     - 29 s
   * - ``late_key_sweep_10g_all``
     - failed, 543 of 2,720 late, worst 68.1
     - 25 s
   * - ``late_key_streams``
     - failed, 21 of the 1 Gb/s stream alarms late at 91.0 to 91.9, all with
       the last byte in lane 7; the others reach 61.0, and port 1 at 10 Gb/s
       61.2. 37 early and 28 late frames, counters and bins as the model
     - 30 to 55 s
   * - ``late_key_busy``
     - failed, 269 of 384 late, worst 101.2
     - 19 s
   * - ``late_key_stream_busy_1g``
     - failed, 128 of 256 late, worst 101.9. The frames with the key in
       mid-frame pass at 60.5
     - 19 s
   * - ``late_key_stream_busy_10g``
     - failed, 77 of 512 late, worst 67.8. The frames with the key in
       mid-frame pass at 56.9
     - 51 s
   * - ``late_key_runts_1g``
     - failed, 27 of 32 late at 91.0 to 91.9
     - 12 s
   * - ``late_key_runts_10g``
     - passed, worst 61.2
     - 24 s
   * - ``late_key_order``
     - passed, 512 of 512 frames hit their own stream
     - 12 s
   * - ``late_key_provisional``
     - failed, 1 of 80 late at 91.2 (the only frame with its last byte in
       lane 7 at 1 Gb/s whose key completes in a partly filled word). Every
       record shows its final key's stream (38 streams)
     - 24 s
   * - ``late_key_load``
     - passed, 2,432 frames, none dropped
     - 16 s
   * - ``late_key_removals``
     - passed, port 0 received 244 frames (224 records, 16 in DROP_RESET,
       4 in DROP_QUEUE) and port 1 received 91 (77 records, 14 in
       DROP_QUEUE)
     - 140 s

The wall times were taken at load averages of 10 to 28 on 8 cores. In
Verilator, ``make vtop.NAME.1`` gave the same results and figures, in 21
to 95 s a run and 372 s for ``late_key_removals``, except that
``late_key_streams`` draws other random phases there (49 early and 31 late
frames, 20 alarms late at up to 91.9). In the reduced build
(``make top-reduced.NAME.1``) ``late_key_sweep_1g`` and
``late_key_streams`` failed with the same figures, and
``late_key_sweep_10g``, ``late_key_order`` and ``late_key_removals``
passed. ``make vtop-reduced.NAME.1`` gave the same results for the three
tests of the reduced build, in 16 to 106 s. ``make late-key-load-long`` passed: 2,992 frames a port over about
201 us, 23,936 records, none dropped, in 40 s.

Runs outside CI
~~~~~~~~~~~~~~~

This section gives the results of the make targets that CI leaves out, on
the tree of release 1.0 before its last testbench changes (the frame
identity checks in every test that resets a port, the trigger tests with
the ring writer stalled and the two fixes of ``random``), except where a
row names the tree as submitted. They ran under ``nice``, with at most
three jobs at once, on a shared 8-core machine. Other work held its load
average between 45 and 80 for the first two hours, and the kernel ended
several processes of that work for lack of memory, so most wall times below
are several times those of an idle machine. In the last half hour the load
average fell to 10 to 25. CPU time is user plus system time, taken by
``/usr/bin/time`` around the make call, so it includes the simulator's
compile and is inflated by the load. The runs on the later tree with the
registered unit boundaries are given in a subsection of their own at the
end.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Target
     - Result on the tree as submitted for release 1.0
   * - ``make regress-random``
     - Pass, 21 of 21 seeds (13 and 21 to 40), 326 to 330 checks each, 189 s
       to 366 s of CPU time each and 5,409 s in all (table below). On the
       tree as submitted, run again with six jobs on a clean clone: pass, 21
       of 21 seeds, 326 to 330 checks each, 92 s to 229 s of wall time each
   * - ``make vtest-top-extra``
     - Pass, 10 of 10 runs, 1,133 s of CPU time in all (table below)
   * - ``make vregress-random``
     - Partly run: seeds 13 and 21 to 31 passed (12 of 21), 160 s to 198 s of
       CPU time each. Seeds 32 to 40 were not started, because the time
       ran out
   * - ``make load-long``
     - Not run, because it did not fit in the time. At 16 times the
       traffic, ``load_stats`` and ``load_sfd_ring_full`` alone would take
       well over an hour each on this machine, going by the 338 s and 326 s
       they took at the normal length
   * - ``make model``
     - Failed once at a load average near 60: 4 passed, 2 failed, because
       ``rx_reset`` and ``core_reset`` were stopped at the five-minute
       limit with no error found (1,090 s wall, 805 s of CPU time). Both
       scenarios were run again alone at a load average near 25 and passed.
       The target was not run again whole
   * - ``make gls-units``
     - Not run. It first synthesizes the five units whose testbenches it
       runs, and there was no slot for that beside the regression

Random regression
^^^^^^^^^^^^^^^^^

Each seed ran as ``make top.random.SEED`` (the targets of ``make
regress-random``), three or fewer at a time. The random test now makes about
330 checks a run, against 63 to 67 on an earlier tree, because it has since
gained the phase checks, the receive reset after the core reset and the
frames without SFD. Every one of the 21 seeds passed, with 326 to 330 checks
each, and the scoreboard reported no mismatch and no frame unaccounted in
any of them.

.. list-table:: ``make regress-random``, simulator of record, tree as submitted for release 1.0
   :header-rows: 1

   * - Seed
     - Result
     - CPU (s)
     - Wall (s)
   * - 13
     - passed, 329 checks
     - 217
     - 633
   * - 21
     - passed, 330 checks
     - 227
     - 640
   * - 22
     - passed, 330 checks
     - 366
     - 2537
   * - 23
     - passed, 327 checks
     - 347
     - 1109
   * - 24
     - passed, 330 checks
     - 235
     - 792
   * - 25
     - passed, 327 checks
     - 189
     - 550
   * - 26
     - passed, 326 checks
     - 271
     - 1119
   * - 27
     - passed, 328 checks
     - 264
     - 762
   * - 28
     - passed, 329 checks
     - 250
     - 1116
   * - 29
     - passed, 327 checks
     - 229
     - 885
   * - 30
     - passed, 330 checks
     - 248
     - 312
   * - 31
     - passed, 330 checks
     - 263
     - 806
   * - 32
     - passed, 330 checks
     - 284
     - 299
   * - 33
     - passed, 328 checks
     - 264
     - 1411
   * - 34
     - passed, 329 checks
     - 225
     - 468
   * - 35
     - passed, 328 checks
     - 256
     - 341
   * - 36
     - passed, 329 checks
     - 195
     - 474
   * - 37
     - passed, 329 checks
     - 276
     - 303
   * - 38
     - passed, 328 checks
     - 262
     - 318
   * - 39
     - passed, 330 checks
     - 280
     - 251
   * - 40
     - passed, 330 checks
     - 261
     - 531

With the phase checks, the receive reset after the core reset and the
frames without SFD, ``random`` passed on seed 11 (327 checks, 263 s of CPU
time) and seed 12 (330 checks, 201 s), and ``errors`` passed with nine
frames without SFD on port 4 (6 checks, 50 s), also in Verilator
(``make vtop.errors.1``, 6 checks). ``review_bank_rx_reset``,
``review_discard_reset`` and ``stats_losses``, which now count the frame
their receive reset cuts off, passed on seed 1.

Verilator runs
^^^^^^^^^^^^^^

The Verilator runs share one build of the top-level testbench, made by the
first step of ``make vtest-top`` with one compile job in 4,588 s wall and
2,290 s of CPU time. The runs then went as ``make vtop.NAME.SEED``, the
targets of ``make vtest-top-extra`` and ``make vregress-random``, three at a
time once the regression above had ended, at a load average of 10 to 25.

.. list-table:: ``make vtest-top-extra``, Verilator, tree as submitted for release 1.0
   :header-rows: 1

   * - Test, seed 1
     - Result
     - CPU (s)
     - Wall (s)
   * - ``schedule_status``
     - passed, 20 checks
     - 222
     - 282
   * - ``stats_losses``
     - passed, 53 checks
     - 164
     - 220
   * - ``stats_streams``
     - passed, 11 checks
     - 165
     - 223
   * - ``stats_mixed``
     - passed, 44 checks
     - 118
     - 141
   * - ``stream_fill``
     - passed, 4 checks
     - 102
     - 120
   * - ``sched_change_traffic``
     - passed, 27 checks
     - 86
     - 102
   * - ``sched_17_steps``
     - passed, 31 checks
     - 80
     - 87
   * - ``review_stream_load``
     - passed, 168 checks
     - 66
     - 72
   * - ``load_sfd_ring_full``
     - passed, 40 checks
     - 66
     - 73
   * - ``stream_churn``
     - passed, 67 checks
     - 63
     - 67

.. list-table:: ``make vregress-random``, Verilator, tree as submitted for release 1.0
   :header-rows: 1

   * - Seed
     - Result
     - CPU (s)
     - Wall (s)
   * - 13
     - passed, 330 checks
     - 176
     - 180
   * - 21
     - passed, 330 checks
     - 171
     - 174
   * - 22
     - passed, 329 checks
     - 181
     - 183
   * - 23
     - passed, 328 checks
     - 166
     - 173
   * - 24
     - passed, 328 checks
     - 160
     - 164
   * - 25
     - passed, 327 checks
     - 175
     - 209
   * - 26
     - passed, 327 checks
     - 183
     - 244
   * - 27
     - passed, 327 checks
     - 198
     - 266
   * - 28
     - passed, 328 checks
     - 193
     - 229
   * - 29
     - passed, 329 checks
     - 179
     - 185
   * - 30
     - passed, 329 checks
     - 170
     - 176
   * - 31
     - passed, 330 checks
     - 167
     - 170

The seeds of ``make vregress-random`` were taken in order, and seeds 32 to
40 were not started, because the time ran out. At about 177 s of CPU time a
seed, the whole target needs about 62 minutes of CPU time, or about 21
minutes with three jobs at the load of these runs. No seed of the random
test has run in Verilator on this tree but those above.

Ordering model
^^^^^^^^^^^^^^

``make model`` ran its six scenarios one after another. The checker that
rumur writes runs eight threads, so while a scenario explored, this work
used more of the machine than the three jobs named above. The state counts of the last complete
runs are those of the ordering protocol chapter of the specification.

.. list-table:: ``make model``, tree as submitted for release 1.0
   :header-rows: 1

   * - Scenario
     - Expected
     - Result
   * - ``step``
     - no error
     - Pass, no error, 10,571,343 states in 251 s
   * - ``rx_reset``
     - no error
     - Fail, stopped at 300 s with 10.81 million states explored (the last
       complete run had 17.4 million) and no error found up to then
   * - ``core_reset``
     - no error
     - Fail, stopped at 300 s with 12.01 million states explored (the last
       complete run had 12.5 million) and no error found up to then
   * - ``no_jam_epoch``
     - deadlock
     - Pass, deadlock found, 17,372 states in 1 s
   * - ``activating_silent``
     - out of order
     - Pass, records leave out of order, 105,258 states in 2 s
   * - ``reset_keeps_enable``
     - entry at an inactive port
     - Pass, start entry at a port that is not active, 267 states in 0 s

Both failures are time-outs, and neither counts as a pass. Over the 1,090 s
of the target the checkers got 805 s of CPU time, less than one core on
average where they can use eight, and ``step`` alone took 251 s of its 300.
Each failing scenario was then run once more with ``model/run_model.sh`` and
the arguments that ``make model`` gives it, at a load average near 25, and
both passed with the state counts of their last complete runs:

.. list-table:: Failing scenarios run again, tree as submitted for release 1.0
   :header-rows: 1

   * - Scenario
     - Result
     - Wall (s)
     - CPU (s)
   * - ``rx_reset``
     - Pass, no error, 17,414,760 states in 162 s
     - 174
     - 406
   * - ``core_reset``
     - Pass, no error, 12,455,432 states in 118 s
     - 135
     - 278

The time-outs therefore came from the load, not from the size of the model.
``rx_reset`` still used 162 s of its 300 at that load, so a heavily loaded
machine can stop it again.

The four ``trigger_trail_*`` tests ran in the simulator of record on seeds
1, 2 and 3 (``make top.NAME.SEED``), and all twelve runs passed. Eleven
were timed, at 49 to 103 s of CPU time each with the compile, on a machine
with a load of about 50 on 8 cores. On every seed three trigger records
fired before the merge stopped picking, and in ``trigger_trail_sfd_drops``
the burst of 400 frames left 103 records and 297 frames dropped at the SFD,
each of them in the drops field of the port's next record and in DROP_SFD.
In Verilator (``make vtop.NAME.SEED`` on one build of this tree) the same
twelve runs passed with the same figures, at 47 to 68 s of CPU time and 89
to 126 s of wall time each. Every run is under the three minutes that a
run in CI may take, so the four tests are in CI's lists in both
simulators. ``make coverage-report`` was not run on their data.
With the trigger model's read-side change, ``make model-test-trigger``
passed (44 passed, 0 failed), and so did ``trigger_pre_post``,
``trigger_kinds``, ``trigger_post_window``, ``trigger_port_drops``,
``trigger_hold_full``, ``trigger_hold_step``, ``trigger_step_held``,
``trigger_sfd_drops``, ``trigger_clear_held``, ``spec_trig_fired`` and
``load_trigger`` on seed 1. ``random`` and the statistics tests, which also
use the trigger model, were not run again.

With the scoreboard's rule at the tap and ``identity_check``, these passed
on seed 1 in the simulator of record: ``reset_rx`` (70 checks, port 3
received 41 = 40 records + 1 in drops fields = FRAMES 40 + DROP_RESET 1),
``reset_core`` (142), ``step_backward`` (60), ``port_toggle`` (63, port 5
DROP_QUEUE 1 as predicted, and port 2, whose DROP_QUEUE is not compared, 1
too), ``rx_clock_stop`` (63), ``review_bank_rx_reset`` (20, 921 received =
920 records + DROP_RESET 1), ``review_discard_reset`` (15, DROP_RESET 1),
every drain test (``drain_phase_sweep`` on seeds 1 to 4), ``stats_losses``,
and, for the scoreboard's drops handling, ``smoke``, ``errors``,
``ring_full``, ``ring_full_counted``, ``trigger_port_drops``,
``trigger_sfd_drops``, ``review_ring_disable``, ``review_step_lost`` and
``stats_ring_stop``. ``random`` passed on seeds 11 (327 checks) and 12 (330
checks). ``rx_clock_stop`` first failed on the test's own prediction of 0
in port 6's DROP_QUEUE: the clock stopped before the rx edge that samples the
last frame's closing word, so its end descriptor was written after the port
had gone down, as the specification requires. The prediction now follows
that edge. The rest of ``make test-top`` was not run on this change.

In Verilator, on one build made before that change to ``rx_clock_stop``,
``reset_rx`` (70 checks), ``reset_core`` (142), ``step_backward`` (60),
``port_toggle`` (63), ``review_bank_rx_reset`` (20),
``review_discard_reset`` (15), ``stats_losses`` (53), and
every drain test (``drain_phase_sweep`` on seed 1 only) passed on seed 1. ``rx_clock_stop`` failed there on the
old prediction, with port 6's DROP_QUEUE at 1 as in the simulator of record,
and was not run in Verilator with the new one. ``random`` passed on seed 11
(328 checks) and failed on seed 12 (326 passed, 7 failed) on a list change
of port 6 refused as pending, which the test still gave the model (a known
issue). Every frame identity and drop counter check of both seeds passed.

With the cross-tap models' expiry time, ``make model-test`` passed (the
stream and cross-tap self-test 96 checks, the occupancy self-test 28), and
every cross-tap test passed on seed 1 in the simulator of record with
``make run-top``: ``xtap_forward`` (7 checks, 240 matched),
``xtap_inject`` (8, 2 late, 2 early and 2 timeout records),
``xtap_sr5`` (6, 173 timeout records and no false one),
``xtap_long_frame`` (7, 4 matched and 2 timeout records),
``xtap_alarm_10g`` (19), ``xtap_alarm_1g`` (19), ``xtap_untracked`` (11) and
``review_xtap_sink_back_to_back`` (6, sink B 990.1 to 991.5 ns and sink C
1,060.5 to 1,061.9 ns after source A, every B matched late, no timeout
record). These were not run in Verilator.

Runs on the tree with registered unit boundaries
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

These runs are on two trees that hold the same RTL and differ only in the
top-level testbench: "Move two coverage exclusions to the lines their text
moved to, and check the exclusions ahead of the runs" and the next one,
"Run each top-level test group in a process of its own, so the Verilator
build compiles the tests side by side", which splits the tests into one
process per group. Every run went under ``nice -n 5`` with at most two jobs
at once, on the shared 8-core machine, at a load average of 25 to 40 and
with 2 to 5 GB of memory free. Wall time is that of ``run_tests.sh`` for
the reset phase sweep, and that of the make call for the Verilator runs,
whose CPU time is user plus system time from ``/usr/bin/time``.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Target
     - Result
   * - ``make review-pop-sweep``
     - Seeds 12 to 24, in the simulator of record: pass, 13 of 13 seeds, 128
       checks each, 311 s to 698 s of wall time each and 4,081 s in all. Seeds
       1 to 11 passed on an earlier tree (seed 9 after its fix), so every
       seed of the target has passed, though not all on one tree
   * - ``make vregress-random``
     - Partly run: seeds 32 to 40 passed (9 of 21), 326 to 329 checks and
       195 s to 292 s of CPU time each. Seeds 13 and 21 to 31 had not run
       when this was written and have no result
   * - ``make vtest-top-extra``
     - Pass, 13 of 13 runs, 2,253 s of CPU time in all (table below)

The sweep ran as ``make pop_sweep.SEED``, seeds 12 to 19 on the first tree
and 20 to 24 on the second. Over the 13 seeds port 0's receive reset was
asserted 208 times, at 40 different core-cycle delays after an SFD and in
every one of the sixteen 117 ps phase slots of the core period, and the
core reset 52 times, also in all sixteen slots. No run reported a
mismatch, a frame unaccounted or a failed identity, and no assertion fired.

.. list-table:: ``make review-pop-sweep``, simulator of record
   :header-rows: 1

   * - Seed
     - Tree
     - Result
     - Wall (s)
   * - 12
     - first
     - passed, 128 checks
     - 446
   * - 13
     - first
     - passed, 128 checks
     - 447
   * - 14
     - first
     - passed, 128 checks
     - 687
   * - 15
     - first
     - passed, 128 checks
     - 698
   * - 16
     - first
     - passed, 128 checks
     - 564
   * - 17
     - first
     - passed, 128 checks
     - 614
   * - 18
     - first
     - passed, 128 checks
     - 559
   * - 19
     - first
     - passed, 128 checks
     - 502
   * - 20
     - second
     - passed, 128 checks
     - 340
   * - 21
     - second
     - passed, 128 checks
     - 386
   * - 22
     - second
     - passed, 128 checks
     - 311
   * - 23
     - second
     - passed, 128 checks
     - 375
   * - 24
     - second
     - passed, 128 checks
     - 411

The Verilator runs share one build of the top-level testbench, made by
``make VTOP_JOBS=-j4`` on the second tree with four compile jobs in 1,051 s
of wall time and 1,225 s of CPU time, with at most 0.96 GB resident in one
process. The runs then went as ``make vtop.NAME.SEED``, the targets of
``make vregress-random`` and ``make vtest-top-extra``, one at a time while
the sweep still ran and two at a time after it. Seeds 32 to 40 of the
random test went first, because no earlier tree had run them in Verilator,
then the runs of ``make vtest-top-extra``, then seeds 13 and 21 to 31.

.. list-table:: ``make vregress-random``, Verilator, second tree
   :header-rows: 1

   * - Seed
     - Result
     - CPU (s)
     - Wall (s)
   * - 32
     - passed, 329 checks
     - 272
     - 284
   * - 33
     - passed, 326 checks
     - 275
     - 287
   * - 34
     - passed, 327 checks
     - 279
     - 287
   * - 35
     - passed, 327 checks
     - 273
     - 279
   * - 36
     - passed, 329 checks
     - 280
     - 285
   * - 37
     - passed, 327 checks
     - 267
     - 270
   * - 38
     - passed, 328 checks
     - 292
     - 295
   * - 39
     - passed, 328 checks
     - 221
     - 223
   * - 40
     - passed, 329 checks
     - 195
     - 197

.. list-table:: ``make vtest-top-extra``, Verilator, second tree
   :header-rows: 1

   * - Test
     - Result
     - CPU (s)
     - Wall (s)
   * - ``load_sfd_ring_full``, seed 1
     - passed, 40 checks
     - 77
     - 79
   * - ``review_abort_waiting_token``, seed 1
     - passed, 77 checks
     - 164
     - 164
   * - ``review_reset_pop_phase``, seed 1
     - passed, 48 checks
     - 242
     - 243
   * - ``review_reset_pop_phase``, seed 2
     - passed, 48 checks
     - 269
     - 269
   * - ``review_stream_load``, seed 1
     - passed, 168 checks
     - 82
     - 83
   * - ``sched_17_steps``, seed 1
     - passed, 31 checks
     - 114
     - 115
   * - ``sched_change_traffic``, seed 1
     - passed, 27 checks
     - 122
     - 123
   * - ``schedule_status``, seed 1
     - passed, 20 checks
     - 323
     - 330
   * - ``stats_losses``, seed 1
     - passed, 53 checks
     - 275
     - 282
   * - ``stats_mixed``, seed 1
     - passed, 44 checks
     - 164
     - 165
   * - ``stats_streams``, seed 1
     - passed, 11 checks
     - 183
     - 184
   * - ``stream_churn``, seed 1
     - passed, 67 checks
     - 86
     - 86
   * - ``stream_fill``, seed 1
     - passed, 4 checks
     - 152
     - 153

No run failed, so none was run again in the other simulator.

Limits of the top-level tests
-----------------------------

A timestamp lands exactly on a cycle, entry or stream window boundary only
by chance at the top level, because the receive clocks and the loop set the
fraction, and no port or register shows a frame's stamp before the frame is
checked. A stamp read back from one frame cannot place a later frame
exactly either: the schedule must be committed before the frame arrives,
and over that time the loop's corrections move the slave time by far more
than the 1/256 ns that an exact case needs. ``load_exact_boundaries``
therefore raises the chance instead, with a 2 ns cycle that puts about one
first bit in 256 on a boundary, and fails if a seed gives none. A guard band
that misses a close by exactly one byte time needs the first bit at one
1/256 ns position in a window many ns long, which no top-level test reaches
by chance. It is covered by the model self-test and the checker's unit test
only. The other exact-boundary cases are also covered by the phase, gate and
stream unit tests, and a stream window edge is approached by a sweep in
0.8 ns steps. ``sched_last_on_close`` places a frame end exactly on a close.
It depends on the loop keeping each port's stamps within about 100/256 ns of
a straight line over 30 us, and on seed 1 exactly one of its 1,000 frames
landed on the close.

The cross-tap verdict model does not model the pending ring's 512 entries,
the index or the 16-entry kept list, so the tests that check verdicts keep
below them and expect no untracked frame. A second model
(``ets_model_xtap_track.c``) follows the ring, index and kept list in end
descriptor order for ``xtap_untracked``, which checks occupancy and counts
but no verdict. It releases kept frames against settled times that the test
gives it from the frames on the wire, so it is exact only where, as there,
no frame ends close to a release. Due entries leave against the pair's
expiry time, which takes each sink frame's timestamp in end descriptor
order, the sink's settled time while no sink frame has been declared taken,
and master time while the sink port is down. An apply clears it. A full 512-entry ring is covered by its
self-test only. A record lost at a full ring or to the trigger is
not seen by the cross-tap model, so the cross-tap tests run with neither. The
latency in the violation record of a verdict that a source record took is
not checked. A stream command written while ``STREAM_STATUS.BUSY`` is set is
not tested, because the host cannot time it against a command that short.

Reading all 32 bins of all 4,096 streams would take about 5 million core
cycles, so ``stats_mixed`` reads the bins of 17 streams, and the tests under
load read the FRAMES counter of every 64th stream in CI and of every stream
in ``make load-long``. A snapshot under load is checked against a per-port
cut whose size is read from the snapshot within bounds from the frames'
timing, not predicted exactly.

The 1PPS checks rely on the testbench's estimate of master zero, and
``pps_out`` allows one core cycle either way on the pulse width. In
``step_busy`` the two back-to-back step commands are checked by their effect
(one epoch, one offset), not by the status the refused one reported. The
random test compares timestamps with arrival times only until its step,
because the testbench's arrival times do not follow a step. Its trigger
phase runs before any list is loaded, so that only frame errors carry kinds,
and its stream changes come at least 10 us before its step, so that no frame
after a backward step is stamped before a stream command. Its step comes
before its list change is committed, and the port whose receive domain is
reset is never the one whose list changes. The testbench cannot tell when
the crossing or the capture ring was full, so the random test predicts no
single frame's cause of loss at the SFD or at a full ring. DROP_SFD and
DROP_CAPTURE_FULL are fixed only through the identities and the skipped
sequence numbers, and on a port that was reset only the sum of DROP_SFD and
DROP_QUEUE. DROP_VIOLATION and the error counters are compared exactly only
while no classified record of the port was lost at the ring, because a lost
record takes its kinds and flags with it.
