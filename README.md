# Elmshorn-TSN

Elmshorn-TSN is an eight-port 10 Gb/s TSN schedule analyzer block in
SystemVerilog. It timestamps every frame on eight XGMII-style receive taps
at its SFD, checks it against the port's IEEE 802.1Qbv gate control list
in exact integer arithmetic, and writes one capture record per frame and
one violation record per violation into two rings in host memory through
an AXI4 master. You configure it through an AXI4-Lite slave.

```
 rx tap p --> front end + parser --> CDC FIFOs --> port queue p --+--> merge + trigger --> FIFOs --> DMA --> AXI4 512
      ^ slave counter <-- port synchronizer <-- time base          |
                                                                   v header line
               classifier: arbiter -> elapsed -> phase -> gate engine -> checker --> alarm[8]
 registers (AXI4-Lite): configuration, shadowed apply, status, interrupts
```

The specification of everything seen at the ports and registers is
[doc/interface.rst](doc/interface.rst). The design review and its test
coverage are in [doc/design_review.rst](doc/design_review.rst), and the
test plan in [doc/test_plan.rst](doc/test_plan.rst).

## Features

Every item below has RTL in `ets_top` for all eight ports and is exercised
by the unit testbenches under `dv/unit/` and by the top-level tests listed
in [doc/test_plan.rst](doc/test_plan.rst).

- Receive front end per port: /S/ and /T/ in any lane, per-word valid (10 Gb/s
  and 1 Gb/s), realignment, SFD timestamp with lane interpolation and PHY
  latency, parallel CRC-32, runt, jabber, code and missing-SFD flags, snap
  length 64 to 256 bytes, drop at the SFD with counting, watermark ticks,
  accept-from time.
- Parser: two VLAN tags, PCP-to-class map, IPv4, IPv6, UDP, TCP, PTP event
  flag, stream key (receive port included) and cross-tap signature.
- Time base with fractional increment, rate adjust, atomic steps with epochs,
  1PPS out and 1PPS-in timestamps; a port synchronizer per port with a PI loop,
  jams, lock detection and step forwarding.
- Clock crossings with a two-sided reset flush; port queues with a 512-line
  record buffer and a 256-entry record queue, activation and port-down
  draining.
- Exact cycle phase: reciprocal built at schedule load by Newton-Raphson,
  then one query per cycle with one correction.
- Gate engine: double-buffered 256-entry lists, commit checks with status
  codes, preprocessing, switch at the first cycle boundary at or after the
  change time, pipelined search and merged open windows.
- Conformance checker: gate-closed and guard-band verdicts, schedule switches,
  header lines, per-port alarms with hold and clear.
- Time-ordered merge over per-port watermarks, sequence numbers, violation and
  step records, pre- and post-trigger, capture and violation FIFOs with loss
  accounting.
- DMA writer: two rings, 1 KB bursts, 16 outstanding, capture priority, idle
  flush with pad records, write-error stop, interrupt coalescing.
- Register block (AXI4-Lite) with shadowed values, interrupts and a C header
  generated from its description ([sw/ets_regs.h](sw/ets_regs.h)).

Not built yet: the stream table, the statistics unit and the cross-tap
matcher. Their header fields are reserved and always 0, and stream windows,
counters, histograms and cross-tap checks are not produced.

## Running the tests

The test command is

```
make ci
```

which runs the short top-level smoke test first, then, in parallel,
`make lint` (Verilator `-Wall` and slang on the build with behavioural
RAMs and on the build with RAM macros), `make elab` (synthesis
elaboration: no latch, combinational loop, undriven or multiply driven
net), `make test` (every unit testbench and every top-level test in the
simulator of record and in Verilator, the self-tests of the reference
model and the testbench models, the pcapng and tshark check, and the
target-2 runs) and `make mutants` (every drawn mutant against its test).
Two runs took 14 and 17 minutes on an 8-core machine. `make model` runs the Murphi
models of the ordering protocol and `make synth` the synthesis of every
unit and of the whole design; neither is part of CI. `.ci/run` installs
the Debian packages the tests use and then calls `make ci`.

The commands of the simulator, synthesis, router and equivalence checker
are kept in [tools/](tools/README.rst), with their versions and the step
each one runs.

## Measured results

The figures below come from the make targets named with them, run on this
tree with seed 1 unless a row says otherwise.

| Requirement | Target | Measured | Make target |
|---|---|---|---|
| 1: SFD timestamp error with +-100 ppm, 50 us after lock, every lane | within 1.6 ns | worst 186 ps over all eight ports (per port -90 to 186 ps, 32 frames each, SFD in every lane) | `make test-top` (test target1) |
| 2: eight ports of back-to-back 64-byte frames, snap 128, responses delayed up to 1 us, 200 us | no drop | 23,936 frames, 0 dropped, with random delays up to 1 us and with every response delayed 1 us; with every frame violating, 0 capture drops | `make target2` |
| 3: exact quotient and remainder, one query per cycle | within 14 cycles | exact on 144,720 checks, 9 cycles, one result per cycle | `make test-phase` |
| 4: alarm after the violating frame's last byte, last byte in every lane | within 64 core cycles | 10 Gb/s: 49 to 50 cycles; 1 Gb/s: 65 to 66 cycles (missed, see known issues) | `make test-top` (tests alarm_10g, alarm_1g) |

| Other figure | Measured | Make target |
|---|---|---|
| Merge pick rate with eight ports of 64-byte records | 0.333 records per cycle (0.22 needed) | `make test-merge` |
| DMA throughput, 16 bursts outstanding, responses 1 us late | 15.46 GB/s (11.4 GB/s needed) | `make test-dma` |
| Slave time against master time, 50 us after lock | worst 0.23 ns (12 seeds: 0.35 ns) | `make test-time` |
| Synthesis, ASAP7 slow corner, each unit on its own | every core unit meets 1.876 ns (slack 0 to +48 ps by synthesis's layout estimate); the receive front end meets 6.4 ns inside, and misses by 43 ps only on a path from a crossing input to its push outputs that the unit budget splits in half | `make synth` |
| Synthesis of the whole design | 889,658 cells, 237,841 registers, 221 RAM macros; misses the core clock by 366 ps (see known issues) | `make synth` |
| Ordering protocol model, two ports, one step, one reset | 6 passed, 0 failed (3 scenarios clean, 3 rules switched off each found) | `make model` |
| Mutants (deliberate test bugs, one line each) | 27 drawn, see [doc/mutants.rst](doc/mutants.rst) | `make mutants` |

Layout (`make pnr`), equivalence checking, hold timing at the fast corner,
formal proofs, line and branch coverage and a gate-level simulation have
not been run.

## Known issues

A test that fails stays in the suite. The top-level runs list such tests
in [dv/tb/known_issues.txt](dv/tb/known_issues.txt), report them as known
issues and do not fail on them.

- Target 4 is missed at 1 Gb/s with the last byte in lane 7: the alarm
  rises 65 to 66 core cycles after the last byte, against 64 (test
  alarm_1g, listed as a known issue). At 10 Gb/s it is met.
- Synthesis of the whole design misses the core clock by 366 ps by its
  layout estimate, although every core unit meets the clock on its own. The
  tool then finds the clock out of reach and builds the whole netlist for a
  longer period, so its reports do not name the real cause. Probe runs
  with the receive clocks slowed to 64 ns kept the core clock in reach and
  showed core paths missing by 48 to 72 ps: a ripple add in the phase
  divider, the window arithmetic of the gate search, a loss sum in the
  DMA, and one path between units, from the port queue's start-token
  select (a flop with about 100 loads) into the checker arbiter's 98-bit
  hold compare. The receive front end's tick path, which takes about
  6.2 ns of its 6.4 ns, is the likely trigger of the relaxation but is not
  proven. An earlier snapshot of the design met with 23 ps to spare. A
  50 ps setup margin on every clock made the whole design miss by more, so
  the margin is not in the constraints, and slack after layout is
  unknown.
- The stream table, the statistics unit and the cross-tap matcher are not
  built, so the stream-window and cross-tap checks, counters and
  histograms are missing (design review DR-1, DR-2, DR-4, DR-13 and SR-5).
  The cross-tap rules are in the specification.
- The checker issues no last-bit lookup: windows at a schedule switch come
  from the gate engine's per-class switch windows, so the gate engine's
  background lookup slot is built but unused.
- A second step before the first step record has left replaces it, so only
  the later step's offset is reported, and a step record discarded while
  the capture ring is stopped is not counted.
- The gate engine's step handling assumes at most 15 steps while one
  commit waits (the 4-bit epoch wraps after that); this is not tested.
- The held slave sample of each port synchronizer crosses into the core as
  a multi-bit value qualified by a synchronized toggle, not through a
  wrapper; a clock-crossing check would flag it.
- A start token of a frame in IP mode waits until the parser has the L4
  ports, and in L2 mode until the PTP flag and tag count are known, so the
  start path begins a few words later than the key alone would allow.
- A port whose receive clock stops in mid-frame cannot be acknowledged and
  stays down until that frame closes.
- 27 of the 30 mutants are drawn; the stream table and statistics get the
  last three when they are built.

## Layout of the repository

| Folder | Contents |
|---|---|
| rtl/ | RTL, one module per file, with .f file lists; rtl/sva holds the bound assertion modules |
| dv/unit/ | unit testbenches and their C models |
| dv/tb/, dv/model/ | top-level environment and the C reference model |
| dv/tests/cases/ | traffic and vectors the project generates, with their generators |
| dv/mutants/ | the mutant table (deliberate test bugs) |
| model/ | Murphi models of the ordering protocol |
| doc/ | specification, design review, test plan |
| syn/ | timing constraints |
| sw/ | register description, its generator and the C register header |
| tools/ | tool-specific commands and notes |
