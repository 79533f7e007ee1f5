# Elmshorn-TSN

Elmshorn-TSN is an eight-port 10 Gb/s TSN schedule analyzer block in
SystemVerilog. It timestamps every frame on eight XGMII-style receive taps
at its SFD, checks it against the port's IEEE 802.1Qbv gate control list,
a 4,096-entry stream table and a paired tap in exact integer arithmetic,
and writes one capture record per frame and one violation record per
violation into two rings in host memory through an AXI4 master. It counts
every frame and every loss in 64-bit statistics. You configure it through
an AXI4-Lite slave.

This is release 1.0 with the work on the core clock of the whole design,
the mends of six defects seen at the ports, and this tree's mends of the
switch rule and target 4: a schedule commit is accepted only while its
change time stays at least 140 us ahead of the master time, so that no
frame is decided before its switch time is known and no start token waits
for a commit; the start token leaves the front end as soon as the frame's
class is known, with the stream key following in key items; and a frame
with error flags raises its alarm from its end descriptor. Every feature
of the requirements has RTL and top-level tests driven through `ets_top`
and predicted by the reference model. Targets 1 to 4 are met in the
top-level tests. Of
the later work, only the ordering model of frame preemption exists, and
preemption itself is not built. The block does not meet everything the
requirements ask of it: synthesis of the whole design at full size misses
the 533 MHz core clock, the checker synthesized alone misses it at its
registered outputs by the synthesis estimate (its layout meets), some
paths between units still have logic on both sides, and some netlists
have no equivalence verdict. So `make synth` fails, on
the whole design and the checker. Each miss is listed with its figure under
[Known issues](#known-issues).

```
 rx tap p --> front end + parser --> CDC FIFOs --> port queue p --+--> merge + trigger --> FIFOs --> DMA --> AXI4 512
      ^ slave counter <-- port synchronizer <-- time base          |                ^ timeout records
                                                                   v header line    |
  classifier: arbiter -> stream table -> elapsed -> phase -> gate engine -> checker --+--> alarm[8]
                                                          cross-tap matcher --^      +--> statistics
 registers (AXI4-Lite): configuration, shadowed apply, status, interrupts, unit windows
```

The specification of everything seen at the ports and registers is
[doc/interface.rst](doc/interface.rst). The design reviews and the test
or run that covers each finding are in
[doc/design_review.rst](doc/design_review.rst), the test plan is
[doc/test_plan.rst](doc/test_plan.rst), the mutant table is
[doc/mutants.rst](doc/mutants.rst), synthesis is described in
[doc/spec/synthesis.rst](doc/spec/synthesis.rst) and layout and
equivalence in [doc/spec/layout.rst](doc/spec/layout.rst).

`make synth` synthesizes each of the 14 units alone and the whole design
at full size, and fails while any of them misses its clock. `make pnr`
then lays out every block from the one layout configuration
(`syn/config.mk`) and each block's own constraints file: each unit alone
at full size from its netlist of `make synth`, and the whole design, which
is far over 40,000 cells, synthesized and laid out at reduced size (2
ports, 256 streams and 2 cross-tap pairs). It fails when any layout leaves
a net unrouted, a router DRC or antenna violation, negative setup or hold
slack at the slow (WC) or fast (BC) corner, a clock at another period than
the specified one, a register without a clock or a port without both a
minimum and a maximum delay. The commands of the tools behind these
targets are kept in [tools/](tools/README.rst).

## Features

Every item below has RTL in `ets_top` for all eight ports and is exercised
by the top-level tests listed in [doc/test_plan.rst](doc/test_plan.rst);
the hardest units also have testbenches of their own under `dv/unit/`.

- Receive front end per port: /S/ and /T/ in any lane, per-word valid (10 Gb/s
  and 1 Gb/s), realignment, SFD timestamp with lane interpolation and PHY
  latency, parallel CRC-32, runt, jabber, code and missing-SFD flags, snap
  length 64 to 256 bytes, drop at the SFD with counting, watermark ticks,
  accept-from time. The start token is written as soon as the frame's
  class and outer tag are known; a stream key, tag count or PTP flag that
  is not final then follows in key items, provisional ones after each word
  on a slow link and a final one at the frame's end at the latest.
- Parser: two VLAN tags, PCP-to-class map, IPv4, IPv6, UDP, TCP, PTP event
  flag, stream key (receive port included) and cross-tap signature.
- Time base with fractional increment, rate adjust, atomic steps with epochs,
  1PPS out and 1PPS-in timestamps; a port synchronizer per port with a PI
  loop whose integrator is clamped at +-2^34 (about +-2,441 ppm), jams, lock
  detection and step forwarding. A step is refused until the previous step
  record has left the merge. A slave whose receive clock stops (no edge
  for 8 core cycles) or that sends no time sample for 1,024 core cycles
  loses its sync and lock at once and is jammed again when it runs, and a
  port is not activated until its slave follows master time again.
- Clock crossings behind wrappers, the receive side's held drop counts
  included. A receive reset or the idle check drains
  a port's crossing rather than clearing it: every start token, end
  descriptor and SFD loss written before the reset is read and counted, so
  records plus drops fields equal the frames received for every port,
  across every reset and flush. A core reset clears the crossings.
- Resets: one flop catches each reset input without a clock, and two
  clocked flops then assert and release the domain's reset on its own
  edges. A registered tree gives every unit its own branch of equal depth,
  so every unit of a domain enters and leaves reset on the same edge. The
  core learns of a receive reset from the catching flop, also while that
  receive clock is stopped, and every AXI ready and valid output is low
  from the moment the core reset falls. The latency of each reset at the
  ports is tabled in [doc/interface.rst](doc/interface.rst) (Clocks and
  resets).
- Port queues with a 512-line record buffer and a 256-entry record queue,
  activation and port-down draining. Start tokens and end descriptors reach
  the checker through registered channels with skid buffers, and a started
  record removed by a reset travels on the start channel behind its token,
  so the checker retires or discards it in order and reports back. Every
  output to the merge leaves a flop, and the record buffer's read data
  leaves an output register, so the merge reads it two cycles after its
  grant. An end descriptor is offered to the checker before the frame's
  payload words are copied into its record, so the copy delays the record
  for the merge and not the alarm. A configuration send that meets a busy
  crossing is withdrawn, and the port returns to down and tries again.
- Exact cycle phase: reciprocal built at schedule load by Newton-Raphson,
  then one query per cycle with one correction. Every query input enters a
  flop and each result kind has its own valid flop, so a control query is
  taken at most every second cycle.
- Gate engine: double-buffered 256-entry lists, commit checks with status
  codes, preprocessing, switch at the first cycle boundary at or after the
  change time, pipelined search and merged open windows. A commit is
  accepted only while its change time stays at least 140 us
  (`CHANGE_LEAD_NS`) ahead of the master time from the COMMIT write until
  it shows, and otherwise ends with CHANGE_NEAR. A refused commit
  changes nothing, and a list write while a commit is busy is refused and
  flagged (`SCHED_STATUS.LIST_REFUSED`). Frames in flight
  are counted per port and bank, so the old bank is released within 120
  core cycles of the switch, and a commit on a port with back-to-back
  frames finishes within 3,000 cycles, whatever the traffic.
- Conformance checker: gate-closed and guard-band verdicts, schedule
  switches, stream window verdicts (early and late), cross-tap latency
  verdicts, the gate engine's window, entry and close at each frame's last
  bit in the violation details, header lines, per-port alarms with hold and
  clear. A frame with error flags raises its alarm two cycles after its
  end descriptor is offered, without waiting for its lookups. A frame
  whose stream key comes late is looked up as each key item arrives. A
  frame already taken when its port's commit shows gets the switch rule at
  the new switch time, like every frame that straddles it.
- Stream table: two ways of 1,024 buckets with 4 entries (8,192 slots for
  4,096 streams), keyed on the receive port and the L2 key or the IP
  five-tuple, one lookup per core cycle, and insert, delete and read
  commands that never block a lookup, with one relocation before
  TABLE_FULL. A command finishes within 760 core cycles under any lookup
  load.
- Cross-tap matcher: up to four tap pairs, a 512-entry pending ring with a
  two-way hashed index per pair, sink frames kept for late sources, latency
  verdicts in the records and timeout records in the violation ring.
  Entries expire against each pair's expiry time, which takes each sink
  frame's timestamp at its lookup in take order.
- Statistics: 22 counters of 64 bits per port, 4 per port and class, 5 per
  stream, and a 32-bin histogram of saturating 32-bit bins per stream,
  updated by read-modify-write with forwarding over every stage of the
  pipeline, and read from an atomic snapshot.
- Time-ordered merge over per-port watermarks, sequence numbers, violation
  and step records, pre- and post-trigger with at most N records released
  ahead of the trigger record, capture and violation FIFOs with loss
  accounting. Every drops field and pending loss count saturates at
  2^32 - 1, and no loss sum waits on a ready. A record is dropped at a
  full ring only when it does not fit by the ring's own free-space rule,
  and the trigger's order against a waiting FORCE or ARM is fixed.
- DMA writer: two rings, 1 KB bursts, 16 outstanding, capture priority, idle
  flush with pad records, write-error stop, interrupt coalescing, restart
  of a stopped ring. A disabled
  ring gives up and counts its staged records, and is enabled again only
  once its bursts are answered.
- RAM wrappers with an optional registered input stage, copied per group of
  eight macros, and an optional registered read select.
- Register block (AXI4-Lite) with shadowed values, interrupts, 1 KB register
  windows for the stream table (0x3000), cross-tap matcher (0x3400) and
  statistics (0x3800), and a C header generated from its description
  ([sw/ets_regs.h](sw/ets_regs.h)). Every window access leaves the
  register block from flops and each window answers from flops, so a
  register access takes 2 cycles from handshake to response and a window
  access 4.
- Receive end path: the front end keeps the end descriptor prepared as if
  the frame ended with the last word taken, for /S/ in any lane and any
  length, so a /T/ alone in the next valid word writes it and the carried
  partial word in that word's own rx cycle.
- A reduced build (`ETS_SIZE=reduced` on the make command line, define
  `ETS_REDUCED`) with 2 ports, 256 streams and 2 cross-tap pairs, for
  layout and gate-level runs of the whole. Its records keep the full-size
  layout, stream ids keep their 12 bits, every register field keeps its map
  position, and the registers of ports 2 to 7 alias those of ports 0 and 1.
  Without the define the design is the full-size one.

Of the later work of the requirements, frame preemption (IEEE 802.3br) has
its ordering model (`make model-preempt`, in `model/`), whose rules and
findings are in [doc/spec/ordering.rst](doc/spec/ordering.rst)
(Preemptable context). Its RTL, specification at the ports and tests are
not written yet.


## Running the tests

The test command is

```
make ci
```

which runs the smoke test first and then these goals side by side, the
Verilator chain first and every other goal at a lower priority:

- `make vtest-top-ci`: one Verilator build of the top-level testbench,
  shared by every run, and every top-level run in Verilator, `random` on
  seeds 11 and 12 included, except the fourteen long runs that `make
  vtest-top-extra` holds (ten that add no line, branch or cover point, and
  three boundary review runs and the late key removal run, whose share of
  the coverage was not measured), each of which runs in CI in the simulator of record, and a
  second Verilator build at the reduced size for the five Verilator runs of the
  reduced build (`make vtest-top-reduced`);
- `make test-top`: every top-level test in the simulator of record (every
  directed test on seed 1, `drain_phase_sweep` on seeds 1 to 4 and
  `random` on seeds 11 and 12), and the tests of the reduced build (`make
  test-top-reduced`, each run as `make top-reduced.NAME.SEED`);
- `make target2`: the three target-2 runs;
- `make mutants`: every mutant of the table against its test;
- `make unit-tests` and `make vunit-tests`: every unit testbench in both
  simulators;
- the self-tests of the reference model and the testbench models, the
  pcapng and tshark check, and the check of the generated register files;
- `make lint` (Verilator `-Wall`, slang on the builds with behavioural RAMs
  and with RAM macros, and the Verible format check), `make elab`
  (synthesis elaboration: no latch, combinational loop, undriven or
  multiply driven net) and `make formal` (the proofs listed below);
- `make coverage` last, which merges the line and branch coverage of every
  Verilator run of CI and judges it against 90 % and every cover point of
  the test plan.

`.ci/run` installs the Debian packages the tests use and then calls `make
ci`. The Verilator chain runs in a make of its own beside the other goals,
because in one make its runs started only after every other goal's jobs had
started. Each test group of the top-level testbench runs in a process of
its own, so the Verilator build compiles the groups side by side (5 minutes
in CI, where one file of all tests took 38 minutes before).

`.ci/run` was last run on a clean clone of the tree as submitted but for
the documents, with an empty HOME, on 8 cores that the last layout and the
equivalence checks shared for its first hour. It passed in 102 minutes (the
last run on an unshared machine, on the tree before this one, took 55.2
minutes): the
smoke test, 43 mutant rows (40 killed, M24 and M34 waived, M46 a known
issue), the three target-2 runs, the top-level runs in the simulator of
record and in Verilator, the runs of the reduced build in each simulator,
16 of 16 proofs, every unit testbench in both simulators, the environment
self-tests, lint and elaboration, and `make coverage-report` (lines
98.5 %, branches 98.4 %, 154 of 154 cover points).
No top-level run failed, as a known issue or otherwise.

A test that fails stays in the suite. The runs list such tests in
[dv/tb/known_issues.txt](dv/tb/known_issues.txt), report them as known
issues and do not fail on them.

CI does not run these, each a make target of its own. Each result is on
the tree as submitted unless its row names another.

| Target | What it does | Last result |
|---|---|---|
| `make vtest-top-extra` | the fourteen Verilator runs CI leaves out | 13 of the 13 runs then listed passed on the tree before the last boundary changes, with the test groups split; `late_key_removals` passed in Verilator on seed 1 on the tree before this tree's late key change; none was run on this tree |
| `make regress-random` | the random test on 21 more seeds (13 and 21 to 40) | 21 of 21 seeds passed, on the release 1.0 tree; not run since the test groups were split, which changed every seed's stimulus |
| `make vregress-random` | the same seeds in Verilator | seeds 32 to 40 passed on the tree before the last boundary changes (9 of 21); seeds 13 and 21 to 31 were not run on it, and none on this tree |
| `make load-long` | the tests under load with 16 times the traffic | 4 of 4 passed on an earlier tree, before the last boundary changes (13, 51, 40 and 54 checks); not run on this tree |
| `make review-pop-sweep` | the receive and core reset phase sweep against a pop on seeds 1 to 24, with more rounds | seeds 12 to 24 passed (128 checks each) on the tree before the last boundary changes, seeds 1 to 11 on an earlier tree (seed 9 after its fix) |
| `make synth` (`make synth-UNIT`, `make synth-ets_top`) | synthesis of every unit alone and of the whole design at full size | on the tree as submitted: 13 of 15 blocks meet, the checker misses by 18 ps at its registered outputs and the whole design by 384 ps at core_clk, so the target fails (see Measured results) |
| `make pnr` (`make pnr-UNIT`, `make pnr-whole-reduced`) | layout of each unit alone at full size and of the whole design at reduced size | on the tree as submitted, every layout passes by `make pnr-summary`: 13 units and the reduced whole in the run of `make pnr` (2.0 hours on 8 cores beside CI), the time base and the reduced whole again after their layout settings were mended, and the statistics unit resumed at its final report, which the time limit of 5,400 s had stopped; see Measured results |
| `make equiv-UNIT`, `make equiv-pnr-UNIT`, `make equiv-syn-pnr-UNIT`, `make equiv-open-UNIT` | equivalence of synthesized and laid-out netlists with their RTL or with each other, and an open sequential check for blocks left without a verdict | on this tree's layouts, both netlists of the time base, synchronizer, cross-tap matcher, gate engine and checker are equivalent; the other units were checked on earlier layouts, the merge and the routed reduced whole (tree before this one) have no verdict; see Measured results |
| `make gls-units` | the unit testbenches of the receive front end, port crossing and queue, merge and DMA writer on their synthesized netlists | receive front end, crossing and queue, and all three together passed on the netlists of the tree before this tree's late key change, and were not run on this tree; merge and DMA writer passed on the release 1.0 tree (unchanged since) |
| `make gls-reset-x`, `make gls-top` | the synthesized `ets_top` from unknown state, and a top-level test on it | on the reduced netlist (`ETS_SIZE=reduced`) of the tree before this one (578,657 cells), not run on this tree: reset from unknown state, smoke and one_port (seed 1) pass; on the full-size netlist, reset from unknown state passed on the tree before the last boundary changes, and the smoke test did not finish |
| `make formal-long` | the longer proofs and cover runs | on the tree before this tree's defect mends, the sample bus cover run to depth 32 passed (297 s), and the DMA ring writer's bounded check to depth 36 at reduced size passed (1,523 s); the other runs of the target were not run there, and none on this tree |
| `make model` | the Murphi models of the ordering protocol | the preemptable context's model (`make model-preempt`): 8 of 8 passed; the six models of release 1.0 were not run again (unchanged) |

The commands of the simulator, synthesis, router and equivalence checker
are kept in [tools/](tools/README.rst), with their versions and the step
each one runs.

## Measured results

The figures below come from the make targets named with them, seed 1,
measured on the tree as submitted unless a row names another tree. The make
targets of CI took them in the runs of CI described above.

| Requirement | Target | Measured | Make target |
|---|---|---|---|
| 1: SFD timestamp error with +-100 ppm, 50 us after lock, every lane | within 1.6 ns | worst 91 ps over all eight ports, 32 frames each, SFD in every lane, with ports 0 and 7 at -100 and +100 ppm (42 and 23 ps there) | `make top.target1.1` (also in `make test-top`) |
| 2: eight ports of back-to-back 64-byte frames, snap 128, responses delayed up to 1 us, 200 us | no drop | 23,936 frames, 0 dropped, with random delays up to 1 us, with every response delayed 1 us, and with every frame violating | `make target2` |
| 3: exact quotient and remainder, one query per cycle | within 14 cycles | exact on 144,950 checks (queries and control queries after reset, random cycle times, seed intervals), 9 cycles, one result per cycle | `make test-phase` |
| 4: alarm after the violating frame's last byte, counted from the `rx_clk[p]` edge that samples the word holding that byte | within 64 core cycles | met in every case of the table below, worst 63.1 cycles (1 Gb/s, last byte in lane 7, every port keyed by IP five-tuple and requesting, four cross-tap pairs active, stream keys that complete late), 56.3 cycles for the same case with keys complete before the end | the `alarm_*`, `xtap_alarm_*`, `review_alarm_1g_busy`, `late_key_*` and `lead_*` tests (all in `make test-top`) |

| Target 4 case (core cycles from the edge that samples the last byte, checked in ps against 64 core periods) | Worst | Make target |
|---|---|---|
| 10 Gb/s, last byte in every lane, snap 64 | 40.7 | `make top.alarm_10g.1` |
| 10 Gb/s, four cross-tap pairs active | 41.0 | `make top.xtap_alarm_10g.1` |
| 10 Gb/s, snap 256, /S/ in every lane against every last lane | 38.0 | `make top.alarm_10g_snap256.1` |
| 1 Gb/s, last byte in every lane, snap 64 | 48.3 | `make top.alarm_1g.1` |
| 1 Gb/s, four cross-tap pairs active | 49.6 | `make top.xtap_alarm_1g.1` |
| 1 Gb/s, snap 256, /S/ in every lane, without and with four pairs | 48.9 and 49.3 | `make top.alarm_1g_snap256.1`, `make top.xtap_alarm_1g_snap256.1` |
| 1 Gb/s, last byte in lane 7, /S/ in every lane, one port, snap 64, 128, 192 and 256 | 48.5 at each | `make top.alarm_lane7_one_SNAP.1` |
| The same on all eight ports at once | 54.8 to 55.2 | `make top.alarm_lane7_all_SNAP.1` |
| The same with four cross-tap pairs active and every port requesting | 56.0 to 56.3 | `make top.alarm_lane7_busy_SNAP.1` |
| 1 Gb/s, last byte in lane 7, four pairs and every port requesting, /S/ in lane 0, 64-byte frames | 55.6 | `make top.review_alarm_1g_busy.1` |
| Stream keys that complete late (IPv4 with options, IPv6 with two tags, keys in the last word), one port at 1 Gb/s, last byte in lane 7, /S/ in every lane, IP and L2 key mode | 51.9 and 51.1 | `make top.late_key_sweep_1g.1`, `make top.late_key_sweep_l2_1g.1` |
| The same at 10 Gb/s, one port and eight ports at once | 52.2 and 58.6 | `make top.late_key_sweep_10g.1`, `make top.late_key_sweep_10g_all.1` |
| Late keys at 1 Gb/s, last byte in lane 7, every port requesting, four pairs | 63.1 | `make top.late_key_busy.1` |
| Late keys whose only violation is the stream window, every port requesting, 1 Gb/s with four pairs and 10 Gb/s | 57.1 and 57.7 | `make top.late_key_stream_busy_1g.1`, `make top.late_key_stream_busy_10g.1` |
| Runts of 6 to 21 bytes, 1 and 10 Gb/s | 51.3 and 20.6 | `make top.late_key_runts_1g.1`, `make top.late_key_runts_10g.1` |
| Frames around refused commits (change time 1 us ahead, SFD 200 to 3,400 ns after it), 1 and 10 Gb/s: every frame recorded, none dropped | 48.5 and 37.5 | `make top.lead_held_1g.1`, `make top.lead_held_10g.1` |
| Frames ending while a commit is processed, change time 5.3 us ahead (refused) and 152 us ahead (accepted) | 48.5 | `make top.lead_end_1g.1` |
| A 1,518-byte frame that straddles the switch time of an accepted commit, 1 Gb/s (guard verdict under the switch rule, violation record) | 20.7 | `make top.lead_straddle_1g.1` |
| A frame that straddles a new switch time after its port's commit, 1 Gb/s | within the bound (guard verdict, violation record and alarm) | `make top.defect_switch_closed.1`, `make top.defect_switch_window.1` |

| Other figure | Measured | Make target |
|---|---|---|
| Frame identity (records plus drops fields against frames received, per port) across receive resets, drained crossings, clock stops, port disables and core resets | equal in every test that resets, stops or disables a port, with FRAMES and the drop counters against the model | the `drain_*` tests, `reset_rx`, `reset_core`, `step_backward`, `port_toggle`, `rx_clock_stop`, `random`, `review_reset_pop_phase`, `review_abort_waiting_token` (all in `make test-top`) |
| A receive clock that stops: sync and lock taken away after its last edge | 10 to 11 core cycles (1,018 when the clock runs but sends no time sample) | `make test-time` |
| A receive clock restarted after its port timed out (`PORT_DOWN_TIMEOUT` 4,000) | the port reads up about 430 core cycles after the restart, and every one of the 35 frames has its record | `make top.defect_clock_restart.1`, `make top-reduced.defect_clock_restart.1` |
| A receive reset after a configuration write, swept over 4 receive clock phases and the cycles where a send met a busy crossing | no send into a busy crossing (asserted), the port comes back every round, every frame accounted | `make top.defect_cfg_reset_enable.1`, `make top.defect_cfg_reset_disable.1` |
| Reduced build: stream ids 44 and 300, and `PORT_EVENTS` at its map positions | both ids kept, no statistics for id 300, every event bit at its map position and cleared alone | `make top-reduced.defect_reduced_ids.1`, `make top-reduced.defect_reduced_events.1` |
| A record that fits the capture ring exactly, and the next one that does not | written and dropped by the ring's free-space rule, DROP_CAPTURE_FULL 1 | `make top.ring_fill_one_record.1` (also in `make test-top`) |
| AXI4-Lite access latency, handshake to response | 2 cycles for a register, 4 for a unit window; the first access after each reset answered | `make test-regs`, `make top.axil_first_cycle.1` |
| Trigger while the ring writer stalls: re-arm, a full window list, drops at the SFD, clear | predicted exactly, for example 400 frames give 103 records and 297 drops at the SFD, each in a drops field and in DROP_SFD | the four `trigger_trail_*` tests (in `make test-top`) |
| DMA throughput, 16 bursts outstanding, responses 1 us late | 15.46 GB/s (11.4 GB/s needed) | `make test-dma` |
| Old gate bank released after a switch under back-to-back 64-byte frames | 72 cycles (bound 120) | `make test-checker` |
| Commit to done, two commits in a row on a port with back-to-back 64-byte frames | 2,625 to 2,632 cycles (bound 3,000) | `make top.review_bank_release.1` |
| Stream command latency under eight ports of back-to-back frames | worst 32 core cycles (bound 760) | `make top.review_stream_load.1` |
| Line and branch coverage of the RTL (90 % each required) and the test plan's cover points | lines 98.4 %, branches 98.7 %, 154 of 154 cover points, on the data of the 104 Verilator runs of CI and every unit run | `make coverage` (report by `make coverage-report`) |
| Mutants (deliberate test bugs, one line each) | 43 rows: 40 killed, M24 and M34 waived as equivalent with their proofs, M46 equivalent (proved) and not waived, a known issue | `make mutants` |
| Formal proofs | 16 of 16 pass. Unbounded: asynchronous FIFO with 2, 4 and 8 entries, merge pick with 2 and 3 ports, gate bank ownership, statistics read-modify-write (tags, histogram bins, and tags with four rows), the synchronizer's sample bus spacing, the synchronizer loop with only that spacing assumed, its integrator clamp with no assumption, cross-tap untracked join. Bounded: record FIFO to depth 12, DMA ring writer to depth 30, and at a reduced size to depth 32 | `make formal` |
| Synthesis of the whole design at full size, core_clk 1.876 ns and rx_clk 6.4 ns, built for 0.9 of the period and judged at the full period | core_clk out of reach: -384 ps by the estimate, the latest path in the merge's capture FIFO (`window` to `head_drops`). Every rx_clk met. 1,454,875 cells, 13.8 minutes for the whole of `make synth`, 13 GB | `make synth` (`make synth-ets_top`) |
| Placement of the whole design at full size, on the tree before the last boundary changes | placed through detailed placement (no placement fault), not routed. Setup at WC with placement wires before any setup repair: core_clk -3,459 ps (worst from the port queue's `pop_lines_q` to the merge's read address), `rx_clk_6`, `rx_clk_0` and `rx_clk_2` -128, -39 and -25 ps, the other receive clocks met. Global placement ran without its timing and routability modes, which held over 10 GB | `make pnr-ets_top` stage by stage ([doc/spec/layout.rst](doc/spec/layout.rst), Whole design) |
| Layout of the whole design at reduced size (2 ports, 256 streams, 2 cross-tap pairs, 592,643 cells), on the tree as submitted | routed, 702,013 nets, none unrouted; DRC 0, antenna 0; setup at WC met on every clock (core_clk +69.4 ps, rx clocks +518.0 and +543.4 ps) and hold at BC met on every clock (core_clk +9.2 ps, rx clocks +22.9 and +23.6 ps); 1,626 s on 4 cores | `make pnr-whole-reduced` (part of `make pnr`) |
| Gate-level runs of the whole | on the reduced netlist of the tree before this one (not run on this tree), `make gls-reset-x` passes (every control output known in each of 200 core cycles after reset from unknown state), and smoke and one_port pass on seed 1 with their records matching the model (9 and 36 records); on the full-size netlist `make gls-reset-x` passed on the tree before the last boundary changes | `make gls-reset-x ETS_SIZE=reduced`, `make gls-top ETS_SIZE=reduced GLS_TESTS="smoke one_port"` |
| Gate-level simulation of the unit testbenches on their netlists | receive front end, port crossing and queue, and the three together pass on the netlists of the tree before this one, whose RTL of those units this tree keeps (not run on this tree); merge and DMA writer passed on the release 1.0 tree, unchanged since | `make gls-rx`, `make gls-queue`, `make gls-rx-queue`, `make gls-units` |

Synthesis of each block, ASAP7 slow corner (WC), by the layout estimate,
in one run of `make synth` on the tree as submitted (13.8 minutes on 8
cores, 13 GB at most). The units are built for their full period and the
whole design for 0.9 of it (`SYN_WHOLE_AIM`, see
[tools/README.rst](tools/README.rst)); every block is judged at the full
period. [doc/spec/synthesis.rst](doc/spec/synthesis.rst) gives the latest
path of each.

| Block | Clock (ns) | Slack (ps) | Register to register (ps) | Cells | Registers | Result |
|---|---|---|---|---|---|---|
| `ets_rx_frontend` | 6.4 | +6 | +6 | 19,591 | 3,289 | met |
| `ets_port_cdc` | 1.876 and 6.4 | +1 | +1,540 | 28,948 | 10,286 | met |
| `ets_port_sync` | 1.876 and 6.4 | +2 | +2 | 11,568 | 3,808 | met |
| `ets_timebase` | 1.876 | +3 | +3 | 5,232 | 1,561 | met |
| `ets_port_queue` | 1.876 | +2 | +42 | 39,861 | 10,620 | met |
| `ets_phase` | 1.876 | +2 | +2 | 21,399 | 4,277 | met |
| `ets_gate_engine` | 1.876 | +6 | +6 | 78,440 | 21,395 | met |
| `ets_checker` | 1.876 | -18 | +23 | 169,745 | 54,212 | missed at its registered outputs (`xtap.settled`) |
| `ets_stream_table` | 1.876 | +3 | +149 | 29,321 | 5,266 | met |
| `ets_xtap` | 1.876 | +1 | +24 | 131,715 | 34,470 | met |
| `ets_merge` | 1.876 | +25 | +60 | 50,761 | 8,461 | met |
| `ets_stats` (4,096 streams) | 1.876 | +11 | +11 | 109,752 | 30,071 | met |
| `ets_dma` | 1.876 | +21 | +21 | 37,647 | 10,325 | met |
| `ets_regs` | 1.876 | +7 | +13 | 40,491 | 11,764 | met |
| `ets_top`, full size | 1.876 and 8 x 6.4 | -384 | +169 (a receive clock's path) | 1,454,875 | 402,405 | missed at core_clk, with the clock out of reach. Every receive clock met |

Layout of each unit alone at full size by `make pnr` on the tree as
submitted, from the netlists of `make synth`, two units at a time on 2
cores each beside the reduced whole. Every row meets setup and hold at
both corners (WC and BC) at the specified clocks, with every net routed, no
DRC or antenna fault, every register clocked and every port given a
minimum and a maximum delay. In that run the time base missed hold at BC
by 0.2 ps and the reduced whole stopped in global routing. After the time
base got the hold margin of repair of the other units and the whole's pins
got two more layers (`syn/config.mk`), both were laid out again by `make
pnr-ets_timebase` and `make pnr-whole-reduced`, and their rows are from
those runs. The statistics unit's layout ran beside CI and was stopped by
its time limit of 5,400 s in the final report, after routing had ended, so
that stage was run again from the routed layout (`make pnr-ets_stats
PNR_RESUME=1`). `make pnr-summary` then passes every layout, the 14 units
and the reduced whole. A hold margin of repair applies to repair only, and
sign-off times hold against zero.

| Unit | Setup WC (ps) | Hold BC (ps) | Setup BC, hold WC (ps) | Core (um2), utilization | Time (s) |
|---|---|---|---|---|---|
| `ets_timebase`, hold margin of repair 20 ps | 157.8 | 17.2 | 322.6 and 53.6 | 1,829.1, 52.3 % | 101 |
| `ets_port_sync` | core 173.9, rx 1,713.8 | core 13.2, rx 12.8 | core 329.0 and 48.0, rx 1,800.6 and 54.2 | 4,279.9, 43.1 % | 89 |
| `ets_rx_frontend` | 1,080.3 | 4.5 | 2,163.7 and 57.5 | 6,105.5, 46.5 % | 136 |
| `ets_phase` | 127.2 | 12.5 | 310.3 and 34.9 | 7,493.0, 43.1 % | 157 |
| `ets_port_cdc` | core 191.4, rx 1,259.0 | core 9.7, rx 13.8 | core 341.6 and 63.5, rx 1,797.9 and 53.0 | 11,391.5, 44.1 % | 159 |
| `ets_dma` | 140.0 | 1.5 | 314.3 and 36.5 | 21,852.2, 44.5 % | 213 |
| `ets_port_queue`, hold margin of repair 20 ps | 143.8 | 13.2 | 309.6 and 50.4 | 44,523.1, 43.1 % | 207 |
| `ets_regs`, hold margin of repair 20 ps | 94.9 | 16.1 | 299.3 and 65.4 | 14,126.3, 63.8 % | 268 |
| `ets_merge`, hold margin of repair 20 ps | 108.6 | 9.3 | 296.2 and 51.4 | 56,659.2, 43.5 % | 318 |
| `ets_xtap` | 116.5 | 13.5 | 304.6 and 28.4 | 114,362.3, 42.2 % | 611 |
| `ets_stream_table` | 141.7 | 6.6 | 300.0 and 39.8 | 462,760.5, 40.5 % | 538 |
| `ets_gate_engine`, hold margin of repair 20 ps | 56.9 | 17.3 | 277.5 and 47.5 | 118,229.4, 44.7 % | 497 |
| `ets_checker`, hold margin of repair 20 ps | 73.2 | 18.2 | 147.7 and 39.8 | 65,709.2, 46.1 % | 638 |
| `ets_stats` (4,096 streams) | 35.0 | 16.9 | 259.6 and 45.7 | 1,482,333.0, 40.9 % | 5,401 and 369 |

Equivalence of each unit's netlists with its RTL, by the latest check of
each (`make equiv-UNIT`, `make equiv-pnr-UNIT`, `make equiv-syn-pnr-UNIT`,
and for two units `make equiv-parts-UNIT`). The five units whose RTL or
layout settings this tree changed were checked on the netlists of the
final `make synth` and `make pnr`. The other units were checked on earlier
layouts of the same RTL, and their layouts of this tree's `make pnr` were
not checked. The runs are in [doc/spec/layout.rst](doc/spec/layout.rst),
Equivalence:

| Result | Units |
|---|---|
| Laid-out netlist equivalent to the RTL, and the synthesized netlist equivalent to it, on the layouts of this tree's `make pnr` | `ets_timebase` (4 s and 1 s), `ets_port_sync` (10 s and 1 s), `ets_xtap` (114 s and 21 s), `ets_gate_engine` (77 s and 19 s), `ets_checker` (911 s with `EQ_BUDGET=3600`, and 13 s) |
| Synthesized and laid-out netlists equivalent, on earlier layouts of the same RTL | `ets_rx_frontend`, `ets_port_cdc`, `ets_port_queue` (the tree before this one), `ets_stream_table`, `ets_regs` (the tree before its late key change), `ets_stats` (its layout at commit d2e5e31) |
| Synthesized and laid-out netlists equivalent, on the release 1.0 tree (RTL changed since) | `ets_phase`, with no reset held and x matched strictly |
| Laid-out netlist equivalent, synthesized netlist proved through it (and in parts), on the release 1.0 tree | `ets_dma` |
| No verdict (not a pass) | `ets_merge` (on the tree before the last boundary changes, budget spent after 2,395 s); the flat check of the synthesized gate engine (budget spent after 895 s, no relation found between the registers, on its netlist of this tree); the routed whole at reduced size on the tree before this one (`make equiv-pnr-ets_top ETS_SIZE=reduced EQ_BUDGET=1800`, budget spent after 1,800 s), and both netlists of the whole at reduced size on earlier trees |
| Not run | the whole at full size; the whole at reduced size on this tree; the flat check of the synthesized checker (stopped after 180 s); the layouts of this tree's `make pnr` of the nine units not named in the first row; the merge and phase unit on their RTL of the last boundary changes; the DMA writer's check on the tree before the last boundary changes stopped without a result |

## Known issues

- CI time: the last `.ci/run` on 8 cores that nothing else used took 55.2
  minutes, on the tree before this one (see Running the tests), over the
  half hour that CI aims at. The change lead makes every test that wants
  a schedule in force wait about 152 us of simulated time per commit, and
  the change lead and late key groups added 20 runs in each simulator.
  Moving the longest Verilator runs into `make vtest-top-extra`, after
  checking that they add no coverage, was not done in this tree.
- Synthesis of the whole design at full size misses the 533 MHz core
  clock by 384 ps by the estimate, with the clock out of reach, so `make
  synth` fails (measured on the tree as submitted, built for 0.9 of the
  period). Built for the full period, 0.95 and 0.85 of it, the same tree
  misses by 754, 426 and 492 ps, each out of reach. The best figure seen
  was -258 ps, within reach, built for 0.95 of the period on a merge of
  this tree's changes before the checker's last one (a diagnostic run with
  a copy of the synthesis script, no make target). The latest path is an
  adder in the merge's capture FIFO (`window` to `head_drops`). Under ideal
  clocks with unbuffered wide nets, the worst core path is the gate
  engine's offset table write (`placed_wr_offset` to the write data of
  every offset macro row, -5,361 ps), a net that this tree's change of the
  offset tables made. Every receive clock is met. A diagnostic synthesis of
  the whole with the cross-tap matcher, gate engine and checker as black
  boxes (a copy of the synthesis script, no make target) met the core clock
  by 19 ps, so the miss lies in how those three units are built inside the
  whole, which their synthesis alone does not show. See
  [doc/spec/synthesis.rst](doc/spec/synthesis.rst), Paths that miss.
- Synthesis of the checker alone misses by 18 ps by the estimate, at its
  registered outputs (`xtap.settled`), so `make synth` fails there too. The
  estimate counts an output delay from the clock's source, so an output
  loses the depth of the unit's estimated clock tree (307 ps for 54,000
  registers), which leaves about 134 ps for a flop and its output driver
  where about 150 ps is needed. The checker's layout, in which the port
  delays count from the clock tree, meets (see Measured results). Built for
  0.95 of the period and judged at the full period, every unit met by the
  estimate, the checker included, but those netlists were not laid out or
  checked, so the units are built for their full period.
- The registered-port lists of the unit constraints were drawn from the
  netlists of an earlier tree. Drawn again from this tree they would add
  output and input names (among them the port queue's `mrg` outputs, the
  checker's `xtap.end_*`, the phase unit's `result_valid` outputs and
  `time_in.step_record_pending`), which keep half the period on each side
  until then.
- Paths between units: of 59 wires with logic on both sides in the release
  1.0 netlists, 12 are left, all between the port crossing and the port
  queue (`rd.start`, `rd.start_valid`, `rd.end_valid`, `rd.data_valid`,
  `rd.cfg_ack`, `rd.cfg_busy`, `rd.drain_open` and the pops
  `rd.start_pop`, `rd.end_pop`, `rd.data_pop`). Registering them needs an
  output stage on the crossing's read side and a pop with look-ahead or
  credits in the port queue, which adds a core cycle to the end path and
  changes how the drain finds the crossing empty; it is not made. No unit
  has a path from an input to an output. The register block still gates
  its AXI4-Lite ready and valid outputs with its reset input, and the alarm
  pins are the alarm flop gated by the reset, because the specification
  holds them low in reset.
- `make pnr` as one run did not pass on this tree: the time base's hold
  and the reduced whole's global routing, both mended since in the layout
  settings and laid out again, and the statistics unit's time limit, which
  stopped its final report while CI shared the machine (see Measured
  results). Plain `make pnr` was not run again from the start after those
  mends.
- Limits of the checks of `make pnr`. A net routed only in part or shorted
  is caught only because the router's extraction then stops the final
  report with an error, which fails the flow. Sign-off has no connectivity
  check of its own. On a doctored layout the count of unconstrained
  endpoints (99) differed from the timer's own list (42), and the cause was
  not found, although the count is 0 on every clean layout. A port whose
  minimum and maximum delays are equal counts as lacking both. A netlist
  counts as stale by file times only, so any checkout or merge after
  synthesis asks for synthesis again. The synthesis of the reduced whole
  that `make pnr` makes misses core_clk by the estimate and only has to
  exit 0, because its layout is the judge. `make pnr` runs no equivalence
  check or gate-level test. It holds up to about 9 GB for the whole and two
  units at once, and a layout that the system stops for want of memory
  fails.
- The whole design at full size was placed but not laid out through
  routing, on the tree before the last boundary changes: after detailed
  placement, setup at WC with placement wires and before any setup repair
  misses core_clk by 3,459 ps (worst from the port queue's `pop_lines_q`
  to the merge's read address, mostly wire) and three receive clocks by up
  to 128 ps. Global placement ran without its timing and routability modes
  because they held over 10 GB, so the placement is for wire length only;
  the 60-minute timing-driven placement was not run. `make pnr` lays out
  the whole at reduced size (see Measured results).
- The crossing data bound: the tightest newly bounded path of the whole,
  from the end FIFO's storage to the port queue's `u_losses.owed_q` (873 ps
  of logic, 971 ps to spare before wires), was found with the open timer
  on the netlists, not by a make target, and is confirmed in no layout of
  the whole at full size.
- Equivalence: the synthesized and laid-out merge have no verdict (budget
  spent, on the tree before the last boundary changes; the reference reads
  `window` of `ets_record_fifo` and the row data of one-row macros in
  `ets_ram_sp` past their ends from power-up states). The synthesized
  gate engine and checker have no verdict on their own (the gate engine's
  budget was spent after 895 s with no relation found between the
  registers, and the checker's flat check was stopped) and are proved
  through their layouts, on this tree. The synthesized DMA writer is
  proved only through its layout, on the release 1.0 tree. Nine units were
  not checked on the layouts of this tree's `make pnr` (see Measured
  results). The routed whole at reduced size has no verdict on the tree
  before this one (`make equiv-pnr-ets_top ETS_SIZE=reduced
  EQ_BUDGET=1800`, budget spent) and was not checked on this tree. The
  phase unit and merge were not checked on their RTL of the last boundary
  changes. The whole at full size was not checked. The open sequential
  check (`make equiv-open-UNIT`) proved no netlist that the equivalence
  checker had not. The default budget of `make equiv-pnr-UNIT` (900 s) is
  too short for the checker, which took 911 s.
- Gate-level simulation of the synthesized `ets_top` at full size did not
  finish (the smoke test would take about 45 hours by its rate), and
  one_port was run on the reduced netlist only.
- Mutants: M46, in the RAM wrappers' row select, survives and is proved
  equivalent for every parameter set (`dv/mutants/M46.eqy` and
  `M46_wide.eqy`); both waivers the requirements allow are taken (M24,
  M34), so M46 is a known issue. M24's waiver rests on a proof of the
  receive capture file before a later change to it; run again on the
  changed file, the proof had decided 313 of 1,569 partitions, none
  unequal, when it reached its 30-minute limit.
- Mutant rows M08 (phase unit) and M26 (port queue) left the table with
  their lines, which the boundary changes removed (reasons in
  [doc/mutants.rst](doc/mutants.rst)); M47 to M51 were drawn on the changed
  lines of the phase unit, port queue and merge read side.
- Switch rule limits, found by reasoning, with no test: a frame that
  straddles two switches is checked against the first only; and a forward
  step of the master time after a commit shows can bring T_switch closer
  than the longest guard band to a frame whose end was already decided
  with the ordinary guard compare, so that frame keeps kinds 0x00 where the
  switch rule would flag it. A commit whose change time a step passes
  while it is busy ends with CHANGE_NEAR, but once the commit has shown,
  the time base does not refuse such a step. Listed as
  `switch-step-after-show` in [dv/tb/known_issues.txt](dv/tb/known_issues.txt).
- Stopped-slave limits (reasoned, no test reaches them): with
  `PORT_DOWN_TIMEOUT` 0, a frame whose SFD word is sampled at one of the
  first two receive edges after a restart can carry the lock flag from
  before the stop, with a stale stamp; a stop shorter than about 20 ns is
  not detected (the slave lags under 25 ns and the loop tracks it out); a
  clock that stops within about 20 ns after an enable is decided can leave
  frames of the first 25 ns after the restart stamped just below the
  accept-from time, which the interface counts as not received. Listed as
  `port-restart-limits`.
- `defect_cfg_reset_enable` sweeps the receive reset over 15 to 19 and 28
  to 35 core cycles after the write's response, because the send into a
  busy crossing was seen only at 28 to 40 cycles and at some receive clock
  phases on the tree before the mend, never with the reset 15 to 19
  cycles after it.
- `ring_tail_chunks` on seed 1 passes on this tree, but its random chunks
  reach the ring's end, where a pad record is written, by chance only; the
  test needs a chunk placed to force a pad.
- The Verible format check cannot parse `rtl/pkg/ets_pkg.sv` (it stops at
  the record field name `units`), so that file is listed and not format
  checked; Verilator and slang parse it in the other lint steps. Before,
  the check passed files it could not parse.
- Bounded proofs: the record FIFO is proved to depth 12, which does not
  cover its sequential depth (its harness's tag wraps at step 17, and
  k-induction at 4 units and depth 16 was undecided after 1,500 s). The
  DMA ring writer is proved at its product size to depth 30 and at a
  reduced size to depth 32 in `make formal`, neither of which reaches a
  wrap; `make formal-long` proves the reduced size to depth 36, which
  covers the first commit of head (step 18) and a wrap (step 33), steps
  read from the cover traces. The asynchronous FIFO is proved with the
  drain off and each side reset once at the start. The cross-tap untracked
  proof covers when and on which port an untracked event arrives, not
  whether the frame should have been untracked. The merge pick's bound
  `a_progress_total` assumes each port starts to offer at most once during
  one wait, reasoned from the port queue and not proved.
- Assertions that check in simulation only what the design relies on:
  a core reset that closely follows a receive reset clears the crossing
  rather than draining it, which loses no count only because the front end
  writes nothing into the crossing until it has applied an enabling
  configuration (`quiet_after_rx_reset_a`); the time counters' split
  increment needs the load value a cycle before the load (`a_load_held`,
  `a_slave_load_held`).
- After power-up every unit runs from its power-up state for up to three
  edges before the reset reaches it, and `pps_out`, `irq` and `alarm` have
  no defined value until edge 4 of the first core reset. The bound
  assertions are held off until each domain has seen its reset.
- Port disable: the specification gives the cycle at which a disable takes
  a port out of up, but whether a frame whose end descriptor is finished
  just before that cycle gets its record or counts in DROP_QUEUE depends
  on timing not seen at the ports, so `port_toggle` disables port 2 1,000
  cycles after its traffic. A port queue that stays up until the receive
  side has taken the disabling configuration would count nothing in
  DROP_QUEUE; it is not built.
- An end descriptor waits up to 34 cycles for the copy of the previous
  frame's payload, which matters only when the port's end FIFO has backed
  up.
- The boundary review tests: the port queue's pop and the token waiting at
  the classifier are not seen at the ports, so `review_reset_pop_phase` and
  `review_abort_waiting_token` sweep phases and delays without confirming
  that a reset met the pop. `review_xtap_sink_back_to_back` also passes on
  the release 1.0 RTL, so it does not show the old failure. Three of these
  runs are in Verilator outside CI (`make vtest-top-extra`).
- The cross-tap verdict model removes a due entry as soon as a sink frame
  makes it due, where the block removes one every 4 cycles, so with two
  pending entries of one key a later sink frame's outcome is not predicted
  exactly; no test sends such a case. The model accepts a timeout record
  for an entry it still holds unless a later sink frame matches it, so a
  record that comes too early is not caught. No top-level test reaches the
  expiry of a pair against master time while its sink port is down, or
  against a sink frame with an error flag.
- The testbench cannot tell when a crossing or the capture ring was full,
  so `random` fixes DROP_SFD and DROP_CAPTURE_FULL only through the two
  identities of the counters and the skipped sequence numbers, and on a
  port reset in traffic only the sum of DROP_SFD and DROP_QUEUE. The same
  sum is all that `reset_rx`, `step_backward`, `review_bank_rx_reset` and
  the drain tests compare on their reset port, because the specification
  leaves open whether a frame whose end descriptor was written before the
  reset gets its record or is in DROP_QUEUE.
- Around a receive reset the split of lost frames between DROP_RESET and
  DROP_QUEUE cannot always be predicted, because the front end's write
  latency for runs of frames under 8 bytes is not exact. The drops fields'
  total is exact. No top-level test sends such a run around a reset.
- The idle check's forced flush of a crossing is tested at the top level
  by fault injection (`drain_idle_flush`), since with a conforming front
  end no stimulus at the ports leaves pieces in the crossing for it.
- The drain phase sweep runs at 10 Gb/s with 64-byte frames starting in
  lanes 0 and 4. A started record whose end descriptor is still in the
  crossing is reached by phase only, not placed.
- Trigger: while four or more trigger windows trail, the merge stops
  picking, so a long stall of the ring writer turns into drops at the SFD,
  which are counted. The trigger model applies the free-space rule as if
  the read side kept up, so the tests keep held records far below it.
- Saturating drops fields are tested in the merge and DMA unit testbenches
  only, and not for a failed burst near 2^32 or several loss sources at
  once. At most one cross-tap timeout record is taken every two cycles.
- The exact placement of frames on boundaries at the top level
  (`sched_exact_placed`, `load_exact_boundaries`) needs loop gains of
  2^-31, set by the tests, 10 Gb/s ports and one placed frame per port per
  run. `guard_one_byte` still reaches its case by chance; the exact guard
  cases are in `sched_exact_placed`.
- The stream command bound of 760 cycles is worked out from the command
  engine and not reached by any test (worst measured 32).
- No top-level test updates one statistics row two slots apart, so that
  forwarding distance is checked only by `make test-stats` and the proofs.
  About 2,000 constant flops in the statistics RAM input stages are kept by
  the wrapper and tie to one zero net (area only).
- A port whose receive clock stops in mid-frame cannot be acknowledged and
  stays down until that frame closes. A cross-tap timeout record
  carries last window 0 (open) and zeros in the other last-bit fields.

## Layout of the repository

| Folder | Contents |
|---|---|
| rtl/ | RTL, one module per file, with .f file lists; rtl/sva holds the bound assertion modules |
| dv/unit/ | unit testbenches and their C models |
| dv/tb/, dv/model/ | top-level environment, tests by group in dv/tb/tests/, and the C reference model |
| dv/tests/cases/ | traffic and vectors the project generates, with their generators |
| dv/formal/ | formal proof harnesses and their bound checkers |
| dv/gls/ | gate-level testbench |
| dv/mutants/ | the mutant table (deliberate test bugs) |
| model/ | Murphi models of the ordering protocol |
| doc/ | specification, design review, test plan |
| syn/ | timing constraints, layout configuration and report script |
| sw/ | register description, its generator and the C register header |
| tools/ | tool-specific commands and notes |
