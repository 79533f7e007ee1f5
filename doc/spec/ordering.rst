Ordering protocol
=================

Records from the eight ports reach the capture ring in nondecreasing
(epoch, timestamp) order. Each port offers the merge a lower bound on every
record it can still produce, and the merge emits a record only when no other
port offers a smaller key. This chapter states the rules of that protocol and
what the model check of it found.

Offers
------

Every port offers one key to the merge, or nothing.

.. list-table::
   :header-rows: 1

   * - Port state
     - Queue holds records
     - Queue empty
   * - UP
     - key of the oldest record, ready or not
     - watermark
   * - ACTIVATING
     - key of the oldest record
     - watermark, which starts at the accept-from time T_en
   * - DRAINING
     - key of the oldest complete record
     - nothing
   * - DOWN
     - nothing
     - nothing

The watermark is the key of the last start token or idle tick the port queue
has taken. A start token carries the SFD timestamp, and a tick carries a lower
bound on any later frame start, so every later record of the port has a key at
least as large as the watermark. A record is emitted when its header line is
written (ready) and every other offer is at least as large. Equal keys leave
in port order, lowest port first.

Keys compare by epoch first. At most two epochs are live, because the time
base refuses a step until every active port's watermark has reached the
current epoch. A step makes the merge emit a step record, which sorts after
every key of the old epoch and before every key of the new one. It leaves once
no port offers a key of the old epoch, and records of the new epoch wait for
it.

Decisions
---------

The model was written before the merge, and these rules came out of it. Each
one has a scenario of the model that turns the rule off and must then fail.

.. list-table::
   :header-rows: 1

   * - Rule
     - Why
     - Scenario without it
   * - An ACTIVATING port offers its watermark T_en from the moment it is
       enabled.
     - Otherwise another port emits records past T_en, and the new port then
       delivers a frame stamped between T_en and them.
     - activating_silent: records leave out of order.
   * - The rx side takes its epoch and time from a jam to the current master
       time when it takes a new configuration, and a step pending on the sync
       bus is dropped with it.
     - With the epoch of T_en instead, a step between enable and the
       configuration leaves the slave in the old epoch for good. The step
       record can then never leave, and every record of the new epoch waits
       behind it.
     - no_jam_epoch: deadlock.
   * - A reset of either side of the crossing clears the rx enable together
       with the CDC FIFOs. The rx side writes nothing until a new configuration
       with enable arrives.
     - Otherwise frames stamped under the old configuration reach a port
       queue that is DOWN, and the queue has no record to pair them with.
     - reset_keeps_enable: start entry reaches a port that is not active.
   * - The port queue takes an end descriptor only while it has a started
       record without one.
     - An end descriptor that arrives ahead of its start token would
       otherwise end the wrong record.
     - (model guard, no scenario)
   * - An rx reset removes every record that has no end descriptor. They
       are the youngest records of the port, so complete records still drain
       in order. The next record the port makes carries the discontinuity
       flag.
     - Records that drain after the reset are older than the lost frames, so
       the flag belongs on the first record after the gap.
     - (checked by the loss property)

Model
-----

The model (``model/ets_order.m``) is a Murphi description at message level:
two ports, each with an rx domain (slave epoch and time offset, frame in
progress, a start FIFO and an end FIFO of two entries each) and a core port
queue (state, watermark, record queue of two entries). Master time runs from 0
to TIME_MAX, every event happens in any order the rules allow, and message
latency across the crossing is unbounded. One step of the master by plus or
minus one, one rx reset and one core reset are offered, each in its own
scenario.

It checks:

* records leave in nondecreasing key order, including the step record;
* a record leaves at most once, and a frame lost to a reset is followed by a
  record of its port that carries the discontinuity flag;
* an entry reaches a port queue only in UP or ACTIVATING, and an end
  descriptor pairs with its own start token;
* no state is stuck: some rule can fire until every frame has left or been
  counted as lost (deadlock detection "stuck", with a final quiescent state).

Results
-------

``make model`` runs every scenario and needs rumur and gcc. It is not part
of CI.

.. list-table::
   :header-rows: 1

   * - Scenario
     - Size
     - Expected
     - Result (``make model``)
   * - step
     - TIME_MAX 2, 2 frames
     - no error
     - no error, 10.6 million states
   * - rx_reset
     - TIME_MAX 3, 3 frames
     - no error
     - no error, 17.4 million states
   * - core_reset
     - TIME_MAX 3, 3 frames
     - no error
     - no error, 12.5 million states
   * - no_jam_epoch
     - TIME_MAX 2, 2 frames
     - deadlock
     - deadlock
   * - activating_silent
     - TIME_MAX 3, 3 frames
     - out of order
     - out of order
   * - reset_keeps_enable
     - TIME_MAX 3, 3 frames
     - entry at an inactive port
     - entry at an inactive port

The step scenario ran past five minutes at TIME_MAX 3 with three frames, so
it runs at TIME_MAX 2 with two frames. All three events together did not
finish in five minutes, so no scenario combines a step with a reset.

What the model leaves out
-------------------------

* A second step, epoch wrap, and a step combined with a reset.
* Drops at the SFD, the down timeout and the tick interval. Ticks may be
  written at any time.
* Slave time ahead of master time. The model gives the slave exactly the
  master time in its own epoch. A slave running ahead of the master by the
  lock threshold could emit records past T_en before an enable, which the
  ACTIVATING rule does not cover. The accept-from time must therefore be at
  least the lock threshold later than the master time at enable.
* The two-cycle pick loop and the record reader. The merge unit tests check
  them instead (dr3_three_records and pick_rate), and no pipeline model was
  written.
* The FIFOs, the trigger and the ring writer.

Tests from the counterexamples
------------------------------

Each counterexample is a directed test of the merge testbench, named after
its scenario.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - activating_silent
     - Port 2 is ACTIVATING with T_en = 500 ns. Port 1's record at 400 ns
       leaves and its record at 600 ns waits until port 2's watermark passes
       600 ns.
   * - no_jam_epoch
     - After a step, a port still offering a key of the old epoch holds the
       step record and every record of the new epoch.
   * - reset_keeps_enable
     - A port in DOWN is ignored by the merge, and nothing is read from its
       queue.
