Gate engine
===========

The gate engine holds the gate control lists of all eight ports and answers
one lookup per cycle: for a port, bank, traffic class and phase within the
cycle, it returns the list entry in effect, the class's gate bit, and the
merged window of equal gate bits around that phase. It also runs the schedule
controller that checks a committed schedule, prepares it for search, loads its
reciprocal into the cycle-phase unit and decides when the port switches to it.

Lists and banks
---------------

Each port has two banks of 256 entries. An entry holds eight gate bits (bit c
for traffic class c, 1 is open) and a 32-bit interval in ns. Host writes
(``gcl_write`` with ``gcl_port``, ``gcl_index``, ``gcl_gates`` and
``gcl_interval``) always go to the port's admin bank. The admin bank of every
port is bank 0 after reset and changes to the other bank each time a commit
is accepted. Writes therefore never reach the bank that a pending or running
schedule was prepared from, and lookups never read the host lists directly.

Commits
-------

You commit a schedule for port p by pulsing ``sched_commit[p]`` with
``sched[p]`` holding the base time, the cycle time as numerator and
denominator in seconds, the change time and the list length. Keep
``sched[p]`` stable while ``sched_status[p].busy`` is set. A commit pulse
while the port is busy is ignored. Commits of several ports are processed one
at a time, lowest port first.

The controller checks the commit in the order below and reports the first
failing check in ``sched_status[p].status``. The cycle time in ns is
numerator x 10^9 / denominator, computed by a restoring division.

.. list-table:: Commit status
   :header-rows: 1

   * - Order
     - Status
     - Condition
   * - 1
     - ST_PENDING
     - A change committed earlier has not switched yet
   * - 2
     - ST_ZERO_DENOM
     - Denominator is zero
   * - 3
     - ST_NOT_WHOLE_NS
     - numerator x 10^9 is not a multiple of the denominator
   * - 4
     - ST_CYCLE_RANGE
     - Cycle time outside 1 to 2^30 - 1 ns
   * - 5
     - ST_LENGTH_RANGE
     - Length outside 1 to 256
   * - 6
     - ST_CHANGE_PAST
     - Change time below the master time in the cycle of the pulse
   * - 7
     - ST_OK
     - Accepted

``sched_event[p]`` is asserted for one cycle when a commit finishes, accepted
or not, and again when the port switches. A rejected commit takes 79 cycles
or fewer, and an accepted one about 2,625 cycles (both measured by
``make test-gate``).

An accepted list is clipped at the cycle time C. Entry i starts at
o[i] = interval[0] + ... + interval[i - 1]. Entries at or beyond the length,
and entries with o[i] >= C, are unreachable. The last reachable entry lasts
until C, whether the intervals sum to less or to more than C. An entry with a
zero interval covers no time and is never returned by a lookup.

Switch time and hold
--------------------

The switch time T_switch is the first cycle boundary of the current (oper)
schedule at or after the change time. With no oper schedule, or with a change
time before the oper base time, T_switch is the change time itself.

From the cycle after the commit pulse until the commit finishes,
``view[p].hold`` is set and ``view[p].hold_from`` holds the change time with
the epoch current at the pulse. The classifier must hold back the port's
start tokens stamped at or after ``hold_from`` while ``hold`` is set, because
T_switch is not known yet. When an accepted commit finishes, ``next_valid``,
``next_base``, ``next_cycle`` and ``t_switch`` are shown in the same cycle
that ``hold`` falls.

A lookup for a frame stamped at t uses the next bank when t >= T_switch and
the oper bank otherwise. Once the port's watermark reaches T_switch (or the
master time does, while the port is down), the port switches: the next
schedule becomes the oper schedule, ``next_valid`` falls and ``switched`` is
set. From then on every frame uses the new oper bank, whatever its time, so a
backward step of the master time cannot reach the old bank.

.. list-table:: Schedule view of a port (``view[p]``)
   :header-rows: 1

   * - Field
     - Meaning
   * - oper_valid, oper_bank, oper_base, oper_cycle
     - Schedule in effect before T_switch
   * - next_valid, next_base, next_cycle
     - Accepted schedule waiting for T_switch (its bank is the one not in
       oper_bank)
   * - t_switch
     - T_switch with the epoch of the commit
   * - switched
     - The last accepted change has switched
   * - hold, hold_from
     - Commit in progress, and the change time it holds back

Lookups
-------

First-bit lookups (``first_valid``) are taken in any cycle. A last-bit lookup
is taken when ``last_valid`` and ``last_ready`` are both set, and
``last_ready`` is set exactly when no first-bit lookup is presented. The
controller's own lookups use cycles with neither. A lookup carries a port, a
bank, a class, a remainder R in 1/256 ns and a tag. The phase used is
x = floor(R / 256) ns.

The result appears 14 cycles after the lookup is taken, with ``result_last``
telling the two kinds apart and the tag returned. Results of each kind come
back in order.

The entry e is the reachable entry with the largest o[e] <= x, so a phase
exactly on an offset selects the entry that starts there. The window is the
longest interval around x over which the class's gate bit keeps the value it
has at x, following the schedule into the previous and the next cycle.

.. list-table:: Lookup result
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - result_entry
     - 8
     - Entry e
   * - result_gate
     - 1
     - Gate bit of the class in entry e
   * - result_kind
     - 2
     - WIN_OPEN, WIN_ALWAYS_OPEN or WIN_CLOSED
   * - result_open
     - 32
     - Start of the window in ns from the start of the query's cycle, two's
       complement, negative when the window began in the previous cycle
   * - result_close
     - 32
     - End of the window in ns from the start of the query's cycle, above C
       when the window runs into the next cycle

WIN_OPEN and WIN_CLOSED give the bounds of the open or closed run around x.
When the gate bit is the same in the whole cycle, the kind is
WIN_ALWAYS_OPEN or WIN_CLOSED with open 0 and close C. A window spans at most
one cycle boundary in each direction, so -C < open <= x < close < 2 C.

Windows at the switch
---------------------

A frame that starts before T_switch is checked against the old bank, but its
window may in fact end at T_switch. For this, the controller looks up the new
list at T_switch for every class when a commit is accepted, and shows the
result on two ports of the gate engine, in addition to the ports listed for
the unit:

.. list-table:: Switch windows
   :header-rows: 1

   * - Port
     - Width
     - Meaning
   * - switch_kind[p][c]
     - 2
     - Window kind of class c in the new list at T_switch, or WIN_NONE when
       the new base time is after T_switch
   * - switch_close[p][c]
     - 39
     - For WIN_OPEN, the close of that window in 1/256 ns after T_switch,
       otherwise 0

Both are valid while ``view[p].next_valid`` is set. The checker applies them
to a frame of port p that uses the oper bank while a change is pending and
whose first-bit window reaches T_switch (WIN_ALWAYS_OPEN, or a close at or
after T_switch). The window's close is then replaced as follows:

* WIN_OPEN: T_switch + switch_close.
* WIN_CLOSED: T_switch.
* WIN_ALWAYS_OPEN or WIN_NONE: the window has no close, and the frame has no
  guard deadline after T_switch.

For example, with the old list keeping class 7 always open, a new list that
starts with class 7 closed and T_switch = 5 ms, a class 7 frame whose last
byte is 100 ns before T_switch with a 500 ns guard band fails the guard
check, because its window closes at T_switch.

Reset
-----

Reset clears every commit in progress, every schedule view (no oper or next
schedule, no hold), the switch windows (WIN_NONE) and every lookup in flight.
The prepared tables and host lists in RAM keep their contents but are unused
until the next accepted commit. While ``rst_n`` is low, ``result_valid``,
``sched_event`` and the requests to the cycle-phase unit are low. A list
write or a commit may be presented in the first cycle after reset.

Checks
------

The bound checker asserts one result per lookup, 14 cycles later, in order
and with its tag; that last-bit and controller lookups only use free slots;
that an open window closes after it opens; that ``hold`` equals ``busy``;
that every commit pulse on an idle port is taken; that a port never shows
``switched`` with a change pending; that T_switch is not before the change
time; and that the oper bank never moves once the port has switched.
