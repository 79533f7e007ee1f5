Port crossing and port queue
============================

Each receive port reaches the core through two units. ``ets_port_cdc`` carries
start tokens, data words and end descriptors from the port's receive clock into
the core clock, and carries the port's receive configuration the other way.
``ets_port_queue`` turns what arrives into records: it keeps each frame's key,
stores its captured bytes in the port's record buffer, offers start tokens and
end descriptors to the classifier, takes the header line back, and offers
finished records to the merge in frame order. It also runs the port's
activation.

Port crossing
-------------

The crossing holds three asynchronous FIFOs and one configuration bus.

.. list-table:: Crossing storage
   :header-rows: 1

   * - FIFO
     - Entry
     - Depth
   * - Start
     - ``ets_start_t`` (start token, key item or watermark tick)
     - 8
   * - Data
     - 64-bit realigned word, DA in lane 0 of a frame's first word
     - 64
   * - End
     - ``ets_end_t``
     - 16

.. list-table:: ``ets_port_cdc`` ports
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``rx_clk``, ``rx_rst_n``
     - in
     - Receive clock and its synchronous active-low reset
   * - ``rx_rst_n_capture``
     - in
     - Capturing flop of the receive reset synchronizer, asynchronous to both
       clocks, read only through a core synchronizer
   * - ``core_clk``, ``core_rst_n``
     - in
     - Core clock and its synchronous active-low reset
   * - ``wr``
     - ``ets_rx_wr_if.cdc``
     - Receive side: pushes, free counts, ``cfg`` with ``cfg_update``, ``cfg_applied`` from the front end, ``ready``
   * - ``rd``
     - ``ets_rx_rd_if.cdc``
     - Core side: heads and pops, ``cfg_send`` with ``cfg_busy`` and ``cfg_ack``, ``ready``, ``rx_reset``

A push is accepted only while the matching free count is non-zero. The free
counts read zero while ``wr.ready`` is low, and the crossing drops a push made
while ``wr.ready`` is low. On the core side a pop is ignored while its FIFO
shows nothing, so the port queue asserts its pops without waiting for valid.

Configuration crossing
~~~~~~~~~~~~~~~~~~~~~~

The port queue decides a send while ``rd.cfg_busy`` is low and pulses
``rd.cfg_send`` with a value on ``rd.cfg`` from flops in the next cycle. The
crossing passes the send to its bus only while ``rd.cfg_busy`` is still low.
A flush can make the bus busy in that one cycle, and the send is then dropped
and the port queue undoes its decision (see Activation). The value appears on ``wr.cfg`` in the receive domain
with a one-cycle ``wr.cfg_update`` pulse. The front end applies it at the next
frame boundary and answers with a one-cycle ``wr.cfg_applied`` pulse once every
entry of the frames before the change has been pushed. The crossing carries
that pulse back through a second ``ets_sync_bus``, and ``rd.cfg_ack`` pulses
once in the core. ``rd.cfg_busy`` stays high from the send until that
acknowledge, so every acknowledge answers the most recent send.

Because the pulse leaves the front end at least one receive cycle after its
last push, and the acknowledge passes through as many synchronizer stages as
the FIFO pointers, every entry written before the change is readable at the
FIFO heads by the time ``rd.cfg_ack`` pulses. Nothing written under the old
configuration arrives after it. The acknowledge waits for the frame boundary,
so it can take as long as one frame (12.3 µs for a 1,518-byte frame at
1 Gb/s). ``make test-rx-queue`` saw it 19 ns after the front end wrote the end
descriptor of the frame in progress.

A ``wr.cfg_applied`` pulse counts only after the receive side has delivered a
value from the core. Pulses for the fallback to a disabled configuration that
a flush makes, and pulses already under way when a new value arrives, are
ignored. A flush of either domain cancels a transfer in flight, and no
acknowledge is given for it.

Resets
~~~~~~

A reset of either domain flushes both halves of every FIFO and of the
configuration bus, as described in the crossing wrappers' specification.

.. list-table:: Reset behaviour seen at the crossing
   :header-rows: 1

   * - Event
     - Receive side
     - Core side
   * - Receive reset held
     - ``wr.ready`` low, free counts zero, ``wr.cfg`` all zero. The write
       pointers stand still from the first edge of the reset and the drain
       counts below from the second.
     - ``rd.rx_reset`` high within three core cycles of the fall of
       ``rx_rst_n_capture``, with or without a running receive clock.
       ``rx_rst_n`` falls only at the third receive edge after it. Every entry
       written before the reset stays readable and can be popped.
   * - Receive reset released
     - Flush request three cycles later, then ``wr.ready`` high once the core
       has closed the drain, with ``wr.cfg`` still zero
     - ``rd.drain_open`` high once every FIFO has seen the request, then
       ``rd.ready`` and ``rd.rx_reset`` return a few cycles after
       ``rd.drain_close``
   * - Core reset
     - ``wr.ready`` low during the flush, and ``wr.cfg`` returns to zero
       (disabled), with one ``wr.cfg_update`` pulse if it was enabled and no
       acknowledge for it. Both sides clear their pointers and the drain
       counts.
     - Everything empty, ``rd.rx_reset`` high until the flush ends, and no
       drain

``rd.rx_reset`` is high whenever ``rd.ready`` is low, and also while the
receive domain is held in reset. The receive reset is taken from the
capturing flop of the reset synchronizer (``rx_rst_n_capture``), which falls
without a clock, into a two-stage synchronizer, so a port goes down even when
its receive clock has stopped. The receive side keeps writing until
``rx_rst_n`` falls, so the drain does not rely on that level for the final
pointers. It opens only on the receive side's flush request, which comes
after three cycles out of reset and passes the same synchronizer depth as the
pointers.

Drain counts
~~~~~~~~~~~~

The receive side of the crossing keeps two counts for the core, which it
holds over a receive reset and restarts from zero when the crossing becomes
ready. The front end reports each word's losses and admissions from flops,
and the crossing takes its own writes into flops as well, so every input of
the counts comes from a register.

.. list-table:: Drain counts
   :header-rows: 1

   * - Count
     - Grows by
     - Falls by
   * - ``drain_sfd`` (32 bits)
     - ``wr.sfd_lost``, the frames the front end dropped at the SFD or lost
       to a cancelled start in the cycle
     - the ``drops`` field of each end descriptor written
   * - ``drain_cut`` (4 bits)
     - ``wr.sfd_accept``, a frame accepted at its SFD
     - each start token written (ticks and key items excluded)

Neither count falls below zero. The counts cross into the core through
``ets_sync_held``, which samples them in every core cycle in which every FIFO
has seen the receive side's flush request, and the core shows them on
``rd.drain_sfd`` and ``rd.drain_cut`` once ``rd.drain_open`` rises. The counts
stand still from before that request until the core closes the drain, and
the wrapper's bound checker asserts it. The front end's
report flops follow ``wr.ready`` rather than the reset, so the word sampled on
the edge before the reset is still reported on the reset's first edge and
counted on its second, after which the counts stand still. A frame whose SFD
word was sampled before the reset edge is therefore in the counts, and one
sampled on the reset edge or later is not.

Port queue
----------

.. list-table:: ``ets_port_queue`` parameters
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``PORT``
     - 0
     - Port number, used in checker messages

.. list-table:: ``ets_port_queue`` ports
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``clk``, ``rst_n``
     - in
     - Core clock and its synchronous active-low reset
   * - ``master``
     - ``ets_time_if.user``
     - Master time. Only ``now`` is used, for the accept-from time.
   * - ``cfg``
     - in ``ets_port_cfg_t``
     - Port configuration. ``enable`` and ``down_timeout`` act at once, the
       fields sent to the receive side are sampled when the port is enabled.
   * - ``sync_acquired``
     - in
     - The port synchronizer reports that the slave counter holds the master
       epoch and was jammed to master time
   * - ``rd``
     - ``ets_rx_rd_if.queue``
     - Core side of the crossing
   * - ``cls``
     - ``ets_classify_if.queue``
     - Start tokens, key items, ticks and removals, and end descriptors, to the classifier
       on two registered channels; removal reports and header lines back
   * - ``mrg``
     - ``ets_merge_port_if.queue``
     - Record keys, state, watermark and record buffer reads for the merge
   * - ``state``
     - out ``ets_port_state_e``
     - Port state, the same value as ``mrg.state``
   * - ``drops_queue_valid``, ``drops_queue``
     - out
     - One-cycle pulse, from a flop, in the cycle after the queue finishes an
       end descriptor whose drops field holds discarded end descriptors,
       with their number (below)
   * - ``drops_reset_valid``, ``drops_reset``
     - out
     - One-cycle pulse, from a flop, in the cycle after the queue finishes an
       end descriptor whose drops field holds frames cut off by a reset or
       flush, with their number (below)
   * - ``drop_reset``
     - out
     - One-cycle pulse, from a flop, for each frame counted as cut off by a
       reset or flush (below)

Record buffer and record queue
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The record buffer is a one-port RAM of 512 lines of 512 bits. The record queue
has 256 slots, used in order as a ring, and a record's slot number is what the
classifier sees as ``start_slot``, ``end_slot`` and ``hdr_slot``.

A start token leaves the crossing only when the record queue has a free slot
and the buffer has room for one header line and the payload lines of a full
snap, ``1 + ceil(snap_len / 64)`` lines. Otherwise the start FIFO backs up, the
front end sees it full, and it drops frames at the SFD and counts them. The
reservation holds until the merge pops the record, so a record occupies a fixed
number of consecutive lines, wrapping from line 511 to line 0.

.. list-table:: Records held per port
   :header-rows: 1

   * - Snap length (bytes)
     - Lines per record
     - Records at most
   * - 64
     - 2
     - 256
   * - 65 to 128
     - 3
     - 170
   * - 129 to 192
     - 4
     - 128
   * - 193 to 256
     - 5
     - 102

The record's first line is its header line, written by the classifier. Data
word ``w`` of the frame (``w`` from 0) is stored in line ``1 + w / 8`` at bits
``64 * (w mod 8) + 63`` down to ``64 * (w mod 8)``. Lanes after the frame's
last word in its last line read zero. Only ``ceil(captured / 8)`` words are
taken from the data FIFO, and a record counts ``1 + ceil(captured / 64)``
lines.

Start tokens, key items and ticks
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

While the port is up, start tokens and ticks leave the start FIFO in order, at
most one per cycle, into a two-entry stage that drives the start channel
(``cls.start_valid``, ``cls.start``, ``cls.start_slot`` and
``cls.start_remove``) from flops. An item moves to the classifier in every
cycle in which ``cls.start_valid`` and ``cls.start_ready`` are both high, and
``cls.start_ready`` comes from a flop of the classifier. A tick takes no slot,
and its ``start_slot`` has no meaning. The stage withdraws the items it still
holds when the port leaves up (see `Going down`_), so ``cls.start_valid``
can fall without a transfer, but an item that has moved is never withdrawn. The port's watermark
(``mrg.watermark``) is the key (epoch and timestamp) of the last start token or
tick that left the start FIFO. A start token allocates its record in the same
cycle, so its key is offered to the merge from the next cycle on. A tick, like
a start token, leaves only while the record queue and the buffer have room for
a record, and nothing leaves the start FIFO in the cycle after a start token,
except behind a start token with ``key_late`` set (below).

A start token with ``key_late`` set is followed in the start FIFO by its key
items (``is_key`` set): zero or more provisional items (``key_late`` set),
then exactly one final item (``key_late`` clear). Ticks can come between
them, and the next start token comes after the final item. The queue passes
every key item to the classifier on the start channel in its place in that
order, with ``cls.start_slot`` set to the slot of its token, and changes no
field. A key item is not a record and is never taken for a start token. It
takes no slot and no room in the record buffer, and leaves the watermark
alone. It counts in no loss count, neither among the records owed nor among
the orphans, and in no drain count. The idle check pairs start tokens alone
with end descriptors. A key item moves like a start token, in a cycle in
which ``cls.start_ready`` is high. Only its own token, the earlier key items
of its frame and ticks can be ahead of it on the channel, so it never waits
behind the token of another frame.

Behind a ``key_late`` token only ticks and its key items can leave the start
FIFO, and none needs room, so until the final key item has left, the queue
reads the start FIFO without waiting for record room or for the cycle after
the allocation. A key item can therefore leave in the cycle after its token
and be offered a cycle later, and it never waits for the merge. A tick
between them also leaves without record room.

End descriptors and data words
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

An end descriptor is handled in two stages. The end stage takes the
descriptor at the head of the end FIFO once the record it belongs to has
started, that is, once the frame's start token has left the start FIFO. It
sizes the record, adds the pending loss count in two halves, and pops the
descriptor in the cycle that adds the high halves, two cycles after it
reached the head when nothing holds it back. The copy stage then takes the frame's
``ceil(captured / 8)`` data words, packs them into lines and writes each full
or last line. One word is taken per cycle through a one-word holding
register, so a frame of ``n`` words takes about ``n + 2`` cycles after its
end offer. The data FIFO carries no frame boundaries, and a frame's word
count is known only from its end descriptor, so the end stage hands a
descriptor to the copy stage only once the copy of the previous one has
ended. The words of the next frame that are already in the data FIFO stay
there. The end stage can take and size the next descriptor while a copy
runs.

The end descriptor is offered on the end channel (``cls.end_valid``,
``cls.end_desc`` and ``cls.end_slot``) from flops, from the cycle after it is
popped until the cycle in which ``cls.end_ready`` is high, and the next
descriptor can be popped in that cycle at the earliest. It is popped only
after the record's start token, and the final key item of a ``key_late``
token, have moved to the classifier, so it never overtakes them on the way.
It waits for no provisional item other than through the final one. A final
key item that the front end writes with the end descriptor, or that leaves
the crossing in the same cycle, is offered two cycles before the end offer
when the classifier takes it at once, and the end offer then comes three
cycles after the descriptor reached the head of the end FIFO, as for a frame
without key items. Its ``drops`` field is the front
end's count plus the frames that the queue itself discarded since the port's
previous record (see below), saturating at ``2^32 - 1``. A record whose end
descriptor was offered keeps its copy running when the port goes down, and
drains to the merge with its payload.

Header lines
~~~~~~~~~~~~

``cls.hdr_write`` with ``cls.hdr_slot`` and ``cls.hdr_line`` is accepted in
every cycle. The line is written into the buffer two cycles later, ahead of
every other access. The header can be written before or after the record's
last payload line. The record's ``mrg.head_ready`` rises two cycles after
the header write or three cycles after the last payload line write,
whichever is later. The classifier must write exactly one header for each end descriptor
it took, and none for a slot it did not get an end descriptor for.

Merge side
~~~~~~~~~~

.. list-table:: Merge-side signals
   :header-rows: 1

   * - Signal
     - Meaning
   * - ``state``
     - Port state
   * - ``watermark``
     - Key of the last start token or tick taken from the crossing while up
   * - ``head_valid``, ``head_key``
     - The oldest record exists, and its key. ``head_valid`` is low exactly when
       the record queue is empty.
   * - ``head_ready``
     - The oldest record's header line and payload lines are in the buffer
   * - ``head_line``, ``head_lines``
     - The oldest record's header line address and its line count (2 to 5)
   * - ``discontinuity``
     - Flag of the oldest record (see below)
   * - ``next_valid``, ``next_key``
     - The second oldest record exists, and its key
   * - ``pop``
     - Remove the oldest record. Ignored when there is none. The merge must
       pop only a ready record, after it has read all of its lines.
   * - ``rd_req``, ``rd_addr``
     - Read request for one line, held until granted
   * - ``rd_gnt``
     - The buffer port is free for a read in this cycle, whether or not one is
       requested. A request is taken in a cycle with ``rd_gnt`` high.
   * - ``rd_valid``, ``rd_data``
     - The line, exactly two cycles after a request was taken

Every merge-side output leaves a flop with no logic after it. ``head_valid``
and ``next_valid`` are registered from the record count as it stands after the
edge, and ``head_key``, ``next_key`` and ``discontinuity`` from the key window
the same way, so they change in the cycle after an allocation or a pop.
``head_ready``, ``head_line`` and ``head_lines`` are registered from copies of
the three slots from the head, picked by the pops of the current and the last
cycle, so they show a slot's state two cycles late. ``rd_gnt`` is registered
from the header and payload writes of the next cycle, and the record buffer
registers its read data, which gives the read its second cycle. A record's
line and line count are final before its header is written, so both are right
whenever ``head_ready`` is high. The buffer port serves, in order of priority,
a header write, a payload line write and a merge read, so a read waits while
the port writes. Payload writes take at most one cycle in eight.

Activation
~~~~~~~~~~

.. list-table:: Port states
   :header-rows: 1

   * - State
     - The queue
     - Leaves for
   * - Down
     - Discards what reaches it from the crossing and keeps the receive side
       disabled
     - Activating, when ``cfg.enable`` is high, the receive side is idle,
       ``sync_acquired`` is high and the crossing is ready
   * - Activating
     - Has sent the receive configuration with ``enable`` set and
       ``accept_from`` equal to the master time ``T_en`` of the send, offers
       ``T_en`` as its watermark, and takes nothing from the crossing
     - Up on ``rd.cfg_ack``, that is once the front end has applied it, with
       the watermark set to ``T_en``. Down when ``cfg.enable`` or
       ``sync_acquired`` falls, or the crossing is lost.
   * - Up
     - Takes start tokens, key items, ticks, data and end descriptors
     - Draining when ``cfg.enable`` falls, when ``rd.rx_reset`` is high, or
       when the start FIFO has shown nothing for
       ``cfg.down_timeout`` cycles (zero disables the timeout)
   * - Draining
     - Removes started records, lets complete records drain, discards what
       reaches it from the crossing
     - Down once the record queue is empty

``sync_acquired`` is the synchronizer's ``synced``. It falls within about
20 core cycles when the port's receive clock stops, and rises again only once
the slave has been jammed back to master time after the clock runs, so a port
is never activated with ``accept_from`` above the time its slave will stamp
frames with. The time base specification gives the bounds. An activation in
progress is given up when ``sync_acquired`` falls, because the enabling
configuration may not have reached a receive side whose clock stopped, and
the port would otherwise offer ``T_en`` to the merge until the clock runs
again. Frames that the receive side writes under that configuration reach a
port that is down and are counted in DROP_QUEUE.

A send that the crossing drops because its bus turned busy in the cycle of the
send returns the queue to down and to the disabling handshake (quiet state
disable) in the next cycle. Only a flush can do this, and the flush needs that
handshake again anyway.

The receive configuration is built from ``cfg`` with ``snap_len`` clamped to 64
to 256 bytes. Changes to the fields sent to the receive side take effect at the
next activation, so you disable and enable the port to change them. After a
timeout the port comes back by itself while ``cfg.enable`` stays high.

The receive side counts as idle once the queue has sent it a configuration with
``enable`` clear, had that send acknowledged, and then drained the crossing.
The acknowledge guarantees that the front end has stopped and that all it wrote
before is readable, so draining needs no timeout. The queue discards start
tokens, key items and ticks, and end descriptors with their data words, until no start
token is left and neither an end descriptor nor the data words of the one in
progress are there. If the crossing is then empty and every start token it took
was matched by an end descriptor, the receive side is idle. Otherwise the
crossing holds pieces that no frame can complete (an end descriptor short of
data words, data words with no end descriptor, or a start token or end
descriptor without its partner), and the queue empties all three FIFOs and
checks again. This idle check runs after every reset and after every change to
down, so a port is enabled again only with an empty crossing and a front end
that starts from a frame boundary.

Going down
~~~~~~~~~~

When the port leaves up, every record whose end descriptor has not been stored
(a started record) is removed, from the youngest. A record whose final key item
has not moved to the classifier is always a started record, because its end
descriptor waits for that item. A removed record whose
start token was still waiting in the offer stage goes in one cycle, and the
classifier never sees it. A removed record whose start token has moved to
the classifier is removed by a removal item on the start channel
(``cls.start_remove`` high, with the record's slot in ``cls.start_slot``),
which therefore travels behind the token and behind the key items of that
token that have moved. A key item, provisional or final, that has not moved
when the port leaves up is withdrawn with the offer stage or discarded from
the crossing, so the classifier never gets a key item after the removal item
of its slot, nor for a slot whose token it never saw. Where the classifier
still holds the token when the removal item arrives, the key items that
followed the token belong to the same removal. The classifier accepts a removal
item in every cycle, whatever ``cls.start_ready``, and the queue sends one
every other cycle at most. The classifier answers every removal item with one
``cls.remove_done`` pulse, with ``cls.remove_discarded`` high when it
dropped the token before taking it, and the port goes down only once every
removal item has been answered. Records whose end descriptor was stored
drain to the merge as usual, and the classifier still gets their end
descriptors and writes their headers.

Every removed record is counted once, by the queue, as a frame cut off by
the reset (below), whether the classifier retired its frame or discarded its
token. The report back only closes the removal.

While the port is draining or down, the queue discards what reaches it from
the crossing: start tokens, key items and ticks, and each end descriptor with
its data words. Each discarded end descriptor adds one plus its own ``drops`` field to
the drop count carried by the port's next end descriptor, so a removed record
is counted once, when its end descriptor is discarded.

Losses for the statistics
~~~~~~~~~~~~~~~~~~~~~~~~~

The queue counts the end descriptors it discards while draining or down, and
reports that number with ``drops_queue`` when the port's next end descriptor
is finished and takes it. The number saturates at ``2^32 - 1`` like the drops
field.

The queue also keeps the number of records whose start token it took and
whose end descriptor it has neither finished nor discarded (owed records),
and the number of start tokens it discarded while draining or down whose end
descriptor it has not discarded yet (orphans). End descriptors arrive in frame
order, and every owed record started before any start token was discarded, so
a discarded end descriptor belongs to an owed record while one is left, and
otherwise to an orphan.

After a receive reset the queue reads the crossing to its end (see Drain
below). When the drain closes, every owed record and orphan left is a frame cut
off by the reset, because its end descriptor was never written. So are the
frames the front end had accepted without writing their start token, which the
crossing hands over with the drain (``rd.drain_cut``). These frames are counted
once each in ``drop_reset``, at one a cycle, and are added to the pending
count carried by the port's next end descriptor. The front end's count of
frames dropped at the SFD that no end descriptor had carried yet
(``rd.drain_sfd``) is added to the pending count as well. A forced flush by
the idle check counts the same way.

``drops_reset`` gives, with ``drops_queue``, the part of the next end
descriptor's drops field that was cut off by a reset or flush, so the
statistics can leave both parts out of DROP_SFD.

Drain
~~~~~

While ``rd.rx_reset`` is high the port is draining or down, and the queue
discards what the crossing shows: start tokens, key items and ticks, and end
descriptors with their data words. Once ``rd.drain_open`` is high the receive side has stopped for
good and the crossing shows everything that was written before the reset.
When the start and end FIFOs are then empty and no end descriptor or payload
copy is in work, the queue pops the data words left (those of the frame cut
off by the reset) and pulses ``rd.drain_close``, in the cycle in which it
counts the frames above. The crossing then completes its flush.

Discontinuity flag
~~~~~~~~~~~~~~~~~~

A record's discontinuity flag is set in the first record allocated after any
of these:

* a core reset,
* a receive reset, or any loss of the crossing (``rd.rx_reset``),
* a forced flush of the crossing during the idle check.

The flag marks a gap in which the port did not receive. Every frame lost
around it is counted in the drops field, so the drops field of a flagged
record is exact. Disabling and enabling the port, a timeout, and backpressure
set no flag.

Resets
~~~~~~

A receive reset alone takes an up port to draining within a few core cycles
of the reset. Complete records drain in order, started records are removed,
the crossing is drained as described above, and the next record carries the
discontinuity flag and every frame lost. The receive configuration
restarted at zero, so the port goes through down and activating again, and it
comes up only after a new acknowledge and with ``sync_acquired`` high.

A core reset alone empties the queue and clears the crossing without a drain. The receive side
returns to a disabled configuration. Every port comes up down, with the queue
empty, no start token or end descriptor offered, and ``head_valid`` low in the
first cycle after the reset ends. A ``pop`` or ``rd_req`` in that cycle is
harmless: a pop with no record is ignored and a read is granted with
meaningless data.

Assumptions on the front end
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The queue relies on these properties of the front end:

* Every frame written to the crossing has exactly one start token and one end
  descriptor, and all its data words are pushed before its end descriptor.
* A start token with ``key_late`` set is followed by zero or more
  provisional key items and exactly one final key item, with only ticks
  between them, and the next start token is written after the final item.
  The bound checker asserts this where the queue reads the start FIFO. A
  final key item written after its frame's end descriptor only delays the
  end offer, but it must come, because the end descriptor waits for it
  while the port is up.
* Pushes are gated with ``wr.ready``. When ``wr.ready`` falls, a frame in
  progress is abandoned and nothing more of it is written.
* ``wr.cfg_applied`` pulses only for an applied configuration, and only in a
  receive cycle after every entry of the frames stamped before the change has
  been pushed.
* Nothing is pushed from a receive reset until the front end has applied an
  enabling configuration from the core. A core reset that closely follows a
  receive reset clears the crossing instead of draining it, and it loses no
  count only because of this. The crossing's bound checker asserts it
  (``quiet_after_rx_reset_a`` in ``ets_port_cdc_sva``).

Verification
------------

``make test-queue`` runs ``dv/unit/queue/tb_queue.sv`` in the simulator of
record, and ``make vtest-queue`` runs the same testbench in Verilator with
coverage. The testbench drives the crossing's receive side with a front-end
model on a 156.234 MHz clock (100 ppm below 156.25 MHz) and models the
classifier and the merge. It checks every record against its own list of the
frames it wrote: key, length, captured bytes, payload words, the pairing of
end descriptor and start token, line count, key order, and the drop field,
which must equal the frames lost since the previous record across every
receive reset and flush (only the first record after a core reset is checked
against a bound, because the core reset restarts the count). It covers activation waiting for the synchronizer,
line-rate 64-byte frames, merge backpressure filling the record buffer (170
records at a 128-byte snap) and the record queue (256 records at a 64-byte
snap), snap lengths of 64, 128 and 256 bytes (also clamped from
32 and 300) with 1,518-byte frames at 10 Gb/s and 1 Gb/s, start tokens written
early in the frame and at its end, a classifier that takes start tokens slowly
and end descriptors at once, header writes meeting payload line writes, ticks,
disable under traffic and during activation, the timeout, a receive reset alone
with several unfinished records, a start token discarded while draining whose
frame an rx reset cuts off (one reset drop, the flag on the next record, and
every lost frame counted), a core reset alone (with the front end
abandoning or finishing its frame), accesses in the first cycle after each
reset, and a disable sent while a 1,518-byte frame is in progress at 1 Gb/s,
whose acknowledge and the next activation must come after that frame's end
descriptor. It then sweeps short receive resets (one or two receive
cycles), through a model of the top's receive reset path, over 48 core cycles
around an enable and around a disable under traffic, and makes the
configuration bus busy in exactly the cycle of an enabling and of a disabling
send. No configuration may reach a busy bus, and the port must come up again
with every frame accounted. Last, the receive clock stops while the port is
activating and ``sync_acquired`` falls: the port must return to down at once,
stay down until ``sync_acquired`` rises again, and then come up with every
frame accounted. The case that makes the bus busy forces a signal
inside the crossing, so the gate-level build of the testbench leaves it out.

Frames with late stream keys have cases of their own. The front-end model
sets ``key_late`` on a share of its frames. For each it writes up to three
provisional key items, each only with a start FIFO entry to spare beyond the
final item's, within the frame and, where the final item comes late, after
the end descriptor, with ticks between them. It writes the final key item
before the end descriptor, in the same receive cycle, or a few receive
cycles after it, with ``key_same`` set and the last provisional key on a
random half of the frames that had a provisional item. It reserves two start
FIFO entries for such a frame at the SFD. The classifier model checks that
every key item arrives once, unchanged and in order for a context it holds
whose token has ``key_late`` set and whose final item has not come, that
every provisional item written arrives before the final one, that no end
descriptor of such a context is offered before its final item was taken, and
that every record of a ``key_late`` frame had exactly one final item. The
bound checker asserts the same on the start channel, and also that a final
item with ``key_same`` set follows a provisional item of its slot.

.. list-table:: Late key cases of ``make test-queue``
   :header-rows: 1

   * - Case
     - Stimulus and check
   * - Late keys under traffic
     - 60 % of frames ``key_late`` at 10 Gb/s and 1 Gb/s, zero to three
       provisional items and the final item placed at random, a classifier
       that takes start items slowly, and a merge that stalls until the start
       FIFO is full. Records with zero, one, two and three provisional items
       must occur, and ticks must reach the classifier between the
       provisional and the final items of a frame. Then, with every frame
       ``key_late``, a classifier that takes nothing for a while and then
       everything, and a merge that stalls until the start FIFO is full. Over
       the whole run at least one key item must leave the crossing in the
       cycle after its token, and one with the record buffer full.
   * - Latency
     - A classifier that takes everything at once and one frame at a time,
       first without key items, then with up to three provisional items and
       the final item written with the end descriptor, then before it. The
       end offer must come no later after the end descriptor reaches the
       head of the end FIFO with key items than without them (three
       cycles), and the final item must be offered before it.
   * - Removals
     - 24 times, the port is taken down by an rx reset, by a disable, or by
       a disable that the front-end model answers by abandoning its frame
       (a forced flush), with every frame ``key_late``, up to three
       provisional items, and the final item before, with or after the end
       descriptor. Removal items must meet contexts before any key item,
       after a provisional item and after the final item, and every frame
       must be in a record or counted.

The drain has cases of its own. After each, the testbench checks that every
frame it skipped is in DROP_QUEUE or DROP_RESET, that the part of the drops
fields reported with ``drops_reset`` equals the DROP_RESET pulses, and that
the rest of the drops fields are its own frames dropped at the SFD.

.. list-table:: Drain cases of ``make test-queue``
   :header-rows: 1

   * - Case
     - Stimulus
   * - Full start FIFO
     - A classifier that takes no start token fills the offer stage and the
       start FIFO, frames are dropped at the SFD, then an rx reset. The
       crossing must be empty when the drain closes.
   * - SFD drops and end descriptors waiting
     - A classifier that takes no end descriptor backs the end FIFO up, so
       frames are dropped at the SFD and their count waits with started
       records whose end descriptors are in the crossing. The rx side must
       hold its count over the reset.
   * - Second rx reset
     - An rx reset two cycles after the first ends, and a third once the
       queue has closed the drain but before the flush has finished.
   * - Core reset
     - A core reset with the start FIFO full, and one during a drain while
       the rx reset is still held. DROP_RESET must not move.
   * - Stopped rx clock
     - The rx clock stops, low, with the start FIFO full, once without and
       once with its reset. Without the reset the tokens are taken and the
       port stays up. With it the port goes down and the start FIFO is read
       while the clock stands still, and the drain closes only once it runs.
   * - Swept rx resets
     - Sixteen rx resets, each asserted between rx edges 0.3 to 5.8 ns after
       the front-end model has set up a push of a start token, data word or
       end descriptor, so that the push lands on the first edge of the reset.
   * - Forced flush
     - The idle check finds a start token whose frame the front-end model
       abandoned, flushes the crossing and counts the frame in DROP_RESET.

``make test-queue`` runs the testbench twice, the second time from a random
start state of the queue's flops.

A conforming front end never leaves pieces of a frame in the crossing, so at
the top level only fault injection reaches the forced flush. The top-level
test ``drain_idle_flush`` keeps one start token or end descriptor out of a
port's crossing FIFO from the testbench, then disables and enables the port,
and checks the counts, the next record and the flag against the reference
model.

``make test-rx-queue`` and ``make vtest-rx-queue`` run
``dv/unit/queue/tb_rx_queue.sv``, which connects the real front end, the
crossing and the queue and drives XGMII words. It checks the length, captured
bytes, payload and order of every record and its drop field, and covers
activation under 10 Gb/s traffic, a disable and enable under back-to-back
traffic in which /T/ and the next /S/ always share a word, and a disable in the
middle of a 1,518-byte frame at 1 Gb/s, after which the frame must be counted
once in the next record. It then asserts twelve rx resets between rx edges
under 10 Gb/s traffic, so that the reset's first edge samples the word holding
a frame's SFD, or comes one, two or 12 to 20 rx cycles after it. The first
record after each reset must count exactly the frames whose SFD word was
sampled before that edge, and over all twelve the cut part of the drops fields
must equal the reset drops.

Known limitations
~~~~~~~~~~~~~~~~~

* A receive clock that stops keeps a port in down until it runs again, and so
  does a tap that stops sending words in the middle of a frame, because the
  front end applies the disabling configuration only at a frame boundary.
* Payload lines beyond a frame's snap reservation cannot occur with a
  conforming front end. If an end descriptor claims more captured bytes, the
  extra words are taken and dropped, and the line count is capped at the
  reservation.
