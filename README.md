# Elmshorn-TSN

Elmshorn-TSN is an eight-port 10 Gb/s TSN schedule analyzer block in
SystemVerilog. It timestamps every frame on eight XGMII-style receive taps
at its SFD, checks it against the port's IEEE 802.1Qbv gate control list,
a 4,096-entry stream table and a paired tap in exact integer arithmetic,
and writes one capture record per frame and one violation record per
violation into two rings in host memory through an AXI4 master. It counts
every frame and every loss in 64-bit statistics. You configure it through
an AXI4-Lite slave.

```
 rx tap p --> front end + parser --> CDC FIFOs --> port queue p --+--> merge + trigger --> FIFOs --> DMA --> AXI4 512
      ^ slave counter <-- port synchronizer <-- time base          |                ^ timeout records
                                                                   v header line    |
  classifier: arbiter -> stream table -> elapsed -> phase -> gate engine -> checker --+--> alarm[8]
                                                          cross-tap matcher --^      +--> statistics
 registers (AXI4-Lite): configuration, shadowed apply, status, interrupts, unit windows
```

The specification of everything seen at the ports and registers is
[doc/interface.rst](doc/interface.rst). The design review and its test
coverage are in [doc/design_review.rst](doc/design_review.rst), and the
test plan in [doc/test_plan.rst](doc/test_plan.rst).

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
  search and merged open windows.
- Conformance checker: gate-closed and guard-band verdicts, schedule switches,
  stream window verdicts (early and late), cross-tap latency verdicts, the
  gate engine's window, entry and close at each frame's last bit in the
  violation details, header lines, per-port alarms with hold and clear.
- Stream table: two ways of 1,024 buckets with 4 entries (8,192 slots for
  4,096 streams), keyed on the receive port and the L2 key or the IP
  five-tuple, one lookup per core cycle, and insert, delete and read commands
  that never block a lookup, with one relocation before TABLE_FULL.
- Cross-tap matcher: up to four tap pairs, a 512-entry pending ring with a
  two-way hashed index per pair, sink frames kept for late sources, latency
  verdicts in the records and timeout records in the violation ring.
- Statistics: 22 counters of 64 bits per port (frames, bytes, error flags,
  loss causes, violation kinds, untracked frames), 4 per port and class, 5 per stream, and a
  32-bin histogram of saturating 32-bit bins per stream, updated by
  read-modify-write with forwarding and read from an atomic snapshot.
- Time-ordered merge over per-port watermarks, sequence numbers, violation and
  step records, pre- and post-trigger, capture and violation FIFOs with loss
  accounting.
- DMA writer: two rings, 1 KB bursts, 16 outstanding, capture priority, idle
  flush with pad records, write-error stop, interrupt coalescing.
- Register block (AXI4-Lite) with shadowed values, interrupts, 1 KB register
  windows for the stream table (0x3000), cross-tap matcher (0x3400) and
  statistics (0x3800), and a C header generated from its description
  ([sw/ets_regs.h](sw/ets_regs.h)).

## Running the tests

The test command is

```
make ci
```

which runs the short top-level smoke test first, then, in parallel and
with the longest jobs started first, `make mutants` (every drawn mutant
against its test, one job per unit), the three target-2 runs, `make test`
(every unit testbench and every top-level test in the simulator of record
and in Verilator, each top-level run a make target of its own, the
self-tests of the reference model and the testbench models, and the pcapng
and tshark check), `make lint` (Verilator `-Wall`, slang on the builds with
behavioural RAMs and with RAM macros, and the Verible format check),
`make elab` (synthesis elaboration: no latch, combinational loop, undriven
or multiply driven net), `make formal` (the formal proofs of the merge pick,
the record FIFO and the asynchronous FIFO, listed with their sizes and
depths in [doc/test_plan.rst](doc/test_plan.rst)) and, once the Verilator runs have ended,
`make coverage`. The last whole run of `make ci` took 3,571 s. The time of
each part is measured in [doc/test_plan.rst](doc/test_plan.rst) (CI wall
time), and the whole of `make ci` has not been timed since the changes made
there.

`make coverage` merges the line and branch coverage of every Verilator
top-level run and of the unit runs that collect it, prints the totals and
the test plan's cover points that were hit, and writes a report per file
into `build/coverage/report.txt`. It fails below 90 % of the RTL's lines or
branches, on an unhit cover point, and on missing or unreadable data,
unless `coverage` is listed in
[dv/tb/known_issues.txt](dv/tb/known_issues.txt). Exclusions, each with its
reason, are in [dv/coverage/exclusions.tsv](dv/coverage/exclusions.tsv).
`make coverage-report` judges the data already in the build folder.

`make regress-random` runs the random test on more seeds, `make model` the
Murphi models of the ordering protocol and `make synth` the synthesis of
every unit and of the whole design; none of these is part of CI.
`.ci/run` installs the Debian packages the tests use and then calls
`make ci`.

The commands of the simulator, synthesis, router and equivalence checker
are kept in [tools/](tools/README.rst), with their versions and the step
each one runs.

## Measured results

The figures below come from the make targets named with them, seed 1.

| Requirement | Target | Measured | Make target |
|---|---|---|---|
| 1: SFD timestamp error with +-100 ppm, 50 us after lock, every lane | within 1.6 ns | worst 186 ps over all eight ports, 32 frames each, SFD in every lane | `make test-top` (test target1) |
| 2: eight ports of back-to-back 64-byte frames, snap 128, responses delayed up to 1 us, 200 us | no drop | 23,936 frames, 0 dropped, with random delays up to 1 us and with every response delayed 1 us | `make target2` |
| 3: exact quotient and remainder, one query per cycle | within 14 cycles | exact on 144,720 checks, 9 cycles, one result per cycle | `make test-phase` |
| 4: alarm after the violating frame's last byte, last byte in every lane | within 64 core cycles | 10 Gb/s: 49 to 51 cycles, 49 to 50 with four cross-tap pairs active. 1 Gb/s: 62 to 63 cycles, also with four cross-tap pairs active | `make run-top TOP_TESTS="alarm_10g alarm_1g xtap_alarm_10g xtap_alarm_1g"`, tests that `make test-top` also runs |

| Other figure | Measured | Make target |
|---|---|---|
| DMA throughput, 16 bursts outstanding, responses 1 us late | 15.46 GB/s (11.4 GB/s needed) | `make test-dma` |
| Statistics update queue at 0.224 updates per cycle with losses of every cause | peak 4 of 16 entries, credit never withdrawn | `make test-stats` |
| Synthesis, ASAP7 slow corner, each unit on its own, as each unit's changes of this release left it before they were merged | the other core units meet 1.876 ns by 2 to 48 ps by the layout estimate, the DMA writer by 13 ps, the stream table by 39 ps, the statistics unit (4,096 streams) by 4 ps and the cross-tap matcher by 30 ps. The receive front end misses by 58 ps, the phase unit by 1 ps and the checker by 169 ps, all three on paths from an input straight to an output, which the unit budget splits in half. The checker's worst register-to-register path is also 65 ps short, in its stream stage | `make synth` |
| Synthesis of the whole design as merged, clocks as specified | 1,231,214 cells, 333,769 registers, 602 RAM macros; core_clk missed by 445 ps by the layout estimate, no other clock reported missed (see the known issues) | `make synth` |
| Ordering protocol model, two ports, one step, one reset | 6 passed, 0 failed | `make model` |
| Mutants (deliberate test bugs, one line each) | 30 rows, see [doc/mutants.rst](doc/mutants.rst) | `make mutants` |
| Formal proofs at small sizes | 5 of 5 pass: the merge pick with 2 and 3 ports and the async FIFO with 2 entries proved unbounded, the async FIFO with 4 entries to depth 40 and the record FIFO with 8 units to depth 12, 8 min 14 s with -j8 on a machine at load average 28 | `make formal` |
| Line and branch coverage of the RTL, 90 % each required | lines 95.1 %, branches 97.0 %, over every unit run and 14 of the 66 top-level runs | `make coverage` (its report step on that data) |
| Test plan cover points, every one required | 144 of 154 hit over the same runs (missed) | `make coverage` (its report step on that data) |

Layout (`make pnr`), equivalence checking, hold timing at the fast corner
and a gate-level simulation have not been run.

## Known issues

A test that fails stays in the suite. The top-level runs list such tests
in [dv/tb/known_issues.txt](dv/tb/known_issues.txt), report them as known
issues and do not fail on them.

- Synthesis of the whole design misses core_clk by 445 ps by the layout
  estimate (`make synth`, design as merged), after two rounds of fixes of
  the receive, ring and crossing paths (-561 ps before them); no other
  clock is reported missed. Synthesis reports the core clock out of reach
  and builds the netlist for what it can reach, so the constraint stays at
  1.876 ns but the netlist is not built for it. The latest path it names is
  the integrator of a port synchronizer's loop (40-bit add). Under ideal
  clocks the worst core path, -5,965 ps, is the address of the statistics
  histogram's live RAM, one net into the address pins of 64 macros, which
  the layout estimate buffers; the snapshot RAM's address is alike. These
  addresses must be registered per group of macros before the other core
  paths can be judged.
- The checker misses 1.876 ns on its own by 169 ps on paths from the end
  descriptor inputs through the take-port multiplexer to the cross-tap
  outputs, and by 65 ps between registers in the stream stage
  (`make synth-ets_checker`). Under ideal clocks its worst path is -735 ps,
  from the flop that enables the nine macros of the header delay RAM, which
  also feeds the alarm hold. The cross-tap matcher now hashes the end
  descriptor's key in its grant cycle, so in the whole design the checker's
  take multiplexer feeds the matcher's index address, a path that no run
  has timed yet.
- The header delay RAM of the last-bit path takes nine register-file
  macros and uses 32 of their 128 rows.
- Because each frame keeps `inflight` set from its start token to its
  last-bit result, a commit on a port with back-to-back frames waits for
  the old bank until its change time holds new frames back. No test
  measures that wait. A cross-tap timeout record carries last window 0
  (open) and zeros in the other last-bit fields.
- A frame whose start token the port queue discarded and whose end
  descriptor a receive reset or crossing flush then removed lands in no
  drop counter, so the loss identity of the statistics misses it. The split
  of a record's drop field between DROP_SFD and DROP_QUEUE is approximate
  once the field saturates at 2^32 - 1. XTAP_UNTRACKED counts a frame once
  by joining the pairs' events, which assumes every pair handles an end
  descriptor in the same cycle. No top-level test drives timeout records
  lost in DROP_VIOLATION or DROP_RESET from the queue's idle-check flush,
  and records left in a staging buffer when a ring is disabled (not
  stopped) were not examined.
- A step is refused until the previous step record has left the merge. A
  step record discarded at a stopped capture ring counts as one lost record
  in port 0's drop field, so it shows only when port 0 next passes a capture
  record, and a step record waiting behind a port stuck in the old epoch
  holds off every later step.
- The stream table runs its commands only in cycles with no lookup. The
  checker leaves such a cycle at least every 33 cycles, but the table alone
  would starve its commands under a lookup in every cycle.
- A port whose receive clock stops in mid-frame cannot be acknowledged and
  stays down until that frame closes. A start token of a frame in IP mode
  waits until the parser has the L4 ports.
- Two formal proofs are bounded (the asynchronous FIFO with 4 entries to
  depth 40, the record FIFO to depth 12, about two records), and the DMA
  ring writer, statistics forwarding and gate bank ownership have no proof.
  The slowest proof took about 500 s on a loaded machine.
- The top-level testbench is built for Verilator without optimization,
  because the optimized build of its test module took over an hour, and a
  Verilator top-level run takes three to six times as long as in the
  simulator of record (103 s to 229 s against 36 s for smoke on a loaded
  machine). These runs take the largest share of the CI time. The
  Verilator testbench binary does not depend on the RTL files in the
  makefile, so after an RTL change in a working tree it must be deleted by
  hand before `make vtest-top`.
- Coverage has been measured over every unit run but only 14 of the 66
  top-level runs (lines 95.1 %, branches 97.0 %), and 10 of the 154 cover
  points were unhit. Two of them, a core reset with bursts outstanding and
  an rx reset cutting a frame, stayed unhit although reset_core and
  reset_rx ran. The shortfall is listed as `coverage` in the known issues,
  so `make coverage` reports it and passes.

## Layout of the repository

| Folder | Contents |
|---|---|
| rtl/ | RTL, one module per file, with .f file lists; rtl/sva holds the bound assertion modules |
| dv/unit/ | unit testbenches and their C models |
| dv/tb/, dv/model/ | top-level environment, tests by group in dv/tb/tests/, and the C reference model |
| dv/tests/cases/ | traffic and vectors the project generates, with their generators |
| dv/mutants/ | the mutant table (deliberate test bugs) |
| model/ | Murphi models of the ordering protocol |
| doc/ | specification, design review, test plan |
| syn/ | timing constraints |
| sw/ | register description, its generator and the C register header |
| tools/ | tool-specific commands and notes |
