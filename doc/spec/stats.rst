Statistics
==========

The statistics unit keeps 64-bit event counters per port, per port and
class, and per stream, and a 32-bin arrival-offset histogram per stream.
Each table is a RAM that the unit updates by read-modify-write while
classification runs. You never read the live tables. A snapshot command
copies every table into a second bank at one instant, and you read that bank
through the STATS register window.

Tables
------

.. list-table::
   :header-rows: 1

   * - Table
     - Code
     - Index
     - Counters
   * - Port
     - 0
     - port, 0 to 7
     - 22 counters of 64 bits (below)
   * - Class
     - 1
     - 8 x port + class, 0 to 63
     - frames, bytes, gate, guard (counters 0 to 3)
   * - Stream
     - 2
     - stream id, 0 to STREAMS - 1
     - frames, bytes, in window, early, late (counters 0 to 4)
   * - Histogram
     - 3
     - stream id, 0 to STREAMS - 1
     - 32 bins of 32 bits (counters 0 to 31)

STREAMS is 4,096 at full size and is a build parameter, read back in
STATS_INFO. The 64-bit counters wrap at 2^64. Histogram bins saturate at
2^32 - 1 and never wrap.

.. list-table:: Port counters
   :header-rows: 1

   * - Counter
     - Name
     - Counts
   * - 0
     - FRAMES
     - frames classified
   * - 1
     - BYTES
     - sum of their length fields
   * - 2 to 6
     - ERR_CRC, ERR_RUNT, ERR_JABBER, ERR_CODE, ERR_NO_SFD
     - classified frames with that receive error flag set (word 0 bits 24
       to 28 of the capture record)
   * - 7 to 13
     - DROP_SFD, DROP_QUEUE, DROP_TRIGGER, DROP_CAPTURE_FULL,
       DROP_VIOLATION, DROP_STOPPED, DROP_RESET
     - lost frames and records by cause, as given under drops below
   * - 14 to 20
     - VIOL_GATE, VIOL_GUARD, VIOL_EARLY, VIOL_LATE, VIOL_XTAP_LATENCY,
       VIOL_XTAP_TIMEOUT, VIOL_FRAME_ERROR
     - classified frames with that violation kind set (kinds bits 0 to 6 of
       the capture header), except VIOL_XTAP_TIMEOUT, which counts the
       cross-tap timeout records of the source port
   * - 21
     - XTAP_UNTRACKED
     - frames that the cross-tap matcher left untracked (full pending ring,
       full index or full kept list). These frames are still captured, so
       this is not a drop counter.

.. list-table:: Class and stream counters
   :header-rows: 1

   * - Table
     - Counter
     - Counts
   * - Class
     - 0 FRAMES, 1 BYTES
     - classified frames of that port and class, and their lengths
   * - Class
     - 2 GATE, 3 GUARD
     - those of them with kind gate closed, and with kind guard band
   * - Stream
     - 0 FRAMES, 1 BYTES
     - classified frames that hit the stream and got a stream verdict, and
       their lengths
   * - Stream
     - 2 IN_WINDOW, 3 EARLY, 4 LATE
     - those of them by verdict, so the three add up to FRAMES

Counting a frame
----------------

A frame is counted when it is classified, that is, in the cycle its header
line is written. Its length is the capture header's length field, the frame
length from the destination address to the end of the FCS, whatever the snap
length. Every classified frame updates its port entry and its class entry. A
frame with stream hit and a stream verdict also updates its stream entry and
one histogram bin of that stream. A frame with no stream hit, or unscheduled
so that it has no stream verdict, touches no stream entry and no bin, and so
does a stream id at or above STREAMS.

A capture record that is later discarded was still classified, so it stays
in FRAMES, BYTES and every counter above, and is also counted in its drop
counter.

Histogram
---------

The checker computes the bin of a frame from its signed arrival offset s, in 1/256 ns,
from the start of its stream window. With C the port's cycle time in ns,
``offset`` the stream entry's window offset in ns, R the first-bit
remainder and ``d = (R - 256 x offset) mod (256 x C)``:

* ``s = d`` for a frame in its window or late,
* ``s = d - 256 x C`` for an early frame.

The bin is

``bin = 16 + floor(s / (256 x 2^shift))``, clamped to 0 to 31,

with ``shift`` the stream entry's bin shift and the floor taken towards
minus infinity. Bin 16 starts at the window start, so bins 16 and up hold
in-window and late frames and bins 0 to 15 hold early frames. Bin 0 also
holds every earlier frame and bin 31 every later one. For example, with
shift 3 a frame 20 ns early has s = -5,120 and lands in bin 16 - 3 = 13.

Drops
-----

Every frame lost after its start on the tap lands in exactly one drop
counter of its port. For the frames of a port that start on the tap while
the port is enabled and are not below its accept-from time,

``frames received = FRAMES + DROP_SFD + DROP_QUEUE + DROP_RESET``

``FRAMES = capture records written + DROP_TRIGGER + DROP_CAPTURE_FULL + DROP_STOPPED``

where a capture record counts as written once an OKAY response, taken while
its ring runs, covers the burst that holds its last unit. The table gives the
event that increments each drop counter, and the port it is counted on.

.. list-table:: When the drop counters grow
   :header-rows: 1

   * - Counter
     - Event
     - Port
     - Added
   * - DROP_SFD
     - A frame is classified
     - The frame's port
     - The record's drops field less the DROP_QUEUE part below. This is the
       front end's count in the frame's own end descriptor plus the counts in
       the end descriptors that the port queue discarded since the port's
       previous record.
   * - DROP_QUEUE
     - A frame is classified
     - The frame's port
     - The number of end descriptors that the port queue discarded while the
       port was draining or down, since the port's previous record. Each such
       descriptor is one frame, whether its start token was discarded too or
       its record was removed when the port left up.
   * - DROP_TRIGGER
     - The trigger discards a capture record at the capture FIFO's read side
     - The record's port
     - 1
   * - DROP_CAPTURE_FULL
     - A capture record does not fit in the capture ring and is discarded at
       the capture FIFO's read side
     - The record's port
     - 1
   * - DROP_STOPPED
     - A capture record is lost at a stopped or disabled capture ring. It
       is counted when the capture FIFO's read side discards it, when the
       ring writer takes its last beat while the ring is stopped or
       disabled, when the burst holding its last unit gets a SLVERR or
       DECERR response or any response after the ring stopped, or when a
       stopped or disabled ring gives up the staging buffer holding its
       last unit.
     - The record's port
     - 1 per record
   * - DROP_VIOLATION
     - A violation record or cross-tap timeout record is lost, whatever the
       reason. It is counted when the violation FIFO has no room for it,
       when the FIFO's read side discards it, and in the ring writer by the
       same events as DROP_STOPPED on the violation ring.
     - The record's port (the source port for a timeout record)
     - 1 per record
   * - DROP_RESET
     - The port's crossing is lost (a receive reset, or the crossing not
       ready) or is flushed by the port queue's idle check, while the queue
       owes end descriptors to records it took start tokens for, or to
       frames whose start tokens it discarded while draining or down and
       whose end descriptors had not reached it. These records were
       removed, or are being removed, when the port left up.
     - The queue's port
     - 1 per such record, at one a cycle from the loss on

DROP_SFD and DROP_QUEUE grow together by exactly the record's drops field, so
both wait for the next classified frame of the port, and the first identity
holds once a later frame of the port has been classified. The drops field
saturates at 2^32 - 1, and a record whose field saturated adds that value.
The other counters grow where the loss happens, within three cycles of it for
the ring writer, one cycle for the FIFO read side and one cycle for DROP_RESET.
A record removed when the port leaves up is counted exactly once. When its end
descriptor still reaches the queue and is discarded, it is in DROP_QUEUE.
When the crossing is lost or flushed first, it is in DROP_RESET.

A frame that a receive reset cuts off before its start token reaches the
port queue is counted once in DROP_RESET when the crossing's drain closes,
by the rule at the tap that doc/interface.rst gives, and the port's next
record carries it in its drops field with the discontinuity flag.

DROP_VIOLATION counts violation records, not frames. The violation records
written plus DROP_VIOLATION equal the classified frames with a violation
kind set, plus the cross-tap timeout records.

A step record or a pad record lost at a ring is not a frame and is in no
counter.

Untracked frames
----------------

XTAP_UNTRACKED grows by one on the frame's port in the cycle after the
cross-tap matcher reports the frame untracked. A frame counts once even when
more than one pair leaves it untracked, because every pair sees the frame in
the same cycle. XTAP_UNTRACKED is outside both identities.

Loss inputs
-----------

The unit takes its frame updates from the checker and these losses from
the units where they happen, all on ``ets_stats_if``.

.. list-table::
   :header-rows: 1

   * - Signal
     - Source
     - Meaning
   * - ``event_add[p][e]``
     - merge
     - Records discarded at the capture and violation FIFOs' read sides and
       cross-tap timeout records, per port and cause
   * - ``ring_lost[r][p]``
     - ring writer
     - Records of port ``p`` lost in ring ``r`` this cycle, 0 to 97
   * - ``queue_drops_valid[p]``, ``queue_drops[p]``
     - port queue ``p``
     - One-cycle pulse with the DROP_QUEUE part of the drops field of the end
       descriptor just offered to the classifier. It is sent only when that
       part is not zero.
   * - ``queue_reset_drop[p]``
     - port queue ``p``
     - One record counted in DROP_RESET
   * - ``xtap_untracked[p]``
     - cross-tap matcher
     - One frame counted in XTAP_UNTRACKED

The unit keeps the last ``queue_drops`` value of each port and subtracts it
from the drops field of the port's next frame update. No other update of the
port can come between the two, because the port queue reports a non-zero part
only for the first record after the port came up again, and the port comes up
only once its previous records have left the queue.

Snapshot
--------

Each entry of the live tables has a one-bit tag, and the unit has a one-bit
epoch. When you write STATS_CMD.SNAPSHOT while no sweep runs, the epoch flips
and a sweep starts over every entry of the four tables. An entry is copied
into the snapshot bank, with the value it had at the flip, by whichever comes
first of the next update of that entry and the sweep. The copy sets the
entry's tag to the epoch, so the entry is copied once. The sweep copies every
entry whose tag differs from the epoch, including entries that no update has
touched across several snapshots.

Every update carries the epoch it was given where it entered the unit. A frame
update takes the epoch as it enters the update queue, and a loss is added to
the accumulator bank of the epoch current in its cycle. Updates of the old
epoch go before the sweep and before any update of the new one, so all four
tables flip at one point between two frames. A sweep step is an update with
zero steps and the current epoch through the same read-modify-write pipeline
as a frame, so the value and tag that it copies include every earlier update
of the entry, whether that update is still in the pipeline or already in the
RAM.

The epoch flips at the end of the cycle after the write of the command.
Every event that reached the unit's inputs up to that cycle is in the
snapshot, and none later. At the block's ports
this means that a snapshot taken while no frame is in flight and no record is
waiting holds exactly the counts of all traffic before it.

STATS_STATUS.BUSY is set from the command until the sweep has copied the last
entry. Then it clears and the STATS interrupt event is raised (IRQ bit 13).
While BUSY is set, the snapshot bank holds a mix of old and new values, and a
new SNAPSHOT command is refused: it changes nothing and sets
STATS_STATUS.STATUS to BUSY (1). An accepted command sets it to OK (0).

A sweep takes two core cycles per row of the largest table (4 x STREAMS
rows of eight bins, 32,768 cycles at full size) plus the cycles that updates
take, because updates go first.

Reading
-------

You select a value by writing STATS_SELECT with the table code, the index
and the counter. The unit reads the snapshot bank and holds the 64-bit value
in a register, within 8 core cycles of the write. A second write of
STATS_SELECT while a value is being fetched starts a fetch of its own, and the
register ends with the value of the later selection. STATS_VALUE_LO and
STATS_VALUE_HI then return its low and high halves from that register, so
the two halves always belong to one value, and you can read them in either
order and more than once. A histogram bin reads as a 32-bit value with
STATS_VALUE_HI zero. An index or counter beyond its table reads as zero.
STATS_STATUS.FETCH is set from the write of STATS_SELECT until the value is
held, and a read of STATS_VALUE_LO or STATS_VALUE_HI in that time returns the
previous value.

Registers
---------

The STATS window starts at 0x3800, and its registers are listed in the
register map under STATS. Addresses in the window that are not listed there
answer SLVERR.

Update rate
-----------

The classifier sends one update per classified frame. The tables are one-port
RAMs, so the unit accepts one update every other cycle, 0.5 frames per cycle
against the 0.22 of eight ports at line rate of 64-byte frames (target 2). A
queue of 16 updates absorbs bursts. While it holds more than 6, the credit to
the checker's arbiter is low and the arbiter holds back end descriptors, so
no update is lost. Losses counted where they happen wait in 16-bit counters
per port and cause (sources of one cause are added), and enter the port table in slots that no frame update
takes. When one of these counters passes a quarter of its range, frames and
losses take turns, so neither path loses an event.

A snapshot flip holds the queue back only briefly. Frames of the old epoch
keep their slots, and a frame of the new epoch waits only while its own
port still has losses of the old epoch. Those losses are then drained
first, with the waiting frame's port preferred, and every slot a frame
waits drains one port, so a flip holds frames back for at most one slot
per port with old losses.

.. list-table::
   :header-rows: 1

   * - Measure
     - Required
     - Result (``make test-stats``, ``make vtest-stats``, seed 1)
   * - Queue fill, updates at 0.224 per cycle with losses of every cause
       and a snapshot
     - below the credit limit, credit never low
     - at most 4 of 16 in both simulators, credit never low

Update pipeline
---------------

Every table is a one-port RAM behind the RAM wrapper's input stage and
registered read select, so a read returns its row three cycles after the
request and a write lands one cycle after it is presented. The input stage
is duplicated per group of eight macros, which keeps each address, enable
and data net within one group. A slot is two cycles. Reads enter the live
bank in the first cycle of a slot and results are written in the second.
The snapshot bank takes copies in the first cycle and host reads in the
second.

.. list-table:: One update, cycle 0 being the first cycle of its slot
   :header-rows: 1

   * - Cycle
     - Stage
     - Work
   * - 0
     - request
     - row address into the live bank's input stage
   * - 1
     - 1
     - the live bank reads the row
   * - 2
     - 2
     - the read select registers the row, and the row addresses of the two
       previous slots are compared with this one
   * - 3
     - 3
     - operand chosen (zero on a clear, the result of the previous slot, the
       result of the slot before that, or the row read), tag compare, low
       halves of the sums
   * - 4
     - 4
     - high halves, result held for the write, copy of the operand presented
       to the snapshot bank
   * - 5
     - write
     - result presented to the live bank, where it lands in cycle 6

The row is read in cycle 1, while the results of the two previous slots land
in cycles 2 and 4. Those two are forwarded: the operand takes the result of
the slot before (distance 1) over that of the slot before that (distance 2),
and both over the row read. An update three or more slots after another of
the same row (distance 3 and above) reads the earlier result from the RAM.
Forwarding carries the whole row with its tags, so a copy decision always
sees the newest tag. A snapshot read returns its value three cycles after it
is issued and lands in the value register a cycle later.

Resets
------

A core reset clears every counter, both banks, the epoch and the tags. The
RAMs are cleared by a sweep that starts when the reset ends and takes two
cycles per row of the largest table. Until it ends, BUSY is set, SNAPSHOT is
refused and the snapshot bank reads zero. A frame update in this time waits
until the sweep has cleared its rows. The port and class rows are cleared in
the first 128 cycles, and the rows of stream s after 8 x (s + 1) cycles. A
frame of a stream not yet cleared holds up the updates behind it, so the
credit to the checker can stay low for up to the whole clear (32,768 cycles
at full size) when such a frame arrives early.
Losses in this time are held and counted after the clear. A receive reset
leaves the counters alone. Frames it cuts off are counted as given
under drops.

Tests
-----

``make test-stats`` and ``make vtest-stats`` run the testbench in
dv/unit/stats, with a C model of the tables. A bound checker
(``ets_stats_rmw_sva``, bound in ``ets_stats_rmw_bind``) replays each table
one update at a time and compares every result, copy decision, copied value
and snapshot read with the pipeline. The unit testbench loads it. The
top-level checker list does not name it yet, so the top-level tests run
without it. The formal
proofs ``stats_rmw.tags``, ``stats_rmw.tags_rows4`` and ``stats_rmw.bins``
check the same properties on tables of two and four rows, as the test plan
describes.

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
   * - same_entry
     - one entry of every table updated in every slot for 4,000 updates
   * - distance
     - two entries alternating at distances of 1 to 5 slots, past the
       forwarding depth of 2 slots, and one stream alternating two bin rows
   * - forward_distances
     - entry 0 of every table touched at slot distances 1, 2 and 3 by two
       frames of one epoch, by an old frame and a new frame that makes the
       copy, by an old frame and the sweep's copy, and by the sweep and a
       new frame after it. A monitor records the distances and the test
       fails unless each of the four pairs is seen at each distance in
       every table
   * - mid_burst
     - a snapshot in a random burst, every entry read back against the model
   * - dr2_alias
     - snapshot, an idle entry, two more snapshots, the entry reads its
       current value
   * - busy
     - a SNAPSHOT during a sweep is refused with status BUSY
   * - end_bins
     - updates in bins 0 and 31 of a stream
   * - saturate
     - a bin set near 2^32 - 1 by the testbench in the RAM model stops there
   * - drops
     - losses of every cause and source on every port in every cycle,
       alongside frame updates, ring-writer losses up to 97 a cycle
   * - queue_split
     - frame updates whose drops field holds a part reported by the port
       queue, split between DROP_SFD and DROP_QUEUE, on every port
   * - rate
     - updates at 0.224 per cycle for 40,000 cycles with a snapshot, the
       credit never low. Bound assertions check that every update of the
       old epoch reaches its row before the sweep and the new epoch's
       updates
   * - reset_mid_traffic
     - a reset under traffic, status read in the first cycle after it, counts
       restart from zero
