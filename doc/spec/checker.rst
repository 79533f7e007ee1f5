Conformance checker
===================

The conformance checker classifies every frame of the eight ports against its
port's schedule. It takes one request per cycle from the port queues, either a
start token (or watermark tick) or an end descriptor. A start token runs the
first-bit path during the frame: the time of the first preamble byte, elapsed
time since the schedule's base, the phase query and the gate lookup. Its
results wait in a per-port context. The end descriptor then needs only the
duration, a few compares and the header line, so the alarm follows the end
descriptor within a few cycles. Every path after the arbiter has a fixed
latency and never stalls.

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
     - ``step`` and ``step_offset``, for the distance to a switch time
       carried across a step. ``now`` and ``second`` are kept for the
       cross-tap matcher
   * - cfg
     - ``ets_cfg_if.classifier``
     - ``port[p].byte_time``, ``port[p].guard``, ``alarm_hold``,
       ``alarm_clear``; drives ``alarm_state``
   * - cls[8]
     - ``ets_classify_if.classifier``
     - Start channel (start tokens, ticks, key items and removals) and end
       channel from each port queue, ready from flops; removal reports and
       header lines back
   * - ph
     - ``ets_phase_if.classifier``
     - Phase queries of the first bit and of the last bit
   * - gt
     - ``ets_gate_if.classifier``
     - First-bit and last-bit lookups, and the schedule view of every port
   * - st
     - ``ets_stream_if.classifier``
     - Stream lookups: one per start token without a late key, in the cycle
       after its take, and one per key item that brings a new key (see
       `Late stream keys`_)
   * - stats
     - ``ets_stats_if.classifier``
     - One statistics update per header line, in the cycle after it is
       assembled.
       End descriptors wait while the statistics unit gives no credit
   * - xtap
     - ``ets_xtap_if.classifier``
     - Each end descriptor's key, timestamp and error flag in the cycle of its
       grant, from flops that the arbiter's pick loads a cycle earlier, and the settled
       time of every port, to the cross-tap matcher. Back come the ports
       whose end descriptors must wait, the ports that share a pair with
       each port, each grant's cross-tap latency verdict 4 cycles after it
       and the latency value 7 cycles after it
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
   * - inflight[8][2]
     - out
     - Bit b of port p: a frame of port p may still read bank b (see
       `Frames in flight per bank`_)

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
     - Cycles from a first-bit or last-bit lookup to its result

Both latencies must match the neighbouring units exactly. The bound checker
asserts that every result comes back at that latency with its tag.

Arbitration
-----------

Each port queue's two channels end in two-entry skid buffers
(``ets_checker_inbox``). A start token, tick, key item or end descriptor
moves in when its valid meets the buffer's ready, and ready comes from a flop
that is high while the buffer will have a free entry in the next cycle and no
key of the port waits for its lookup, so a port can move one item per cycle
on each channel. A key item takes no buffer entry. Removals are accepted in every cycle
(see `Abort and reset`_). The arbiter works on the heads of these buffers.
An end descriptor that arrives while its buffer is empty is also offered to
the arbiter in the cycle it arrives, from the port queue's flops, and is
written into the buffer in that cycle, so a take in the next cycle finds it
at the head. This pays back the cycle that the buffer would add to the
alarm path. It is the only input of the checker that reaches a take through
logic.

The arbiter decides at most one take per cycle, round robin over the ports,
starting after the port taken last. Within a port, an end descriptor goes
before a start token. It decides from start heads registered one cycle
earlier and from the end heads directly, and ``start_take`` and ``end_take``
come from flops in the cycle after the decision. A take pops its buffer.

A request is eligible in the cycle of the decision when:

* For a start token or tick, the head of the start buffer was valid and not
  hidden by a removal in the previous cycle. For an end descriptor, the head
  of the end buffer is valid, or one arrives while the buffer is empty.
* The same kind of item (start or end) of the port was not taken in this
  cycle or the previous one. A port can therefore give one start token and
  one end descriptor every three cycles.
* For a start token (not a tick), the port has a free context. Each port has
  four.
* For a start token without a late key, its stream lookup two cycles later
  does not fall on the cycle that is kept free for the stream table (see
  `Late stream keys`_).
* For an end descriptor, the port's oldest context is complete, and the
  cross-tap matcher does not hold the port: its bit of ``xtap.end_block`` is
  low, and it is not in ``xtap.partners`` of the port whose end descriptor
  is granted in the cycle of the decision.
* For an end descriptor of a frame with a late key, its final key item is
  in, and every stream lookup that its key items started has written its
  verdict into the context.

Every take is a grant. Ticks take no context and only move
``classified[p]``.

The arbiter does not hold back start tokens while a commit of their port is
processed. No start token stamped at or after ``hold_from`` can reach the
checker while ``hold`` is set, as given under the gate engine's Change
lead. The bound checker asserts it (``a_hold``).

Contexts
--------

Each port has four contexts, used in order. A start token is taken only with
a free context, so a port whose contexts are all in use keeps its start
tokens in the port queue until an end descriptor frees one. This back
pressure cannot deadlock. A context is freed by its own end descriptor, which
the port queue offers once the start token was taken and the frame has ended
at the tap, whatever the merge or the other ports do. The merge in turn waits
only for header lines, which need no further start token of the port.

Four contexts are enough for line rate. A context lives from the start
token's take until its end descriptor's take, that is, the longer of the
frame and the first-bit path (39 cycles), plus the wait for the end
descriptor's turn. At 10 Gb/s a minimum frame with preamble and gap takes
84 byte times (67.2 ns, 35.8 cycles), so at most three contexts of a port are
in use. After a stall of the record queue, the start FIFO and end FIFO of the
crossing can hold a burst of up to seven frames, or four when every frame
has a key item, because the front end admits a frame only with two free
start entries (see the receive front end's Start token). The checker then takes four
start tokens, one every three cycles, their contexts complete 39 cycles
later, and the ends free them for the next four. The burst drains at four
frames per about 50 cycles, faster than the port brings new frames. Such a burst waits up to one
first-bit path longer than with eight contexts.

First bit, elapsed time and bank
--------------------------------

A frame spans [t - 7 b, t + (1 + L) b) from its first preamble byte to the
end of its FCS, where t is the SFD stamp of its start token, b the port's
``byte_time`` register value and L its length in bytes. Every first-bit
quantity is taken at the first bit t_f = t - 7 b: the bank, the elapsed time,
the phase, the gate lookup and the distance to a switch. The subtraction is
exact, because b is in ns with 16 fractional bits like the stamp. The key of
the first bit, k_f, is t_f with the start token's epoch.

The bank is chosen from the port's schedule view two cycles after the take:

* The next bank (``!oper_bank``, base ``next_base``) when ``next_valid`` is
  set and either ``switched`` is set or k_f is not below ``t_switch``.
* Otherwise the oper bank, base ``oper_base``. Without ``oper_valid`` the
  frame is unscheduled.

The elapsed time is E = floor((t_f - base) x 256) in 1/256 ns, computed
exactly from the seconds, nanoseconds and fraction fields. A frame with
t_f < base, with t_f before time zero, or with E >= 2^72, is unscheduled. A
frame whose SFD is at or after the base time but whose first bit is before
it is therefore unscheduled. An unscheduled frame gets no phase query and no
gate lookup, its window kind is WIN_NONE, and its cycle, remainder, entry,
open and close are zero.

The view is sampled in the cycle in which ``classified[p]`` first shows the
start token's key. A frame whose first bit lies before T_switch and whose
SFD lies at or after it lets the port switch, but the gate engine can show
the switch no earlier than one cycle after ``classified[p]``, so the frame
still sees the old view and is checked as pending in the old bank. This
holds only while the gate engine latches the switch from ``classified``
through at least one flop.

The first-bit path reads ``byte_time`` three cycles late. A start token
taken within three cycles of a change of its port's byte time gets the old
lead of 7 b, while its duration at the end descriptor uses the new b.

A frame is pending when the oper bank is used, ``next_valid`` is set,
``switched`` is clear and k_f is below ``t_switch``, and a frame taken
before its port's commit showed can become pending later (see `Frames taken
before a commit shows`_). Its distance to the switch is delta = floor((T_switch - t') x 256) in 1/256 ns, where t' is the
first bit in the time scale of ``t_switch``:

* t' = t_f when the frame's epoch equals the epoch of ``t_switch``.
* t' = t_f + offset otherwise, with the signed offset of the last
  ``time_in.step``. This is the frame stamped in the old epoch after a step
  that carried T_switch into the new epoch (see the gate engine's
  specification). At most two epochs are live, so the last step is the one
  between them.

A pending frame with T_switch < t' is treated as not pending: it keeps the
old bank and the ordinary guard compare. The new window of the frame's class
at the switch (``switch_kind``, ``switch_close``) is sampled with the view,
because the gate engine shows it only until the port switches.

The checker takes the offset from ``step_offset`` in the cycle of ``step``
and needs four cycles to prepare it. A frame's view is sampled at least
three cycles before the offset is used, and the gate engine shows a carried
``t_switch`` from the cycle after the step, so every frame that sees the new
epoch in its view also gets the new offset. A frame whose t' falls outside
the time format is clamped to zero or to the largest time, so its distance is
far or negative.

Verdicts
--------

The duration from the first bit to the end of the FCS is
D = floor((8 + L) x b / 256) in 1/256 ns. The product (8 + L) x b is exact in
1/65536 ns, and D drops its low 8 bits, that is, it rounds down to a whole
1/256 ns. The first bit's remainder R is rounded down in the same way, because
E drops the low 8 bits of t_f - base. R + D is therefore less than 2/256 ns
below the exact end of the FCS, so a guard end less than 2/256 ns past a
close can pass. With the guard band G = 256 x guard[class] (``guard`` in
ns) and the first-bit window close c in ns:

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
   * - stream_early, stream_late
     - The frame is scheduled, hits the stream table and arrives outside
       its stream window (see the stream table's section)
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
ordinary guard compare. A distance of 2^33 or more (about 33.5 ms) counts as
far: no frame runs past a switch that far away.

Frames taken before a commit shows
----------------------------------

A commit is processed for about 2,630 cycles while the port's frames are
taken, and a frame at 1 Gb/s can last up to 131 us (16,383 bytes). A frame
whose view was sampled before ``next_valid`` rose is not found pending at its
take, but it can still be on the wire at T_switch. It gets the switch rule all
the same, because ``ets_checker_switch`` computes its limits when the commit
shows.

Each context keeps the first-bit key, the guard band and the class of its
frame, written two cycles after the cycle in which its view is sampled,
with a bit that tells whether the first-bit path found the frame pending.
When ``next_valid`` of port p rises in cycle n, every context of port p whose
first bit is kept and that was not found pending is owed a limit in cycle
n + 2. A frame whose view is sampled in cycle n or later sees the commit and
is not owed one.

The unit serves one commit at a time, lowest port first, from the cycle after
the commit shows. It takes ``t_switch`` and the switch windows of every class
from the gate engine, reads the four contexts of the port one per cycle, and
computes for each the limits that the first-bit path gives a pending frame.
The frame is pending when k_f is below ``t_switch``, delta is taken with the
last step's offset as under `First bit, elapsed time and bank`_, and the
crossing and past limits follow from delta, the guard band and the switch
window of the class. The limits of the last context are written 25 cycles
after the service starts, so a context is paid at most 26 cycles after the
commit shows. A context that is not owed a limit ignores the write, and a
later write of the first-bit path does not overwrite limits that a commit
wrote.

An end descriptor is taken as soon as its context is complete, whether a
limit is owed to it or not, and a limit that comes after the take is
dropped. The gate engine shows a commit only while its change time lies at
least CHANGE_LEAD_NS (140 us) ahead of the master time (see the gate
engine's specification, Commits), a port stamps at most the jam threshold
(65,535 ns) ahead of the master time, and a guard band is at most 2^16 - 1
ns. A frame whose end descriptor is taken before its limit is written has
ended at most 26 cycles after the commit showed, so its last byte and guard
band end more than 8 us before T_switch and the ordinary guard compare gives
its verdict. The bound assertion
``a_switch_reach`` checks this at every such take.

The bank, phase and window of such a frame stay as the first-bit path
found them. Its first bit lies before T_switch, so the oper bank is the right
one, and its last-bit lookup uses that bank as for every pending frame. The
frame is counted in the oper bank from its take to its last-bit result as
before, so the old bank's release rule does not change.

Note these limits of the rule:

* A frame found pending for an earlier change keeps the limits of that
  change, so a frame that spans two switches is checked against the first.
* Commits are processed one at a time, so accepted commits show about 2,600
  cycles apart and each is served in the cycle after it shows. A commit
  served after its port has switched only releases the contexts owed a
  limit, with no switch limit.

Last bit
--------

Every scheduled frame also gets the gate engine's result for its last bit,
the end of the FCS. Its elapsed time is E + D, and because E = Q x 256 x C + R
the checker queries the phase of R + D instead, with the bank of the first
bit. That query returns the same remainder R_l as a query of E + D, and the
cycle count Q_l is not needed. The end path forms R + D as
floor((256 x R + P) / 256) from the carry-save rows of P = (8 + L) x b, so
the product is shared with the verdicts.

The last-bit phase query is issued 11 cycles after the end descriptor's take,
the same distance as a start token's phase query from its take. The
last-bit lookup follows 10 cycles later, with the bank and class of the first
bit and the remainder R_l, again at the same distance as a first-bit lookup
from its phase query. Takes come one per cycle, so the two kinds of query
never meet in one cycle, and neither do the two kinds of lookup. The
last-bit lookup therefore always enters the search at once, and its result
comes back GATE_LATENCY cycles later. ``last_ready`` is never needed to hold
a lookup back, and the bound checker asserts that it is high whenever
``last_valid`` is. An unscheduled frame gets no last-bit query and no
lookup.

Each request of the classifier (start token or end descriptor) makes at most
one phase query and at most one gate lookup, so the phase unit and the gate
engine still take one query per cycle. At the full load of the
specification (0.45 requests per cycle) about 0.45 phase queries and 0.45
lookups per cycle are issued, two of each per frame, and more than half of
the cycles stay free for the schedule controller.

From the gate engine's result for the last bit (kind, entry e_l, close
close_l) and x_l = floor(R_l / 256), the checker forms the last-bit fields of
the violation details:

.. list-table:: Last-bit fields
   :header-rows: 1

   * - Field
     - Scheduled frame
     - Unscheduled frame
   * - last_window_kind
     - result kind
     - WIN_NONE
   * - last_entry
     - e_l
     - 0
   * - last_close
     - close_l - x_l, saturated at 2^22 - 1, for WIN_OPEN and WIN_CLOSED;
       0 for WIN_ALWAYS_OPEN
     - 0

The last-bit result only fills the record. The verdicts and the alarm are
taken from the first-bit window and the switch windows as before, and do not
wait for it.

Late stream keys
----------------

A start token with ``key_late`` set carries no usable stream key, tags or PTP
flag, and makes no stream lookup at its take. Key items follow it on the
start channel, with its slot: provisional ones (``key_late`` set) with the
key so far, then one final item (``key_late`` clear), whose ``key_same``
tells that its key repeats the last provisional one. Every key item carries
the frame's tags and PTP flag so far, and the final item the final ones. The
port queue offers the frame's end descriptor only after the final item has
moved.

The inbox keeps one key per port until its lookup is issued, with the
context of its slot. A key item whose token still waits in the start buffer
waits with it and gets the context at the token's take. A later key item of
the same frame takes the place of a key still waiting. While a key waits,
``start_ready`` stays low, so no item of a later frame comes, and a removal
of its slot drops it. A final key item with ``key_same`` set whose context is
known and that has no key waiting needs no lookup and marks its context in
the cycle it arrives. A key item whose slot has neither a context nor a
waiting token is dropped, which the port queue never causes (``a_key_orphan``).

A waiting key is looked up in a cycle that no start token's lookup takes,
the ports taking turns. Every cycle whose number is a multiple of 32 is
kept free of lookups of both kinds, so the stream table sees no more than
31 in a row. The lookup runs through the same stream pipeline as a start
token's, with the cycle time of the frame's bank and its first-bit
remainder read from the context, and its hit, id, bin and verdicts
replace the context's stream fields 30 cycles after the lookup. The
context counts its lookups in flight and takes the tags and PTP flag of
every key item as it is issued. Its end descriptor is eligible once the
final key item is in and no lookup is in flight, so the context then holds
the verdict of the final key. The stream fields, the statistics update and
the alarm then follow at the same stages as for any frame, and the record
of a frame is the same whether its key came late or not.

A removed context waits for its lookups in flight before it leaves, as it
does for its first-bit results.

Frames in flight per bank
-------------------------

Each frame belongs to the bank that its phase queries and lookups use. The
first-bit path chooses that bank from the port's view two cycles after the
grant and reports it two cycles later, and the checker counts the frames of
each port and bank from then until the frame's last-bit result returns. A
frame whose context is removed by an abort leaves the count when the context
is dropped, once its first-bit results are in, so a frame cut by an rx reset,
a crossing flush or its port going down never holds a bank. ``inflight[p][b]``
is set while port p counts a frame in bank b, and also, for both banks, while
a frame of the port is between its grant and the report of its bank, because
it may still choose either. Every output comes from flops, so the gate engine
picks the bit of its old bank with its own oper bank.

Header line
-----------

37 cycles after an end descriptor is taken, once its last-bit result is
back, the checker writes one ``ets_header_line_t`` with ``cls[p].hdr_write``
to the slot of the frame's start token. The port queue marks a record ready
only with its header write, so no record can leave without its last-bit
result. The header is assembled 7 cycles after the take, with the
cross-tap verdict, and waits in a 32-line delay RAM until the last-bit fields
join it. The RAM is split into three groups of columns, each with its own
registered write and read ports, so that no flop drives more than four
macros. The write is registered a cycle before it lands, long before its
read, and the read address a cycle ahead, so neither adds latency. The statistics update is formed from the header as assembled, so it
does not wait. Fields not listed are zero, among them the sequence
number, which the merge fills in. The timestamp fields carry the SFD stamp,
while the cycle, remainder, window and entry describe the first bit, 7 byte
times earlier.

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
     - The start token's timestamp (SFD)
   * - unscheduled
     - As above
   * - length, captured, drops
     - From the end descriptor
   * - tclass, pcp, vid, tags, ptp
     - From the start token, and tags and ptp of a late key from its last
       key item
   * - kinds
     - As above
   * - stream_hit, stream_id
     - The stream table's lookup of the start token's key, or of the final
       key of a late key
   * - detail.cycle, detail.remainder
     - Q and R of the first bit
   * - detail.window_kind, window_open, window_close, entry
     - The first-bit lookup's result
   * - detail.guard
     - guard[class] in ns
   * - detail.last_window_kind, last_entry, last_close
     - The last-bit fields (see `Last bit`_)

Timing
------

.. list-table:: Fixed latencies, in core cycles
   :header-rows: 1

   * - Step
     - Cycles
   * - Start item valid at the port queue to earliest take
     - 3
   * - End item valid at the port queue to earliest take
     - 1
   * - Start take to phase query
     - 11
   * - Start take to complete context
     - 16 + PHASE_LATENCY + GATE_LATENCY (39 with the defaults)
   * - Start take to stream verdict in the context
     - the larger of 30 and 19 + PHASE_LATENCY (30 with the defaults)
   * - Key item valid at the port queue to its stream lookup, with a context
       and a free cycle
     - 2
   * - Stream lookup of a key item to its verdict in the context
     - the larger of 30 and 19 + PHASE_LATENCY (30 with the defaults)
   * - Repeated final key valid at the port queue to its context marked
     - 1
   * - End take to verdicts, cross-tap latency included
     - 4
   * - Verdicts to alarm
     - 1
   * - First offer of an end descriptor with error flags to alarm
     - 2
   * - End take to header assembled, with the cross-tap latency value
     - 8
   * - End take to last-bit phase query
     - 11
   * - End take to last-bit lookup
     - 12 + PHASE_LATENCY (21 with the defaults)
   * - End take to last-bit result, and the frame's release of its bank
     - 12 + PHASE_LATENCY + GATE_LATENCY (35 with the defaults)
   * - End take to header write, with the last-bit result
     - 14 + PHASE_LATENCY + GATE_LATENCY (37 with the defaults)

An end descriptor that arrives after its context is complete raises the alarm
6 cycles after the port queue first offers it, when its port wins the
decision in that cycle.
Each port ahead of it in the round robin adds up to one cycle. An end
descriptor with error flags raises it 2 cycles after its first offer, whatever
its context and the arbitration (see `Alarms`_).

Alarms
------

``alarm[p]`` rises in the cycle after the verdicts of a violating frame of port
p are known, 5 cycles after its end take for every kind. It stays high for
``alarm_hold`` further cycles after the last such
write, so a hold of 0 gives a one-cycle pulse. ``alarm_clear[p]`` drops it in
the next cycle. A violation in the same cycle as a clear wins, and restarts the
hold. ``alarm_state`` mirrors ``alarm`` outside a reset.

An end descriptor whose error flags are not all zero also writes the alarm
early, without waiting for its context, because its frame_error kind needs
no lookup. The write comes one cycle after the cycle in which
``cls[p].end_valid`` first shows the descriptor, so ``alarm[p]`` rises 2
cycles after that first offer. A first offer is a cycle with
``cls[p].end_valid`` high that does not follow a cycle with
``cls[p].end_valid`` high and ``cls[p].end_ready`` low, so a descriptor held
by a full buffer writes once. The early write acts exactly as a verdict
write: it starts the hold, and a clear in the same cycle loses to it. The
frame's verdict then writes no second pulse, whatever its other kinds, so
every violating frame writes the alarm exactly once, and a clear after the
early write drops the alarm until the next violation. The record and its
kinds are the same as without the early write.

Alarm budget
------------

Target 4 asks for the alarm within 64 core cycles of the violating frame's
last byte, counted from the rx edge that samples the word holding it. The
hardest case is a 1 Gb/s port with the last byte in lane 7, a cross-tap pair
active and every other port requesting. Its /T/ comes alone in lane 0 of the
next valid word, ten rx cycles (34.1 core cycles) after the last byte, for
every start lane, frame length and snap length. That leaves 29.9 cycles for
the path from the /T/ word to the alarm flop. The table gives its stages,
with every boundary stage between units and the cycle that pays it back.

.. list-table:: End path from the /T/ word, in core cycles
   :header-rows: 1

   * - Stage
     - Cycles
   * - Front end, /T/ word to the prepared end descriptor written (one rx
       cycle)
     - 3.4
   * - Crossing, write to the end FIFO's head on the core side (the next
       core edge, then two synchronizer flops)
     - 2 to 4
   * - Port queue, end descriptor at the head to its pop: taken, sized,
       and its loss count added in two halves
     - 2
   * - Boundary stage: the end offer leaves a flop of the port queue
     - 1
   * - Payback: the arbiter decides on an arriving end descriptor in its
       own cycle, not from the skid buffer
     - -1
   * - Arbitration, one cycle per port ahead in the round robin
     - 1 to 8
   * - End take to verdicts, the cross-tap verdict included
     - 4
   * - Verdicts to the alarm flop
     - 1

The sum is 13.4 to 22.4 cycles after the /T/ word, 47.5 to 56.5 after the
last byte, whatever the snap length, because the port queue copies a
frame's payload words into its record only after the end offer. The copy
delays the record's readiness for the merge, not the alarm.

The alarm of a frame whose end descriptor carries error flags skips the
arbitration and the end take. It rises 2 cycles after the first end offer,
about 10 to 12 cycles after the /T/ word and 44 to 47 after the last byte
in the hardest case, whether the frame's first-bit path is done or not. A
runt that ends before the parser has its class has its start token written
with its end, and its end descriptor is offered only once that token has
moved to the checker, so its alarm comes a few cycles later than that of a
longer runt. It never waits for the 39 cycles of its first-bit path.

A frame with a late key adds the path of its final key item. Its end
descriptor is eligible 32 cycles after the final key item's first offer when
the item needs a lookup and finds a free cycle at once, and 1 cycle after it
for a repeated final key whose lookup is in. At 1 Gb/s the last provisional
item comes at least one rx word (34 core cycles) before the /T/ word, so
the verdict of a key that completes at the end is in before the end
descriptor is offered, and the frame keeps the figures of this table. At 10
Gb/s, for stream keys that complete late (IPv4 with options, IPv6 with two
tags, keys in the last word), the worst alarm comes 52.2 cycles after the
last byte on one port and 58.6 on eight ports at once (``make
top.late_key_sweep_10g.1``, ``make top.late_key_sweep_10g_all.1``).

The matcher's verdict and port holds reach the checker from one flop each,
formed from the pairs' next values, so they add no cycle. The latency value
enters a flop in the checker, which delays header assembly and not the
alarm.

The start channel's skid buffer adds one cycle from a start token's offer
to its take, which is not paid back. It lengthens the alarm path only where
the end descriptor waits for its frame's first-bit results, as with minimum
frames at 10 Gb/s. There the /T/ word follows the last data word directly,
the front end takes 3 or 4 rx cycles, and the first-bit results set the
latency.

.. list-table:: Measured worst alarm latency, seed 1, simulator of record
   :header-rows: 1

   * - Case
     - Worst latency
     - Make target
   * - 10 Gb/s, last byte in every lane, snap 64
     - 40.3 to 40.7 cycles
     - ``make top.alarm_10g.1``
   * - 1 Gb/s, last byte in every lane, snap 64
     - 47.6 to 48.3 cycles
     - ``make top.alarm_1g.1``
   * - 10 Gb/s with four cross-tap pairs active, snap 64
     - 50.0 to 52.6 cycles
     - ``make top.xtap_alarm_10g.1``
   * - 1 Gb/s with four cross-tap pairs active, snap 64
     - 47.7 to 49.4 cycles
     - ``make top.xtap_alarm_1g.1``
   * - 1 Gb/s, last byte in lane 7, four cross-tap pairs active and every
       port requesting, snap 64, /S/ in lane 0
     - 54.8 cycles
     - ``make top.review_alarm_1g_busy.1``
   * - 1 Gb/s, last byte in lane 7, /S/ in every lane, one port, snap 64,
       128, 192 and 256
     - 48.5 cycles at each snap length
     - ``make top.alarm_lane7_one_SNAP.1``
   * - The same on all eight ports at once
     - 54.9, 55.1, 55.2 and 55.2 cycles
     - ``make top.alarm_lane7_all_SNAP.1``
   * - The same with four cross-tap pairs active and every port requesting
     - 56.4, 56.4, 56.4 and 56.3 cycles
     - ``make top.alarm_lane7_busy_SNAP.1``
   * - 1 Gb/s, snap 256, /S/ in every lane, each port alone
     - 49.9 cycles
     - ``make top.alarm_1g_snap256.1``
   * - The same with four cross-tap pairs, each source then its copy
     - 49.6 cycles
     - ``make top.xtap_alarm_1g_snap256.1``
   * - 10 Gb/s, snap 256, last byte in every lane, one port
     - 37.4 cycles
     - ``make top.alarm_10g_snap256.1``

The first four figures are the range of the eight ports' worst latencies.
SNAP stands for the snap length.

Abort and reset
---------------

A removal item comes behind the start token of its record, on the same
channel, so the checker has always either taken that token or still holds
it in the start buffer. A removal is accepted in every cycle, whatever
``start_ready``, and takes no buffer entry, so removals still move while
tokens wait for a context. The removal is registered, and for one cycle a
start token of its slot at the head is hidden from the arbiter, so no take
of it is decided after the removal came in. In the next cycle it is resolved:

* If a start token of its slot is in the start buffer and is not taken in
  that cycle, the token is discarded without a take.
* Otherwise the frame was taken, and the removal retires it. The context of
  the slot is removed one cycle later, whether the frame's first-bit results
  are in or still on their way, and also when the context is allocated in
  that cycle. The retired context leaves the port's context list once its
  results are in, releases its bank count then, and gets no header.

Either way ``cls[p].remove_done`` pulses once, from a flop, in the cycle
after the removal is resolved, with ``remove_discarded`` high for a discard.
The checker counts no loss. The port queue counts the removed record.

Reset clears every context, both skid buffers and the waiting key of every
port, the arbiter, every request in flight, the last step offset and the
alarms. Ready is low
from the first clock edge of the reset until the cycle after ``rst_n``
rises. While ``rst_n`` is low, ``alarm`` is low, whatever the state of the
flops, and this gate is the only path from an input to an output. Every
other output leaves its flop directly, so in the first cycle of a reset it
can still show the value from before. The port queues, the phase unit, the
gate engine, the stream table, the statistics and the cross-tap matcher must
therefore share the reset, and enter it in the same cycle. A result that
arrives after reset without its query would break the fixed-latency
pairing, and no item moves on a channel in the first cycle of a reset. The earliest
take is in the fourth cycle after ``rst_n`` rises.

Bound assertions
----------------

``rtl/sva/ets_checker_sva.sv``, bound by ``rtl/sva/ets_checker_bind.sv``,
checks: one take per cycle; takes only of start heads valid two cycles
earlier, and of end descriptors only with a valid head and a complete
context; no start token stamped at or after ``hold_from`` taken while
``hold`` is set (``a_hold``); no more than 32 stream lookups in a row
(``a_lookup_run``); no key item dropped for want of a token or context
(``a_key_orphan``); no start token taken without a free context, and never
more than four contexts; the end descriptor's slot equals the oldest
context's slot; exactly one header per end descriptor, 37 cycles after its
take and to its slot; every phase query and lookup reads a bank whose count
holds its frame (``a_bank_phase``, ``a_bank_first``, ``a_bank_last``); an
aborted context is dropped only from a bank that counts it (``a_bank_drop``);
a port with no context, no frame on the last-bit path and no frame choosing
its bank counts no frame in either bank (``a_bank_idle``), so every count
returns to zero after an abort; a busy context is counted or still choosing
(``a_bank_busy``); no context owed a switch limit and no commit waiting
for its service for more than 212 cycles (``a_switch_owed``,
``a_switch_request``), which leaves room for commits of all eight ports
shown at once; at every end take of a context still owed a switch limit,
whose first bit lies before ``t_switch`` in its epoch, the frame's exact end
plus its guard band is at or before ``t_switch`` (``a_switch_reach``); phase
and first-bit results at their fixed latency with their tags; no cycle with
both a first-bit and a last-bit phase query, or with both a first-bit and a
last-bit lookup; an early alarm write in exactly the cycles after the first
offer of an end descriptor with error flags, so never without error flags
and once for an offer held over several cycles (``a_early_error``); the alarm
rises after a violation or an early write, only after one of them, and drops
after a clear; every output held in a flop of its own equals the twin
flop that the checker reads (``a_output_twins``, ``a_classified_twin``).
Cover points count start takes of a head hidden by its removal and end takes of
a context still owed a switch limit (``c_switch_owed_take``).

``rtl/sva/ets_checker_last_sva.sv``, bound to ``ets_checker_last``, checks
the last-bit path. With F = floor((R + D) / 256), the last bit's time in ns
from the start of the first bit's cycle Q, and S = F - x_l, which is
(Q_l - Q) x C, it asserts for every header:

.. list-table:: Last-bit properties
   :header-rows: 1

   * - Frame
     - Property
   * - Any end descriptor of a scheduled frame
     - A last-bit phase query 11 cycles after its take, with elapsed time
       R + D, port and bank of the first bit; a last-bit lookup 10 cycles
       later, with ``last_ready`` high, remainder R_l and the first bit's
       class; its result 14 cycles after that, with ``result_last`` and the
       lookup's tag
   * - Unscheduled
     - No last-bit query or lookup; last window WIN_NONE, last entry 0,
       last close 0
   * - Scheduled
     - Last window is not WIN_NONE; last close is 0 for WIN_ALWAYS_OPEN
   * - First window WIN_ALWAYS_OPEN
     - Last window WIN_ALWAYS_OPEN
   * - First window WIN_OPEN, F < close (the end lies inside the first-bit
       run)
     - Last window WIN_OPEN, and last close = min(close - F, 2^22 - 1): the
       same run, converted to the last bit's cycle
   * - First window WIN_OPEN, F >= close (the end passes the run's close)
     - Last window WIN_CLOSED, or WIN_OPEN with open_l + S >= close: the
       last bit is not in the first-bit run
   * - First window WIN_CLOSED, F < close and S = 0
     - Last window WIN_CLOSED, and last close = min(close - F, 2^22 - 1)
   * - Every header
     - Words 0 to 3 and the first-bit fields of words 4 to 7 equal the
       header as assembled 7 cycles after the take

Later units
-----------

The stream table lookup is issued at the start token's take, or for a late
key as its key items come, and the stream verdict is kept in the frame's
context. The statistics update is
formed from each header line as it is assembled, before it waits for the
last-bit result. The cross-tap match runs in its own unit beside the end
path. Its verdict joins the other verdicts in stage 4, and
``ets_checker_xtap`` takes the latency value into a flop as it arrives and
adds it to the header line 4 cycles later.

The settled time of a port (see Cross-tap matching) is the key of its oldest
context while it has one, and ``classified`` otherwise, registered once.

Output flops
------------

Every output that another unit takes as registered leaves a flop of its
own, which drives nothing but that output and holds its complement, so the
flop's inverting output drives the wire and no inverter is needed after
it. Where the checker reads the same value itself (the classified times,
the four tags, the valids of the lookups, the ready of each channel, the
end take and the alarm state), its logic reads a twin flop that is loaded
from the same next value, and the output's flop serves the output alone.
The last-bit fields of the header have one such flop for each port. The
values seen at the ports are those of the twin flops on every cycle.

These flops carry the ``keep`` attribute. Synthesis joins equal flops, and
it had joined the statistics update flops with the write data of the
header delay RAM, so that the outputs to the statistics unit also drove
the RAM's pins.

The end descriptor's fields go to the matcher from flops that are loaded
in the cycle before the take, from the end offer and the oldest context of
the port that the arbiter picks in that cycle. An end offer stays unchanged
until it is taken and is never withdrawn (the bound checker asserts that an
end take meets a valid offer), and a port's oldest context cannot change in
the cycle before its end descriptor is taken, because no end of the port
was taken in the two cycles before and its head is complete and not
aborted. In the grant cycle the flops therefore hold the live values of the
port taken, and the matcher gets every end field straight from a flop. The
bound checker compares them with the live values in every grant cycle.

Results
-------

.. list-table:: Unit test results
   :header-rows: 1

   * - Make target
     - Result
   * - test-checker (simulator of record, random initial state, seed 1)
     - 29 passed, 0 failed
   * - vtest-checker (Verilator, random initial state, seed 1)
     - 29 passed, 0 failed

The test cases are: the last-bit window, entry and close of a frame whose end
lies inside its first-bit run, past the run's close, in the next cycle,
exactly on an entry start and 1/256 ns before it, in an always-open class,
and with a close that saturates; guard band missing and clearing a close by one byte time
and exactly on it; a first bit exactly on a cycle start and on an entry start;
a first bit, not its SFD, exactly on a cycle start, on an entry start and on a
whole second at 10 and 1 Gb/s, against frames whose SFD lies on those
boundaries, and a first bit before time zero; unscheduled frames, among them
one whose SFD is after the base time and whose first bit is before it; holds;
frames straddling a switch, with case 4 and its reverse; one straddling frame
on each of eight ports at once, and a burst of straddling frames; straddling
frames taken before their port's commit shows at 1 Gb/s, with the change
time 150 us or more after every first bit and the commit shown 0 to 35
cycles after the last take, 16,000-byte frames whose guard band of 30,000
ns runs into a closed new gate, ends exactly on the switch, 1/256 ns past it
and 100 ns before it, short frames whose end descriptors are decided just before the
commit shows and while their limits are still owed, and a new schedule
with no window at the switch (case commit_in_frame, which fails on a
checker that decides pending frames only at the take); abort of a
complete and of an incomplete context, and in the cycle of the take; start
tokens withdrawn in the cycle in which their take shows; alarm hold, clear and
a hold past 2^17 cycles; alarm latency; early alarms of end descriptors with
each error flag, with the context complete at the offer and with runts of 6
to 13 bytes right behind their tokens, beside a gate-closed frame, back to
back with a hold of 0 while their offers wait for the buffer, and with a
clear after the early write with no second pulse from the verdict (error_alarm); elapsed times up to 2^72 with a
333,333 ns cycle; all eight ports interleaved at full rate; a switch played
under back-to-back 64-byte frames, whose old bank must be released within
96 cycles (measured: 72); random lists with
frames around a switch; frames stamped in the old epoch against a switch time
carried by a forward and by a backward step, with guard ends exactly on and
just past the switch and the new close; reset in mid-traffic with offers
waiting when it ends. For late stream keys, whose tokens carry a scrambled
key, tags and PTP flag: final key items 60, 40, 20, 5 and 1 cycles before
the end offer, with the context complete at the offer and with the end
right behind its token, and provisional items 50 cycles apart with a
repeating and with a new final key, where a provisional key other than the
last is another stream's (late_key_latency); stream windows in, early and
late, wrapping the cycle and with an offset above the cycle time, for late
and ordinary keys side by side, with every statistics bin checked
(late_stream); removals of late frames before their key items are sent,
right after the final one, 60 cycles after it, and with the token waiting
for a context and its key behind it (late_abort); every port at 10 Gb/s
line rate with back-to-back 64-byte frames, every frame late and hitting a
stream, tokens paced at one frame time (late_burst); and contexts full of
late frames with tokens carrying their keys queued behind them, after a
first burst of four such tokens on every port, so that lookups come in runs
(lookup_run). After every case the testbench waits for the frames to
drain and checks that every bank count and ``inflight`` bit is back at zero,
aborted frames included. Every test also runs the bound assertions. Expected
headers come from the C reference model in
``dv/unit/checker/checker_model.c``.

.. list-table:: Alarm latency from the end descriptor's first offer (test-checker, seed 1)
   :header-rows: 1

   * - Case
     - Cycles
   * - Context complete when the end descriptor arrives
     - 6
   * - End descriptor with error flags, context complete or not
     - 2
   * - End descriptor right behind its start token
     - 44
   * - One straddling frame on every port at the same switch
     - 24 to 31
   * - Six straddling frames on each of five ports at once
     - 44
   * - Frames taken before their port's commit shows
     - 8
   * - Final key item 60 or 40 cycles before the end offer, context complete
     - 6
   * - Final key item 20, 5 and 1 cycles before the end offer, context
       complete
     - 18, 33 and 37
   * - Provisional key items, repeating final key 1 cycle before the end
       offer, context complete
     - 6
   * - Provisional key items, new final key 1 cycle before the end offer,
       context complete
     - 37
   * - Late keys with the end right behind the token
     - 39 to 44
   * - Every case after the last of these (target 4: 64 cycles from the last
       byte)
     - 6 to 51

Under vtest-checker (seed 1) the alarms come at the same latencies in the
cases of the table, and 6 to 51 cycles after the end descriptor's first
offer in the cases after the last of them. In late_burst every token was
taken within 4 cycles of its arrival in both simulators, and the last
header came 137 cycles after the last token, so the checker keeps up with
line rate on every port with every key late. In lookup_run the longest run
of start token lookups was 23 (30 under vtest-checker), and of both kinds
16 (15), with 160 lookups of late keys inside runs, so no test reaches the
cycle kept free for the table. The alarm path did not change with the last-bit
path. The headers, and with
them the testbench's traffic, come later, and the alarm model compares each
alarm 33 cycles after it rises, when its header is written.

.. list-table:: Synthesis and layout of the unit at the slow corner, 1.876 ns
   :header-rows: 1

   * - Figure
     - Value
     - Make target
   * - Cells, registers, macros
     - 169,745, 54,224, 12 (the header delay RAM, three groups of four)
     - make synth-ets_checker
   * - Slack by the estimate of the layout
     - -18 ps, missed, on the outputs ``xtap.settled`` (a flop, two
       inverters and the port)
     - make synth-ets_checker
   * - Worst register-to-register slack by that estimate
     - +23.1 ps, in the stream stage, the sum of the window length and
       the cycle time
     - make synth-ets_checker
   * - Worst slack under ideal clocks
     - -169.7 ps, in the offset division of the stream stage
     - make synth-ets_checker
   * - Layout: setup at ``WC``, hold at ``BC``
     - +73.2 ps and +18.2 ps, no router DRC or antenna violation, core
       65,709.2 um2 at 46.1 % utilization
     - make pnr-ets_checker PNR_CORES=2

The estimate gives the unit's clock tree 307 ps, from its register count.
An output that the unit constraints take as registered has an output delay
of 0.75 of the period, so it must arrive 469 ps after the ideal edge, and
the tree takes its depth from that. About 134 ps are left after the
launching edge, and the estimate puts a flop and the driver of an output at
about 150 ps however the output flop is built. The layout, with its own
clock tree, meets setup on every path. This miss is listed in the known
issues of the README.

The first-bit time adds no cycle. The 7 byte times of each port are
computed from its ``byte_time`` in two pipelined halves, the lead of the
port taken is chosen in the cycle of the take, and the seconds are
decremented in 16-bit pieces.

