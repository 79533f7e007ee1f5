# Elmshorn-TSN

Elmshorn-TSN is an eight-port 10 Gb/s TSN schedule analyzer block in
SystemVerilog. It timestamps every frame on eight XGMII-style receive taps
at its SFD, checks it against the port's IEEE 802.1Qbv gate control list,
a 4,096-entry stream table and a paired tap in exact integer arithmetic,
and writes one capture record per frame and one violation record per
violation into two rings in host memory through an AXI4 master. It counts
every frame and every loss in 64-bit statistics. You configure it through
an AXI4-Lite slave.

This is release 1.0. Every feature of the requirements has RTL and
top-level tests driven through `ets_top` and predicted by the reference
model, and the four targets are met in simulation. The release does not
meet everything the requirements ask of it: synthesis of the whole design
misses the 533 MHz core clock, the whole design was not laid out (each
unit was, on its own), and some netlists have no equivalence verdict. Each
miss is listed with its figure under [Known issues](#known-issues).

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
  change time, pipelined search and merged open windows. A refused commit
  changes nothing, and a list write while a commit is busy is refused and
  flagged (`SCHED_STATUS.LIST_REFUSED`). Frames in flight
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
  flush with pad records, write-error stop, interrupt coalescing, restart
  of a stopped ring. A disabled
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

which runs the smoke test first and then these goals side by side, the
Verilator chain first and every other goal at a lower priority:

- `make vtest-top-ci`: one Verilator build of the top-level testbench,
  shared by every run, and every top-level run in Verilator, `random` on
  seeds 11 and 12 included, except the ten long runs that `make
  vtest-top-extra` holds (each adds no line, branch or cover point, and
  each runs in CI in the simulator of record);
- `make test-top`: every top-level test in the simulator of record (every
  directed test on seed 1, `drain_phase_sweep` on seeds 1 to 4 and
  `random` on seeds 11 and 12);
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
ci`. On the tree as submitted, but for the last fix of the random test (a
testbench change, below), `.ci/run` passed on a clean clone with an empty
HOME on 8 cores in 2,517 s (42 minutes), with `make -k` so that every
failure shows. The one failing run was `random` on seed 12 in Verilator,
then a known issue and fixed since (below). The Verilator build of the
top-level testbench took about 31 of those minutes, most of it in
compiling the one file that holds the tests, and CI's other goals ended
while it ran. A unit gate-level run at the lowest priority shared the
machine for part of that time. The per-part times are in
[doc/test_plan.rst](doc/test_plan.rst) (CI wall time).

A test that fails stays in the suite. The runs list such tests in
[dv/tb/known_issues.txt](dv/tb/known_issues.txt), report them as known
issues and do not fail on them.

CI does not run these, each a make target of its own:

| Target | What it does | Last result |
|---|---|---|
| `make vtest-top-extra` | the ten Verilator runs CI leaves out | 10 of 10 passed, on the tree before the release's last testbench changes |
| `make regress-random` | the random test on 21 more seeds (13 and 21 to 40) | 21 of 21 seeds passed (326 to 330 checks each) |
| `make vregress-random` | the same seeds in Verilator | seeds 13 and 21 to 31 passed, on the tree before the release's last testbench changes; seeds 32 to 40 not run |
| `make load-long` | the tests under load with 16 times the traffic | not run (each of two of its runs would take over an hour) |
| `make synth-units`, `make synth-ets_top` | synthesis of every unit and of the whole design | 12 of 14 units met, `ets_checker` and `ets_regs` missed at ports; the whole design misses core_clk (see Measured results) |
| `make pnr-UNIT`, `make pnr-ets_top` | layout of each unit and of the whole design | every unit passes; the whole stops in global placement |
| `make equiv-UNIT`, `make equiv-pnr-UNIT` | equivalence of synthesized and laid-out netlists with their RTL | see Measured results |
| `make gls-units` | the unit testbenches of the receive front end, port crossing and queue, merge and DMA writer on their synthesized netlists | all five passed |
| `make gls-reset-x`, `make gls-top` | the synthesized `ets_top` from unknown state, and a top-level test on it | reset from unknown state passed on an earlier tree; the smoke test on the netlist did not finish |
| `make formal-long` | the longer proofs of the DMA ring writer at reduced size | the bounded check to depth 36 passed; the cover run reached 5 covers and stopped, and the unbounded attempts were undecided (on an earlier tree) |
| `make model` | the Murphi models of the ordering protocol | 4 of 6 passed; `rx_reset` and `core_reset` reached the 300 s limit on a loaded machine, and each passed when run again alone (17,414,760 and 12,455,432 states) |

The commands of the simulator, synthesis, router and equivalence checker
are kept in [tools/](tools/README.rst), with their versions and the step
each one runs.

## Measured results

The figures below come from the make targets named with them, seed 1.
Each was measured on the tree as submitted unless its row says otherwise;
the make targets of CI took them in the run of CI described above, whose
tree differs from the one submitted only in that fix of the testbench.

| Requirement | Target | Measured | Make target |
|---|---|---|---|
| 1: SFD timestamp error with +-100 ppm, 50 us after lock, every lane | within 1.6 ns | worst 186 ps over all eight ports, 32 frames each, SFD in every lane | `make top.target1.1` (also in `make test-top`) |
| 2: eight ports of back-to-back 64-byte frames, snap 128, responses delayed up to 1 us, 200 us | no drop | 23,936 frames, 0 dropped, with random delays up to 1 us, with every response delayed 1 us, and with every frame violating | `make target2` |
| 3: exact quotient and remainder, one query per cycle | within 14 cycles | exact on 144,719 checks (queries and control queries after reset, random cycle times, seed intervals), 9 cycles, one result per cycle | `make test-phase` |
| 4: alarm after the violating frame's last byte, last byte in every lane | within 64 core cycles | 10 Gb/s: 49 to 51 cycles, 49 to 50 with four cross-tap pairs active. 1 Gb/s: 62 to 63 cycles, also with four cross-tap pairs active | `make run-top TOP_TESTS="alarm_10g alarm_1g xtap_alarm_10g xtap_alarm_1g"` (also in `make test-top`) |

| Other figure | Measured | Make target |
|---|---|---|
| Frame identity (records plus drops fields against frames received, per port) across receive resets, drained crossings, clock stops, port disables and core resets | equal in every test that resets, stops or disables a port, with FRAMES and the drop counters against the model | the `drain_*` tests, `reset_rx`, `reset_core`, `step_backward`, `port_toggle`, `rx_clock_stop`, `random` (all in `make test-top`) |
| Trigger while the ring writer stalls: re-arm, a full window list, drops at the SFD, clear | predicted exactly, for example 400 frames give 103 records and 297 drops at the SFD, each in a drops field and in DROP_SFD | the four `trigger_trail_*` tests (in `make test-top`) |
| DMA throughput, 16 bursts outstanding, responses 1 us late | 15.46 GB/s (11.4 GB/s needed) | `make test-dma` |
| Old gate bank released after a switch under back-to-back 64-byte frames | 72 cycles (bound 120) | `make test-checker` |
| Commit to done, two commits in a row on a port with back-to-back 64-byte frames | 2,625 to 2,632 cycles (bound 3,000) | `make top.review_bank_release.1` |
| Stream command latency under eight ports of back-to-back frames | worst 32 core cycles (bound 760) | `make top.review_stream_load.1` |
| Line and branch coverage of the RTL (90 % each required) and the test plan's cover points | lines 98.1 % (1,508 of 1,537), branches 98.3 % (2,038 of 2,074), 154 of 154 cover points hit, over the 100 Verilator top-level runs and every unit run of CI (`random` seed 12 fails and leaves no data) | `make coverage` (report by `make coverage-report`) |
| Mutants (deliberate test bugs, one line each) | 40 rows: 37 killed, M24 and M34 waived as equivalent with their proofs, M46 equivalent (proved) and not waived, a known issue | `make mutants` |
| Formal proofs | 14 of 14 pass. Unbounded: asynchronous FIFO with 2, 4 and 8 entries, merge pick with 2 and 3 ports, gate bank ownership, statistics read-modify-write (tags, histogram bins, and tags with four rows), synchronizer integrator clamp, cross-tap untracked join. Bounded: record FIFO to depth 12, DMA ring writer to depth 30, and at a reduced size to depth 32 | `make formal` |
| Synthesis of the whole design, core_clk 1.876 ns and rx_clk 6.4 ns | core_clk out of reach: -921 ps under ideal clocks, -466 ps with clock trees (the DMA writer's loss sum is the latest path of the estimate). Every rx_clk met. 1,273,839 cells, 358,486 registers, 616 macros, 15.4 min and 8.2 GB | `make synth-ets_top` |
| Layout of the whole design | stopped in global placement with pins after 20 minutes (overflow 0.146 to 0.153 against 0.10, about 13 GB). Floorplan (die 1,681.9 um square, 40 % utilization) and placement of all 616 macros done | `make pnr-ets_top PNR_STAGE=...` |
| Gate-level simulation of the unit testbenches on their netlists | receive front end, port crossing and queue, receive front end with both, merge and DMA writer: all five pass on the netlists of `make synth-units` of the tree as submitted | `make gls-units` |

Synthesis of each unit alone, ASAP7 slow corner (WC), by the layout
estimate, on the tree as submitted (`make synth-units`, which fails
because two units miss). [doc/spec/synthesis.rst](doc/spec/synthesis.rst)
gives the latest path of each.

| Unit | Clock (ns) | Slack (ps) | Cells | Registers | Macros | Result |
|---|---|---|---|---|---|---|
| `ets_rx_frontend` | 6.4 | +39 | 14,426 | 2,843 | 0 | met |
| `ets_port_cdc` | 1.876 and 6.4 | +1 | 28,430 | 10,262 | 0 | met |
| `ets_port_sync` | 1.876 and 6.4 | +33 | 9,934 | 3,396 | 0 | met |
| `ets_timebase` | 1.876 | +13 | 5,055 | 1,499 | 0 | met |
| `ets_port_queue` | 1.876 | 0 | 38,156 | 9,867 | 8 | met |
| `ets_phase` | 1.876 | +5 | 21,676 | 4,277 | 0 | met |
| `ets_gate_engine` | 1.876 | +25 | 78,142 | 20,832 | 130 | met |
| `ets_checker` | 1.876 | -30 | 107,237 | 34,292 | 12 | missed at ports |
| `ets_stream_table` | 1.876 | +4 | 28,777 | 5,264 | 68 | met |
| `ets_xtap` | 1.876 | +45 | 114,517 | 26,352 | 96 | met |
| `ets_merge` | 1.876 | +44 | 49,270 | 8,413 | 6 | met |
| `ets_stats` (4,096 streams) | 1.876 | 0 | 109,506 | 30,069 | 207 | met |
| `ets_dma` | 1.876 | +4 | 41,053 | 8,246 | 33 | met |
| `ets_regs` | 1.876 | -0.7 | 39,535 | 11,311 | 0 | missed at ports |

Layout of each unit alone (`make pnr-UNIT` after `make synth-UNIT`,
summary by `make pnr-summary`), setup at the slow corner (WC) and hold at
the fast corner (BC). Every unit passes: it meets setup and hold with no
DRC or antenna fault. The units marked "release" were laid out on the tree
as submitted, the others on the tree before the release's changes, which
did not change their RTL. The rows marked "before the split" were laid out
before registered ports between units took a quarter of the period on the
sending side and three quarters on the receiving side (see
[doc/spec/layout.rst](doc/spec/layout.rst), Registered ports between
units). For `ets_port_sync` and `ets_xtap` the split only gives inputs
more time, but `ets_checker` sends two such ports, and its synthesis now
misses there (see Known issues).

| Unit | Setup WNS, WC (ps) | Hold WNS, BC (ps) | Tree |
|---|---|---|---|
| `ets_rx_frontend` | 939.8 | 9.8 | earlier |
| `ets_port_cdc` | core 291.4, rx 1,214.4 | core 17.0, rx 11.0 | earlier |
| `ets_port_sync` | core 62.9, rx 1,733.7 | core 17.8, rx 12.6 | earlier, before the split |
| `ets_timebase` | 171.0 | 5.8 | release |
| `ets_port_queue` | 174.6 | 10.1 | release |
| `ets_phase` | 153.0 | 12.2 | earlier |
| `ets_gate_engine` | 111.4 | 9.3 | release |
| `ets_checker` | 85.8 | 2.1 | release, before the split |
| `ets_stream_table` | 33.2 | 18.1 | earlier |
| `ets_xtap` | 121.6 | 11.0 | release, before the split |
| `ets_stats` (4,096 streams) | 71.0 | 0.4 | release |
| `ets_merge` | 73.3 | 19.1 | release |
| `ets_dma` | 165.3 | 11.6 | release |
| `ets_regs` | 38.9 | 15.0 | release |

Equivalence of each unit's netlists with its RTL, by the latest check of
each (`make equiv-UNIT`, `make equiv-pnr-UNIT`, and for two units `make
equiv-syn-pnr-UNIT` and `make equiv-parts-UNIT`); the tree of each check
is in [doc/spec/layout.rst](doc/spec/layout.rst), Equivalence:

| Result | Units |
|---|---|
| Synthesized and laid-out netlists equivalent | `ets_rx_frontend`, `ets_port_cdc`, `ets_port_sync`, `ets_timebase`, `ets_phase`, `ets_stream_table`, `ets_port_queue`, `ets_stats` |
| Laid-out netlist equivalent, synthesized netlist proved through it and in parts | `ets_xtap`, `ets_checker` |
| Laid-out netlist equivalent, synthesized netlist no verdict | `ets_dma`, `ets_gate_engine` |
| Neither netlist has a verdict (not a pass) | `ets_merge`, `ets_regs` (its laid-out netlist is equivalent only with the reset held) |
| Not run | every netlist of the whole design, and the layouts of `ets_timebase`, `ets_dma`, `ets_port_queue` and `ets_merge` made again under the quarter split |

## Known issues

- Synthesis of the whole design does not reach the 533 MHz core clock. It
  finds the clock out of reach (-921 ps under ideal clocks, -466 ps with
  clock trees) and builds the netlist for a longer period, so every core
  path is built slower. The latest path of its estimate is the DMA
  writer's loss sum in the capture ring (`in_beat` to
  `u_losses.arrived_q`), which meets alone. Every receive clock is met.
  This is the third attempt; see
  [doc/spec/synthesis.rst](doc/spec/synthesis.rst).
- The whole design was not laid out. Its layout stops in global placement
  with pins, which did not converge in 20 minutes (overflow 0.146 to 0.153
  against the target of 0.10, worst setup slack -1.08 to -1.37 ns while
  placing, about 13 GB). The floorplan and the placement of all 616 macros
  finished, but the macro placer warns of about 171 wires too many between
  macros, and the power grid has more than 1,000 missing M4 to M5 vias.
  Routing the whole is estimated, by proportion to the unit layouts, at 33
  to 92 GB against the machine's 23 GB. Each unit was laid out on its own
  instead, from its own floorplan: the unit floorplans do not share the
  floorplan of the whole, and the paths between units are timed only
  against the budget of each unit. The macro placement of the whole is
  kept in `syn/pnr/ets_top_macros.tcl` (`make macro-placement`), and no
  unit layout reads it yet.
- Synthesis of two units alone misses its estimate at ports:
  `ets_checker` by 30 ps on its `stats.update_class` outputs, which the
  quarter split of registered ports between units now gives a quarter of
  the period, and `ets_regs` by 0.7 ps on the window read address. The
  checker's layout (setup +85.8 ps, hold +2.1 ps) was made before the
  split and not again, so it does not show whether the layout meets the
  new budget. The register block's layout meets every path.
- The register block's window strobes are gated by a hit decoded in the
  same cycle and go straight to an output. A registered strobe would move
  the write response or add a cycle to a window read, which the window
  interface's specification does not allow, so the strobes keep their
  port-to-port budget.
- Equivalence has no verdict for the synthesized DMA writer, merge,
  register block and gate engine and for the laid-out merge and register
  block (the laid-out register block is equivalent only with its reset
  held). The flat synthesized cross-tap matcher and checker are proved only
  through their laid-out netlists and in parts. No netlist of the whole
  design was checked, nor the layouts of four units made again under the
  quarter split. None of these is counted as a pass.
- Gate-level simulation of the synthesized `ets_top` did not finish (the
  smoke test would take about 45 hours by its rate), and one_port was not
  run. The unit testbenches of the receive front end, port queue, merge and
  DMA writer run on their unit netlists instead (`make gls-units`).
- Mutant M46, in the RAM wrappers' row select, survives and is proved
  equivalent for every parameter set (`dv/mutants/M46.eqy` and
  `M46_wide.eqy`). Both waivers the requirements allow are taken (M24,
  M34, whose proofs were read again and hold), so M46 is not waived and
  `make mutants` reports it as a known issue.
- Bounded proofs: the record FIFO (depth 12), the DMA ring writer at its
  product size (depth 30, which does not reach the first commit of head;
  a reduced-size ring writer is proved to depth 32 in `make formal` and to
  36 in `make formal-long`) and the undecided unbounded attempts of `make
  formal-long`. The asynchronous FIFO is proved unbounded with the drain
  switched off and each side reset once at the start; the drain and resets
  in mid-traffic are checked in simulation only. The cross-tap untracked
  proof covers when and on which port an untracked event arrives, not
  whether the frame should have been untracked. The synchronizer's
  integrator clamp is proved unbounded on the assumption that tracked
  pairs never arrive in consecutive cycles, which is asserted in
  simulation only.
- Assertions that check in simulation only what the design relies on,
  with no proof: a core reset that closely follows a receive reset clears
  the crossing rather than draining it, which loses no count only because
  the front end writes nothing into the crossing until it has applied an
  enabling configuration (`quiet_after_rx_reset_a`); the time counters'
  split increment needs the load value a cycle before the load
  (`a_load_held`, `a_slave_load_held`).
- `random` on seed 12 failed in Verilator in the run of CI above (326
  checks passed, 2 failed): after its core reset, port 7's received count
  held one frame that a receive reset had kept off the tap, which the
  scoreboard had already set aside, so the identity check counted 14
  frames against 12 records and 1 in a drops field. Every record matched
  the model. The test now takes such frames out of its count, and on the
  tree as submitted seed 12 passes in both simulators (`make
  top.random.12`, 330 checks, and `make vtop.random.12`, 328 checks), as
  does seed 11. The seed is no longer listed in
  [dv/tb/known_issues.txt](dv/tb/known_issues.txt), and the coverage
  figures above do not include its Verilator run.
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
- Around a receive reset the split of lost frames between DROP_RESET and
  DROP_QUEUE cannot always be predicted, because the front end's write
  latency for runs of frames under 8 bytes is not exact. The drops fields'
  total is exact. No top-level test sends such a run around a reset.
- The scoreboard requires the discontinuity flag on a port's first record
  after a receive reset, but checks that no other record carries it only
  in `reset_rx` and the drain tests.
- The idle check's forced flush of a crossing is tested at the top level
  by fault injection (`drain_idle_flush`), since with a conforming front
  end no stimulus at the ports leaves pieces in the crossing for it.
- The drain phase sweep runs at 10 Gb/s with 64-byte frames starting in
  lanes 0 and 4. A started record whose end descriptor is still in the
  crossing is reached by phase only, not placed.
- Trigger: while four or more trigger windows trail, the merge stops
  picking, so a long stall of the ring writer turns into drops at the SFD,
  which are counted. The specification does not give the order between a
  FORCE or ARM that waited for the window list and the records the merge
  picks when it resumes, nor when the entry of a switch to triggered mode
  that covers no record ends (`trigger_trail_window_list` accepts three or
  four fires). The trigger model applies the free-space rule as if the
  read side kept up, so the tests keep held records far below it.
- Saturating drops fields are tested in the merge and DMA unit testbenches
  only, and not for a failed burst near 2^32 or several loss sources at
  once.
- Near a full ring the merge's fit check counts the spare beat behind its
  output, so a record can be refused that up to 64 more bytes would have
  let fit (it is counted as lost). At most one cross-tap timeout record is
  taken every two cycles.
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
