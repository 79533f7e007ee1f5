Elmshorn-TSN interface specification
====================================

Elmshorn-TSN watches eight XGMII-style receive taps. It timestamps every
frame at its start-of-frame delimiter (SFD), checks it against the port's
gate control list, and writes one capture record per frame into a capture
ring in host memory. A frame that breaks its schedule also produces a
violation record in a second ring and raises the port's alarm line. You
configure the block and read its status through an AXI4-Lite slave. The
rings are written through an AXI4 master that has write channels only.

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
asserted at any time and for any length, also while its clock is stopped.
Inside the block a flop catches the input without a clock, and the domain's
reset then asserts and releases on its own clock edges, in the same edge for
every unit of the domain. The core reset is also the reset of both AXI
interfaces.

Cycles of a reset are counted in edges of the domain's own clock. Edge 1 of
an assertion is the first rising edge after the reset input falls, and edge
1 of a release is the first rising edge at which the input is high again.
Drive a reset input away from the rising edge of its clock, so that both are
defined.

.. list-table:: Reset latency at the ports
   :header-rows: 1

   * - Event
     - Edge
   * - ``core_rst_n`` falls: every AXI4 and AXI4-Lite ready and valid output
       goes low
     - at once, with no clock edge
   * - Every core register takes its reset value
     - edge 4 of the assertion
   * - ``core_rst_n`` rises: AXI4-Lite ``awready``, ``wready`` and ``arready``
       may go high
     - after edge 4 of the release
   * - First AXI4-Lite address handshake, for a valid raised in the first
       cycle after the release
     - edge 5 of the release
   * - Master time is 0, and it advances by one increment at every later edge
     - edge 4 of the release
   * - ``rx_rst_n[p]`` falls: the core starts taking port ``p`` down
     - edge 3 of ``core_clk`` after the fall, also while ``rx_clk[p]`` is
       stopped
   * - Every register of port ``p``'s receive side takes its reset value
       (edge R under Resets and flushes of a crossing)
     - edge 4 of the assertion, in ``rx_clk[p]``
   * - ``rx_rst_n[p]`` rises: port ``p``'s receive side runs again
     - edge 5 of the release, in ``rx_clk[p]``

A unit runs normally in edges 1 to 3 of an assertion, so the words on
``rx_data[p]`` sampled at those edges are taken as before the reset. An AXI
transfer cannot complete in them, because the ready and valid outputs are
already low.

What a reset of one domain alone does:

.. list-table::
   :header-rows: 1

   * - Reset
     - Effect
   * - ``core_rst_n``
     - Every register returns to its reset value, so every port is disabled
       and both rings are disabled. Master time restarts at 0 with epoch 0.
       Every port's crossing is cleared on both sides, and rx words are
       ignored until you enable the port again. Every AXI and AXI4-Lite ready
       and valid output is low from the moment the reset input falls until
       edge 4 of its release, so no transfer of either interface completes
       in that time. The records held in the block, its counters and the
       statistics are lost. The unit windows (stream table, cross-tap matcher
       and statistics) are reset with the rest. An AXI4-Lite valid may be
       raised in the first cycle after the reset is released, and it is
       taken at edge 5 of the release. Host memory is not touched after the
       reset until you enable a ring again.
   * - ``rx_rst_n[p]``
     - Port ``p``'s front end, parser and slave counter restart, and the
       core drains the port's crossing. Words on ``rx_data[p]`` are
       ignored from edge 4 of the assertion until the port has been
       activated again. In the core the port goes down:
       its complete records drain in order, its unfinished records are
       removed and the port's next record carries the discontinuity flag. If the
       port is still enabled it is activated again once the rx domain is
       back, and the slave counter is brought to master time and given the
       current epoch before any frame is accepted. Other ports, both AXI
       interfaces and the registers are not affected, and the frames lost
       are accounted as given under Losses.

Resets and flushes by register
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The block has no software reset. The register commands below each clear or
empty one part of it, and nothing else. Statistics, the stream table, the
schedules, the sequence number and master time are cleared only by the core
reset.

.. list-table::
   :header-rows: 1

   * - Command
     - Effect
   * - Port disable (``PORT_CTRL.ENABLE`` clear, ``PORT_CMD.APPLY``)
     - The port goes from up to draining and then down, at the time given
       under Port disable timing. Its complete
       records drain in order and its started records are removed. The
       front end takes the disabling configuration at the next frame
       boundary, so a frame past its SFD is still written. Its end
       descriptor, and every other one that reaches the port queue after the
       port left up, is discarded and counted in DROP_QUEUE. The next record
       carries no discontinuity flag. A disable also clears a discontinuity
       flag that no record has carried yet. The slave counter keeps running,
       and the port's counters and schedule are kept.
   * - Port down timeout (``PORT_DOWN_TIMEOUT``)
     - As a disable, when no start token or tick has been at the head of the
       port's start FIFO for that many core cycles. The port comes up again
       by itself while it stays enabled, once its receive clock runs and its
       slave counter has been brought back to master time.
   * - Forced flush of a crossing
     - Run by the port queue's idle check before an activation, when the
       crossing holds pieces of frames that cannot complete. It is counted
       as given under Resets and flushes of a crossing, and the port's next
       record carries the discontinuity flag.
   * - Ring disable (``RING_CTRL.ENABLE`` clear, ``RING_CMD.APPLY``)
     - As given under Rings that are disabled.
   * - Ring enable
     - Once every burst issued before the disable has its response, head
       and the write position return to 0 and the status to OK.
   * - Ring restart (``RING_CMD.RESTART``)
     - A stopped ring starts again from its committed head once none of its
       bursts is outstanding, with its status back at OK. Its pending loss
       counts go into the next record of each port. A restart while the ring
       is not stopped has no effect.
   * - Pair apply (``XTAP_CMD.APPLY``)
     - Empties the pair's pending ring and kept list without records, and
       leaves its counters as they are.
   * - Continuous mode (``TRIG_CTRL.TRIGGERED`` clear, ``TRIG_CMD.APPLY``)
     - Every record on which the capture FIFO's read side has not decided
       passes, including records that a fire has marked for discard.
   * - Statistics snapshot (``STATS_CMD.SNAPSHOT``)
     - Copies the counters into the snapshot bank and clears nothing.

Port disable timing
~~~~~~~~~~~~~~~~~~~

Count ``core_clk`` cycles from the first cycle in which ``s_axil_bvalid``
is high for the ``PORT_CMD`` write that applies a cleared
``PORT_CTRL.ENABLE`` (cycle 0). The port queue sees the cleared enable in
cycle 1 and takes no start token from then on. An end descriptor that the
port queue finishes in cycle 1 or earlier gives its frame a capture record.
The port leaves up at the start of cycle 2, and an end descriptor finished
in cycle 2 or later is discarded and counted in DROP_QUEUE.

The port queue finishes an end descriptor once the descriptor and the
frame's data words have crossed from the receive domain and been copied
into the record buffer. That time is not seen at the ports: it depends on
the phase between ``rx_clk[p]`` and ``core_clk`` at the crossing, on the
captured length, and on when the classifier takes the frame's start token.
So when a frame's end descriptor is written shortly before cycle 0, whether
the frame gets its record or counts in DROP_QUEUE is not fixed by this
rule. A frame whose SFD word is sampled after the front end took the
disabling configuration is not received and is in neither count.

AXI bursts cut by a core reset
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The core reset is the reset of the AXI4 master, so the interconnect and the
memory behind it must be reset with it, as the AXI protocol requires of an
interface reset. A write burst whose address was accepted before the reset
but whose data beats or response had not all been exchanged is abandoned:
the block sends no further beat of it, takes no response for it, and never
counts the records it carried as written. Beats already accepted by the
memory may have been written. Any response that the memory returns for such
a burst after the reset is a protocol error on the memory's side, because
``bready`` stays low until the block issues a new burst. After the reset
every ring is disabled, and the first burst after you enable a ring starts
at its base with a new address phase.

Ports
-----

Every port of ``ets_top`` is listed below. The ports of a receive tap are
vectors with bit or element ``p`` for port ``p``. Inputs of the AXI
interfaces are sampled on ``core_clk``, and the inputs of tap ``p`` on
``rx_clk[p]``.

.. list-table:: Clocks, taps and status
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``core_clk``
     - in
     - 1
     - core clock, 533 MHz
   * - ``core_rst_n``
     - in
     - 1
     - core reset, active low, also the reset of both AXI interfaces
   * - ``rx_clk``
     - in
     - 8
     - receive clock of each port, 156.25 MHz
   * - ``rx_rst_n``
     - in
     - 8
     - receive reset of each port, active low
   * - ``rx_valid``
     - in
     - 8
     - word valid. A 10 Gb/s link holds it high, a 1 Gb/s link raises it
       for one word in ten
   * - ``rx_data``
     - in
     - 8 x 64
     - XGMII data, lane ``i`` in bits ``8i+7:8i``. Lane 0 is first on the
       wire
   * - ``rx_ctrl``
     - in
     - 8 x 8
     - XGMII control, bit ``i`` for lane ``i``
   * - ``pps_in``
     - in
     - 1
     - 1PPS input, asynchronous, rising edge timestamped
   * - ``pps_out``
     - out
     - 1
     - 1PPS output, from a flop
   * - ``irq``
     - out
     - 1
     - interrupt, active high level, from a flop
   * - ``alarm``
     - out
     - 8
     - alarm line of each port, active high

.. list-table:: AXI4-Lite slave
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``s_axil_awvalid``, ``s_axil_awready``
     - in, out
     - 1
     - write address handshake
   * - ``s_axil_awaddr``
     - in
     - 16
     - byte address, bits 1:0 ignored
   * - ``s_axil_awprot``
     - in
     - 3
     - ignored
   * - ``s_axil_wvalid``, ``s_axil_wready``
     - in, out
     - 1
     - write data handshake
   * - ``s_axil_wdata``
     - in
     - 32
     - write data
   * - ``s_axil_wstrb``
     - in
     - 4
     - byte strobes, honoured for every register
   * - ``s_axil_bvalid``, ``s_axil_bready``
     - out, in
     - 1
     - write response handshake
   * - ``s_axil_bresp``
     - out
     - 2
     - 00 (OKAY) or 10 (SLVERR)
   * - ``s_axil_arvalid``, ``s_axil_arready``
     - in, out
     - 1
     - read address handshake
   * - ``s_axil_araddr``
     - in
     - 16
     - byte address, bits 1:0 ignored
   * - ``s_axil_arprot``
     - in
     - 3
     - ignored
   * - ``s_axil_rvalid``, ``s_axil_rready``
     - out, in
     - 1
     - read data handshake
   * - ``s_axil_rdata``
     - out
     - 32
     - read data, zero with SLVERR
   * - ``s_axil_rresp``
     - out
     - 2
     - 00 (OKAY) or 10 (SLVERR)

The cycles from an AXI4-Lite handshake to its response, for a register and
for a unit window, are given in the access latency table of the register
block's bus interface below.

.. list-table:: AXI4 master, write channels only
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``m_axi_awvalid``, ``m_axi_awready``
     - out, in
     - 1
     - write address handshake
   * - ``m_axi_awid``
     - out
     - 4
     - always 0
   * - ``m_axi_awaddr``
     - out
     - 64
     - burst address, ring base plus a multiple of 64
   * - ``m_axi_awlen``
     - out
     - 8
     - beats less one, 0 to 15. A burst never crosses a 1 KB boundary
   * - ``m_axi_awsize``
     - out
     - 3
     - always 6 (64 bytes a beat)
   * - ``m_axi_awburst``
     - out
     - 2
     - always 01 (INCR)
   * - ``m_axi_awcache``
     - out
     - 4
     - always 0010 (normal, non-cacheable, non-bufferable)
   * - ``m_axi_awprot``
     - out
     - 3
     - always 000
   * - ``m_axi_wvalid``, ``m_axi_wready``
     - out, in
     - 1
     - write data handshake
   * - ``m_axi_wdata``
     - out
     - 512
     - beat data, byte ``i`` of the beat in bits ``8i+7:8i``
   * - ``m_axi_wstrb``
     - out
     - 64
     - all ones, except the first beat after a restart from the middle of a
       beat, which has only its upper 32 bytes enabled
   * - ``m_axi_wlast``
     - out
     - 1
     - last beat of a burst
   * - ``m_axi_bvalid``, ``m_axi_bready``
     - in, out
     - 1
     - write response handshake
   * - ``m_axi_bid``
     - in
     - 4
     - not checked
   * - ``m_axi_bresp``
     - in
     - 2
     - OKAY commits the burst's records. Any other value stops the burst's
       ring: SLVERR reports ``SLVERR``, and DECERR, or EXOKAY, which a memory
       must not return for this write, reports ``DECERR``

The master has no read channels. The data beats of each burst start only
after its address is accepted, and bursts follow in address order. Every
AXI and AXI4-Lite ready and valid output is low from the moment
``core_rst_n`` falls until edge 4 of its release. ``pps_out``, ``irq`` and
``alarm`` keep their values through edges 1 to 3 of the core reset and are
low from edge 4 on, until the units drive them again after the release.
After power-up they have no defined value until edge 4 of the first core
reset.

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
0 with epoch 0 at edge 4 of the core reset's release, as given under Clocks
and resets, and advances by the increment register every core cycle. At
reset the increment is 1.876172608 ns (0x1_E04C_D918 in ns with 32
fractional bits), the period of a 533 MHz clock. A step adds a signed offset in one cycle and increments
the epoch, which wraps after 15. A new step is refused with status busy
until every active port has seen the current epoch and the previous step's
record has left the merge, so at most two epochs are ever live. Order keys compare the epoch first: of two epochs the later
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
     - step lost
     - capture and step records: a step record was lost since the
       previous capture or step record written to the ring (see Losses);
       0 in violation and pad records
   * - 19:16
     - epoch
     - epoch of the timestamp
   * - 20
     - unlocked
     - the port's loop was not locked at the SFD
   * - 21
     - discontinuity
     - the port did not receive for a while since its previous capture
       record (a core reset, a receive reset or a forced flush of its
       crossing, see Resets and flushes of a crossing). A violation record
       repeats the flag of its frame's capture header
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
     - no schedule applied (no oper list, or the first bit before its base
       time)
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
     - frames of this port lost since its previous capture record, as
       given under Losses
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
this port's violation records lost since its previous violation record. It
never includes the frame's own drops field, which only the capture record
carries. Words 4 to 7 give the details.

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
     - 39:38
     - window
     - window kind at the first bit: 0 open, 1 closed, 2 always open,
       3 none (unscheduled)
   * - 5
     - 41:40
     - last window
     - window kind at the last bit, same encoding
   * - 5
     - 63:42
     - last close
     - for last window 0 or 1, the end of the run that holds the last bit
       minus the last bit's phase x_l, in whole ns, saturated at
       2^22 - 1; 0 for last window 2 and 3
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
     - 15:8
     - last entry
     - gate control list entry of the last bit, 0 for last window 3
   * - 7
     - 31:16
     - guard
     - guard band of the frame's class in ns
   * - 7
     - 63:32
     - latency
     - cross-tap latency in ns, when a cross-tap kind is set

The last bit is the end of the FCS, at elapsed time E + D, where E is the
first bit's elapsed time and D = floor((8 + L) x b / 256) the duration in
1/256 ns (see the checker's Verdicts section). Its phase (Q_l, R_l) satisfies
Q_l x 256 x C + R_l = E + D with R_l < 256 x C, against the same port, bank,
base time and cycle time C as the first bit, and its gate lookup uses the same
bank and class. The last bit's phase in whole ns is x_l = floor(R_l / 256).
The last window, last entry and last close are the gate engine's result for
x_l, with close_l the end of its run in ns from the start of cycle Q_l, so
last close = close_l - x_l. A class closed in the whole cycle gives
close_l = C. Note that a frame
whose end runs past a pending schedule switch reports the old schedule's
last-bit result, while its guard verdict still follows the switch rule. An
unscheduled frame reports last window 3, last entry 0 and last close 0. Words
0 to 3 do not depend on the last-bit result. A cross-tap timeout record
carries no last-bit result, and its last window, last entry and last close
are 0 like its other unlisted fields.

Step record
~~~~~~~~~~~

A step record (32 bytes, ``units`` = 1) is written to the capture ring
before the first record of a new epoch. Its ``port`` field is 0 and its
``epoch`` field is the new epoch. Every accepted step gets its own step
record, because a step is refused with ``ST_BUSY`` until the record of the
previous step has left the merge. A step record lost at a stopped or
disabled capture ring, or in a failed burst, is counted in
``TRIG_STEPS_LOST`` and sets the step lost bit of the next capture or step
record written, whatever its port (see Losses). It is in no drop field.
In word 0 of a step record, the type, units, epoch, step lost and sequence
fields are set as given above, and every other field is 0.

.. list-table:: Step record, words 1 to 3
   :header-rows: 1

   * - Word
     - Bits
     - Field
     - Description
   * - 1
     - 15:0
     - master frac
     - master time one core cycle after the step took effect, that is the
       stepped time plus one increment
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
   * - 2
     - 63:61
     - reserved
     - 0
   * - 3
     - 15:0
     - offset frac
     - 
   * - 3
     - 63:16
     - offset sec
     - 

The offset fields hold the offset as requested, also when a backward step
was clamped at zero.

Pad record
~~~~~~~~~~

A pad record is 32 bytes with type 0x04, ``units`` = 1 and every other
field 0. The DMA writes one to fill the second half of a 64-byte beat when
it flushes a partial burst. Skip it when you read the ring.

Header line
~~~~~~~~~~~

The capture and violation records of a frame are both cut from one 64-byte
header line, which the checker writes into the port's record buffer
(``ets_header_line_t``). Its words 0 to 3 hold the capture header and its
words 4 to 7 the violation details, with the layouts given above. The line
is not seen at the ports as such. When the record leaves the merge, the
sequence number, ``units``, ``port`` and the discontinuity flag of word 0 are
filled in, and the violation bit is set when any kind is set. The capture
record takes words 0 to 3 with type 0x01. The violation record takes all
eight words with type 0x02 and ``units`` = 2. The drops field, and in a
capture record the step lost bit, are then set as given under Losses.

Losses
------

Every frame that a port receives while it is enabled, from its accept-from
time on, yields one capture record in the capture ring or is counted as
lost. The drops field of a capture record counts the frames of its port
lost since the port's previous capture record in the ring, and each loss
is also counted in one of the port's drop counters in the statistics.

.. list-table:: Causes of loss
   :header-rows: 1

   * - Cause
     - Shown in
     - Statistics counter
   * - No room in the crossing, record queue or record buffer at the SFD
     - drops field
     - DROP_SFD
   * - Port draining or down (disable, timeout, rx reset) when the frame's
       end descriptor reaches the port queue
     - drops field
     - DROP_QUEUE
   * - Record discarded by the trigger
     - drops field
     - DROP_TRIGGER
   * - Record that does not fit in the capture ring
     - drops field
     - DROP_CAPTURE_FULL
   * - Record discarded or given up at a stopped or disabled ring, or held
       in a burst that failed
     - drops field
     - DROP_STOPPED
   * - Frame cut off on the tap by a receive reset, or whose start token
       the idle check's flush found without an end descriptor
     - drops field
     - DROP_RESET

A discarded record adds one plus its own drops field to the count carried
by the next record of its port, so no loss is counted twice or dropped with
the record that carried it. A drops field saturates at 2^32 - 1. The
violation ring counts its own lost records the same way, in the drops field
of violation records and in DROP_VIOLATION.

Resets and flushes of a crossing
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

For every port, across every reset and flush, the frames the port received
equal its capture records plus the sum of the drops fields of its records:

``frames received = records + drops fields``

Records and drops fields are counted from the core reset on, drops fields of
records that reached the ring. Frames that arrive on the tap while the port is
not receiving are not received and are in neither term. A frame counted in a
drops field and in a statistics counter is counted once in each.

A frame is received when the word holding its SFD position is sampled by a
rising edge of ``rx_clk[p]`` at which the port's receive side is out of
reset, the port's receive side holds an enabling configuration, and the
frame's stamp is not below the accept-from time. The receive side is out of
reset from edge 5 of a release of ``rx_rst_n[p]`` up to edge 3 of the next
assertion, as given under Clocks and resets. A cancelled start is received,
and counted as lost, under the same rule with the word holding the
cancelling character. Let edge R be edge 4 of an assertion of
``rx_rst_n[p]``, the edge at which the receive side takes its reset. Every
frame whose SFD word was sampled before edge R is received, including the
frame in progress at the reset, and no frame whose SFD word is sampled at
edge R or later is received until the port has been activated again. Drive
``rx_rst_n[p]`` away from the rising edge of ``rx_clk[p]`` so that edge R is
defined.

A receive reset takes the port down, and the core then drains the port's
crossing: it reads every start token, data word and end descriptor written
before the reset, and takes over the receive side's count of frames lost at
the SFD that no end descriptor had carried yet. Each received frame of the
port is then accounted in exactly one way:

.. list-table:: Frames around a receive reset
   :header-rows: 1

   * - Frame
     - Outcome
     - Statistics counter
   * - End descriptor written before edge R and taken by the port queue while
       the port was up
     - its capture record
     - FRAMES, or a drop counter of the merge and the rings
   * - End descriptor written before edge R and reaching the port queue after
       the port left up
     - one in the drops field, with the end descriptor's own drops field
     - DROP_QUEUE
   * - SFD word sampled before edge R, end descriptor not written before
       edge R (cut off by the reset)
     - one in the drops field
     - DROP_RESET
   * - Dropped at the SFD, or a cancelled start, before edge R
     - one in the drops field
     - DROP_SFD

An end descriptor is written at the rx edge given in the receive front end's
Write latency table. An end descriptor written at edge R itself counts as
written before it. Which of the first two rows a frame falls in depends on
how far the port queue had read the crossing when the port went down, so you
can predict the sum of the two rows but not the split between them. Every
count in the table reaches the drops field of the port's next capture record,
through the pending count described under Losses, and the drops field of a
record never counts a frame twice.

The drain needs no running receive clock to read the crossing, because the
write side's pointers stand still while its domain is in reset. The drain
ends, and the counts of the cut-off frames and of the taken-over SFD drops are
added, only once the receive domain has left its reset and requested its flush,
three receive cycles later. DROP_RESET grows at one a cycle from then on. A second receive
reset before the drain ends changes nothing: no frame is received in between,
and nothing is counted twice. A port whose receive clock stops stays down, and
its counts wait until the clock runs again.

A receive clock may also stop while its reset stays high. The slave counter
then stops and falls behind master time, and the core takes the port's lock
away within 20 core cycles of the last edge. A port is never activated while
its slave counter is behind, and an activation in progress when the clock
stops is given up. After the clock runs again, activation waits until the
slave has been brought back to master time, which takes up to about 2 µs.
A port that stays up through the stop (``PORT_DOWN_TIMEOUT`` 0, or a stop
shorter than the timeout) keeps receiving when the clock runs again. Until
the slave is brought back, its frames are stamped behind master time by the
length of the stop, in increasing order, and carry the unlocked flag. A frame
whose SFD word is sampled at one of the first two edges after the restart can
still carry the lock flag from before the stop.

The port queue's idle check, run before each activation, drains the crossing
in the same way when it finds pieces of frames that cannot complete: a start
token without an end descriptor counts in DROP_RESET, and an end descriptor,
with or without its data words, counts as a discarded end descriptor in
DROP_QUEUE.

A core reset clears every crossing and counts nothing, because every record,
drops field and counter restarts with it. The count above starts again from
the core reset.

The discontinuity flag marks the first capture record of a port after a gap
in which the port did not receive: a core reset, a receive reset, or a
forced flush of the crossing by the idle check. Frames on the tap during that
gap were not received and are in no count. The drops field of a record with
the flag set is exact like every other.

Room in a ring
~~~~~~~~~~~~~~

A record goes into a ring only when it fits, so a full ring never shows
head equal to tail, and an idle pad always finds room. A capture or
violation record that does not fit is dropped whole and counted as a loss
of its port (DROP_CAPTURE_FULL or DROP_VIOLATION), and a step record waits
at the capture FIFO until it fits. A record that fits is never dropped for
room.

Let P be the ring offset at which the record would start, that is, the end
of the last record written to the ring before it (pad records included).
Let room be (tail − P) modulo the ring size, or the ring size when P equals
the tail. The free space F is then:

.. list-table::
   :header-rows: 1

   * - P
     - F
   * - a multiple of 64
     - room − 32, rounded down to a multiple of 64
   * - a multiple of 64, plus 32
     - room − 64, rounded down to a multiple of 64

F is 0 where the difference is negative. A record of L bytes is written
when L ≤ F and dropped when L > F. The outcome depends only on P, the tail
and L. It does not depend on whether a pad record comes between two
records, on when the records arrive or on how fast the AXI4 master moves,
because F already treats a half beat at P as padded. A ``RING_TAIL`` write
is used for records decided from a few cycles after the write on, so move
the tail before the records that are to use it reach the ring.

For example, in a 2 KB ring with the tail at 416 and a record ending at
192, F is 192. A 192-byte record (a capture record with 160 bytes
captured) is written and ends at 384, where F is 0, so the next record is
dropped and counted in the drops field of the port's next record written
after you move the tail.

Rings that are disabled
~~~~~~~~~~~~~~~~~~~~~~~

When you clear a ring's ENABLE (``RING_CTRL``, applied with
``RING_CMD.APPLY``), bursts whose address the ring has already issued are
completed and committed as usual. Nothing else is written. The records held
in the staging buffer (the partial burst and any closed burst not yet
issued) are discarded, and so is every record that reaches the ring while it
is disabled. Each is counted as a loss of its port: in the drops field of
the port's next record written to that ring after you enable it again, and
in DROP_STOPPED for the capture ring or DROP_VIOLATION for the violation
ring. An enable takes effect once every burst issued before the disable has
its response, and the ring then starts at its base with head 0. An enable
leaves ``RING_TAIL`` as written, so write it to 0 before you enable the ring.

Step records
~~~~~~~~~~~~

A step record is not a frame and is in no drops field. A lost step record
is counted in ``TRIG_STEPS_LOST`` and sets the step lost bit (word 0, bit
15) of the next capture or step record written to the capture ring,
whatever its port. This holds for a step record discarded at the capture
FIFO while the ring is stopped or disabled, one taken by the ring writer
while the ring is stopped or disabled, one in a burst that failed, and one
in a staging buffer that a stopped or disabled ring gives up. If the record
that carries the bit is itself lost in a failed burst or a buffer given up,
the bit is passed on to the next one.

Cross-tap matching
------------------

The cross-tap matcher measures the latency of frames that cross a device
between two taps. You set up to four pairs, each with a source port, a sink
port, a latency window [min, max] and a timeout. A frame seen on the source
port waits in its pair's pending ring until the same frame is seen on the
sink port. The match sets a verdict on the sink frame's record, and a source
frame that is never matched produces a timeout record in the violation ring.
Matching adds kinds and records and never removes one: a frame seen on both
taps is captured on both, each with its own capture record.

Frame key
~~~~~~~~~

A frame is identified by its key, the pair of its signature and its untagged
length. The signature is the CRC-32 (the FCS polynomial, initial value
0xFFFFFFFF, final inversion) over the bytes from the EtherType after the VLAN
tags to the end of the payload, without the FCS. The untagged length is the
number of those bytes. The receive path computes both over the whole frame,
whatever the snap length, and delivers them with the end descriptor. A frame
with any error flag (CRC, runt, jabber, code or no SFD) takes no part in
matching, on either port.

Pairs
~~~~~

A pair is active when its ENABLE bit is set and its source and sink ports
differ. A pair whose ports are equal stays inactive. A port may belong to
several pairs, and each pair matches independently.

Every rule below compares timestamps as plain values of seconds, nanoseconds
and fraction, whatever their epochs, so a step between two frames of a pair
shifts their latency by the step's offset.

Settled time
~~~~~~~~~~~~

The classifier takes a port's start tokens and ticks in time order, and each
frame's end descriptor later. The settled time of a port is the timestamp of
its oldest frame whose start token has been taken but whose end descriptor
has not, or, when there is no such frame, the port's classified time (the
value of the last start token or tick taken from the port). Every frame of
the port with a timestamp below the settled time has been seen whole by the
matcher, and every later frame will have a timestamp at or above it.

Matching
~~~~~~~~

The matcher handles the end descriptors of a pair's two ports one at a time,
each port's frames in their own order. Let ``t_src`` and ``t_sink`` be the
SFD timestamps of a source and a sink frame with equal keys. The two can
match only if

``t_src <= t_sink <= t_src + timeout``

A source frame is handled as follows:

1. It is compared with the pair's kept sink frames (below). It takes the
   oldest kept sink frame with an equal key that meets the condition above,
   if there is one. That kept frame leaves the list, and the latency
   verdict goes on the source frame's own record, because the sink frame's
   record has already been written.
2. Otherwise it enters the pending ring with its timestamp and key. It is
   left untracked when all 512 slots of the ring are in use, or when the
   index has no free slot for its key. A matched entry keeps its ring slot
   until every older entry has left, and the slots are then freed at one a
   cycle.

A sink frame is handled as follows:

1. It looks up the oldest pending entry with an equal key. If that entry
   meets the condition above, the match takes it out of the ring and the
   latency verdict goes on the sink frame's record.
2. Otherwise (no entry with an equal key, or the oldest one is later than
   the sink frame) the sink frame is kept. A kept list already holding 16
   frames leaves it untracked.

A sink frame is kept until the settled time of the source port has passed
its timestamp (or, while the source port is down, until master time has),
because every source frame that could match it has then been handled. It
then leaves the list without a record. Kept frames leave the list in their
order.

Latency
~~~~~~~

The latency of a match is

``L = t_sink - t_src``

exactly, with the 16 fractional bits. A match is a latency violation when
``L < min`` or ``L > max``, with min and max in whole nanoseconds. A frame
at exactly min or max is not a violation, and one byte time past either is.
A violation sets kind bit 4 (cross-tap latency) in the record of the frame
that completed the match, as given above, and its violation record carries
``floor(L)`` in whole nanoseconds in the latency field (word 7, bits 63:32,
two's complement). Because min, max and the timeout are below 2^31 ns, a
matched latency always fits. When the same frame completes a violating
match in more than one pair, the lowest pair number gives the latency
field. The latency kind goes into the header with the other verdicts and
raises the frame's alarm like them.

Timeouts
~~~~~~~~

A pending entry is due when the pair's expiry time is later than
``t_src + timeout``, or, while the sink port is down, when master time is. A
due entry leaves the ring and produces a timeout record. Entries fall due in
ring order. A sink frame with ``t_sink`` exactly at ``t_src + timeout``
still matches.

The expiry time follows the sink port's frames in the order the classifier
takes them:

* When a sink frame's end descriptor is handled, the expiry time becomes
  that frame's timestamp, whether or not the frame has an error flag.
* While the sink port has no frame between the take of its start token and
  the handling of its end descriptor, the expiry time is the settled time of
  the sink port, so ticks move it too.
* An apply of the pair sets it to zero.

A start token or tick taken after a sink frame therefore never makes an
entry due before that frame has looked it up. For example, with a timeout of
1,000 ns, a source frame at 0 ns, a sink frame with the same key at 990 ns
and a further sink frame at 1,057 ns, the first sink frame matches, even when
the classifier takes the second one's start token before the first one's end
descriptor.

A sink frame's timestamp is at or above the expiry time until the frame is
handled, so a due entry is never one that the frame could match. The
matcher removes a due entry every 4 cycles in which no frame of the pair is
being handled, and only once the entry has its sequence number. A sink frame
whose oldest equal entry is due but still in the ring is kept, as in step 2,
and that entry still gets its timeout record.

A timeout record is a 64-byte violation record that the matcher writes
straight into the violation ring, with these fields. Every field not listed
is 0.

.. list-table:: Cross-tap timeout record
   :header-rows: 1

   * - Field
     - Value
   * - type, units
     - 0x02, 2
   * - port, epoch
     - source port, epoch of the source frame's timestamp
   * - violation
     - 1
   * - sequence
     - sequence number of the source frame's capture record
   * - sec, frac, ns
     - ``t_src``
   * - drops
     - the source port's violation records lost since its previous violation
       record, as for every violation record
   * - kinds
     - bit 5 (cross-tap timeout) only
   * - window
     - 3 (none)
   * - entry
     - pair number, 0 to 3
   * - latency
     - 0

The sequence number is taken from the merge. The n-th capture record that
the merge emits for a port belongs to the n-th frame of that port whose end
descriptor the classifier took, counted from the core reset, because frames
that are dropped or removed by a reset never reach either. The pending ring
holds a pair's source frames in that order, so each sequence number the
merge gives to a record of the source port is attached to the ring entry of
that frame, if it has one. A due entry waits until its number is
attached, and its timeout record is written after that. A full violation
FIFO loses the record and counts it for the source port like any other lost
violation record.

The ordering invariant of the capture ring does not cover the violation
ring. A timeout record enters the violation ring when its entry falls due,
so it can come after violation records of later frames.

Untracked frames and status
~~~~~~~~~~~~~~~~~~~~~~~~~~~

An untracked frame is counted in its pair's XTAP_UNTRACKED register and
reported to the statistics as an untracked frame of its port. Nothing else
happens to it. Its capture record is written as usual. XTAP_STATUS shows
the entries in the ring and the frames in the kept list, and XTAP_TIMEOUTS
counts the timeout records produced, lost ones included.

Index
~~~~~

The pending ring is found through a two-way hashed index. Each way has 128
buckets of 4 slots, and each slot holds one ring entry. The key is cut into
seven pieces of 7 bits, ``P0 = k[6:0]``, ``P1 = k[13:7]`` and so on up to
``P6 = k[45:42]`` (zero-extended), where ``k`` is the 46-bit word
``{length[13:0], signature[31:0]}``. Way 0 uses bucket ``P0 ^ P1 ^ ... ^
P6``. Way 1 uses bucket ``rot(P0, 0) ^ rot(P1, 1) ^ ... ^ rot(P6, 6)``,
where ``rot(P, j)`` rotates the 7-bit piece left by j bits.

A new entry goes into the bucket of the two that holds fewer entries, the
way-0 bucket when both hold the same number, and is untracked when both are
full. Entries with equal keys take a slot each, so at most 8 pending entries
can share a key, and fewer when other keys fill their buckets. A slot is
freed when its entry is matched or falls due.

Configuration
~~~~~~~~~~~~~

The XTAP registers of a pair are shadowed and take effect on the pair's
XTAP_CMD.APPLY command. An apply empties the pair's pending ring and kept
list without records, because their entries were made under the old
settings, and it does not touch the counters. Write the new values first and
then apply. A pair's min, max and timeout are in ns, up to 2^31 - 1. The apply
takes effect once the pair has no frame in flight, and for the two cycles
after it the classifier takes no end descriptor of any port.

Each timeout record, and each untracked frame, raises interrupt bit 12
(XTAP).

Timing
~~~~~~

The match runs beside the end path's compares. Its latency verdict is known
4 cycles after the end descriptor's grant, with the other verdicts, so the
alarm of a cross-tap latency violation rises 5 cycles after the grant like
every other alarm. The latency value follows 3 cycles later, and every header
line (with or without pairs) is written 7 cycles after its grant. The
classifier takes an end descriptor of a port that belongs to a busy pair at
most once every 5 cycles per pair, which is more than three times the rate
that two ports at line rate need (one frame every 18 cycles).

Requests that meet
------------------

Where two requests can reach one register, table entry, counter or port in
the same cycle or overlap in time, the outcome is given below. Where a row
says that the order is free, either outcome is correct and a test must
accept both. The sections named in a row give the timing in full.

.. list-table:: Host requests
   :header-rows: 1

   * - Requests
     - Outcome
   * - AXI4-Lite read and write of one register
     - The order is free while both are in flight. When both are carried out
       in the same cycle, the read returns the value before the write (see
       the register block's Reads and writes).
   * - Writes of a shadow group and its command
     - Writes are carried out in the order their addresses arrive, so the
       command takes every shadow word written before it and none written
       after it.
   * - An interrupt event and a write of one to its bit of ``IRQ_STATUS`` or
       ``PORT_EVENTS``, or a trigger fire and a write of one to
       ``TRIG_STATUS.FIRED``
     - The bit stays set.
   * - A violation of port ``p`` and ``ALARM_CLEAR`` bit ``p``
     - The violation wins, the line stays high and its hold restarts.
   * - ``TB_CMD.STEP`` while a step is in progress, while an active port has
       not reached the current epoch, or while the previous step record has
       not left the merge
     - Refused, ``TB_STATUS.STEP_STATUS`` becomes BUSY and nothing else
       changes.
   * - ``TB_CMD.APPLY_INCR`` during a step
     - The new increment is taken when the step is over. Set with ``STEP``
       in one write, it is also taken after the step.
   * - ``TB_CMD.CAPTURE`` and a step
     - The capture holds the master time and epoch of the cycle of the
       request. Set with ``STEP`` in one write, it holds the time before the
       step.
   * - ``SCHED_CMD.COMMIT`` while the port's ``SCHED_STATUS.BUSY`` is set
     - Refused with PENDING and a SCHED event. The commit in progress goes
       on with the admin values of its own COMMIT and reports its own status
       with a later event. The refused values stay in the shadow registers
       and change nothing in the commit in progress. A COMMIT in the last
       cycle of a running commit is taken as a new commit (see the gate
       engine's Commits).
   * - Commits of several ports
     - Processed one at a time, lowest port first. A port whose old bank is
       not yet released is passed over until it is.
   * - ``GCL_INTERVAL`` write and a commit of the same port
     - An entry written before the COMMIT is in the committed list. From the
       cycle after the COMMIT write until ``SCHED_STATUS.BUSY`` reads 0 the
       admin list is locked: a ``GCL_INTERVAL`` write is refused, writes no
       entry, leaves ``GCL_ENTRY`` and ``GCL_INTERVAL`` unchanged and sets
       ``SCHED_STATUS.LIST_REFUSED``, which stays set until you write one to
       it. The write still gets an OKAY response. The commit in progress, the
       oper schedule and other ports are not affected.
   * - ``STREAM_CMD`` while ``STREAM_STATUS.BUSY`` is set
     - Refused. ``STATUS`` becomes BUSY at once. The command in progress
       finishes and raises its interrupt but leaves ``STATUS`` at BUSY.
   * - ``STATS_CMD.SNAPSHOT`` while ``STATS_STATUS.BUSY`` is set
     - Refused with status BUSY, and the sweep in progress goes on.
   * - ``STATS_SELECT`` written again while a value is fetched
     - The value register ends with the later selection.
   * - ``RING_CMD.RESTART`` or a ring enable while bursts of the ring are
       outstanding
     - The restart or enable waits until every such burst has its response.
   * - ``RING_TAIL`` write and a head commit of the same ring
     - Independent. The tail takes effect when written, and you must move it
       only forward while the ring is enabled.
   * - ``XTAP_CMD.APPLY`` and frames of the pair in flight
     - The apply takes effect once the pair has no frame in flight. In
       flight means taken by the matcher. A frame handled before it is
       matched under the old settings, and a frame whose end descriptor
       reaches the matcher after the apply is matched under the new ones.
   * - ``TRIG_CMD.FORCE``
     - Fires only while the trigger is armed, and is ignored otherwise.
       While four or more trigger windows are in use, it waits and then
       fires if the trigger is still armed.
   * - ``TRIG_CMD.ARM``
     - Arms only a stopped trigger, and is ignored while the trigger is
       armed or within its post-trigger window. While four or more windows
       are in use, it waits.
   * - A ``FORCE`` or ``ARM`` that waited for the trigger windows and the
       records the merge picks when it resumes
     - The waiting command acts first, in the first cycle in which fewer
       than four windows are in use, and every record that the merge picks
       from then on is treated as written after it. A waiting FORCE keeps
       the newest N records written before it, and the first M records
       picked after the wait are its post-trigger records. After a waiting
       ARM, the records picked after the wait count towards N. A record
       with a selected kind that is written in the cycle the command acts
       fires once, as the trigger record.
   * - ``TRIG_CTRL.TRIGGERED`` set while capture records wait at the
       capture FIFO's read side
     - Records written before the apply pass. The switch uses none of the
       four trigger windows, so it never holds the merge back: each fire and
       each arm uses one window, from its command or its trigger record
       until the last record it covers has been decided on. With N = M = 0
       and re-arm, four trigger records fire while the ring writer stands,
       and the merge then stops picking until one of their windows ends.
   * - ``TRIG_CMD.APPLY`` with ``ARM`` or ``FORCE`` in one write
     - The applied settings are in effect when the arm or fire acts.

.. list-table:: Traffic and hardware events
   :header-rows: 1

   * - Requests
     - Outcome
   * - A stream command and the lookup of a frame with the command's key
     - The lookup sees the whole old entry or the whole new one, never a
       mix. A command that finished before the frame's SFD applies to the
       frame, and one written more than 85 ns after its last byte does not,
       counted as given under the stream table's Commands. For a command in
       between, the order is free. A moved stream hits throughout.
   * - A schedule commit and frames of the port
     - A commit is accepted only while its change time lies at least 140 us
       (CHANGE_LEAD_NS) ahead of the master time, from the COMMIT write
       until the commit shows, and is otherwise refused with CHANGE_NEAR, as
       given under the gate engine's Change lead. While a commit runs, no
       frame of the port can be stamped at or after its change time, so
       none waits for the commit. A frame whose first bit
       is at or after T_switch is checked against the new list, and so is
       every frame taken after the port switched. Any other frame is checked
       against the old list. A frame that straddles T_switch is checked with the
       window rule given under the gate engine's Windows at the switch. The
       old bank is released, and a commit into it proceeds, once the last
       frame checked against it has its last-bit result.
   * - A step and a pending change time or T_switch
     - As given in the gate engine's Steps of the master time.
   * - A step and frames stamped around it
     - A slave takes the step after the master, so frames stamped in the old
       epoch can arrive after the master has stepped. Records are ordered by
       epoch first. The step record leaves after every record of the old
       epoch and before the first record of the new one.
   * - A snapshot and an update of one counter
     - The epoch flips at the end of the cycle after the write of
       ``STATS_CMD``. An event that reached the statistics unit by then is in
       the snapshot, and a later one is not. Updates of one counter in
       consecutive slots are forwarded, so none is lost.
   * - Records of the two rings on the AXI4 master
     - The capture ring has strict priority for the 16 outstanding bursts,
       and the violation ring holds at most four. Bursts of one ring are
       issued in ring order, responses return in issue order (one ID), and
       each ring commits its head on its own responses. How bursts of the
       two rings interleave is otherwise free.
   * - ``RING_CMD.RESTART`` and a later write error of the same ring
     - A restart written while the ring is not stopped has no effect. The
       error stops the ring with SLVERR or DECERR as without it.
   * - A capture record and a violation record of one frame
     - The two rings are written independently, so the order in which the
       two records reach host memory is free.
   * - A cross-tap timeout record and a violation record from the merge
     - The merge's record is written first, and the timeout record waits in
       its holding register for a cycle in which the merge writes and loses
       no violation record.
   * - A sink frame and a pending entry that falls due
     - As given under Timeouts. A sink frame at exactly ``t_src + timeout``
       still matches.
   * - A trigger record and the last record of a post-trigger window
     - A capture record with a selected kind that is written inside a
       post-trigger window, the last of its M records included, is one of
       those M records and does not fire. With REARM set, the trigger is
       armed again for the next record written. A selected record and a
       FORCE in the same cycle fire once, with that record as the trigger
       record.
   * - A write error and further responses of the same ring
     - The first error stops the ring. Responses of its later outstanding
       bursts are taken and commit nothing, and their records are counted as
       lost.
   * - A receive reset and a frame on the tap
     - Decided by edge R, as given under Resets and flushes of a crossing.
   * - A receive reset and a core reset
     - The core reset wins. It clears the crossing and counts nothing, also
       when it comes while the receive reset is held or its drain is open,
       and DROP_RESET does not move. The port comes up down.
   * - A port disable and a frame in progress
     - A frame whose SFD word came before the front end took the disabling
       configuration is received. It gets its record when its end descriptor
       reached the port queue before the port left up, and is counted in
       DROP_QUEUE otherwise. A start seen before that word that had not
       reached its SFD is not received. The time at which the port leaves up
       is given under Port disable timing.
   * - A 1PPS input edge and a read of ``TB_PPS_*``
     - Reading ``TB_PPS_FRAC`` latches the other three words, so the four
       words belong to one edge. The same holds for ``TB_CAPT_*``.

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
   * - 13
     - CHANGE_NEAR
     - change time less than 140 us ahead of master time at commit or while
       the commit is processed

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

.. include:: spec/xtap.rst

.. include:: spec/merge.rst

.. include:: spec/dma.rst

.. include:: spec/ordering.rst
