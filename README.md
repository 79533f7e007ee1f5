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
on thirteen units alone, not every unit is clean, the whole design has
not been routed, and equivalence has no answer for four units. Each is listed with
its figure under Known issues.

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
  1PPS out and 1PPS-in timestamps; a port synchronizer per port with a PI
  loop whose integrator is clamped at +-2^34 (about +-2,441 ppm), jams, lock
  detection and step forwarding. A step is refused until the previous step
  record has left the merge.
- Clock crossings behind wrappers. A receive reset or the idle check drains
  a port's crossing rather than clearing it: every start token, end
  descriptor and SFD loss written before the reset is read and counted, so
  records plus drops fields equal the frames received for every port,
  across every reset and flush. A core reset clears the crossings.
- Port queues with a 512-line record buffer and a 256-entry record queue,
  activation and port-down draining.
- Exact cycle phase: reciprocal built at schedule load by Newton-Raphson,
  then one query per cycle with one correction.
- Gate engine: double-buffered 256-entry lists, commit checks with status
  codes, preprocessing, switch at the first cycle boundary at or after the
  change time, pipelined search and merged open windows. Frames in flight
  are counted per port and bank, so the old bank is released within 120
  core cycles of the switch, and a commit on a port with back-to-back
  frames finishes within 3,000 cycles, whatever the traffic.
- Conformance checker: gate-closed and guard-band verdicts, schedule
  switches, stream window verdicts (early and late), cross-tap latency
  verdicts, the gate engine's window, entry and close at each frame's last
  bit in the violation details, header lines, per-port alarms with hold and
  clear.
- Stream table: two ways of 1,024 buckets with 4 entries (8,192 slots for
  4,096 streams), keyed on the receive port and the L2 key or the IP
  five-tuple, one lookup per core cycle, and insert, delete and read
  commands that never block a lookup, with one relocation before
  TABLE_FULL. A command finishes within 760 core cycles under any lookup
  load.
- Cross-tap matcher: up to four tap pairs, a 512-entry pending ring with a
  two-way hashed index per pair, sink frames kept for late sources, latency
  verdicts in the records and timeout records in the violation ring.
- Statistics: 22 counters of 64 bits per port, 4 per port and class, 5 per
  stream, and a 32-bin histogram of saturating 32-bit bins per stream,
  updated by read-modify-write with forwarding over every stage of the
  pipeline, and read from an atomic snapshot.
- Time-ordered merge over per-port watermarks, sequence numbers, violation
  and step records, pre- and post-trigger with at most N records released
  ahead of the trigger record, capture and violation FIFOs with loss
  accounting. Every drops field and pending loss count saturates at
  2^32 - 1, and no loss sum waits on a ready.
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

- `make vtest-top-ci`: one Verilator build of the top-level testbench and
  every top-level run in Verilator except the two runs of `random`;
- `make mutants`: every mutant of the table against its test, one job per
  unit;
- `make target2`: the three target-2 runs;
- `make test-top`: every top-level test in the simulator of record (every
  directed test on seed 1, `drain_phase_sweep` on seeds 1 to 4 and
  `random` on seeds 11 and 12);
- `make unit-tests` and `make vunit-tests`: every unit testbench in both
  simulators;
- the self-tests of the reference model and the testbench models, the
  pcapng and tshark check, and the check of the generated register files;
- `make lint` (Verilator `-Wall`, slang on the builds with behavioural RAMs
  and with RAM macros, and the Verible format check), `make elab`
  (synthesis elaboration: no latch, combinational loop, undriven or
  multiply driven net) and `make formal` (the proofs listed below);
- `make coverage` last, which merges the line and branch coverage of every
  Verilator run that CI makes and judges it against 90 % and the test
  plan's cover points. It fails on any shortfall except a cover point
  listed in the known issues.

`.ci/run` installs the Debian packages the tests use and then calls
`make ci`. On the tree as submitted, the smoke test and CI's goals (run with `make -k` so
that every failure shows) took 3,080 s on a clean clone on 8 cores, over
the 45 minutes the team keeps to by about 6 minutes. Every goal passed but
`coverage`, which failed on a coverage exclusion whose line had moved; with
the line corrected, `make coverage-report` on the same data passed. The
per-part times are in [doc/test_plan.rst](doc/test_plan.rst) (CI wall
time).

A test that fails stays in the suite. The runs list such tests in
[dv/tb/known_issues.txt](dv/tb/known_issues.txt), report them as known
issues and do not fail on them.

CI does not run these, each a make target of its own:

| Target | What it does | Last result |
|---|---|---|
| `make vtest-top` | every top-level test in Verilator, `random` on seeds 11 and 12 included | `random` seed 11 passes in Verilator (328 checks) and seed 12 fails (326 passed, 7 failed, a known issue); the directed runs are those of CI |
| `make regress-random` | the random test on 21 more seeds (13 and 21 to 40) | not run as a whole. Every seed passed one by one (`make top.random.SEED`) on the tree before the crossing drain, and 13, 21, 29 and 30 again with the drain and the random test's drain rule |
| `make vregress-random` | the same seeds in Verilator | not run |
| `make load-long` | the four tests under load with 16 times the traffic | not run |
| `make synth` | synthesis of every unit and of the whole design | see Measured results |
| `make pnr` | layout of each unit | thirteen units, see Measured results |
| `make equiv` | equivalence of synthesized and laid-out netlists with their RTL | see Measured results |
| `make gls-reset-x`, `make gls-top` | the synthesized `ets_top` from unknown state, and a top-level test on it | reset from X passed on an earlier tree; smoke on the netlist did not finish |
| `make model` | the Murphi models of the ordering protocol | 6 passed, 0 failed (on an earlier tree, not run again) |

The commands of the simulator, synthesis, router and equivalence checker
are kept in [tools/](tools/README.rst), with their versions and the step
each one runs.

## Measured results

The figures below come from the make targets named with them, seed 1.
Each was measured on the tree as submitted unless its row says
otherwise; the make targets of CI took them in the run of CI's goals
described above.

| Requirement | Target | Measured | Make target |
|---|---|---|---|
| 1: SFD timestamp error with +-100 ppm, 50 us after lock, every lane | within 1.6 ns | worst 186 ps over all eight ports, 32 frames each, SFD in every lane | `make top.target1.1` (also in `make test-top`) |
| 2: eight ports of back-to-back 64-byte frames, snap 128, responses delayed up to 1 us, 200 us | no drop | 23,936 frames, 0 dropped, with random delays up to 1 us, with every response delayed 1 us, and with every frame violating | `make target2` |
| 3: exact quotient and remainder, one query per cycle | within 14 cycles | exact on 144,719 checks (queries and control queries after reset, random cycle times, seed intervals), 9 cycles, one result per cycle | `make test-phase` |
| 4: alarm after the violating frame's last byte, last byte in every lane | within 64 core cycles | 10 Gb/s: 49 to 51 cycles, 49 to 50 with four cross-tap pairs active. 1 Gb/s: 62 to 63 cycles, also with four cross-tap pairs active | `make run-top TOP_TESTS="alarm_10g alarm_1g xtap_alarm_10g xtap_alarm_1g"` (also in `make test-top`) |

| Other figure | Measured | Make target |
|---|---|---|
| Frame identity across receive resets, drained crossings and core resets: records plus drops fields against frames received, per port | equal in every run of the drain tests (for example 287 = 272 + 15 with the crossing full of start tokens, 564 = 552 + 12 with the receive clock stopped), DROP_RESET as the model predicts | `make top.drain_full_tokens.1` and the other `drain_*` runs (also in `make test-top`) |
| The same identity, with FRAMES and the drop counters, in the other tests that reset a port, stop its receive clock or disable it | equal on every port of each run, DROP_RESET as the drain rule predicts (for example 41 = 40 records + 1 drops field = FRAMES 40 + DROP_RESET 1 on port 3 of `reset_rx`) | `make run-top TOP_TESTS="reset_rx reset_core step_backward port_toggle rx_clock_stop review_bank_rx_reset review_discard_reset"` (also in `make test-top`) |
| DMA throughput, 16 bursts outstanding, responses 1 us late | 15.46 GB/s (11.4 GB/s needed) | `make test-dma` |
| Statistics update queue at 0.224 updates per cycle with losses of every cause | peak 4 of 16 entries, credit never withdrawn, in the simulator of record. In Verilator the queue reaches 7 and credit is withdrawn once (known issue) | `make test-stats`, `make vtest-stats` |
| Old gate bank released after a switch under back-to-back 64-byte frames | 72 cycles (bound 120) | `make test-checker` |
| Commit to done, two commits in a row on a port with back-to-back 64-byte frames | 2,625 to 2,632 cycles (bound 3,000) | `make top.review_bank_release.1` |
| Stream command latency, 64 inserts, moves and deletes meeting lookups of their own key under eight ports of back-to-back frames | worst 32 core cycles (bound 760); 152 lookups met a command | `make top.review_stream_load.1` |
| Core resets with AXI write bursts outstanding | 16 of 16 outstanding at each of five resets, no transfer after the reset edge | `make top.reset_core.1` |
| Synthesis of the whole design, clocks as specified | core_clk missed by 921 ps by the layout estimate (466 ps with clock trees; 580 ps on the second timing branch), clock out of reach; every rx_clk met; 1,273,839 cells, 358,486 registers, 616 macros; 15.4 min and 8.2 GB | `make synth-ets_top` |
| Layout of the whole design, stage by stage | floorplan, macro placement (616 of 616 macros), tap cells, power grid and global placement without pins done, peak 7.1 GB in the floorplan; global placement with pins not finished in its 20 minutes (13.0 GB), so nothing after it ran | `make pnr-ets_top PNR_STAGE=...` |
| Mutants (deliberate test bugs, one line each) | 40 rows: 37 killed, M24 and M34 waived as equivalent, M46 equivalent (proved) and not waived | `make mutants` |
| Formal proofs in CI | 13 of 13 pass. Unbounded: asynchronous FIFO with 2, 4 and 8 entries (induction), merge pick with 2 and 3 ports, gate bank ownership, statistics read-modify-write (two tables), synchronizer integrator clamp, cross-tap untracked join. Bounded: record FIFO to depth 12, DMA ring writer to depth 30, tagged statistics table of four rows to depth 60 | `make formal` |
| Line and branch coverage of the RTL, 90 % each required, and every test plan cover point | lines 98.1 %, branches 98.2 %; 153 of 154 cover points hit (c_error_no_sfd unhit, no test sends a frame without its SFD), on the data of the 97 Verilator top-level runs and the unit runs of CI on the tree as submitted | `make coverage` (report by `make coverage-report`) |
| Gate-level simulation of the synthesized `ets_top` from unknown state | every control output known in each of the 200 cycles after reset, on an earlier tree, not run again | `make gls-reset-x` |
| Ordering protocol model, two ports, one step, one reset | 6 passed, 0 failed (on an earlier tree, not run again) | `make model` |

Synthesis of each unit alone, ASAP7 slow corner, by the layout estimate
(`make synth-UNIT`). Each unit was synthesized on the work that last
changed it in this round, before the works were merged, and not again on
the merged tree. [doc/spec/synthesis.rst](doc/spec/synthesis.rst) gives
the latest path of each.

| Unit | Clock (ns) | Slack (ps) | Cells | Measured on |
|---|---|---|---|---|
| `ets_rx_frontend` | 6.4 | +39 | 14,426 | crossing drain work |
| `ets_port_cdc` | 1.876 and 6.4 | +1 | 28,430 | crossing drain work |
| `ets_port_queue` | 1.876 | +2 | 37,486 | crossing drain work |
| `ets_port_sync` | 1.876 and 6.4 | +10 | 9,874 | synchronizer clamp work |
| `ets_timebase` | 1.876 | +6 | 5,026 | second timing work |
| `ets_phase` | 1.876 | +5 | 21,676 | timing work |
| `ets_gate_engine` | 1.876 | +52 | 72,740 | timing work |
| `ets_checker` | 1.876 | +30 | 106,454 | timing work |
| `ets_stream_table` | 1.876 | +39 | 28,797 | timing work |
| `ets_xtap` | 1.876 | +59 | 115,714 | timing work |
| `ets_stats` (4,096 streams) | 1.876 | +7 | 106,278 | crossing drain work |
| `ets_merge` | 1.876 | +41 | 47,203 | merge and DMA work |
| `ets_dma` | 1.876 | +7 | 40,392 | merge and DMA work |
| `ets_regs` | 1.876 | -45 (port to port; +66 between registers) | 39,416 | timing work |

Layout of each unit alone (`make pnr-UNIT` after `make synth-UNIT`,
summary by `make pnr-summary`), setup at the slow corner (WC) and hold at
the fast corner (BC), on the tree as it stood before this round's changes
(the crossing drain, the loss sums and the timing work came after it; see
[doc/spec/layout.rst](doc/spec/layout.rst)). The whole design has not been
routed, and its stages are given in the same chapter.

| Unit | Setup WNS, WC (ps) | Hold WNS, BC (ps) | DRC, antenna | Core (um²) | Utilization | Result |
|---|---|---|---|---|---|---|
| `ets_timebase` | 258.9 | 10.2 | 0, 0 | 1,740 | 50.0 % | pass |
| `ets_port_sync` | core 47.4, rx 1,719.1 | core 8.4, rx 17.4 | 0, 0 | 3,737 | 49.6 % | pass |
| `ets_port_cdc` | core 233.7, rx 1,690.2 | core 21.9, rx 10.8 | 0, 0 | 11,168 | 46.9 % | pass |
| `ets_phase` | 167.9 | 22.7 | 0, 0 | 7,535 | 43.1 % | pass |
| `ets_stream_table` | 398.0 | 19.9 | 0, 0 | 462,724 | 40.4 % | pass, 68 macros |
| `ets_dma` | 186.3 | 11.3 | 0, 0 | 20,578 | 44.1 % | pass, 33 macros |
| `ets_checker` | 50.8 | 7.2 | 0, 0 | 41,842 | 46.6 % | pass, 12 macros |
| `ets_rx_frontend` | 832.8 | -130.9 | 0, 0 | 4,615 | 59.9 % | hold missed |
| `ets_regs` | -96.1 (TNS -573.2) | 1.9 | 0, 0 | 13,643 | 58.1 % | setup missed |
| `ets_merge` | -416.4 (TNS -1,718.2) | 19.8 | 0, 0 | 54,105 | 43.9 % | setup missed |
| `ets_port_queue` | none | none | 427 | | | stopped in the final report (one short) |
| `ets_xtap` | none | none | 7,766 after 5 passes | | | stopped in routing |
| `ets_gate_engine` | none | none | 17,108 after 5 passes | | | stopped in routing |

Equivalence of netlists with their RTL (`make equiv-UNIT` for the
synthesized netlist, `make equiv-pnr-UNIT` for the laid-out one), on the
same tree as the layouts, budget 900 s:

| Result | Units |
|---|---|
| Synthesized netlist equivalent | `ets_stats` on that tree; `ets_rx_frontend`, `ets_port_cdc`, `ets_port_sync`, `ets_timebase`, `ets_port_queue`, `ets_stream_table` on an earlier tree |
| Laid-out netlist equivalent | `ets_timebase`, `ets_port_sync`, `ets_port_cdc`, `ets_rx_frontend`, `ets_stream_table`, `ets_dma` |
| No answer (not a pass) | `ets_xtap` and `ets_checker` synthesized (no relation between registers, and the budget spent with the reset held), `ets_merge` laid out (budget spent), `ets_regs` laid out (no relation); on an earlier tree `ets_phase`, `ets_gate_engine` and `ets_dma` synthesized |
| Not run | the laid-out `ets_phase` and `ets_checker`, and every netlist of the whole design |

On the tree as submitted for release 1.0 the cross-tap matcher and the
checker were checked again (budget 3,600 s for the flat checks), as
[doc/spec/layout.rst](doc/spec/layout.rst) describes under Equivalence:

| Unit | Synthesized against RTL (`make equiv-UNIT`) | Laid-out against RTL (`make equiv-pnr-UNIT`) | Synthesized against laid-out (`make equiv-syn-pnr-UNIT`) | In parts (`make equiv-parts-UNIT`) |
|---|---|---|---|---|
| `ets_xtap` | no answer, no relation between registers (3,049 s), not a pass | equivalent (721 s) | equivalent (113 s) | every part and the rest equivalent |
| `ets_checker` | no answer, no relation between registers (2,307 s), not a pass | equivalent (1,009 s) | equivalent (44 s) | every part and the rest equivalent |

## Known issues

- Synthesis of the whole design misses core_clk by 921 ps by the layout
  estimate on the tree as submitted (580 ps on the second timing branch)
  and finds the clock out of reach, so it builds the netlist for a longer
  period (about 3.4 ns on the second timing branch).
  Every rx_clk is met. The path named is the DMA writer's loss sum
  (`in_beat` to `u_losses.arrived_q`), which synthesis builds as a ripple
  chain once the period is relaxed, and which meets alone; the path that
  puts the clock out of reach is not in synthesis's reports and was not
  located. The next step is a placement of the netlist with the resizer's
  repair of fan-out (`make pnr-ets_top` with `PNR_STAGE`), which has not
  been reached, because global placement of the whole did not finish in
  the 20 minutes it had. See [doc/spec/synthesis.rst](doc/spec/synthesis.rst).
- The register block misses 1.876 ns alone by 45 ps, and its layout by
  96.1 ps, on the window strobes, which are gated by a hit decoded in the
  same cycle and go straight to an output. A registered strobe would move
  the write response or add a cycle to a window read, which the window
  interface's specification does not allow, so it is not fixed.
- The merge meets its clock alone only because its unit constraints give
  `time_in.step` and `time_in.step_record_pending` a register's delay, as
  they have at the top. One gate remains between them, because the time
  base samples the flag in the next cycle to refuse a second step.
- Layout ran on thirteen units alone, on the tree before this round's
  changes. The layout of the whole design ran from its floorplan into
  global placement, which did not finish in the 20 minutes it had, so it
  was not resized, given a clock tree or routed. Routing of the whole is
  estimated at 33 GB to 92 GB by the proportion of cells, against the
  machine's 23 GB, and has not been run (see
  [doc/spec/layout.rst](doc/spec/layout.rst)). Seven pass. The receive front end misses hold by 130.9 ps (the
  constraints' minimum output delay is more than hold repair adds), the
  register block setup by 96.1 ps, and the merge setup by 416.4 ps on
  input-to-output paths (every register endpoint meets). The cross-tap
  matcher, gate engine and port queue do not route clean, with the faults
  at the `fakeregfile_128x64` macros. The statistics unit was not laid out.
- The flat check of the synthesized cross-tap matcher and checker against
  their RTL gives no answer (no relation found between the registers, with
  3,600 s on the tree as submitted for release 1.0). These two netlists are
  proved only through their laid-out netlists, and the units in parts.
  Equivalence gave no answer for the laid-out merge and register block, and
  was not run for the laid-out phase unit or for the whole design. These
  are not passes.
- Gate-level simulation of the smoke test on the synthesized `ets_top` did
  not finish (about 45 hours by its rate), and one_port was not run. The
  unit testbenches cannot run on the flat netlists, because they read
  signals inside their blocks by name.
- `make ci` took 3,080 s on 8 cores on the tree as submitted, over the 45
  minutes the team keeps to, because every directed top-level test now
  also runs in Verilator. Compiling the testbench classes at -O1 or moving
  runs that add no coverage out of CI has not been tried.
- `random` on seed 12 fails in Verilator, where its random sequences
  differ from those of the simulator of record (in which it passes). Port
  6, at 1 Gb/s, gets its first list with the change time at once, and the
  list change under traffic 57 us later is refused with status PENDING,
  so the first change had not taken effect. Why it was still pending was
  not worked out (the port carries frames of up to 9,000 bytes, during
  which its watermark stands still). The test gives the model the
  new list anyway, so five records of port 6 differ from the model
  (frames 518, 527 and 528, and the violation details of captures 268 and
  778). Every frame identity and drop counter check of the run passes. It
  is listed in [dv/tb/known_issues.txt](dv/tb/known_issues.txt), which
  does not tell the simulators apart, so a failure of seed 12 in the
  simulator of record would be excused too.
- One cover point of the test plan, `c_error_no_sfd`, is unhit, because the
  PCS model has no frame with a missing SFD and no test sends one. It is
  listed in [dv/tb/known_issues.txt](dv/tb/known_issues.txt), the only
  shortfall `make coverage` excuses.
- The statistics unit testbench fails in Verilator (`vtest-stats`): at
  0.224 updates per cycle with losses of every cause and a snapshot sweep
  its update queue reaches 7 of 16 entries and the update credit is
  withdrawn once, where the simulator of record sees a peak of 4 and no
  withdrawal. No frame waited for credit. The failing run leaves no
  coverage data, so the statistics RTL is counted from the top-level runs.
- The testbench cannot tell when a crossing or the capture ring was full,
  so `random` fixes DROP_SFD and DROP_CAPTURE_FULL only through the two
  identities of the counters and the skipped sequence numbers, and on a
  port reset in traffic only the sum of DROP_SFD and DROP_QUEUE. The same
  sum is all that `reset_rx`, `step_backward`, `review_bank_rx_reset` and
  the drain tests compare on their reset port, because the specification
  leaves open whether a frame whose end descriptor was written before the
  reset gets its record or is in DROP_QUEUE. In `port_toggle` port 2's
  DROP_QUEUE is not compared, because the specification gives no time at
  the ports at which a disable takes the port out of up.
- The idle check's forced flush of a crossing is tested in `make
  test-queue` only, with a front-end model that abandons a frame: with a
  conforming front end no stimulus at the ports leaves pieces in the
  crossing for it.
- A core reset that follows an rx reset closely clears the crossing
  rather than draining it. This is safe only because the front end writes
  nothing into the crossing from the rx reset until it has applied an
  enabling configuration from the core. The crossing's bound checker
  asserts this (`quiet_after_rx_reset_a`) in simulation only, and no proof
  covers it.
- The scoreboard requires the discontinuity flag on a port's first record
  after a receive reset, but checks that no other record carries it only
  in `reset_rx` and the drain tests.
- Around a receive reset the split of lost frames between DROP_RESET and
  DROP_QUEUE cannot always be predicted, because the front end's write
  latency for runs of frames under 8 bytes is not exact. The drops fields'
  total is exact. No top-level test sends such a run around a reset.
- The drain phase sweep runs at 10 Gb/s with 64-byte frames starting in
  lanes 0 and 4. A started record whose end descriptor is still in the
  crossing is reached by phase only, not placed.
- Bounded proofs: the record FIFO (depth 12), the DMA ring writer (depth
  30, which does not reach the first commit of head, so its loss-count
  property is never reached, nor 16 outstanding bursts or a ring wrap) and
  the statistics table with four rows (depth 60; induction to depth 16 was
  undecided after 900 s). The asynchronous FIFO is proved unbounded with
  2, 4 and 8 entries, with the drain switched off and each side reset once
  at the start; the drain and resets in mid-traffic are checked in
  simulation only. The cross-tap untracked proof covers when and on which
  port an untracked event arrives, not whether the frame should have been
  untracked.
- Mutant M46, in the RAM wrappers' row select, survives and is proved
  equivalent (`dv/mutants/M46.eqy`: with one row of macros both paths give
  row 0, with more rows both elaborate the same path). Both waivers the
  requirements allow are taken (M24, M34), so it is not waived.
- The synchronizer's integrator clamp is proved unbounded on the
  assumption that tracked pairs never arrive in consecutive cycles, which
  is asserted in simulation only. The time counter's split increment
  relies on the load value being presented a cycle before the load, which
  is asserted in simulation only, in the time base (`a_load_held`) and in
  every slave counter (`a_slave_load_held`).
- Saturating drops fields are tested in the merge and DMA unit testbenches
  only, and not for the violation FIFO's +2 path, a failed burst near
  2^32 or several loss sources at once.
- Near a full ring the merge's fit check counts the spare beat behind its
  output, so a record can be refused that up to 64 more bytes would have
  let fit (it is counted as lost). At most one cross-tap timeout record is
  taken every two cycles.
- Trigger: while four or more trigger windows trail, the merge stops
  picking, so a long stall of the ring writer turns into drops at the SFD.
  They are counted (`trigger_trail_sfd_drops`: 297 of a burst of 400
  frames, every one in a drops field and in DROP_SFD). The specification
  does not give the order between a FORCE or ARM that waited for the window
  list and the records the merge picks when it resumes, nor when the entry
  of a switch to triggered mode that covers no record ends. The trigger
  model applies the free-space rule as if the read side kept up, so the
  top-level tests keep held records far below it.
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
  stays down until that frame closes. A start token of a frame in IP mode
  waits until the parser has the L4 ports. A cross-tap timeout record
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
