Time base and port synchronizers
================================

One master counter in the core clock domain keeps the block's time. Each
receive port runs a slave counter on its own receive clock, and a digital loop
in the core steers that slave to the master so that a receive edge can be
stamped without crossing a clock domain. Times are
``{sec[47:0], ns[29:0], frac[15:0]}`` with a 4-bit epoch, as ``ets_key_t``.
Internally both counters keep 32 fraction bits. Every cycle figure below counts
core clock cycles unless it names the receive clock.

Master time base
----------------

``ets_timebase`` adds the increment ``tb_incr`` (ns with 32 fraction bits) to
the master counter on every core clock edge. The ns field wraps at 10^9 into
the seconds. After reset the counter starts from zero at epoch 0 with the
increment ``CORE_INCR_NOMINAL`` (1.876172608 ns).

.. list-table:: ets_timebase ports
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``clk``, ``rst_n``
     - in
     - Core clock and its synchronous active-low reset
   * - ``pps_in``
     - in
     - Asynchronous pulse per second, rising edge stamped
   * - ``pps_out``
     - out
     - Pulse per second, registered
   * - ``cfg``
     - ``ets_cfg_if.timebase``
     - Register fields below
   * - ``master``
     - ``ets_time_if.timebase``
     - Master time to every user
   * - ``port_obs[8]``
     - ``ets_merge_port_if.observer``
     - State and watermark of every port, for the step check

.. list-table:: Master time outputs (``ets_time_if``)
   :header-rows: 1

   * - Signal
     - Meaning
   * - ``now``
     - Master time and epoch, registered. The value changes at every core
       clock edge.
   * - ``step``
     - High for the one cycle in which ``now`` first shows a stepped time and
       the new epoch
   * - ``step_offset``
     - Offset of the last accepted step. It changes in the cycle after a
       request is accepted and is held until the next one.
   * - ``second``
     - High for every cycle in which the seconds of ``now`` differ from those
       of the cycle before, by a wrap or by a step
   * - ``step_record_pending``
     - Input from the merge. High while the merge holds a step record that
       it has not yet written into the capture FIFO

.. list-table:: Register fields (``ets_cfg_if``)
   :header-rows: 1

   * - Field
     - Direction
     - Meaning
   * - ``tb_incr``
     - in
     - Increment per core cycle, ns with 32 fraction bits (40 bits)
   * - ``tb_step``
     - in
     - One-cycle request to step by ``tb_step_offset``
   * - ``tb_step_offset``
     - in
     - Sign and magnitude ``{sec, ns, frac}``, ``ets_offset_t``. The ns part
       must be below 10^9.
   * - ``tb_step_done``
     - out
     - One-cycle pulse when a request has been applied or refused
   * - ``tb_step_status``
     - out
     - ``ST_OK`` or ``ST_BUSY``, held from ``tb_step_done`` until the next one
   * - ``tb_capture``
     - in
     - One-cycle request to latch the master time
   * - ``tb_captured``
     - out
     - ``now`` of the cycle in which ``tb_capture`` was high, from the next
       cycle on
   * - ``tb_pps_in``, ``tb_pps_in_event``
     - out
     - Stamp of the last ``pps_in`` rising edge, and a one-cycle pulse when it
       is written
   * - ``tb_pps_width``
     - in
     - Width of ``pps_out`` in ns of master time

Rate adjust
~~~~~~~~~~~

A value presented on ``tb_incr`` in cycle *n* is first added in the advance
from cycle *n* + 2 to cycle *n* + 3. From the cycle of a step request to the
cycle of its ``tb_step_done`` the increment is held, and a change presented in
that time is taken when the step is over.

Step
~~~~

A request in cycle *r* is refused when a step is already in progress, when
any port in state ``PORT_UP`` or ``PORT_DRAINING`` had a watermark epoch
different from the master epoch in cycle *r* − 1, or when
``master.step`` or ``step_record_pending`` was high in cycle *r* − 1. The
merge holds ``step_record_pending`` high from the cycle after the one in which
``master.step`` is high up to and including the cycle in which it writes that step's record into the
capture FIFO. A step is therefore refused with ``ST_BUSY`` until the record of
the step before it has left the merge, and every accepted step gets a step
record of its own. A refusal raises
``tb_step_done`` with ``ST_BUSY`` in cycle *r* + 1 and changes nothing else.
When that cycle is the one in which the earlier step completes, the refusal is
reported in cycle *r* + 2 instead, so every request gets its own pulse as long
as requests are at least two cycles apart.

An accepted step is applied in cycle *r* + 10. In that cycle ``now`` equals
the time it would have shown without the step plus the offset, the epoch is one
higher (it wraps from 15 to 0), ``master.step`` is high, and ``tb_step_done``
is high with ``ST_OK``. The time advances at every cycle in between, so no
cycle is lost or repeated. Because ports must reach the current epoch before
the next step is accepted, at most two epochs are live in the block.

A backward step whose result would lie below zero is clamped. The sum is
formed against the master time of cycle *r* + 2, and when it is negative the
counter continues as if it had been zero in that cycle. The epoch still
advances, and the ports receive the requested offset, which they clamp the same
way.

Pulse per second
~~~~~~~~~~~~~~~~

``pps_out`` rises in the cycle after ``master.second``. It stays high while the
ns of ``now`` is below ``tb_pps_width`` and falls in the cycle after the first
cycle in which it is not. In normal counting the rising edge comes one to two
core cycles after the whole second, and the pulse is ``tb_pps_width`` ns long,
rounded up to whole cycles. A step into a new second also starts a pulse, which
can then be a single cycle long.

``pps_in`` passes through a two-stage ``ets_sync_bit``. The stamp is ``now``
of the cycle in which the synchronized rising edge is seen, less 1.5 nominal
core periods (2.814 ns), which is the mean synchronizer delay. It lies within
half a core period (0.94 ns) of the true edge time. The stamp carries the epoch
of the detection cycle, is written four cycles after detection, and is clamped
at zero.

Port synchronizer
-----------------

``ets_port_sync`` has a receive half (``ets_sync_slave``) and a core half
(``ets_sync_loop``). Messages from the core to the slave travel through one
``ets_sync_bus``, and the slave's samples travel back through a second one, so
every crossing of the synchronizer is a wrapper instance.

.. list-table:: ets_port_sync ports
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``core_clk``, ``core_rst_n``
     - in
     - Core clock and reset
   * - ``rx_clk``, ``rx_rst_n``
     - in
     - Receive clock and reset of the port
   * - ``rx_rst_n_capture``
     - in
     - Capturing flop of the port's receive reset synchronizer, asynchronous
       to both clocks. It is read only through a core synchronizer.
   * - ``master``
     - ``ets_time_if.user``
     - Master time and steps
   * - ``cfg``
     - in
     - Port settings, ``ets_port_cfg_t``. Only ``rx_incr`` is used.
   * - ``sync_cfg``
     - in
     - Loop settings, ``ets_sync_cfg_t``. Both settings inputs enter flops of
       the port before any logic, so a change takes effect one core cycle
       after it arrives.
   * - ``locked``
     - out
     - Core domain. Drives ``port_locked`` in the registers.
   * - ``synced``
     - out
     - Core domain. The slave has been jammed to master time since the last
       reset that touched the port and since its clock or its samples last
       stopped, and it counts in the master epoch.
   * - ``slave``
     - ``ets_slave_time_if.sync``
     - Receive domain, to the front end

.. list-table:: Slave time outputs (``ets_slave_time_if``)
   :header-rows: 1

   * - Signal
     - Meaning
   * - ``now``
     - Slave time and epoch of the receive edge that last loaded the counter,
       fraction truncated to 16 bits. A word sampled on the same edge belongs
       with this value.
   * - ``incr``
     - Increment per receive cycle in use, ns with 32 fraction bits
   * - ``unlocked``
     - ``locked`` passed through ``ets_sync_bit``, inverted

Normal operation
~~~~~~~~~~~~~~~~

The slave adds its increment on every receive edge. The increment is
``cfg.rx_incr`` (nominally ``RX_INCR_NOMINAL``, 6.4 ns) plus the loop's
correction, and it returns to ``RX_INCR_NOMINAL`` on a receive reset until the
next message arrives. Whenever the slave's ns field enters a new 1,024 ns block
(bits 29 to 10 change), the slave sends that slave time, its epoch and its
adjust generation over the sample bus, which holds them and flips its toggle on
the next receive edge. A block change that finds the bus busy is skipped, which
does not happen in operation because a transfer takes a few cycles. The core
pairs the held sample S with the master time M of the cycle in which the bus
captures it, the cycle in which the synchronized toggle change is seen. The bus
presents the sample one cycle later, so the loop keeps the master time of the
cycle before. It then forms the error::

    e = M − S − calibration

The calibration covers the receive cycle before the toggle, the synchronizer
and half a core period on average. Because 1,024 ns is 545.79 core periods, the
detection phase sweeps the core period, and the loop averages the 1.876 ns
quantization away.

Each error within the jam threshold updates a proportional-integral filter in
ns per receive cycle. The integral keeps 40 fraction bits and the correction
32::

    integral = integral + e · 2^−ki
    correction = integral + e · 2^−kp

The core sends ``rx_incr`` plus the correction to the slave after every
update.

The integral is clamped at ±2^34 in its 40 fraction bits, that is ±2^−6 ns
per receive cycle or about ±2,441 ppm of 6.4 ns, and each update adds at most
that much. An update that would carry it past the limit leaves it at the
limit. The limit is about 24 times the ±100 ppm that the loop must follow,
and it keeps the integral from winding up while a port is far off. The
proportional term is limited to ±2^−4 ns per cycle. The bound checker asserts
the integral bound in every cycle (``a_integral_bound``), and that the
integral equals a single saturating add of each step (``a_integral``).

A rate offset beyond the clamp holds the integral at the limit, and the
proportional term carries the rest with a standing error. The port then stays
unlocked, because that error is above ``lock_threshold``, and it is jammed
only once the error passes ``jam_threshold``. When the offset returns within
range, the integral leaves the limit once the error changes sign, and the port
locks again as after a jam.

The update takes three core cycles after the error is known. The low 20 bits
of the integral and of its two limit tests are added in the first, the high
bits and the limit are taken in the second, and the rate word ``rx_incr`` +
integral + proportional term is formed in the third. Samples arrive hundreds of
cycles apart, and never in consecutive core cycles, because the sample bus
delivers a value only after a full toggle handshake. So the integral holds
still between its two halves. Both facts are proved in ``make formal``: the
sample bus never delivers in two consecutive cycles (``sync_bus.prove``), and
from that alone the split integral equals one saturating add
(``sync_loop.prove``). The clamp holds even without the spacing
(``sync_loop.clamp``).

The loop starts with ``kp_shift`` − 2 and ``ki_shift`` − 4, which speeds up
acquisition with the same damping. Once ``lock_count`` consecutive errors have
stayed below ``lock_threshold``, it changes to the configured gains. The port
is locked after ``lock_count`` more such errors, so that the phase left over
from the fast gains has decayed before lock is reported. One error at or above
the threshold, a jam, a lost step, a stopped slave (below) or a reset clears
``locked`` and returns the loop to the fast gains.

.. list-table:: Loop settings (``ets_sync_cfg_t``) and recommended values
   :header-rows: 1

   * - Field
     - Unit
     - Recommended
     - Meaning
   * - ``kp_shift``
     - shift
     - 12
     - Proportional gain 2^−kp_shift per receive cycle
   * - ``ki_shift``
     - shift
     - 18
     - Integral gain 2^−ki_shift per receive cycle
   * - ``jam_threshold``
     - ns with 16 fraction bits
     - 64 ns (``0x0040_0000``)
     - A larger error is removed by a jam
   * - ``lock_threshold``
     - ns with 16 fraction bits
     - 1.25 ns (``0x0001_4000``)
     - Error bound for lock
   * - ``lock_count``
     - samples
     - 32
     - Consecutive samples under ``lock_threshold`` at each gain setting
       before lock
   * - ``calibration``
     - ns with 8 fraction bits
     - 2,359 (9.215 ns)
     - One nominal receive period plus 1.5 nominal core periods

Steps and jams
~~~~~~~~~~~~~~

Every master step reaches every slave, whatever its size. The core sends the
step's offset with the new epoch, and the slave applies the offset in one
receive cycle and takes the epoch in that same cycle, about 80 ns after the
master. A jam is the same operation with the measured error as the offset and
the master epoch. It is sent when an error exceeds ``jam_threshold``, when the
sample's epoch differs from M's epoch, for the first sample after any reset
that touched the port, and after a lost message (below). A slave result below zero is clamped to zero.

Each step and jam carries a new adjust generation, which the slave returns in
its samples. The core ignores a sample whose generation is not the latest sent,
and a pair in which the master stepped between detection and decision, so no
pair mixes times from both sides of a step. Eight ignored samples in a row mean
that a message was lost, and the port is jammed again. Two adjusts are sent at
least 128 cycles apart. A step that arrives while an earlier one is still
waiting to be sent replaces it, and the port is then jammed, because the
earlier offset is lost. This happens only to a port whose watermark does not
hold back steps, that is one not up or draining.

Stopped slave
~~~~~~~~~~~~~

A slave whose receive clock stops keeps its time and falls behind the master
by the length of the stop, while its reset stays high. Two watches in the core
find this, and either one drops ``synced`` and ``locked`` at once and leaves the
loop waiting for a jam, as after a reset:

* The slave toggles ``beat`` on every receive edge, and the core reads it
  through ``ets_sync_bit``. A running receive clock changes the synchronized
  beat at least every 5 core cycles, so the receive clock counts as stopped
  after 8 core cycles (15 ns) without a change. Pairs already in the
  pipeline are spoiled, because their error is from before the stop.
* A sample is due within 1,024 ns of slave time. At the widest rate the loop
  can send (±1.2 % with the integrator and proportional limits), after an
  adjust and with the crossing's delay, samples come at most about 610 core
  cycles apart. The slave counts as stopped when 1,024 core cycles (1.92 µs)
  pass without a sample and without an adjust sent. This also covers a
  slave that runs but sends no sample.

The slave therefore loses at most about 25 ns (the 8 cycles, the
synchronizer and one receive period) before ``synced`` falls, well inside the
jam threshold. When the clock runs again, the first sample is answered with a
jam, and ``synced`` rises with the first tracked sample after it. Nothing is
sent to the slave for the stop itself. A message that waits in the bus is
taken when the clock runs again, and the jam that follows corrects whatever it
held.

The receive side's copy of ``locked`` passes through ``ets_sync_bit`` on the
receive clock, so it takes the fall only when the clock runs again. A frame
whose SFD word is sampled at one of the first two receive edges after the
restart can therefore still carry the lock flag from before the stop, with a
stamp behind the master by the length of the stop.

Resets
~~~~~~

A reset of the receive domain alone restarts the slave at zero in epoch 0. The
core sees the reset through ``ets_sync_bit`` from the capturing flop of the
receive reset synchronizer, before the receive side takes the reset at its
fourth edge and also while the receive clock is stopped, and through the
bus handshake,
drops ``synced`` and ``locked``, and discards its pending messages. After the
handshake it answers the first sample with a jam that carries the master time
and epoch, whatever the slave's epoch. A reset of the core alone restarts the
master at zero in epoch 0, and the slaves keep running in the old epoch until
the same first-sample jam brings them to the master. The integral is kept
across a receive reset and cleared by a core reset.

The port queue must hold a port's activation until ``synced`` is high, so that
no frame stamped in a stale epoch, before the jam or by a slave that has
stopped is accepted. ``synced``
rises with the first tracked sample after the jam, within about 2 µs of the
end of the reset, and lock follows about 100 µs later.

Measured results
----------------

``make test-time`` runs both testbenches. The synchronizer bench drives six
ports between −100 and +100 ppm with different clock phases and compares the
slave time at every receive edge with the master time interpolated to that
edge, taken from an independent C model. At the end it stops port 3's receive
clock, low with its reset high, for 20 µs and for 300 ns, and holds back its
samples for 4 µs while the clock runs. In every core cycle from the stop until
lock it checks that ``synced`` is low whenever the slave is more than the jam
threshold and one receive period (70.4 ns) off the master time of that cycle,
or in another epoch. Seed 1 places the ports at −100, 0,
+100, −100, +55 and +100 ppm. Other seeds draw the offsets and phases of the
last three ports. The figures below are from seed 1, with the range over
``SEED=1`` to ``SEED=12`` in parentheses.

.. list-table:: Synchronizer results from ``make test-time``
   :header-rows: 1

   * - Figure
     - Target
     - Measured
   * - Lock after start, receive reset or core reset
     - none
     - 66 to 121 µs (66 to 129 µs)
   * - Worst slave time error, 50 µs after lock and later, including a master
       rate change of 10 ppm and back
     - 1.6 ns for timestamps
     - 0.23 ns (0.35 ns)
   * - Worst slave time error in the first 50 µs after lock
     - none
     - 0.31 ns (0.31 ns)
   * - Slave takes a step's epoch after the master
     - none
     - 79 to 85 ns (79 to 85 ns)
   * - ``synced`` after a receive reset alone ends
     - none
     - 1.15 µs (1.14 to 1.15 µs)
   * - ``synced`` and ``locked`` low after the receive clock stops, from the
       falling edge after its last rising edge
     - none
     - 11 cycles (10 to 11 cycles)
   * - ``synced`` low after the samples stop, from the hold
     - none
     - 1,018 cycles (1,018 cycles)
   * - ``synced`` after the receive clock runs again, stop of 20 µs
     - none
     - 1.13 µs, 601 cycles (1.12 to 1.13 µs)
   * - ``synced`` after the receive clock runs again, stop of 300 ns
     - none
     - 1.72 µs, 918 cycles (1.72 to 1.73 µs)
   * - Integral at the clamp, rate offset of 3,662 ppm either way (ports 4
       and 5, seed 1)
     - none
     - clamp reached and held, worst error 12.5 ns, no jam, lock 115 to
       117 µs after the offset is removed
