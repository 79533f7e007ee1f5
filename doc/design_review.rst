Design review
=============

The plan was reviewed before any design work by reviewers who had no part
in it and saw only the requirements and the plan. They worked concrete
cases through it and reported the faults they could show. A second review
of the plan added six more cases (SR), a review of two later plan changes
three more (CR-1 to CR-3), and a review of the crossing drain five more
(CR-4 to CR-8). Two reviews of the landed RTL found the cases named CV and
RV. The tables below keep each fault, its severity, the fix that is now in
the design, and the tests and runs that cover it.

Tests are named as follows. ``make test-UNIT`` is a unit testbench, run in
the simulator of record, and ``make vtest-UNIT`` runs the same testbench in
Verilator. A case of a unit testbench is named after the target. A plain
name such as ``reset_rx`` is a top-level test through ``ets_top``, run by
``make top.NAME.1`` and as part of ``make test-top``, with the reference
model predicting every record. ``make formal.FILE.TASK`` is a proof of
``make formal``, and ``make target2`` holds the three target-2 runs. Every
test named here is part of ``make ci``. Where the top-level tests do not
reach the exact failing case, the row says so.

Phase error bound
-----------------

For an elapsed time ``E`` the phase unit takes ``N = E >> 8`` (below
2^64) and a cycle time ``C`` of bit length ``n``, and uses ``k = 63 + n``
and ``y = floor(2^k / C)``. Then ``2^k / C - 1 < y <= 2^k / C`` and
``y <= 2^64``, so ``y`` fits 65 bits, with equality for a power of two.
It follows that ``N/C - 1 < N y / 2^k <= N/C``, because ``N < 2^64 <=
2^k``. The first quotient ``q0 = floor(N y / 2^k)`` is therefore
``floor(N/C)`` or one less, ``r0 = N - q0 C`` lies in ``[0, 2C)``, and one
conditional subtraction of ``C`` gives the exact quotient and remainder.
Because ``r0 < 2C < 2^31``, only the low 32 bits of ``N`` and ``q0 C``
are needed. An exact multiple gives ``q0 = q - 1`` and ``r0 = C`` at
worst, which the correction turns into a remainder of 0.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 6 8 40 30 16

   * - Case
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - DR-1
     - high
     - One stream tapped on two ports has one table entry whose window suits
       only one port, so every copy on the other port is late and the stream
       counts double.
     - The receive port is part of the stream key.
     - ``make test-stream``, the same key on two ports as two streams;
       ``stream_two_taps``
   * - DR-2
     - high
     - A one-bit snapshot epoch aliases, and an entry idle across two
       snapshots is read stale.
     - A snapshot starts a sweep that copies every entry not yet copied.
       Reads use the snapshot bank only, and a snapshot during a sweep is
       refused busy.
     - ``make test-stats`` cases dr2_alias and busy;
       ``stats_snapshot_rules``, an idle port read correctly two snapshots
       later and a snapshot refused during its sweep
   * - DR-3
     - high
     - Port 0 holds records at t = 100 and 300 and port 1 one at 200. A deep
       pick pipeline either emits 300 before 200 or picks too slowly for the
       frame rate of target 2.
     - Head and next keys in flops, a pairwise order matrix and a two-cycle
       pick loop.
     - ``make test-merge`` cases dr3_three_records and pick_rate (0.333 picks
       per cycle); ``make formal.merge_pick.ports2`` and ``ports3``;
       ``all_ports`` and ``make target2`` check the order of every record.
       The pick rate is measured in the unit test only
   * - DR-4
     - high
     - A cross-tap entry expires against master time while the sink's copy of
       a long frame is still being received, giving a false timeout.
     - Entries expire against the sink port's settled time (its oldest frame
       whose end descriptor the classifier has not taken, or its classified
       time when it has none), and against master time only while the sink
       port is down.
     - ``make test-xtap``, a latency exactly at the timeout with an entry due
       one fraction past it, and a sink port that goes down;
       ``xtap_long_frame``, 1,500-byte copies 4,900 ns and 5,100 ns after
       their sources with a 5 us timeout
   * - DR-5
     - medium
     - At 1 Gb/s a check that starts only at frame end raises the alarm about
       90 cycles after the last byte.
     - The start token leaves as soon as the stream key is known, and the
       lookups run during the frame. Only compares follow the end.
     - ``make test-checker`` alarm latency cases; ``alarm_10g`` and
       ``alarm_1g``, last byte in every lane, 62 to 63 cycles at 1 Gb/s with
       the last byte in lane 7 (figure from CI on the tree as submitted).
       A frame whose stream key is complete only at its end still has its
       lookups after the end: ``alarm_late_key_1g`` measures 91.9 cycles and
       ``alarm_late_key_10g_all`` 67.2 (known issues)
   * - DR-6
     - high
     - A record carrying a drop count of 12 is itself discarded at a full
       ring, and the next record shows 1.
     - A discarded record adds 1 plus its drop field to its port's pending
       count at the capture FIFO read side.
     - ``make test-merge`` cases dr6_ring_full and dr6_discontinuity;
       ``ring_full``, ``ring_full_counted``, ``trigger_port_drops`` and
       ``trigger_sfd_drops``. At the top level SFD drops are forced together
       with trigger discards, and a ring-full discard of a record that
       carries SFD drops is reached only in the unit test
   * - DR-7
     - high
     - A port taken down by its rx reset drains an older record after a later
       record of another port.
     - A down port keeps offering its oldest complete record until its queue
       is empty.
     - ``make test-merge`` cases dr7_draining and dr7_draining_empty; ``make
       test-queue`` rx reset alone; ``reset_rx``
   * - DR-8
     - high
     - A core reset clears one side of a CDC FIFO and stale words pair with
       the wrong descriptors.
     - A reset of either side flushes both halves of every crossing, and
       activation waits for the rx side to acknowledge its configuration.
     - ``make test-common``, resets of each side of the FIFO and the sync bus
       in mid-traffic; ``make test-queue`` core and rx reset; ``make
       formal.async_fifo.depth2``, ``depth4`` and ``depth8``; ``reset_core``
       and ``reset_rx``
   * - DR-9
     - high
     - A small backward step is slewed out by the loop and the slaves never
       take the new epoch.
     - Every step is sent to every slave with its offset and epoch.
     - ``make test-time``, a 20 ns backward step reaching the slave;
       ``step_backward``
   * - DR-10
     - medium
     - A commit lands after its own switch time, so frames already checked
       against the old list fall into the new cycle.
     - A change time below master time at commit is refused, and the port's
       start tokens at or after the change time are held while the commit is
       processed.
     - ``make test-gate``, change time already past and a boundary inside the
       processing time; ``schedule_status`` and ``sched_codes``
       (CHANGE_PAST), ``change_mid_frame``. A boundary inside the processing
       time is forced in the unit test, and at the top level by
       ``alarm_near_switch_held_1g`` and ``alarm_near_switch_held_10g``,
       whose held frames raise their alarms 1,446 to 2,169 cycles after the
       last byte or are dropped at the SFD (known issues)
   * - DR-11
     - high
     - After a change the old bank is rewritten, and a backward step sends
       frames to the released bank.
     - The port latches "switched" once its watermark passes the switch time
       and uses the new bank from then on.
     - ``make test-gate``, backward step after a completed change with admin
       writes in progress; ``make formal.gate_bank.slots3``;
       ``step_after_change``
   * - DR-12
     - medium
     - A list shorter or longer than the cycle time gives false guard
       violations or windows that wrap at the list length.
     - Preprocessing clips the list at the cycle time.
     - ``make test-gate``, lists summing to less than, exactly and more than
       the cycle time; ``boundary_sweep``
   * - DR-13
     - high
     - 4,096 keys into 2 x 1,024 buckets of 2 entries fail to insert well
       before 4,096.
     - Buckets of 4 entries (8,192 slots).
     - ``make test-stream``, 4,096 random streams inserted and every one
       found, and a bucket pair filled through four relocations to table
       full; ``stream_fill`` (4,096 inserts) and ``stream_full``
   * - DR-14
     - medium
     - With every frame violating at target 2 load, fair slot sharing starves
       capture.
     - Capture has strict priority, the violation ring holds at most four
       slots, and violation overflow is counted.
     - ``make test-dma`` case dr14_priority; ``make test-merge`` cases
       dr14_violation_overflow and dr14_violation_wrapped; ``make target2``,
       the run with every frame violating
   * - DR-15
     - medium
     - Back-to-back jumbo frames on one port with descriptors only at frame
       end hold the merge for two frame times.
     - Start tokens expose the frame's key at once, and the record buffers
       are sized for one 1,518-byte frame at 1 Gb/s.
     - ``make test-queue``, 1,518-byte frames at 1 Gb/s; ``jumbo_1g`` with
       the other seven ports at line rate for about 60 us, not the 200 us of
       target 2
   * - DR-16
     - medium
     - For a cycle time of 2^20 ns the reciprocal needs 66 bits, and clamping
       it breaks the fix-up.
     - ``k = 63 + n`` keeps the reciprocal within 65 bits.
     - ``make test-phase``, cycle times 1, 2, 1,024, 2^20 and 2^30 - 1 ns
       with exact quotient and remainder; ``schedule_status`` commits the
       same cycle times and checks only their status at the top level

Second review
-------------

A second review of the plan added the cases below.

.. list-table::
   :header-rows: 1
   :widths: 6 8 40 30 16

   * - Case
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - SR-1
     - high
     - After a step, a reset of one domain leaves a slave at epoch 0 while
       the core is at epoch 1. Every loop sample is discarded for its epoch,
       so the slave is never corrected and the port never captures.
     - An epoch mismatch with no step in flight, and any reset touching a
       port, is answered with a jam that carries the master time and epoch.
       The synchronizer reports when the slave holds the master epoch, and
       the port queue activates the port only after that.
     - ``make test-time``, rx reset alone and core reset alone after a step;
       ``step_backward``, an rx reset after the step with the port relocking
   * - SR-2
     - high
     - The pad record that completes a beat can land on unread host data, or
       move the head onto the tail so that a full ring reads as empty.
     - The fit check rounds the record's end up to the next 64-byte beat and
       accepts the record only if that end stays strictly below the tail. The
       half beat that a pad will fill counts as used.
     - ``make test-dma`` cases case2_pad_fit and case2_pad_empty;
       ``ring_full``. A pad next to the tail is forced in the unit test only
   * - SR-3
     - high
     - In triggered mode a step record, or a pre-trigger count larger than
       the FIFO holds, fills the capture FIFO for good and stops all
       classification.
     - A step record at the read side goes to the DMA even while the trigger
       holds, and the oldest record is discarded (and counted) whenever free
       space falls below one maximum record.
     - ``make test-merge`` cases case3_hold_full, hold_large and
       hold_large_step; ``trigger_hold_step``, ``trigger_hold_full`` and
       ``trigger_step_held``
   * - SR-4
     - medium
     - A frame that ends just before a schedule switch is checked against the
       old window only, so a gate that closes at the switch is missed (or a
       window that stays open is flagged).
     - At load the gate engine finds each class's new-bank window at the
       switch time. An old-bank window that reaches the switch time ends at
       the new window's close, or at the switch time when the new gate is
       closed, and the checker uses that window for frames near the switch.
       A frame taken before its port's commit showed gets the same limits
       when the commit shows.
     - ``make test-gate`` case 4 and its reverse; ``make test-checker``,
       frames straddling a switch with case 4 and its reverse, and case
       commit_in_frame; ``change_mid_frame``, which reaches a frame ending
       just before the switch by chance only; ``random`` seed 11 and
       ``defect_switch_closed`` and ``defect_switch_window``, whose frames
       are taken before the commit (their verdicts pass, and their alarms
       are late by 0.2 cycles, listed as known issues);
       ``alarm_near_switch_1g`` and ``alarm_near_switch_10g`` for the wait
       of an end descriptor at a near switch (71.5 cycles at 1 Gb/s, a known
       issue)
   * - SR-5
     - medium
     - A source port held back by merge backpressure classifies its frame
       after the sink's copy has passed, giving a false cross-tap timeout.
     - Unmatched sink frames are kept with their timestamps until the source
       port's settled time has passed them, and each source frame is checked
       against them before it enters the pending ring. A late match puts the
       latency verdict on the source frame's record.
     - ``make test-xtap``, sink frames ahead of their source with and without
       a violation, release of a kept frame and a full kept list;
       ``xtap_sr5``
   * - SR-6
     - high
     - A write error on the capture ring loses the records of every
       outstanding burst uncounted, and a stopped ring blocks the merge and
       silences every alarm.
     - A stopped capture ring is treated as full: records are discarded and
       counted at the FIFO read side, so the merge never blocks. Records of
       bursts that were issued but not committed are added to their ports'
       pending drop counts.
     - ``make test-dma`` cases slverr_capture and decerr_violation; ``make
       test-merge`` case case6_stopped_ring, in which the merge keeps picking
       and counts what it discards; ``write_error`` and
       ``ring_error_restart``, records lost at the stopped ring counted in
       the next record. No top-level test checks the alarm lines while the
       ring is stopped, so that half of the case is covered by the merge test
       only

Review of the bank release and RAM input changes
------------------------------------------------

Two later changes to the plan were reviewed the same way: frames in flight
counted per port and bank for the release of the old gate bank, and RAM
inputs registered once per group of macros. Two further cases were worked
through and do not apply to the design as built. The switch latches on the
classifier's own time, so a start token held back at a commit cannot be
passed by the switch. A frame that straddles the switch uses the new list's
window at T_switch, which is computed while the commit is processed, so its
last bit needs no lookup in the new bank.

.. list-table::
   :header-rows: 1
   :widths: 6 8 40 30 16

   * - Case
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - CR-1
     - high
     - A frame's start token is taken (count 1 on the old bank), then an rx
       reset or a port-down flush removes the frame before its end
       descriptor. The count never falls, the bank is never released, and
       every later commit of the port waits busy until a core reset.
     - A frame is counted on its bank from the bank choice to its last-bit
       result, or to the drop of its aborted context once its first-bit
       results are in. The bound checker asserts that an idle port counts
       nothing.
     - ``make test-checker``, aborts of a complete and an incomplete context
       and in the cycle of the take, with every bank count and ``inflight``
       bit checked back at zero after each case; ``make
       formal.gate_bank.slots3``; ``review_bank_rx_reset``, an rx reset that
       cuts a frame about 1 us before the switch, after which the next commit
       completes in 2,632 cycles
   * - CR-2
     - medium
     - A statistics update reads a row, the snapshot flips, and the sweep
       reads the row before the update's write lands (later now by the
       wrapper's input stage). The sweep copies a stale value, and a tag
       write of the whole row erases the update.
     - Every table RAM takes the wrapper's input stage. A sweep step is a
       zero-increment update through the same read-modify-write pipeline,
       with the value and tag forwarded, and the epoch is stamped once where
       updates enter.
     - ``make test-stats`` case forward_distances, one row of every table at
       slot distances 1 to 3 with frames, copies and sweeps, checked by a
       bound checker that replays each table; ``make formal.stats_rmw.tags``,
       ``bins`` and ``tags_rows4``; ``stats_snapshot_rules`` and
       ``stats_mixed`` against the model. No top-level test updates one row
       two slots apart across a flip
   * - CR-3
     - medium
     - At 1 Gb/s with the last byte in lane 7 and a cross-tap pair active,
       the end path has 1 to 2 cycles of margin. A wrapper stage on the
       cross-tap index, the pending ring or the header delay RAM pushes the
       alarm past 64 cycles.
     - RAMs on the end path keep their latency. They stay within one group of
       macros or in flops, and the wrapper's stages default to off.
     - ``alarm_10g``, ``alarm_1g``, ``xtap_alarm_10g`` and ``xtap_alarm_1g``,
       with the statistics unit's RAM input stages in place. In CI on the
       tree as submitted the worst alarms came 49 to 51 core cycles after the
       last byte at 10 Gb/s, 49 to 50 with four pairs, and 62 to 63 at 1 Gb/s
       with and without pairs, against the target of 64

Review of the crossing drain
----------------------------

The plan first said that a flush of a port's crossing removes what it holds,
so frames whose start token was still in the crossing at an rx reset were in
no count. It was changed to drain the crossing, and that change was reviewed
the same way. The unit cases named below also run in Verilator
(``make vtest-queue``).

.. list-table::
   :header-rows: 1
   :widths: 6 8 40 30 16

   * - Case
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - CR-4
     - high
     - Port 2's start FIFO is full, frames are dropped at the SFD and their
       count waits in the rx domain for the next end descriptor. An rx reset
       clears that count, and a drain that counts start tokens only throws
       away an end descriptor carrying drop = 5, so seventeen frames have no
       record and no count.
     - The crossing's rx side keeps the SFD losses not yet carried by an end
       descriptor, and the frames accepted without a start token, over the
       reset, and hands both to the core with the drain. The drops field of
       every drained end descriptor is added to the pending count.
     - ``make test-queue`` cases full start FIFO and SFD drops with end
       descriptors waiting; ``drain_sfd_pending``
   * - CR-5
     - high
     - An rx reset finds three tokens in the crossing and one started record.
       DROP_RESET rises by 4, but the next record carries drop = 0 with the
       discontinuity flag.
     - Frames cut off by the reset are added to the port's pending drop count
       as well as to DROP_RESET, and the statistics leave that part out of
       DROP_SFD.
     - ``make test-queue``, rx reset in mid-traffic and every drain case,
       with the cut part of the drops fields equal to DROP_RESET; ``make
       test-rx-queue``, twelve rx resets against the SFD word;
       ``drain_full_tokens`` and ``drain_split_fifos``
   * - CR-6
     - high
     - Start FIFO with write pointer 29 and read pointer 27. A core reset
       clears the read pointer while the write pointer survives, and the
       drain reads 29 entries from 16 slots and counts every token among
       them.
     - Only a reset of the rx domain alone drains. After its own reset the
       read side clears as before, and the rx side clears its pointers and
       its drain counts when it sees the core's request.
     - ``make test-queue`` case core reset, with the start FIFO full and
       during a drain while the rx reset is held (DROP_RESET must not move);
       ``drain_core_reset``
   * - CR-7
     - medium
     - The last write moves the Gray pointer on the same rx edge as the reset
       raises the stop. The core takes the stop first, drains to the old
       pointer and loses the last token, on some seeds only. Resetting the
       pointers after a drain flips several Gray bits at once.
     - The drain opens only on the rx side's flush request, three rx cycles
       after its reset and through the same synchronizer depth as the
       pointers, so the pointers have settled. Pointers are not reset after a
       drain. The bound checkers assert that a pointer never moves after the
       first edge of its own reset, moves exactly on a pop, and that the
       drain is acknowledged only at the write pointer.
     - ``make test-queue`` case swept rx resets, sixteen phases against a
       start token, data word or end descriptor push; ``drain_phase_sweep``
       on seeds 1 to 4 (eleven phases a seed), ``drain_end_write`` and
       ``drain_second_reset``
   * - CR-8
     - medium
     - Port 4's rx clock stops with six tokens in the crossing and the rx
       reset asserted. The reset never takes effect in the rx domain, so the
       core never drains and the port cannot come up again.
     - The core takes the rx reset from the reset synchronizer, which asserts
       without a clock, and reads the crossing from then on. Only the close
       of the drain waits for the rx clock.
     - ``make test-queue`` case stopped rx clock, with and without its reset;
       ``drain_clock_stop``

First code review
-----------------

A review of the landed RTL found the cases below.

.. list-table::
   :header-rows: 1
   :widths: 6 8 40 30 16

   * - Case
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - CV-1
     - high
     - A second time step taken before the first step's record has left the
       merge replaces that record, so the host never learns of the first
       step.
     - A step is refused with BUSY until the previous step record has left
       the merge. A step record lost at a stopped capture ring is counted (in
       TRIG_STEPS_LOST, see RV-4).
     - ``step_busy``, ``step_record_wait``, ``step_record_discard``; ``make
       test-merge`` case step_record_pending
   * - CV-2
     - medium
     - The gate engine compares epochs of 4 bits, so more than 15 steps while
       one commit waits make a pending change time look current or past.
     - The comparison is safe for any number of steps while a change waits.
     - ``sched_17_steps``, ``step_wrap``; ``make test-gate``, seventeen steps
       across a pending change
   * - CV-3
     - medium
     - The gate engine's last-bit lookup was built but tied off, so the
       violation details carried no last-bit entry or window.
     - Every scheduled frame gets a last-bit phase query and lookup, whose
       window, entry and close go into the violation details. A bound
       assertion checks that the last-bit result agrees with the verdict, and
       the alarm does not wait for it.
     - ``sched_last_close``, ``sched_last_on_close``,
       ``sched_last_short_cycle``, ``sched_last_open_none``,
       ``sched_last_switch``, ``sched_last_saturate_zero``; ``make test-
       checker`` last-bit cases
   * - CV-4
     - medium
     - The top-level scoreboard masked the frame-error kind out of the
       verdict comparison.
     - The reference model predicts the frame-error kind, and the scoreboard
       compares every kind bit.
     - ``errors`` and every top-level test with violation records

Second code review
------------------

A review of the landed RTL and tests found the cases below.

.. list-table::
   :header-rows: 1
   :widths: 6 8 40 30 16

   * - Case
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - RV-1
     - high
     - The old bank of a port is released only in a cycle with no frame of
       the port in flight. Under back-to-back frames there is none, so a
       commit that follows a switch waits until its own change time holds new
       frames back, and the port queue grows at line rate meanwhile.
     - Frames are counted per port and bank, and the old bank is released one
       frame and one last-bit path after the switch whatever the traffic.
     - ``review_bank_release``: two commits, each right after a switch, under
       back-to-back 64-byte frames take 2,625 to 2,632 cycles from command to
       done (bound 3,000), with no frame dropped and the 27 records within 1
       us of each switch checked against their bank. On the tree before the
       fix the same commits took 13,615 and 13,643 cycles, 122 frames were
       dropped and one record had the wrong verdict. ``make test-checker``
       case bank_release (72 cycles, within the test's limit of 96); ``make
       formal.gate_bank.slots3``
   * - RV-2
     - high
     - A frame whose start token the port queue discarded while down, and
       whose end descriptor an rx reset or a crossing flush then removed,
       lands in no drop counter.
     - The queue keeps each discarded start token until an end descriptor is
       discarded for it. A reset or flush moves those still waiting into
       DROP_RESET, and the next record carries the discontinuity flag.
     - ``review_discard_reset``, the rx reset case: the port is down when the
       frame's start token arrives, and 18 frames received equal 17 records
       plus DROP_RESET 1 (DROP_RESET 0 before the fix). ``make test-queue``,
       a start token discarded while draining whose frame an rx reset cuts
       off, and the forced flush. ``drain_idle_flush``, the flush case
       through ``ets_top``: a testbench module keeps the end descriptor of the
       last of 8 frames held in port 0's crossing out of its FIFO, and the
       port is disabled, so the queue discards their start tokens and the
       idle check flushes the piece left. DROP_RESET counts that frame once
       and DROP_QUEUE the other 7, and the next record carries all 8 with the
       flag. The flush is reached only by fault injection, because a
       conforming front end leaves no such piece
   * - RV-3
     - medium
     - XTAP_UNTRACKED adds the pairs' untracked events on the assumption that
       every pair handles an end descriptor in the same cycle.
     - No change to the count. The assumption is stated as bound assertions
       of the cross-tap matcher: every pair gives its result
       (``a_result_latency``, ``a_result_taken``) and any untracked event
       (``a_untracked_taken``) exactly 7 cycles after the grant, on the port
       of the frame taken, so the pairs' events of one frame meet in one
       cycle. The join itself is proved for every input by k-induction, with
       the pairs' lookups cut free, and asserted in ``ets_xtap_grant_sva``.
     - The bound assertions, in ``make test-xtap`` and every top-level test;
       ``xtap_untracked``; ``make formal.xtap_untracked.prove``
   * - RV-4
     - medium
     - A step record discarded at a stopped or disabled capture ring is
       counted in port 0's drop field, which a disabled port 0 never shows.
     - Lost step records are counted in TRIG_STEPS_LOST and set the step lost
       bit (word 0 bit 15) of the next capture or step record that leaves,
       whatever its port. No drop field counts them.
     - ``review_step_lost``, with port 0 disabled: one loss flagged in the
       next capture record of port 1, a second in the next step record.
       ``make test-merge`` case step_stopped_counted and ``make test-dma``
       case step_lost_ring
   * - RV-5
     - high
     - Records in a ring's staging buffer when the ring is disabled (not
       stopped) were never written and never counted.
     - A disabled ring gives up its unissued buffers like a stopped ring, so
       their records are counted in the drops field of their port's next
       record and in DROP_STOPPED. An enable waits for the responses of
       bursts issued before the disable.
     - ``review_ring_disable``: five records held at the disable are in the
       drops field of port 0's next record and in DROP_STOPPED. On the tree
       before the fix the same test saw a 256-beat burst crossing 1 KB after
       the enable, and none of the 13 frames was read back or counted in a
       drops field. ``make test-dma`` cases disable_staged and
       disable_outstanding
   * - RV-6
     - low
     - No top-level test drove timeout records lost in DROP_VIOLATION, or
       frames lost in DROP_RESET by the queue's idle-check flush.
     - Tests added.
     - ``review_timeout_lost``: twelve timeout records lost at a disabled
       violation ring, all in XTAP_TIMEOUTS and DROP_VIOLATION. The idle
       check's flush is driven by ``drain_idle_flush`` (see RV-2)
   * - RV-7
     - medium
     - The cover points c_core_reset_bursts_outstanding and
       c_rx_reset_in_frame stayed unhit, so reset_core and reset_rx did not
       reset in the middle of what they name.
     - The tests were rewritten, and the specification states what a core
       reset does to AXI bursts in flight and to the unit windows.
     - ``reset_core``: the reset asserts with bursts outstanding and a burst
       in mid-data, no transfer from then until a ring is enabled, the first
       burst after it at the ring's base, and a first-cycle read of each unit
       window after a reset. ``reset_rx``: a 1,518-byte frame on busy port 3
       cut 320 bytes in, the discontinuity flag, the cut frame in the next
       record's drops field and DROP_RESET of 1. Both tests check the cover
       points' conditions themselves, and ``make coverage`` counts both cover
       points hit
   * - RV-8
     - medium
     - The stream table runs its commands only in cycles without a lookup and
       relies on the checker leaving such a cycle at least every 33 cycles,
       which nothing checked.
     - The bound checker asserts at most 32 lookups in a row at the table's
       ports. The specification bounds a command at 760 cycles.
     - ``review_stream_load``: 64 inserts, moves and deletes meet lookups of
       their own key under eight ports of back-to-back frames, every frame of
       a moved stream hits, and the worst command took 32 core cycles, with
       152 lookups meeting a command (figures from CI on the tree as
       submitted). No test reaches the bound of 760 cycles, which is worked
       out from the command engine
   * - RV-9
     - low
     - The lint waiver on the gate interface's last_ready gave a reason that
       no longer held.
     - The waiver now gives the real reason. The checker presents a last-bit
       lookup at the same distance from its take as a first-bit lookup, so
       the two never meet, and its bound module asserts that last_ready is
       high at every last-bit lookup.
     - The bound assertion ``a_last_ready``, in ``make test-checker`` and
       every top-level test; ``make lint``


Review of the timing between units
----------------------------------

After release 1.0 missed the core clock as a whole, the plan registered
every path between units, registered the register windows' hit and
distributed the core reset through a registered tree. A review of that
change found the cases below. The tests named here are written from the
specification, and the results of their runs are in the test plan.

.. list-table::
   :header-rows: 1
   :widths: 6 8 40 30 16

   * - Case
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - CR-9
     - high
     - Port 5 at 1 Gb/s is a cross-tap sink, the last byte is in lane 7 and
       every other port has a request pending. The budget table adds up to
       64.3 cycles before any boundary stage, so an added stage on the end
       path cannot be paid back.
     - Every boundary stage on the end path is in the alarm budget and paid
       back on that path. The front end keeps an end descriptor prepared as
       if the frame ended with the last word taken, so a /T/ alone in the
       next valid word writes it one rx cycle after that word is sampled
       rather than three (two rx cycles, about 6.8 core cycles, gained at
       1 Gb/s). Alarm outputs leave flops.
     - ``review_alarm_1g_busy``: eight ports at 1 Gb/s with four pairs
       active start a 64-byte frame in the same rx cycle, every last byte in
       lane 7, sources gate-closed and sinks late, and every alarm must rise
       within 64 core cycles; ``alarm_1g``, ``xtap_alarm_1g``; ``make
       test-rx`` (every 1 Gb/s frame that ends on a word boundary must take
       one rx cycle)
   * - CR-10
     - high
     - ``rx_rst_n[2]`` falls 30 ps before core edge k while port queue 2
       pops start token 57. With stages that assert with the raw reset, the
       pop flops miss the reset at edge k and the drain flops see it, so
       frame 57 is counted twice, or lost with no count.
     - ``ets_reset_sync`` clears only its capturing flop asynchronously, and
       two clocked flops without reset follow it. ``ets_reset_tree`` gives
       every unit its own registered branch of equal depth, so every unit of
       a domain takes and leaves reset on the same edge. The core learns of
       a receive reset from the capturing flop through its own
       ``ets_sync_bit``, also while the receive clock is stopped, and the
       AXI handshake outputs are forced low from the core's capturing flop.
       Bound checkers assert equal branches and exact depths.
     - ``review_reset_pop_phase`` on seeds 1 and 2, and on seeds 1 to 24
       with more rounds in ``make review-pop-sweep`` (outside CI): rx resets
       and a core reset at sixteen phases of the core period and 0 to 40
       core cycles after an SFD, with the frame identity and DROP_RESET
       exact; ``make test-common`` reset case
   * - CR-11
     - high
     - Frame 900's start token waits in the arbiter's skid buffer when an
       rx reset removes its started record. The removal reaches the checker
       first, then the token is taken, so the old bank is never released and
       every later commit on the port is refused.
     - The port queue sends the removal as an item on the start channel,
       behind the token. The checker discards a token it still holds and
       retires a frame it has taken, and reports every removal back. The
       port goes down only once every removal is answered, and the queue
       counts each removed record once.
     - ``review_abort_waiting_token``: eight start tokens meet at the
       classifier, port 7's rx reset cuts its frame, and two commits on port
       7 must each end OK and take effect, three times; ``review_bank_rx_reset``;
       ``make test-checker`` case abort (a removal behind its token, and two
       tokens waiting for a context when their removals come, both
       discarded); ``make test-queue``
   * - CR-12
     - medium
     - Pair 0 to 1, timeout 1,000 ns. Source A at 0 ns, sink B with the same
       bytes at 990 ns, sink C at 1,057 ns. C's start token moves the sink's
       classified time past A's deadline before B's end path looks A up, so
       A gets a false timeout and B no match.
     - Each pair expires its entries against an expiry time that takes each
       sink frame's timestamp at its lookup, in take order, and follows the
       sink's settled time only while no sink frame is in a checker context.
     - ``review_xtap_sink_back_to_back``: B within 25 ns under the timeout
       and C back to back behind it, B matched with its latency, no timeout
       record for A and ``XTAP_TIMEOUTS`` 0; ``make test-xtap`` case sink frames back to back

Review of the change lead and late stream keys
----------------------------------------------

Two changes to the plan were reviewed the same way before their RTL: a
schedule commit refused unless its change time stays CHANGE_LEAD_NS ahead
of the master time, and start tokens written at the outer tag with the
stream key following in key items. The review worked from the requirements,
the plan and the specification only. Its cases are named LR.

.. list-table::
   :header-rows: 1
   :widths: 6 8 40 30 16

   * - Case
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - LR-1
     - high
     - Eight ports at 1 Gb/s keyed by IP five-tuple, four cross-tap pairs,
       every port requesting, last byte in lane 7, and a frame whose only
       violation is its stream window. A stream lookup made only after the
       end take waits for the table (5 cycles) and the stream verdict (24
       more), so the alarm would come about 82 cycles after the last byte.
     - On a slow link the front end writes a provisional key item after
       every word that changes the key so far, and the checker looks up
       every key item as it comes, in a cycle that no start token's lookup
       uses. The end of a late-key frame waits only for the verdict of its
       final key, which a provisional item has usually brought.
     - ``late_key_stream_busy_1g`` and ``late_key_stream_busy_10g`` (the
       stream window the only violation, every alarm within 64 cycles),
       ``late_key_provisional`` (a stream for every prefix key);
       ``make test-rx`` (every provisional item against its expectation);
       ``make test-checker``
   * - LR-2
     - high
     - A frame shorter than 16 bytes (14 untagged) ends before the parser
       has its class, so its start token comes with its end and its
       first-bit path runs after the last byte: about 91 cycles at 1 Gb/s.
     - An end descriptor with error flags raises the alarm 2 cycles after
       its first offer, without its context, and its verdict writes no
       second pulse. Such a frame always carries frame_error.
     - ``late_key_runts_1g`` and ``late_key_runts_10g`` (runts of 6 to 21
       bytes, worst 51.3 and 20.6 cycles); ``make test-checker`` case
       error_alarm
   * - LR-3
     - high
     - A forward step of the master time after a commit shows can bring
       T_switch closer than the longest guard band to a frame already
       decided with the ordinary guard compare.
     - Not mended. The time base would have to refuse such a step. The
       limit is listed in the README.
     - none
   * - LR-4
     - high
     - Key items counted as start tokens in the crossing's drain count and
       the port queue's orphans lose or double-count a frame around an rx
       reset.
     - A key item counts as no start token anywhere. Only the token counts
       the frame.
     - ``late_key_removals``; ``make test-queue`` and ``make test-rx-queue``
       removals
   * - LR-5
     - medium
     - An L2-keyed and an IP-keyed port could put two statistics updates in
       one cycle if late keys had their own update stage.
     - Every frame's stream fields and statistics update leave at the same
       stage, because the end of a late-key frame waits for its verdict.
     - ``late_key_streams`` (counters and histogram bins against the model)
   * - LR-6
     - medium
     - A key item behind a token that waits for a context, then a removal:
       nothing drops the key item, which blocks the start channel.
     - A key item waits with its token and joins its context at the take;
       a removal discards both, and a key item with no owner is dropped
       under a bound assertion.
     - ``late_key_removals``; ``make test-checker`` case late_abort
   * - LR-7
     - medium
     - Frame N's key item and frame N+1's token due in the same rx cycle,
       the token first: the key gets the wrong slot and frame N hangs.
     - Nothing but key items of a frame enters the start FIFO between its
       token and its final key item, under a bound assertion.
     - ``late_key_order``; ``make test-rx``
   * - LR-8
     - medium
     - Eight commits written back to back, each with a change time 100 us
       ahead: the last ones run out of lead while they wait.
     - The gate engine chapter gives the lead that makes a commit certain,
       CHANGE_LEAD_NS plus the processing of every commit queued ahead and
       its own.
     - ``lead_boundary`` (ports 3 to 7 behind two commits end with
       CHANGE_NEAR)
   * - LR-9
     - medium
     - A commit refused during its preparation, with its reciprocal load
       or queries in flight, while another port's commit waits.
     - The preparation stops, what was issued finishes, then the commit
       ends; the next commit starts only after that.
     - ``make test-gate`` (a lead that runs out in each phase of a commit)
   * - LR-10
     - low
     - A start FIFO of 16 entries of 424 bits exceeds the crossing's RAM
       limit.
     - The depth stays 8. Target 2 with IP keys drops nothing.
     - ``late_key_load``, and ``make late-key-load-long`` (200 us, outside
       CI)
   * - LR-11
     - high
     - A slave that is not locked can stamp up to the jam threshold
       (65,535 ns) ahead of the master, so a lead of 70 us does not cover
       it together with the longest guard band.
     - CHANGE_LEAD_NS is 140,000 ns.
     - none (reasoned; no test runs a slave that far ahead)
   * - LR-12
     - low
     - A lead that runs out in the last cycles of a commit has no stated
       outcome.
     - The gate engine chapter gives the window in which either outcome
       is allowed and the least lead of a shown commit.
     - ``make test-gate`` (lead swept across the whole run); ``lead_boundary``
