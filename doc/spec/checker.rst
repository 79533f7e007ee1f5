Conformance checker
===================

The conformance checker classifies every frame of the eight ports against its
port's schedule. It takes one request per cycle from the port queues, either a
start token (or watermark tick) or an end descriptor. A start token runs the
first-bit path during the frame: elapsed time since the schedule's base, the
phase query and the gate lookup. Its results wait in a per-port context. The
end descriptor then needs only the duration, a few compares and the header
line, so the alarm follows the end descriptor within a few cycles. Every path
after the arbiter has a fixed latency and never stalls.

Ports
-----

.. list-table:: Ports of ``ets_checker``
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - clk, rst_n
     - in
     - Core clock and synchronous active-low reset
   * - time_in
     - ``ets_time_if.user``
     - Master time. Not used yet; kept for the cross-tap matcher
   * - cfg
     - ``ets_cfg_if.classifier``
     - ``port[p].byte_time``, ``port[p].guard``, ``alarm_hold``,
       ``alarm_clear``; drives ``alarm_state``
   * - cls[8]
     - ``ets_classify_if.classifier``
     - Start tokens, end descriptors and aborts from each port queue, header
       lines back
   * - ph
     - ``ets_phase_if.classifier``
     - Phase queries
   * - gt
     - ``ets_gate_if.classifier``
     - First-bit lookups and the schedule view of every port. The last-bit
       slot is not used (``last_valid`` is low)
   * - switch_kind[8][8]
     - in
     - New window kind of each port and class at T_switch, from the gate
       engine
   * - switch_close[8][8]
     - in, 39 bits
     - Close of that window in 1/256 ns after T_switch, from the gate engine
   * - alarm[8]
     - out
     - Alarm line of each port
   * - classified[8]
     - out, ``ets_key_t``
     - Key of the last start token or tick taken from each port
   * - inflight[8]
     - out
     - A start token of the port has been taken and its first-bit results
       are not yet in its context

.. list-table:: Parameters
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - PHASE_LATENCY
     - 9
     - Cycles from a phase query to its result
   * - GATE_LATENCY
     - 14
     - Cycles from a first-bit lookup to its result

Both latencies must match the neighbouring units exactly. The bound checker
asserts that every result comes back at that latency with its tag.

Arbitration
-----------

The arbiter grants at most one request per cycle, round robin over the ports,
starting after the port granted last. Within a port, an end descriptor goes
before a start token. A request is eligible when:

* Its offer was valid in the previous cycle and is valid now. An offer must
  stay unchanged until it is taken or withdrawn, and a withdrawn offer must
  not be replaced in the same cycle.
* The port was not granted in the previous cycle.
* For a start token (not a tick), the port has a free context. Each port has
  four.
* For a start token or tick, ``gt.view[p].hold`` is low, or its key is below
  ``hold_from``. A start is not granted in the cycle in which ``hold`` rises.
* For an end descriptor, the port's oldest context is complete.

``start_take`` and ``end_take`` are asserted in the cycle of the grant.
Ticks take no context and only move ``classified[p]``.

Elapsed time and bank
---------------------

For a start token stamped t with key k, the bank is chosen from the port's
schedule view when the token is granted plus two cycles:

* The next bank (``!oper_bank``, base ``next_base``) when ``next_valid`` is
  set and either ``switched`` is set or k is not below ``t_switch``.
* Otherwise the oper bank, base ``oper_base``. Without ``oper_valid`` the
  frame is unscheduled.

The elapsed time is E = floor((t - base) x 256) in 1/256 ns, computed
exactly from the seconds, nanoseconds and fraction fields. A frame with
t < base, or with E >= 2^72, is unscheduled. An unscheduled frame gets no
phase query and no gate lookup, its window kind is WIN_NONE, and its cycle,
remainder, entry, open and close are zero.

A frame is pending when the oper bank is used, ``next_valid`` is set,
``switched`` is clear and t < T_switch. For a pending frame the distance to
the switch is delta = floor((T_switch - t) x 256) in 1/256 ns, and the new
window of its class at the switch (``switch_kind``, ``switch_close``) is
kept in its context, because the gate engine shows it only until the port
switches.

Verdicts
--------

With the byte time register value b (ns times 2^16) and the frame length L
in bytes, the duration is D = floor((1 + L) x b / 256) in 1/256 ns. With the first
bit's remainder R, the guard band G = 256 x guard[class] (``guard`` in ns)
and the first-bit window close c in ns:

.. list-table:: Violation kinds set by the checker
   :header-rows: 1

   * - Kind
     - Set when
   * - gate_closed
     - The frame is scheduled and the window kind at the first bit is
       WIN_CLOSED
   * - guard
     - The frame is scheduled, the window kind at the first bit is WIN_OPEN
       and R + D + G > 256 c, unless the switch rule below applies
   * - frame_error
     - Any bit of the end descriptor's error flags is set

The switch rule applies to a pending frame with D + G > delta, that is, a
frame whose last byte or guard band runs past T_switch, when its first-bit
window reaches T_switch (WIN_ALWAYS_OPEN, or WIN_OPEN with 256 c >= R +
delta). Its guard verdict then comes from the new window at the switch
instead of the old close:

.. list-table:: Guard verdict under the switch rule
   :header-rows: 1

   * - switch_kind
     - guard is set when
   * - WIN_OPEN
     - D + G - delta > switch_close
   * - WIN_CLOSED
     - Always
   * - WIN_ALWAYS_OPEN or WIN_NONE
     - Never

A guard end exactly on a close (R + D + G = 256 c) is not a violation. A
pending frame whose first-bit window does not reach T_switch keeps the
ordinary guard compare. The stream and cross-tap kinds stay zero until those
units are added.

Header line
-----------

Seven cycles after an end descriptor is granted, the checker writes
one ``ets_header_line_t`` with ``cls[p].hdr_write`` to the slot of the
frame's start token. Fields not listed are zero, among them the sequence
number, which the merge fills in.

.. list-table:: Header line fields
   :header-rows: 1

   * - Field
     - Value
   * - word0.rec_type
     - REC_CAPTURE
   * - word0.units
     - 1 + ceil(captured / 32)
   * - word0.port, epoch, unlocked
     - Port, and the start token's epoch and lock flag
   * - word0.truncated
     - captured < length
   * - word0.violation
     - Any kind set
   * - word0.errors
     - The end descriptor's error flags
   * - sec, ns, frac
     - The start token's timestamp
   * - unscheduled
     - As above
   * - length, captured, drops
     - From the end descriptor
   * - tclass, pcp, vid, tags, ptp
     - From the start token
   * - kinds
     - As above
   * - detail.cycle, detail.remainder
     - Q and R of the first bit
   * - detail.window_kind, window_open, window_close, entry
     - The first-bit lookup's result
   * - detail.guard
     - guard[class] in ns

Timing
------

.. list-table:: Fixed latencies, in core cycles
   :header-rows: 1

   * - Step
     - Cycles
   * - Offer valid to earliest grant
     - 1
   * - Start grant to phase query
     - 11
   * - Start grant to complete context
     - 12 + PHASE_LATENCY + GATE_LATENCY (35 with the defaults)
   * - End grant to header write
     - 7
   * - Header write to alarm
     - 1

An end descriptor that arrives after its context is complete raises the alarm
9 cycles after it is first offered, when its port wins the next grant. The
measured figures are in the results below.

Alarms
------

``alarm[p]`` rises in the cycle after a header line with a violation of port p
is written. It stays high for ``alarm_hold`` further cycles after the last such
write, so a hold of 0 gives a one-cycle pulse. ``alarm_clear[p]`` drops it in
the next cycle. A violation in the same cycle as a clear wins, and restarts the
hold. ``alarm_state`` mirrors ``alarm``.

Abort and reset
---------------

``cls[p].abort`` with ``abort_slot`` removes the context of that slot one
cycle later, whether its first-bit results are in or still on their way, and
also when the start token was taken in the abort's own cycle. The aborted
context leaves the port's context list once its results are in, and gets no
header. An abort for a slot with no context is ignored.

Reset clears every context, the arbiter, every request in flight and the
alarms. While ``rst_n`` is low, ``start_take``, ``end_take``, ``hdr_write``,
``query_valid``, ``first_valid`` and ``alarm`` are low, whatever the state of
the flops. The phase unit and gate engine must share the reset, because a
result that arrives after reset without its query breaks the fixed-latency
pairing. Offers may wait during reset. The earliest take is in the second
cycle after ``rst_n`` rises.

Bound assertions
----------------

``rtl/sva/ets_checker_sva.sv``, bound by ``rtl/sva/ets_checker_bind.sv``,
checks: one grant per cycle; takes only of valid offers and complete
contexts; no start token at or after ``hold_from`` taken during a hold; no
start token taken without a free context, and never more than four contexts;
the end descriptor's slot equals the oldest context's slot; exactly one
header per end descriptor, 7 cycles after its grant and to its slot; phase
and first-bit results at their fixed latency with their tags; the alarm
rises after a violation, only after one, and drops after a clear.

Later units
-----------

The stream table lookup goes beside the elapsed-time stage of the first-bit
path, and its result into the context. The stream compares, the cross-tap
match and the statistics update go into the end path's verdict stage, and the
header fields ``stream_hit``, ``stream_id``, ``xtap_latency`` and the stream
and cross-tap kinds are reserved for them. The cross-tap matcher uses
``classified`` as each sink port's time.

Results
-------

.. list-table:: Unit test results
   :header-rows: 1

   * - Make target
     - Result
   * - test-checker (simulator of record, random initial state, seeds 1 to 3)
     - 15 passed, 0 failed
   * - vtest-checker (Verilator, random initial state, seeds 1 to 3)
     - 15 passed, 0 failed

The test cases are: guard band missing and clearing a close by one byte time
and exactly on it; a first bit exactly on a cycle start and on an entry start;
unscheduled frames; holds; frames straddling a switch, with case 4 and its
reverse; one straddling frame on each of eight ports at once, and a burst of
straddling frames; abort of a complete and of an incomplete context, and in
the cycle of the take; alarm hold, clear and a hold past 2^17 cycles; alarm
latency; elapsed times up to 2^72 with a 333,333 ns cycle; all eight ports
interleaved at full rate; random lists with frames around a switch; reset in
mid-traffic with offers waiting when it ends. Every test also runs the bound
assertions. Expected headers come from the C reference
model in ``dv/unit/checker/checker_model.c``.

.. list-table:: Alarm latency from the end descriptor's first offer (test-checker)
   :header-rows: 1

   * - Case
     - Cycles
   * - Context complete when the end descriptor arrives
     - 9
   * - End descriptor right behind its start token
     - 42
   * - One straddling frame on every port at the same switch
     - 12
   * - All cases, seeds 1 to 3 (target 4: 64 cycles from the last byte)
     - 9 to 46
