Cross-tap matcher
=================

The cross-tap matcher (``ets_xtap``) carries out the rules of Cross-tap
matching for up to four pairs. It sits beside the checker's end path. Each end
descriptor the checker's arbiter takes is offered to every pair in the cycle of
its grant, and the pairs that hold its port handle it in a fixed pipeline.
The latency verdict reaches the checker 4 cycles after the grant, beside the
other verdicts, and the latency value for the violation record 7 cycles after
it, when the checker writes the header line.

Ports
-----

.. list-table:: Ports of ``ets_xtap``
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - clk, rst_n
     - in
     - Core clock and synchronous active-low reset
   * - time_in
     - ``ets_time_if.user``
     - ``now``, the master time, for ports that are down
   * - xtap
     - ``ets_xtap_if.matcher``
     - End descriptors, settled times and idle ports from the checker. Back go the ports
       to hold, the partner mask of every port, and each end descriptor's
       verdict (``verdict``, 4 cycles after the grant) and latency
       (``result``, 7 cycles after the grant)
   * - mrg
     - ``ets_xtap_merge_if.matcher``
     - Port and sequence number of each capture record the merge picks, and
       timeout records into the violation FIFO (valid and ready)
   * - win
     - ``ets_regwin_if.unit``
     - The XTAP register window
   * - port_state[8]
     - in
     - Port activation state, for the down rule
   * - untracked[8]
     - out
     - One-cycle event per port for each frame left untracked, for the
       statistics

Pair pipeline
-------------

.. list-table:: Stages after the grant (cycle 0)
   :header-rows: 1

   * - Cycle
     - Step
   * - 0
     - Hash the key and read both index buckets.
   * - 1
     - Compare the eight slots with the key. A source frame compares every
       kept sink frame's key and timestamp, from the frame's stage 1 flops.
       Move the frame's own stamp by min, max and the timeout in
       nanoseconds.
   * - 2
     - Pick the oldest matching slot by its ring position and the free slot
       of the less loaded bucket, and the oldest kept sink frame that
       matches. A sink frame reads its ring entry. Carry whole seconds into
       the four bounds.
   * - 3
     - Compare the other frame's stamp with the four bounds, which gives
       the match and the verdict. Decode the matched ring entry and the
       matched and free index slots one-hot for the commit.
   * - 4
     - Verdict out, from a flop. The ring, index, kept list and counters
       change at the end of this cycle.
   * - 5, 6
     - Latency value: differences of seconds, nanoseconds and fraction,
       then the whole nanoseconds.
   * - 7
     - Latency and untracked event out

The bounds hold the matching rules exactly. For a sink frame at ``t_sink``
the source stamp must lie in ``[t_sink - timeout, t_sink]`` and violates the
window when it is above ``t_sink - min`` or below ``t_sink - max``. For a
source frame at ``t_src`` the kept sink stamp must lie in
``[t_src, t_src + timeout]`` and violates the window when it is below
``t_src + min`` or above ``t_src + max``. A bound carries signed seconds, so
a bound before time 0 or past the seconds counter still compares exactly.

While a pair has a frame in cycles 0 to 3 it holds both its ports, so the
next frame of the pair looks up the state that the previous one left at its
commit. In the grant cycle the arbiter forms the hold from the registered
partner mask of the granted port, which names the ports that share an
active pair with it, and after it the pair's busy state holds the ports.
``end_block`` leaves one flop, formed from the values that each pair's busy
state, its ports and the apply flags take in the next cycle, so the hold
reaches the arbiter with no logic of the matcher on the way. Every port is
held for the two cycles after an apply. The latency verdict of the pairs
leaves one flop in the same way, formed from the pairs' next verdicts. Expiry, kept release and the apply command wait
for cycles in which the pair has no frame in flight. The due check and the
kept release use the ports' times one cycle old, which only delays them by
that cycle.

The head of the ring is read into flops whenever it moves, with its index
slot decoded one-hot for an expiry, and its due check
runs in a second latency unit against the pair's expiry time. The expiry
time is a register of the pair. It takes the timestamp of every end
descriptor of the sink port in its grant cycle, and the sink port's settled
time in every other cycle in which ``xtap.idle`` shows the sink port with no
frame in a checker context. An apply clears it. The checker releases a
frame's context in the cycle after its end grant, so ``idle`` cannot rise
before the matcher has the frame, and the frame's lookup is in the pair's
stages, which hold off every expiry, until it is done. Sequence
numbers arrive from the merge through a four-entry queue, and an attach
pointer that never falls behind the head writes each number beside its ring
entry.

Memories
--------

.. list-table:: Memories of one pair, all behind ``ets_ram_1r1w``
   :header-rows: 1

   * - Memory
     - Size
   * - Index slots
     - 8 RAMs of 128 words x 55 bits (key and ring index)
   * - Ring entries
     - 512 x 108 bits (epoch, timestamp, index slot)
   * - Ordinals
     - 512 x 16 bits
   * - Sequence numbers
     - 512 x 32 bits

Slot occupancy (1,024 bits), the ring's live bits (512) and the kept list
(16 entries) are flops, so an apply empties a pair in one cycle.

No live bit or occupancy flop is reached through a decode of a position or
slot in the cycle that changes it. The head and tail positions each have a
one-hot row of 512 flops beside them, and the matched entry's row is
decoded in stage 3, so a live bit is set, cleared and read through its own
row bit. The distance from head to tail, and whether the head stayed at the
last edge, are kept in flops, so the expiry needs no compare of the two
positions. The RAMs take the tail index from copies of their own, which
keeps the macro pins off the tail flops. A change of slot occupancy selects
its flop by a one-hot bucket and a one-hot candidate (way and slot), and
the enable is taken into the eight candidates before it reaches the flops.

Assertions
----------

``ets_xtap_sva`` is bound to every pair. It checks that the pending count
equals the live ring entries and the occupied index slots, that a match or an
expiry only removes a live entry and never both in one cycle, that each
one-hot row and slot equals the position or slot it is decoded from
(``a_head_row``, ``a_tail_row``, ``a_match_row``, ``a_insert_hot``,
``a_match_hot``, ``a_expire_hot``), that the span flops, the head's steady
flag and the tail copies equal the values they stand for, that entries of
one epoch enter the ring in time order, that the sequence-number queue never
overflows and passes no entry, that a timeout record is held until taken, and
that every verdict is followed 3 cycles later by a violating result and every
violating result by its verdict, and that every frame the pair takes gives its
result, and any untracked event on the frame's own port, exactly 7 cycles
after its grant. The last rule lets the matcher join the pairs' untracked
events per port in one cycle, into one flop per port from the pairs' next
values. ``ets_xtap_grant_sva`` checks that no end
descriptor is granted on a held port, with the hold of the grant cycle formed
from the partner masks as the arbiter forms it, and that the timeout record
output holds while it waits.

Results
-------

.. list-table:: Unit test results
   :header-rows: 1

   * - Make target
     - Result
   * - test-xtap (simulator of record, random initial state, seed 1)
     - 3,072 checks passed, 0 failed, 70 timeout records
   * - vtest-xtap (Verilator, seed 1)
     - 3,032 checks passed, 0 failed, 65 timeout records

Each end descriptor is checked twice: its verdict 4 cycles after the grant
and its result with the latency 7 cycles after it. The cases are: register
reset values, masks, strobes and addresses outside the pairs; bounds before
time 0, on sink frames and on a source frame that meets a kept sink frame;
latencies at min less one byte time, min, max and max plus one byte time; a
latency exactly at the timeout, an entry due at one fraction past it and a
sink frame one fraction late; a pair whose max is one ns below the timeout;
latencies across whole seconds and a 256 s boundary, a sink frame one
fraction ahead of its source, and an entry due 4.3 s after its source,
beyond the span of the latency table; equal keys matched oldest first; nine
keys that share both buckets (the ninth untracked) and keys that share only
the way-0 bucket; sink frames ahead of their source, with and without a
violation, release of a kept frame and a full kept list; four pairs at once;
a sink port that goes down; random traffic on three pairs, one port in two
of them, with errors, lost frames, equal keys and a timeout record output
that stalls. Expected values come from the model in
``dv/unit/xtap/xtap_model.c``. The testbench cannot reach the top of the
seconds counter, so bounds past it are exercised by no test.

.. list-table:: Synthesis at the slow corner, 1.876 ns (make synth-ets_xtap, make synth-summary)
   :header-rows: 1

   * - Figure
     - Value
   * - Cells, registers, RAM macros
     - 131,715, 34,470, 96
   * - Clock by the estimate of the layout
     - met by 1 ps. The latest path is a timeout record flop
       (``record_line_n``) to its port, which it drives from its own
       output with no cell after it
   * - Other paths by that estimate
     - register to register 24 ps (head entry into the seconds difference
       of the due check), input to register 88 ps (``end_error`` into the
       attach pointer)
   * - Worst path under ideal clocks
     - -2,049 ps, from the input ``xtap.end_signature`` through the bucket
       hash into ``u_index.bucket_2`` (-1,897 ps into the index RAMs' read
       addresses). The worst path that starts at a flop of the matcher is
       -932 ps, the attach pointer's increment

No path runs from an end descriptor's input to the hold, and the verdict
leaves a flop. The timing under ideal clocks times wires by fan-out and
adds no buffers, so it is pessimistic on nets with many loads. Its worst
paths start at the end fields, which enter the matcher at half the period
and are hashed in the grant cycle for the index read. No live bit or
occupancy flop is among its 200 worst endpoints.

.. list-table:: Layout of the netlist above (make pnr-ets_xtap PNR_CORES=2)
   :header-rows: 1

   * - Figure
     - Value
   * - Setup at WC, hold at BC
     - +116.5 ps, +13.5 ps, no failing endpoint
   * - DRC, antenna
     - 0, 0
   * - Core area, utilization
     - 114,362.3 µm², 42.2 %
   * - Wall time
     - 1,087 s, at a load average near 35 on 8 cores

The laid-out netlist is equivalent to the RTL (``make
equiv-pnr-ets_xtap``, 96 s), and the synthesized netlist to the laid-out
one (``make equiv-syn-pnr-ets_xtap``, 22 s), which proves the synthesized
netlist through it. The synthesized netlist was not checked against the
RTL directly.
