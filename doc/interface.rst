Elmshorn-TSN interface specification
====================================

Elmshorn-TSN watches eight XGMII-style receive taps. It timestamps every
frame at its start-of-frame delimiter (SFD), checks it against the port's
gate control list, and writes one capture record per frame into a capture
ring in host memory. A frame that breaks its schedule also produces a
violation record in a second ring and raises the port's alarm line. You
configure the block and read its status through an AXI4-Lite slave. The
rings are written through an AXI4 master that has write channels only.

This document describes what you see at the block's ports and registers.
Unit detail that verification needs is given in the sections on each unit
below.

Clocks and resets
-----------------

.. list-table::
   :header-rows: 1

   * - Clock
     - Frequency
     - Logic
   * - ``core_clk``
     - 533 MHz
     - time base, port queues, classifier, merge, DMA, registers, both AXI ports
   * - ``rx_clk[p]``
     - 156.25 MHz, within 100 ppm
     - receive front end and parser of port ``p``, slave counter, write side of the port's crossing

Each clock has its own active-low reset input. A reset input may be
asserted at any time, and it is released inside the block synchronously
to its own clock. The core reset is also the reset of both AXI interfaces.

What a reset of one domain alone does:

.. list-table::
   :header-rows: 1

   * - Reset
     - Effect
   * - ``core_rst_n``
     - Every register returns to its reset value, so every port is disabled
       and both rings are disabled. Master time restarts at 0 with epoch 0.
       Every port's crossing is flushed on both sides. All AXI ready and
       valid outputs are low while the reset is asserted. The first AXI4-Lite
       transfer may start in the first cycle after the reset is released.
       Host memory is not touched after the reset until you enable a ring
       again.
   * - ``rx_rst_n[p]``
     - Port ``p``'s front end, parser and slave counter restart, and its
       crossing is flushed on both sides. Words on ``rx_data[p]`` are
       ignored while the reset is asserted. In the core the port goes down:
       its complete records drain in order, its unfinished record is removed
       and the port's next record carries the discontinuity flag. If the
       port is still enabled it is activated again once the rx domain is
       back, and the slave counter is brought to master time and given the
       current epoch before any frame is accepted. Other ports are not
       affected.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``core_clk``, ``core_rst_n``
     - in
     - 1
     - core clock and its reset (active low)
   * - ``rx_clk[8]``, ``rx_rst_n[8]``
     - in
     - 8
     - receive clock and reset of each port
   * - ``rx_valid[8]``
     - in
     - 8
     - word valid; a 1 Gb/s link is one valid word in ten
   * - ``rx_data[8][64]``
     - in
     - 8 x 64
     - XGMII data, lane ``i`` in bits ``8i+7:8i``; lane 0 is first on the wire
   * - ``rx_ctrl[8][8]``
     - in
     - 8 x 8
     - XGMII control bit of each lane
   * - ``pps_in``
     - in
     - 1
     - asynchronous 1PPS input
   * - ``pps_out``
     - out
     - 1
     - 1PPS output
   * - ``irq``
     - out
     - 1
     - level interrupt
   * - ``alarm[8]``
     - out
     - 8
     - per-port alarm
   * - ``s_axil_*``
     - 
     - 
     - AXI4-Lite slave, 16-bit address, 32-bit data, ``awprot`` and
       ``arprot`` ignored
   * - ``m_axi_aw*``, ``m_axi_w*``, ``m_axi_b*``
     - 
     - 
     - AXI4 master write channels, 64-bit address, 512-bit data, 4-bit ID
       fixed at 0, no read channels

Receive taps
~~~~~~~~~~~~

The taps follow XGMII coding. A control lane carries /I/ (0x07), /S/
(0xFB), /T/ (0xFD) or /E/ (0xFE). /S/ may appear in any lane and is
followed by six preamble bytes (0x55) and the SFD (0xD5). The frame runs
from the destination MAC address to the end of the FCS and ends at /T/,
which may appear in any lane. Words with ``rx_valid`` low carry nothing.

Time
----

Master time is kept in the core as seconds (48 bits), nanoseconds
(30 bits) and fractional nanoseconds. Records and registers show 16
fractional bits. A 4-bit epoch goes with every time value. Master time is
0 with epoch 0 when the core reset is released and advances by the
increment register every core cycle. At reset the increment is
1.876172608 ns (0x1_E04C_D918 in ns with 32 fractional bits), the period
of a 533 MHz clock. A step adds a signed offset in one cycle and increments
the epoch, which wraps after 15. A new step is refused with status busy
until every active port has seen the current epoch, so at most two epochs
are ever live. Order keys compare the epoch first: of two epochs the later
one is the one that is one to seven steps ahead modulo 16.

Each port runs a slave counter in its receive domain that a digital loop
keeps at master time. The SFD timestamp of a frame is

``t_sfd = S + lane x byte_time - phy_latency``

where ``S`` is the slave time at the receive clock edge that sampled the
word holding the SFD byte and ``lane`` is the SFD byte's lane (0 to 7).
``byte_time`` (0.8 ns at 10 Gb/s, 8 ns at 1 Gb/s) and ``phy_latency`` are
per-port registers in ns with 16 fractional bits. Once a port's loop is
locked and 50 us have passed, every ``t_sfd`` lies within 1.6 ns of the
true arrival time, which is the master time of the sampling edge plus
``lane x byte_time - phy_latency``. A frame stamped while the loop is not
locked carries the unlocked flag.

The frame span is ``[t_sfd - 7 x byte_time, t_sfd + (1 + length) x
byte_time)``, from the first preamble byte to the end of the FCS, with
``length`` the frame length in bytes from the destination address to the
end of the FCS. Every duration is a byte count times ``byte_time``.
The first bit of a frame is the start of its span, ``t_sfd - 7 x
byte_time``. The phase (Q and R), the gate lookup and the gate-closed
verdict are taken at the first bit, while the timestamp fields of the
records hold ``t_sfd``.

Elapsed time since a schedule's base time is a 72-bit count of 1/256 ns.

Records
-------

Every record is a whole number of 32-byte units and starts on a 32-byte
boundary of its ring. Multi-byte fields are little-endian. A record begins
with the same 64-bit word 0:

.. list-table:: Word 0 of every record
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 7:0
     - type
     - 0x01 capture, 0x02 violation, 0x03 step, 0x04 pad
   * - 11:8
     - units
     - record size in 32-byte units
   * - 14:12
     - port
     - receive port
   * - 15
     - 
     - reserved, 0
   * - 19:16
     - epoch
     - epoch of the timestamp
   * - 20
     - unlocked
     - the port's loop was not locked at the SFD
   * - 21
     - discontinuity
     - the port's counts restarted since its previous record in this ring
       (a reset of its receive domain, or a port that went down)
   * - 22
     - truncated
     - fewer bytes captured than the frame length
   * - 23
     - violation
     - the frame has a violation record
   * - 31:24
     - errors
     - bit 0 CRC, 1 runt, 2 jabber, 3 code (/E/ or a bad control
       character), 4 no SFD, 7:5 reserved
   * - 63:32
     - sequence
     - sequence number: 0 for the first capture or step record after the
       core reset, one more for every later capture or step record,
       wrapping at 2^32 (a violation record repeats its capture record's
       number). Numbers are given when the merge emits a record, ahead of
       the trigger and the ring-full check, so a record discarded there
       leaves a gap

Capture record
~~~~~~~~~~~~~~

A capture record is a 32-byte header followed by the first ``captured``
bytes of the frame from the destination address on, padded with zeros to
a multiple of 32 bytes. ``units`` is ``1 + ceil(captured / 32)``.

.. list-table:: Capture header, words 1 to 3
   :header-rows: 1

   * - Word
     - Bits
     - Field
     - Description
   * - 1
     - 47:0
     - sec
     - seconds of ``t_sfd``
   * - 1
     - 63:48
     - frac
     - fractional ns of ``t_sfd`` (1/65536 ns)
   * - 2
     - 29:0
     - ns
     - nanoseconds of ``t_sfd``
   * - 2
     - 30
     - unscheduled
     - no schedule applied (no oper list, or ``t_sfd`` before its base time)
   * - 2
     - 31
     - stream hit
     - the frame matched a stream table entry
   * - 2
     - 45:32
     - length
     - frame length in bytes, destination address to end of FCS
   * - 2
     - 54:46
     - captured
     - bytes captured (the snap length or less)
   * - 2
     - 57:55
     - class
     - traffic class from the PCP map
   * - 2
     - 60:58
     - pcp
     - priority code point (the default PCP for an untagged frame)
   * - 2
     - 61
     - ptp
     - PTP event frame
   * - 2
     - 63:62
     - tags
     - number of VLAN tags, 0 to 2
   * - 3
     - 31:0
     - drops
     - frames of this port lost since its previous capture record. For
       port 0 it also counts step records discarded at a stopped or
       disabled capture ring
   * - 3
     - 43:32
     - vid
     - VLAN ID of the outer tag, 0 when untagged
   * - 3
     - 51:44
     - kinds
     - violation kinds: bit 0 gate closed at the first bit, 1 guard band,
       2 stream early, 3 stream late, 4 cross-tap latency, 5 cross-tap
       timeout, 6 frame error, 7 reserved
   * - 3
     - 63:52
     - stream id
     - stream table id when stream hit is set

Violation record
~~~~~~~~~~~~~~~~

A violation record is 64 bytes (``units`` = 2). Words 0 to 3 repeat the
capture header of the frame, with two differences: the sequence field
holds the capture record's sequence number, and the drops field counts
this port's violation records lost since its previous violation record.
Words 4 to 7 give the details.

.. list-table:: Violation record, words 4 to 7
   :header-rows: 1

   * - Word
     - Bits
     - Field
     - Description
   * - 4
     - 63:0
     - cycle
     - cycle number Q of the first bit
   * - 5
     - 37:0
     - remainder
     - phase R of the first bit in 1/256 ns, ``Q x 256 x C + R = E``
   * - 5
     - 49:48
     - window
     - 0 open, 1 closed, 2 always open, 3 none (unscheduled)
   * - 6
     - 31:0
     - open
     - start of the run that holds the first bit, in ns from the start of
       cycle Q, two's complement (negative when the run began in the
       previous cycle): the open window for kind 0, the closed run for
       kind 1, 0 for kinds 2 and 3
   * - 6
     - 63:32
     - close
     - end of that run in ns from the start of cycle Q; above the cycle
       time when the run continues into the next cycle. Kinds 1 and 2
       with the gate bit the same in the whole cycle give 0 and the cycle
       time; kind 3 gives 0
   * - 7
     - 7:0
     - entry
     - gate control list entry of the first bit
   * - 7
     - 31:16
     - guard
     - guard band of the frame's class in ns
   * - 7
     - 63:32
     - latency
     - cross-tap latency in ns, when a cross-tap kind is set

Step record
~~~~~~~~~~~

A step record (32 bytes, ``units`` = 1) is written to the capture ring
before the first record of a new epoch. Its ``port`` field is 0 and its
``epoch`` field is the new epoch. Every accepted step gets its own step
record, because a step is refused with ``ST_BUSY`` until the record of the
previous step has left the merge. A step record discarded while the capture
ring is stopped or disabled counts as a lost record of port 0.

.. list-table:: Step record, words 1 to 3
   :header-rows: 1

   * - Word
     - Bits
     - Field
     - Description
   * - 1
     - 15:0
     - master frac
     - master time just after the step
   * - 1
     - 63:16
     - master sec
     - 
   * - 2
     - 29:0
     - master ns
     - 
   * - 2
     - 59:30
     - offset ns
     - magnitude of the step offset
   * - 2
     - 60
     - negative
     - the offset was subtracted
   * - 3
     - 15:0
     - offset frac
     - 
   * - 3
     - 63:16
     - offset sec
     - 

Pad record
~~~~~~~~~~

A pad record is 32 bytes with type 0x04, ``units`` = 1 and every other
field 0. The DMA writes one to fill the second half of a 64-byte beat when
it flushes a partial burst. Skip it when you read the ring.

Cross-tap matching
------------------

The cross-tap matcher is not built yet, and no record carries a cross-tap
kind so far. This section fixes the rules it must follow. Up to four pairs
can be set, each with a source port, a sink port, a latency window
[min, max] in ns and a timeout. A frame on the source port enters a
pending ring of 512 entries with its signature, untagged length and
timestamp. A frame on the sink port with the same signature and untagged
length matches the oldest such entry, and its latency is the difference of
the two SFD timestamps. A latency outside [min, max] sets the cross-tap
latency kind on the sink frame's record. A pending entry that is not
matched within the timeout produces a violation record of kind cross-tap
timeout with the source frame's timestamp. Expiry is judged against the
sink port's classified time (the key of the last start token or tick the
classifier took from that port), and against master time only while the
sink port is down.

Either port of a pair can be held back by the merge while the other is
not, so their frames can be classified in either order. A sink frame that
finds no pending entry is kept with its timestamp until the source port's
classified time has passed that timestamp, and every source frame is
checked against these kept sink frames before it enters the pending ring.
A sink frame whose source frame never comes is dropped from the kept list
once the source port's classified time passes its timestamp plus the
timeout. A full index counts the frame as untracked.

Status codes
------------

.. list-table::
   :header-rows: 1

   * - Code
     - Name
     - Meaning
   * - 0
     - OK
     - done
   * - 1
     - BUSY
     - refused, try again later (a step while an older epoch is still live)
   * - 2
     - ZERO_DENOM
     - cycle time denominator is zero
   * - 3
     - NOT_WHOLE_NS
     - cycle time is not a whole number of nanoseconds
   * - 4
     - CYCLE_RANGE
     - cycle time outside 1 to 2^30 - 1 ns
   * - 5
     - LENGTH_RANGE
     - list length outside 1 to 256
   * - 6
     - CHANGE_PAST
     - change time below master time at commit
   * - 7
     - PENDING
     - commit while a change is pending
   * - 8
     - TABLE_FULL
     - stream insert found no free slot
   * - 9
     - DUPLICATE
     - stream key already present
   * - 10
     - NOT_FOUND
     - stream key to delete not present
   * - 11
     - SLVERR
     - a ring write returned SLVERR
   * - 12
     - DECERR
     - a ring write returned DECERR

Registers
---------

.. include:: spec/regs.rst

.. include:: spec/registers.rst

Unit behaviour
--------------

The sections that follow give each unit's behaviour as far as verification
needs it. They name the unit's own interfaces where that makes a rule
easier to state, but every rule can be observed at the block's ports.

.. include:: spec/rx.rst

.. include:: spec/cdc.rst

.. include:: spec/time.rst

.. include:: spec/queue.rst

.. include:: spec/phase.rst

.. include:: spec/gate.rst

.. include:: spec/checker.rst

.. include:: spec/stream.rst

.. include:: spec/stats.rst

.. include:: spec/merge.rst

.. include:: spec/dma.rst

.. include:: spec/ordering.rst
