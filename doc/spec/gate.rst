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
The prepared tables of a bank are rewritten only by a commit, and a commit
into the old bank waits until that bank is released (see `Old bank release`_).

Commits
-------

You commit a schedule for port p by pulsing ``sched_commit[p]`` with
``sched[p]`` holding the base time, the cycle time as numerator and
denominator in seconds, the change time and the list length. The controller
copies ``sched[p]`` in the cycle in which it takes the pulse and works from
that copy, so ``sched[p]`` may change at any time after the pulse, also with
a refused pulse. Commits of several ports are processed one at a time, lowest
port first, and a port whose old bank is not yet released is passed over
until it is.

A commit pulse while the port is busy is refused: ``sched_status[p].status``
becomes ST_PENDING and ``sched_event[p]`` is asserted in the next cycle. The
commit already taken goes on and later reports its own status with another
event, so you must read the status at each event. A refused pulse changes
nothing in the commit in progress, whose values stay those of its own pulse.
A pulse in the last cycle of a running commit (the cycle before its
``sched_event``) is not refused but taken as a new commit, and ``busy`` stays
set.

The register block refuses list writes of a port from its COMMIT write until
``busy`` is low, so ``gcl_write`` never reaches the list of a commit in
progress (see the register block's Admin list entries).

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
     - ST_CHANGE_NEAR
     - Change time less than CHANGE_LEAD_NS (140,000 ns) ahead of the master
       time at the pulse or at any later cycle of the commit (see
       `Change lead`_)
   * - 8
     - ST_OK
     - Accepted

``sched_event[p]`` is asserted for one cycle when a commit finishes, accepted
or not, when a pulse is refused, and when the port switches. With free
lookup slots, a commit rejected by checks 1 to 7 at its pulse takes 79
cycles or fewer, and an accepted one about 2,630 cycles, counted from the
pulse to the end of ``busy`` (measured by ``make test-gate``). Time spent
waiting for its turn or for the old bank comes on top. A refused commit
leaves the admin bank where it was before the commit, with the list you
wrote, so you can commit the same list again.

An accepted list is clipped at the cycle time C. Entry i starts at
o[i] = interval[0] + ... + interval[i - 1]. Entries at or beyond the length,
and entries with o[i] >= C, are unreachable. The last reachable entry lasts
until C, whether the intervals sum to less or to more than C. An entry with a
zero interval covers no time and is never returned by a lookup, except the
last reachable entry, which lasts until C.

Change lead
~~~~~~~~~~~

A commit is accepted only if its change time stays at least CHANGE_LEAD_NS
(140,000 ns) ahead of the master time for its whole run, from the pulse
until the schedule is shown. The lead is longer than the longest guard band
(65,535 ns) and the furthest a slave can stamp ahead of the master before it
is jammed (``jam_threshold``, at most 65,535 ns) together. So while a commit
runs, no frame of its port, locked or not, can be stamped at or after its
change time, and every frame that the classifier decides before the commit
shows ends, guard band included, before T_switch.

In every cycle the controller compares the change time of each port (as
shown in ``hold_from``, with its epoch) with the sum of CHANGE_LEAD_NS and
the master time of five cycles earlier, exactly, fraction bits included.
The lead is short when the change time is below that sum. A change time
that a step has left in an older epoch than the master time is below every
such sum, so a step over the change time makes the lead short. A step that
leaves the change time ahead carries it into the new epoch, where its lead
is compared as before (a backward step lengthens it). The compares of a
commit start with the master time of two cycles before its pulse, which can
only make the lead longer than at the pulse, and a lead once found short
stays short for the rest of the commit.

What follows a short lead depends on where the commit stands:

.. list-table:: Short lead
   :header-rows: 1

   * - Commit
     - Outcome
   * - In its checks, up to its verdict
     - Refused at the verdict with ST_CHANGE_NEAR, in the order of the
       table above. Nothing is prepared and no reciprocal is loaded.
   * - Waiting for its turn behind another port, or for its old bank
     - Ended in the next cycle with ST_CHANGE_NEAR, or with ST_CHANGE_PAST
       if its change time was below the master time at the pulse. Its
       other checks are not made.
   * - Past its verdict
     - The preparation is stopped, and a reciprocal load, a control query
       or the window searches that have been issued are let finish. The
       commit then ends with ST_CHANGE_NEAR. With free lookup slots the
       longest case is a reciprocal load, after which the commit ended 159
       cycles after its lead ran out (``make test-gate``).

In every case ``hold`` falls in the cycle after the lead is found short,
and ``busy`` falls with the ``sched_event[p]`` that reports the status.
Nothing is shown as next, and the admin bank is left as for any refused
commit. A pulse in the cycle in which a waiting commit ends is taken as a
new commit.

The controller shows an accepted commit only after five cycles without a
step, and a step in the cycle before the show sends it back to wait for
five more. The last compare before ``next_valid`` rises therefore uses
the master time of six cycles earlier, with no step since. An accepted
commit shows with a change time, and so a T_switch, at least
CHANGE_LEAD_NS less six cycles of master time (11.3 ns at the nominal
rate) ahead of the master time. A step in the cycle in which
``next_valid`` rises is a step after the show (see `Steps of the master
time`_).

To predict the status of a commit whose other checks pass and which meets
no step, take the master time M of the cycle in which ``busy`` falls. The
status is ST_OK when the change time lies at least CHANGE_LEAD_NS ahead of
M, and ST_CHANGE_NEAR when it lies less than CHANGE_LEAD_NS less six
cycles of master time ahead of M. In the six cycles between, either
status is allowed. A commit whose lead at the pulse exceeds CHANGE_LEAD_NS
by more than its run and its waits is therefore accepted.

Switch time and hold
--------------------

The switch time T_switch is the first cycle boundary of the current (oper)
schedule at or after the change time. With no oper schedule, or with a change
time before the oper base time, T_switch is the change time itself.

From the cycle after the commit pulse until the commit finishes or its lead
is found short, ``view[p].hold`` is set, and ``view[p].hold_from`` holds the
change time with the epoch current at the pulse. ``hold`` comes from a flop,
so it rises one cycle after the pulse. The controller compares
``hold_from`` for the change lead and gives T_switch its epoch, and a step
carries it as given under `Steps of the master time`_. When an accepted
commit finishes, ``next_valid``, ``next_base``, ``next_cycle`` and
``t_switch`` are shown in the same cycle that ``hold`` falls.

No frame of the port is stamped at or after the change time while its
commit runs (see `Change lead`_), so no start token waits for the commit.
The checker reads ``hold`` and ``hold_from`` only in a bound assertion
that no start token stamped at or after ``hold_from`` is taken while
``hold`` is set (``a_hold``).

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
     - Schedule in effect before T_switch. A port without one shows as
       oper_bank the bank that its accepted commit did not use, so the
       rule for the next bank below holds from the first commit
   * - next_valid, next_base, next_cycle
     - Accepted schedule waiting for T_switch (its bank is the one not in
       oper_bank)
   * - t_switch
     - T_switch, with the epoch of the pulse or the one it was carried into
   * - switched
     - The last accepted change has switched
   * - hold, hold_from
     - Commit in progress, and its change time, with the epoch of the pulse
       or the one it was carried into

Steps of the master time
------------------------

Base, change and switch times are instants of master time, so a step moves
them into the new epoch without changing their value. In the cycle in which
``time_in.step`` is high, the controller compares every pending time (the
``hold_from`` of a busy port and the ``t_switch`` of a port with
``next_valid``) with the master time of the cycle before, the last time
shown in the old epoch:

* A time above it has not been reached. It keeps its value and takes the new
  epoch, so the port switches when the stepped master time reaches it.
* A time at or below it has been reached. It keeps its old epoch, and
  compares below every key of the new epoch. A port whose watermark is still
  behind such a T_switch switches at the first watermark of the new epoch,
  and frames of the old epoch use the new bank from T_switch on.
* A time that a step finds already in an older epoch than the master time
  before the step is moved to the start of that epoch (its seconds,
  nanoseconds and fraction become zero). It still compares below every key
  of the new epoch.

Every pending time therefore stays in the master's epoch or the one before
it, however many steps come while a change is pending or a commit waits.
Epochs are compared modulo 16, and a key counts as later when it is up to
7 epochs ahead, so the comparison with the master time and with frames
stamped by a slave that lags by at most one step holds for any number of
steps.

The change-in-the-past check compares the change time with the master time
of the pulse, in the cycle of the pulse. A step that passes the change time
of a busy commit, or leaves it less than CHANGE_LEAD_NS ahead, ends the
commit (see `Change lead`_). An accepted commit therefore shows a T_switch
in the master's epoch and ahead of the master time.

A port's slave counter takes a step a little after the master does, so it
can still stamp frames in the old epoch. Such a frame, stamped at or after a
T_switch that was carried into the new epoch, uses the old bank. This can
only happen when T_switch lies within that crossing delay after the master
time of the step.

Old bank release
----------------

After the switch, frames classified before it may still have requests to
the old bank in flight: gate lookups, which read its tables, and phase
queries, which read its reciprocal. The gate engine therefore has one more
input, driven by the checker:

.. list-table:: Frame-in-flight input
   :header-rows: 1

   * - Port
     - Width
     - Meaning
   * - inflight
     - 8
     - Bit p is set while a frame of port p may still read the bank that is
       not the port's oper bank

The rule that both units follow is this. A frame of port p belongs to the
bank that its lookups use, which the checker chooses from the view a few
cycles after the start take. From the cycle after the take until that
choice, the frame may belong to either bank and keeps ``inflight[p]`` set.
After the choice, it keeps ``inflight[p]`` set while its bank is not the oper
bank and the last result of every lookup and phase query that it makes has
not returned. After that, the frame must not read the bank again. The
checker makes two phase queries and two lookups per scheduled frame, all in
the bank it chose: the first-bit pair during the frame, and the last-bit pair
after its end descriptor. It counts the frames of each port and bank from
the choice to the frame's last-bit result, which returns 35 cycles after its
end descriptor's take with the checker's default latencies. A frame whose
record the port queue removes (an rx reset, a crossing flush or its port
going down) leaves the count when its context is dropped, once its first-bit
results have returned. A frame stamped before T_switch and classified after
the port switched chooses the new oper bank (see `Switch time and hold`_).

The old bank of port p is released in the first cycle after the switch in
which ``inflight[p]`` is low. Until then a commit of port p waits with
``busy`` and ``hold`` set, and nothing is written into the port's tables or
its reciprocal. This also holds for a commit that the controller picks in
the cycle in which the port switches: it goes back to waiting and is picked
again after the release. Every frame taken after the switch chooses the new
oper bank, so only frames taken before the switch hold the old bank, and the
release comes at the latest when the last of them has its last-bit result.
That frame is the one on the wire at the switch, or the one whose start token
latched it.

Release and commit bound
~~~~~~~~~~~~~~~~~~~~~~~~

The last frame that holds the old bank is the last frame of the port
stamped before T_switch. Its end descriptor reaches the classifier through
the port's front end, crossing and queue (at most 50 core cycles after the
frame's last byte, at 1 Gb/s with the last byte in lane 7), waits for at
most one request of each other port, and then runs the last-bit path
(35 cycles). The old bank is therefore released at most 120 core cycles
after the later of the switch and the last byte of that frame, whatever the
traffic of the port.

An accepted commit takes at most 2,630 cycles of processing (see
`Commits`_), and the classifier leaves enough free lookup slots for it at
any traffic of the specification. A commit of a port carrying back-to-back
frames that is pulsed at or after the port's previous switch therefore
finishes (``sched_event[p]``, ``busy`` low) within 3,000 cycles of its
pulse, because the frame before the switch has already ended when a start
token latches it. At the core clock this is 5.6 us, so such a commit with
no other port's commit ahead of it is accepted when its change time lies at
least CHANGE_LEAD_NS plus 5.6 us ahead of the master time at its pulse and
its other checks pass. The checker unit test measures the
release alone at 72 cycles after a switch under back-to-back 64-byte frames
(``make test-checker``, case bank_release).

Lookups
-------

First-bit lookups (``first_valid``) are taken in any cycle. A last-bit lookup
is taken when ``last_valid`` and ``last_ready`` are both set. ``last_ready``
comes from a flop and depends on no input in the same cycle. It is low while
rst_n is low and in the first cycle after reset, and otherwise low exactly
while a taken last-bit lookup waits for a free cycle. A last-bit lookup taken
in a cycle without a first-bit lookup enters the search at once. One taken
beside a first-bit lookup waits in a one-entry buffer and enters the search
in the next cycle without a first-bit lookup. ``last_ready`` is low from the
cycle after such a take until the cycle after the lookup enters the search.
The controller's own lookups use cycles in which no lookup enters from the
classifier. A lookup carries a port, a bank, a class, a remainder R in
1/256 ns and a tag. The phase used is x = floor(R / 256) ns.

No slot is reserved for the controller. An accepted commit with an oper
schedule needs two free slots on the phase path (a cycle with no classifier
phase query) and eight free slots on the lookup path (a cycle with neither a
first-bit nor a last-bit lookup). The bound below assumes that the
classifier issues at most one request per cycle and that each request makes
at most one phase query and one lookup. The checker does so: a start token
makes the first-bit query and lookup, and an end descriptor the last-bit
ones. At the full load of the specification the classifier issues 0.45
requests per cycle on average, so more than half of the cycles are free. The controller waits
only while the classifier issues in every cycle, which it does only while
draining a backlog of queued start tokens and end descriptors. The delay of
a commit is therefore bounded by the time to drain that backlog. A classifier
that issued in every cycle without end would stall the commit, with ``busy``
and ``hold`` set. With lookups and phase queries in every cycle for 20,000
cycles the commit is still busy, and once the load falls to 45 % of the
cycles at random, it finishes within about 100 cycles (measured by
``make test-gate``).

The result appears 14 cycles after the lookup enters the search, with
``result_last`` telling the two kinds apart and the tag returned. For a
first-bit lookup, and for a last-bit lookup taken without a first-bit
lookup, that is 14 cycles after the take. A last-bit lookup that waited comes
back 15 cycles after its take plus one cycle for every further cycle with a
first-bit lookup. Results of each kind come back in order. The checker
never presents a last-bit lookup beside a first-bit one, so its last-bit
lookups always enter at once. With a first-bit or a last-bit lookup in
every cycle for 2,000 cycles and then in 45 % of the cycles, beside a
commit, none of 1,187 last-bit lookups met ``last_ready`` low and every
result came 14 cycles after its lookup (``make test-gate``, seed 1).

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
to a frame of port p that uses the oper bank while a change is pending, or
that was taken before the commit showed, and whose first-bit window reaches
T_switch (WIN_ALWAYS_OPEN, or a close at or after T_switch). The checker
takes them in the cycle after ``next_valid`` rises, before the port can
switch. The window's close is then replaced as follows:

* WIN_OPEN: T_switch + switch_close.
* WIN_CLOSED: T_switch.
* WIN_ALWAYS_OPEN or WIN_NONE: the window has no close, and the frame has no
  guard deadline after T_switch.

For example, with the old list keeping class 7 always open, a new list that
starts with class 7 closed and T_switch = 5 ms, a class 7 frame whose last
byte is 100 ns before T_switch with a 500 ns guard band fails the guard
check, because its window closes at T_switch.

Elapsed-time converter
----------------------

The schedule controller and the checker share one converter module,
``ets_elapsed``, which turns the difference of two timestamps into elapsed
time. With the seconds difference s and the difference n of the nanosecond
and fraction fields in 2^-16 ns, both signed, the difference is
D = s x 10^9 x 2^16 + n. The sign is taken from s, and from n only when s is
zero, so for timestamps with nanoseconds below 10^9 it is the sign of D.

.. list-table:: Outputs of ``ets_elapsed``, 7 cycles after the inputs
   :header-rows: 1

   * - Output
     - Width
     - Value
   * - negative
     - 1
     - s < 0, or s = 0 and n < 0
   * - overflow
     - 1
     - The folded difference (D, or -D when negative) is below 0 or at least
       2^80
   * - magnitude
     - 72
     - Bits 79 to 8 of the folded difference, that is floor(abs(D) / 256) in
       1/256 ns when overflow is low

The latency is fixed and the converter takes a new pair in every cycle.
``make test-elapsed`` and ``make vtest-elapsed`` compare every result with a
C model in 128-bit arithmetic, for 200,000 random pairs (equal, close and
far apart, at the ends of the format and with nanosecond fields above 10^9)
and a set of directed pairs.

Reset
-----

Reset clears every commit in progress, every schedule view (no oper or next
schedule, no hold), the switch windows (WIN_NONE), every lookup in flight,
every wait for an old bank and the record of past steps.
The prepared tables and host lists in RAM keep their contents but are unused
until the next accepted commit. While ``rst_n`` is low, ``result_valid``,
``sched_event`` and the requests to the cycle-phase unit are low. A list
write or a commit may be presented in the first cycle after reset.

Checks
------

The bound checker asserts one result per lookup, 14 cycles after it enters
the search, in order and with its tag; that a last-bit lookup taken beside a
first-bit lookup waits, enters in the next cycle without one and holds
``last_ready`` low meanwhile; that last-bit and controller lookups only use
free slots;
that an open window closes after it opens; that ``hold`` is set only while
``busy`` is; that a commit shows only with status ST_OK, with ``hold`` set
in the cycle before, and with its change time in the master's epoch and at
least CHANGE_LEAD_NS less 16 ns ahead of the master time of the cycle
before; that a commit ended with ST_CHANGE_NEAR leaves neither ``busy`` nor
``hold``; that every commit pulse on an idle port is taken and every pulse
on a busy port gives an event; that a port never shows ``switched`` with a change
pending; that T_switch is not before the change time; that the oper bank
never moves once the port has switched; and that no table or reciprocal of
a port is written from its switch until the port's ``inflight`` bit of its
old bank has been low for a cycle.
