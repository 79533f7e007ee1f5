# Elmshorn-TSN

Elmshorn-TSN is an eight-port 10 Gb/s TSN schedule analyzer block in
SystemVerilog. It timestamps every frame on eight XGMII-style receive taps
at its SFD, checks it against the port's IEEE 802.1Qbv gate control list,
a 4,096-entry stream table and a paired tap in exact integer arithmetic,
and writes one capture record per frame and one violation record per
violation into two rings in host memory through an AXI4 master. It counts
every frame and every loss in 64-bit statistics. You configure it through
an AXI4-Lite slave.

Every feature of the requirements has RTL and top-level tests, and the
four targets are met in simulation. Release 1.0 is not declared yet,
because the requirements ask of a release what this tree does not have:
the core clock is missed in synthesis of the whole design, layout has run
on five units and not on the whole design, and a receive reset can lose a
frame uncounted. Each is listed with its figure under Known issues.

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
[doc/test_plan.rst](doc/test_plan.rst), synthesis is described in
[doc/spec/synthesis.rst](doc/spec/synthesis.rst) and layout in
[doc/spec/layout.rst](doc/spec/layout.rst).

## Features

Every item below has RTL in `ets_top` for all eight ports and is exercised
by the top-level tests listed in [doc/test_plan.rst](doc/test_plan.rst);
the hardest units also have testbenches of their own under `dv/unit/`.

- Receive front end per port: /S/ and /T/ in any lane, per-word valid (10 Gb/s
  and 1 Gb/s), realignment, SFD timestamp with lane interpolation and PHY
  latency, parallel CRC-32, runt, jabber, code and missing-SFD flags, snap
  length 64 to 256 bytes, drop at the SFD with counting, watermark ticks,
  accept-from time.
- Parser: two VLAN tags, PCP-to-class map, IPv4, IPv6, UDP, TCP, PTP event
  flag, stream key (receive port included) and cross-tap signature.
- Time base with fractional increment, rate adjust, atomic steps with epochs,
  1PPS out and 1PPS-in timestamps; a port synchronizer per port with a PI loop,
  jams, lock detection and step forwarding. A step is refused until the
  previous step record has left the merge.
- Clock crossings with a two-sided reset flush, every crossing behind a
  wrapper; port queues with a 512-line record buffer and a 256-entry record
  queue, activation and port-down draining.
- Exact cycle phase: reciprocal built at schedule load by Newton-Raphson,
  then one query per cycle with one correction.
- Gate engine: double-buffered 256-entry lists, commit checks with status
  codes, preprocessing, switch at the first cycle boundary at or after the
  change time (safe for any number of steps while a change waits), pipelined
  search and merged open windows. Frames in flight are counted per port and
  bank, so the old bank is released within 120 core cycles of the switch
  and the last byte of the frame before it, and a commit on a port with
  back-to-back frames finishes within 3,000 cycles, whatever the traffic.
- Conformance checker: gate-closed and guard-band verdicts, schedule switches,
  stream window verdicts (early and late), cross-tap latency verdicts, the
  gate engine's window, entry and close at each frame's last bit in the
  violation details, header lines, per-port alarms with hold and clear.
- Stream table: two ways of 1,024 buckets with 4 entries (8,192 slots for
  4,096 streams), keyed on the receive port and the L2 key or the IP
  five-tuple, one lookup per core cycle, and insert, delete and read commands
  that never block a lookup, with one relocation before TABLE_FULL. A
  command finishes within 760 core cycles under any lookup load.
- Cross-tap matcher: up to four tap pairs, a 512-entry pending ring with a
  two-way hashed index per pair, sink frames kept for late sources, latency
  verdicts in the records and timeout records in the violation ring.
- Statistics: 22 counters of 64 bits per port (frames, bytes, error flags,
  loss causes, violation kinds, untracked frames), 4 per port and class, 5
  per stream, and a 32-bin histogram of saturating 32-bit bins per stream,
  updated by read-modify-write with forwarding over every stage of the
  pipeline, and read from an atomic snapshot.
- Time-ordered merge over per-port watermarks, sequence numbers, violation and
  step records, pre- and post-trigger with at most N records released ahead
  of the trigger record, capture and violation FIFOs with loss accounting.
  A step record lost at a stopped ring is counted in TRIG_STEPS_LOST and
  flagged in the next record.
- DMA writer: two rings, 1 KB bursts, 16 outstanding, capture priority, idle
  flush with pad records, write-error stop, interrupt coalescing. A disabled
  ring gives up and counts its staged records, and is enabled again only
  once its bursts are answered.
- RAM wrappers with an optional registered input stage, copied per group of
  eight macros, and an optional registered read select.
- Register block (AXI4-Lite) with shadowed values, interrupts, 1 KB register
  windows for the stream table (0x3000), cross-tap matcher (0x3400) and
  statistics (0x3800), and a C header generated from its description
  ([sw/ets_regs.h](sw/ets_regs.h)).

## Running the tests

The test command is

```
make ci
```

which runs the smoke test first, then, in parallel and with the longest
jobs started first:

- `make mutants`: every mutant of the table against its test, one job per
  unit;
- `make target2`: the three target-2 runs;
- `make test-top`: every top-level test in the simulator of record (87
  directed tests and the random test on seeds 11 and 12);
- `make vtest-top-ci`: 29 of those runs in Verilator;
- `make unit-tests` and `make vunit-tests`: every unit testbench in both
  simulators, except the statistics testbench in Verilator;
- the self-tests of the reference model and the testbench models, the
  pcapng and tshark check, and the check of the generated register files;
- `make lint` (Verilator `-Wall`, slang on the builds with behavioural RAMs
  and with RAM macros, and the Verible format check), `make elab`
  (synthesis elaboration: no latch, combinational loop, undriven or
  multiply driven net) and `make formal` (the proofs listed below);
- `make coverage` last, which merges the line and branch coverage of the
  Verilator runs that CI makes and of every unit run, and judges it against
  90 % and the test plan's cover points.

`.ci/run` installs the Debian packages the tests use and then calls
`make ci`. A whole run of `.ci/run` on the merged tree, before its last
two CI changes, passed every part it finished: all top-level runs of the
simulator of record, target 2, the mutants, lint, elaboration, the formal
proofs and the Verilator top-level runs except `random` on seed 11, which
had not ended after 15 minutes. Its Verilator top-level build took about
27 minutes. The Verilator build of the statistics unit testbench (about
210 MB of C++) had not finished after 20 minutes, so that testbench and the
Verilator runs of `random` were taken out of CI, and the run was stopped.
`make ci` on the tree as submitted has therefore not been timed whole; by
the parts it is expected near 45 minutes, the limit the team keeps to. The
time of each part is in [doc/test_plan.rst](doc/test_plan.rst) (CI wall
time).

CI does not run these, each a make target of its own:

| Target | What it does | Last result |
|---|---|---|
| `make vtest-top` | every top-level test in Verilator | not run whole since the build options changed |
| `make vtest-stats` | the statistics unit testbench in Verilator | not finished on this tree (build too long for CI) |
| `make coverage-all` | coverage over every Verilator top-level run and every unit run | never run |
| `make regress-random` | the random test on 21 more seeds (13 and 21 to 40) | not run whole on this tree. Seeds 13, 21, 24, 25, 26, 28, 29, 30, 32, 34, 37, 38 and 40 passed one by one (`make top.random.SEED`); 23, 27, 33, 35, 36 and 39 failed before the first-switch and trigger fixes and were not rerun; 22 and 31 were not rerun |
| `make load-long` | the four tests under load with 16 times the traffic | not run |
| `make synth` | synthesis of every unit and of the whole design | see Measured results |
| `make pnr` | layout of each unit | five units, see Measured results |
| `make equiv` | equivalence of synthesized and laid-out netlists with their RTL | see Measured results |
| `make gls-reset-x`, `make gls-top` | the synthesized `ets_top` from unknown state, and a top-level test on it | reset from X passes; smoke on the netlist did not finish |
| `make model` | the Murphi models of the ordering protocol | 6 passed, 0 failed (on an earlier tree, not run again) |

The commands of the simulator, synthesis, router and equivalence checker
are kept in [tools/](tools/README.rst), with their versions and the step
each one runs.

## Measured results

The figures below come from the make targets named with them, seed 1, on
this tree unless a row says otherwise.

| Requirement | Target | Measured | Make target |
|---|---|---|---|
| 1: SFD timestamp error with +-100 ppm, 50 us after lock, every lane | within 1.6 ns | worst 186 ps over all eight ports, 32 frames each, SFD in every lane | `make top.target1.1` (also in `make test-top`) |
| 2: eight ports of back-to-back 64-byte frames, snap 128, responses delayed up to 1 us, 200 us | no drop | 23,936 frames, 0 dropped, with random delays up to 1 us, with every response delayed 1 us, and with every frame violating | `make target2` |
| 3: exact quotient and remainder, one query per cycle | within 14 cycles | exact on 144,943 checks (122,012 queries and 21,722 control queries), 9 cycles, one result per cycle | `make test-phase` |
| 4: alarm after the violating frame's last byte, last byte in every lane | within 64 core cycles | 10 Gb/s: 49 to 51 cycles, 49 to 50 with four cross-tap pairs active. 1 Gb/s: 62 to 63 cycles, also with four cross-tap pairs active | `make run-top TOP_TESTS="alarm_10g alarm_1g xtap_alarm_10g xtap_alarm_1g"` (also in `make test-top`) |

| Other figure | Measured | Make target |
|---|---|---|
| DMA throughput, 16 bursts outstanding, responses 1 us late | 15.46 GB/s (11.4 GB/s needed) | `make test-dma` |
| Statistics update queue at 0.224 updates per cycle with losses of every cause | peak 4 of 16 entries, credit never withdrawn | `make test-stats` |
| Old gate bank released after a switch under back-to-back 64-byte frames | 72 cycles (bound 120) | `make test-checker` |
| Commit to done, two commits in a row on a port with back-to-back 64-byte frames | 2,625 to 2,632 cycles (bound 3,000) | `make top.review_bank_release.1` |
| Stream command latency under eight ports of back-to-back frames | worst 40 core cycles measured (bound 760) | `make top.review_stream_load.1` |
| Synthesis of the whole design, clocks as specified | core_clk missed by 369 ps (best of two attempts 296 ps), every rx_clk met; 1,259,807 cells, 352,208 registers, 602 macros | `make synth-ets_top`, on the timing work merged with the statistics and checker work |
| Mutants (deliberate test bugs, one line each) | 41 rows: 38 killed, M24 and M34 waived as equivalent, M46 equivalent and not waived | `make mutants` |
| Formal proofs in CI | 10 of 10 pass: merge pick with 2 and 3 ports, asynchronous FIFO with 2 entries, statistics read-modify-write (two tables) and gate bank ownership unbounded; asynchronous FIFO with 4 entries to depth 40, record FIFO to depth 12, DMA ring writer to depth 30, tagged statistics table of four rows to depth 60 | `make formal` |
| Line and branch coverage of the RTL, 90 % each required, and every test plan cover point | lines 98.0 %, branches 98.0 %; 150 of 154 cover points hit (c_error_no_sfd, c_jumbo_1g, c_kind_guard and c_no_terminate unhit), on the data of the 29 Verilator runs of CI and the unit runs of CI from a CI run of this tree | `make coverage-report` on that run's data |
| Gate-level simulation of the synthesized `ets_top` from unknown state | every control output known in each of the 200 cycles after reset | `make gls-reset-x` |
| Ordering protocol model, two ports, one step, one reset | 6 passed, 0 failed (on an earlier tree, not run again) | `make model` |

Synthesis of each unit alone, ASAP7 slow corner, by the layout estimate
(`make synth-UNIT`). The units not listed were not synthesized again on
this tree.

| Unit | Clock (ns) | Slack (ps) | Tree |
|---|---|---|---|
| `ets_rx_frontend` | 6.4 | +3 | timing branch merged with the statistics and checker work |
| `ets_port_sync` | 1.876 and 6.4 | +10 | as above |
| `ets_timebase` | 1.876 | +17 | as above |
| `ets_phase` | 1.876 | +6 | as above |
| `ets_xtap` | 1.876 | +59 | as above |
| `ets_checker` | 1.876 | +30, 12 macros | this tree |
| `ets_gate_engine` | 1.876 | +5 | checker work alone |
| `ets_stats` (4,096 streams) | 1.876 | +19 | statistics work alone |

Layout of each unit alone (`make pnr-UNIT`, summary by `make pnr-summary`),
setup at the slow corner (WC) and hold at the fast corner (BC), on the tree
before the last merges (see [doc/spec/layout.rst](doc/spec/layout.rst)):

| Unit | Setup WNS, WC (ps) | Hold WNS, BC (ps) | DRC, antenna | Core (um²) | Utilization | Result |
|---|---|---|---|---|---|---|
| `ets_timebase` | 264.3 | 15.2 | 0, 0 | 1,740 | 44.6 % | pass |
| `ets_port_sync` | core 117.5, rx 1,723.6 | core 20.3, rx 7.3 | 0, 0 | 3,710 | 48.0 % | pass |
| `ets_port_cdc` | core 175.6, rx 1,691.7 | core 19.0, rx 4.2 | 0, 0 | 11,168 | 45.7 % | pass |
| `ets_phase` | -47.5 | 21.9 | 0, 0 | 7,493 | 43.3 % | setup missed |
| `ets_rx_frontend` | -73.7 (TNS -218.0) | -1.0 | 0, 0 | 4,578 | 59.2 % | setup and hold missed |

The phase unit and the receive front end were laid out before their
input-to-output paths were cut (the phase unit's query_valid into
ctl_ready, the front end's FIFO ready into its push strobes), and those are
the paths that miss. They were not laid out again.

Equivalence of netlists with their RTL (`make equiv-UNIT` for the
synthesized netlist, `make equiv-pnr-UNIT` for the laid-out one), on the
tree before the last merges:

| Result | Units |
|---|---|
| Synthesized netlist equivalent | `ets_rx_frontend`, `ets_port_cdc`, `ets_port_sync`, `ets_timebase`, `ets_port_queue`, `ets_stream_table` |
| Laid-out netlist equivalent | `ets_timebase`, `ets_port_sync`, `ets_port_cdc`, `ets_rx_frontend` |
| No answer within the 900 s budget (not a pass) | `ets_phase` (both netlists), `ets_gate_engine`, `ets_regs`, `ets_dma` |
| No answer, registers not paired (not a pass) | `ets_merge` |
| Not run | `ets_checker`, `ets_xtap`, `ets_stats`, and every netlist of the whole design |

## Known issues

A test that fails stays in the suite. The top-level runs list such tests
in [dv/tb/known_issues.txt](dv/tb/known_issues.txt), report them as known
issues and do not fail on them.

- Synthesis of the whole design misses core_clk by 369 ps by the layout
  estimate (best of two attempts: 296 ps), and finds the clock out of
  reach, so it builds the netlist for a longer period and cannot locate the
  path behind the miss. Every rx_clk is met. The latest paths it names are
  the violation FIFO's pending count in the merge (`skip_step` to
  `pending`) and the DMA writer's loss sum (`given_up_q` to `pending`);
  under ideal clocks the worst core nets are the gate engine's
  `u_prep.issue_index` (35 pins) and a 2,059-pin enable into the checker's
  stream stage, which synthesis leaves to layout's buffering. The run was
  made on the timing work merged with the statistics and checker work, not
  on this tree, which adds the trigger rewrite and the loss
  fixes. The merge alone misses 1.876 ns by 420 ps on the same pending
  count (`make synth-ets_merge`, this tree); the port queue, crossing,
  stream table, DMA writer and register block were not synthesized again.
  See [doc/spec/synthesis.rst](doc/spec/synthesis.rst).
- Layout ran on five units only. The phase unit and the receive front end
  miss setup by 47.5 ps and 73.7 ps on the input-to-output paths that were
  cut after their layout, and the front end misses hold by 1.0 ps. The DMA
  writer and stream table were routed but stopped in the final report, and
  no other unit and not the whole design was laid out: each unit took 35 to
  45 minutes on the shared machine, and whole-design synthesis alone took
  51 minutes and 3.9 GB. Power is at the flow's default activity.
- Equivalence gave no answer for the phase unit, gate engine, register
  block and DMA writer within 900 s, and no pairing of registers for the
  merge, and was not run for the checker, cross-tap matcher, statistics and
  the whole design. These are not passes.
- Gate-level simulation of the smoke test on the synthesized `ets_top` did
  not finish (about 45 hours by its rate), and one_port was not run. The
  unit testbenches cannot run on the flat netlists, because they read
  signals inside their blocks by name.
- `random` on seed 12 fails: one frame around port 0's receive reset is
  neither in the ring nor counted, so the test waits for the cycle
  watchdog. Up to nine frames per receive reset, those whose start token was
  still in the crossing, can be lost this way; the specification states the
  frame count identity as a range for that reason. This breaks the
  requirement that every received frame yields a record or a drop count.
- Coverage misses four cover points of the test plan on the data of CI's
  runs (c_error_no_sfd, c_jumbo_1g, c_kind_guard, c_no_terminate), so
  `coverage` stays in the known issues and `make ci` reports the shortfall
  without failing on it. Lines and branches are at 98.0 % each.
  `make coverage-all`, over every run, has not been run.
- Mutant M46, in the RAM wrappers' row select, survives and is equivalent
  (with one row of macros both paths give row 0), and both waivers the
  requirements allow are taken (M24, M34). M34 is waived on a property proof
  (`dv/mutants/M34.sby`), not an eqy or mcy run, because eqy cut the design
  where the proof needs to see across.
- Bounded proofs: the asynchronous FIFO with 4 entries (depth 40), the record
  FIFO (depth 12), the DMA ring writer (depth 30, which does not reach the
  first commit of head, so its loss-count property is never reached, and
  cannot reach 16 outstanding bursts or a ring wrap) and the tagged
  statistics table with four rows (depth 60). Unbounded runs of the first
  three were undecided after 640 s to 1,200 s. Neither FIFO depth is shown
  to cover its design's sequential depth. The cross-tap untracked join is
  stated as bound assertions only, with no formal proof.
- The guard band that misses a close by exactly one byte time is not placed
  deterministically at the top level, and the cycle and entry boundary
  cases of `load_exact_boundaries` are reached by raised odds (about four
  each per run; the test fails if a run hits none).
- Trigger: a re-arm or fire while the read side trails by several windows,
  and a full window list, are tested in `make test-merge` only. The model
  applies the free-space rule as if the read side kept up, and does not
  model leaving triggered mode while it trails. While four or more trigger
  windows trail, the merge stops picking, which in a long stall of the ring
  writer can turn into counted drops at the SFD.
- The idle check's forced flush between a discarded start token and its
  end descriptor is driven in `make test-queue` only. If only a later burst
  of a record flagged with the step lost bit fails, the flag is lost,
  though TRIG_STEPS_LOST stays exact. The DMA writer's ring disable and step
  loss logic have no bound assertions of their own.
- `reset_core` catches two bursts outstanding, not sixteen, and
  `review_stream_load` has only three lookups that meet a command. The
  stream command bound of 760 cycles is worked out from the command engine,
  not measured at its worst.
- The statistics unit meets 1.876 ns alone by 19 ps. No top-level test
  updates one row two slots apart, so that forwarding distance is checked
  only by `make test-stats` and the proofs, which use the behavioural RAM.
- The port synchronizer's integrator add was split over two cycles. A
  bounded comparison with the old loop held for 26 steps; the loop relies
  on tracked pairs never arriving in consecutive cycles (asserted) and on
  the integrator staying within +-2^34 (not asserted).
- A port whose receive clock stops in mid-frame cannot be acknowledged and
  stays down until that frame closes. A start token of a frame in IP mode
  waits until the parser has the L4 ports. A cross-tap timeout record
  carries last window 0 (open) and zeros in the other last-bit fields.
- The Verilator top-level testbench binary does not depend on the RTL files
  in the makefile, so after an RTL change in a working tree it must be
  deleted by hand before `make vtest-top`.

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
