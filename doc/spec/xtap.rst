Cross-tap matcher
=================

The cross-tap matcher (``ets_xtap``) carries out the rules of Cross-tap
matching for up to four pairs. It sits beside the checker's end path. Each end
descriptor the checker's arbiter takes is offered to every pair in the cycle of
its grant, and the pairs that hold its port handle it in a fixed pipeline of 7
cycles. The checker holds the header line until the verdict is back.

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
     - End descriptors and settled times from the checker, the ports to hold
       and each end descriptor's verdict back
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
   * - 1
     - Read both index buckets. A source frame compares every kept sink
       frame's key and timestamp.
   * - 2
     - Compare the eight slots with the key, and pick the oldest kept sink
       frame that matches.
   * - 3
     - Pick the oldest matching slot by its ring position and the free slot
       of the less loaded bucket. A sink frame reads its ring entry.
   * - 4 to 6
     - Latency: differences of seconds, nanoseconds and fraction, then the
       whole nanoseconds, then the compares with min, max and the timeout.
       The ring, index, kept list and counters change at the end of cycle 6.
   * - 7
     - Verdict and untracked event out

While a pair has a frame in cycles 0 to 4 it holds both its ports, so the next
frame of the pair reads the state that the previous one left. In the grant
cycle the hold comes from a registered mask of the ports that share an active
pair with the granted port, and after it from the pair's own busy flag. The
masks follow a new setting one cycle late, so every port is held for the two
cycles after an apply. Expiry, kept release and the apply command wait for
cycles in which the pair has no frame in flight. The due check and the kept
release use the ports' times one cycle old, which only delays them by that
cycle.

The head of the ring is read into flops whenever it moves, and its due check
runs in a second latency unit against the sink port's settled time. Sequence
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

Assertions
----------

``ets_xtap_sva`` is bound to every pair. It checks that the pending count
equals the live ring entries and the occupied index slots, that a match or an
expiry only removes a live entry and never both in one cycle, that entries of
one epoch enter the ring in time order, that the sequence-number queue never
overflows and passes no entry, and that a timeout record is held until taken.
``ets_xtap_grant_sva`` checks that no end descriptor is granted on a held port
and that the timeout record output holds while it waits.

Results
-------

.. list-table:: Unit test results
   :header-rows: 1

   * - Make target
     - Result
   * - test-xtap (simulator of record, random initial state, seed 1)
     - 2,124 checks passed, 0 failed, 71 timeout records
   * - vtest-xtap (Verilator, seed 1)
     - 2,104 checks passed, 0 failed, 70 timeout records

The cases are: register reset values, masks, strobes and addresses outside
the pairs; latencies at min less one byte time, min, max and max plus one byte
time; a latency exactly at the timeout, an entry due at one fraction past it
and a sink frame one fraction late; a pair whose max is one ns below the
timeout; equal keys matched oldest first; nine keys that share both buckets
(the ninth untracked) and keys that share only the way-0 bucket; sink frames
ahead of their source, with and without a violation, release of a kept frame
and a full kept list; four pairs at once; a sink port that goes down; random
traffic on three pairs, one port in two of them, with errors, lost frames,
equal keys and a timeout record output that stalls. Expected values come from
the model in ``dv/unit/xtap/xtap_model.c``.

.. list-table:: Synthesis at the slow corner, 1.876 ns (make synth-ets_xtap)
   :header-rows: 1

   * - Figure
     - Value
   * - Cells, registers, RAM macros
     - 114,985, 27,848, 96
   * - Clock by the estimate of the layout
     - missed by 258 ps. The latest path runs from the input ``end_port``
       through the partner masks to the output ``end_block``, which the
       unit's constraints charge with both port budgets
   * - Worst register-to-register path by that estimate
     - -98 ps, from the ring RAM's read row through the seconds difference
       of the latency stage

Neither miss is fixed yet. In the whole design ``end_port`` comes from the
arbiter's take flop and ``end_block`` goes back into its next decision, so
that path lies between two flops of the checker.
