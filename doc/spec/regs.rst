Register block
==============

The register block (``ets_regs``) is an AXI4-Lite slave on the core clock with
16-bit addresses and 32-bit data. It holds the configuration of every unit,
shows their status, and drives the interrupt line. The register map that
follows is generated from ``sw/ets_regs.yaml``, together with the C header
``sw/ets_regs.h``.

Bus interface
-------------

The write address, write data and read address channels each have a
two-entry buffer, so their ready outputs come from flops and the block takes
one write and one read every cycle with no bubble. The address and the data
of a write can arrive in either order or together. A write is carried out
once both halves are present and the write response channel is free, and a
read once its address is present and the read response channel is free.

.. list-table:: Responses
   :header-rows: 1

   * - Access
     - Response
   * - Listed address
     - OKAY
   * - Address not listed in the map
     - SLVERR, the write has no effect and the read returns zero
   * - Write to a read-only register
     - OKAY, no effect
   * - Read of a command register
     - OKAY, zero

The two low address bits are ignored, so every access reaches a whole word.
Byte strobes are honoured for every register. In a command or
write-one-to-clear register, a bit whose byte strobe is low counts as zero.
``awprot`` and ``arprot`` are ignored. In the reduced build a field that holds
a port number (``STREAM_KEY_CTRL.PORT``, ``STREAM_RD_KEY_CTRL.PORT``,
``XTAP_CTRL.SOURCE`` and ``SINK``) keeps only its low bit.

A write response is returned one cycle after the write is carried out at
the earliest, and read data one cycle after the read. An access inside a
unit window takes two cycles more (see below). Writes are answered in the
order their addresses arrived, and reads likewise.

.. list-table:: Access latency with the response channel free
   :header-rows: 1

   * - Access
     - Write: cycles from the later of the AW and W handshakes to ``bvalid``
     - Read: cycles from the AR handshake to ``rvalid``
   * - Register outside the windows
     - 2
     - 2
   * - ``STREAM``, ``XTAP`` or ``STATS`` window, hit or miss
     - 4
     - 4

A cycle count of 2 means that ``bvalid`` or ``rvalid`` is first high in the
second cycle after the cycle of the handshake. A write or read stalled by a
full response channel is carried out later by the number of cycles it waits.

Reads and writes
~~~~~~~~~~~~~~~~

Reads and writes are independent, and their order is free: a read that
arrives while a write to the same register is in flight can return the old
or the new value. When both are carried out in the same cycle, the read
returns the value before the write. To read your own write in order, wait
for its write response before you issue the read.

Unit windows
------------

Three units own a 1 KB window of the map each and decode their own
registers in it. The register block forwards every access inside a window to
its unit through an ``ets_regwin_if`` interface and takes the answer from
there. The registers of each window are listed in the register map as a
group of their own.

.. list-table:: Windows
   :header-rows: 1

   * - Window
     - Addresses
     - Unit
     - Interrupt bit
   * - ``STREAM``
     - 0x3000 to 0x33FF
     - stream table
     - 11
   * - ``XTAP``
     - 0x3400 to 0x37FF
     - cross-tap matching
     - 12
   * - ``STATS``
     - 0x3800 to 0x3BFF
     - statistics
     - 13

.. list-table:: Window interface, seen from the unit
   :header-rows: 1

   * - Signal
     - Direction
     - Meaning
   * - ``write``
     - in
     - one-cycle pulse for a write inside the window, from a flop
   * - ``write_addr``, ``write_data``, ``write_strb``
     - in
     - byte offset (10 bits), data and byte strobes of the write, from flops
   * - ``write_hit``
     - out
     - from a flop, high in the cycle after ``write`` if ``write_addr`` is a
       register of the unit
   * - ``read``
     - in
     - one-cycle pulse for a read inside the window, from a flop
   * - ``read_addr``
     - in
     - byte offset of the read (10 bits), from a flop
   * - ``read_hit``
     - out
     - from a flop, high in the cycle after ``read`` if ``read_addr`` is a
       register of the unit
   * - ``read_data``
     - out
     - read data from a flop, valid in the cycle after ``read``
   * - ``irq_event``
     - out
     - one-cycle pulse that sets the window's bit in ``IRQ_RAW``

The register block registers every access inside a window before it leaves
the block, and the unit answers from flops, so no path runs from the
register block through a unit and back. The unit sees the 10-bit byte
offset inside its window (``write_addr``, ``read_addr``), decodes it itself,
and carries out only a write to one of its own registers. It answers every
``write`` and ``read`` pulse with ``write_hit`` or ``read_hit`` in the next
cycle. An access whose offset the unit does not decode is a miss and is
answered like an unlisted address: SLVERR, no effect on a write, and zero
data on a read.

A write is carried out in the unit in the cycle of its ``write`` pulse, with
the data and the byte strobes as they arrived. The unit applies the strobes
itself. The register block returns the write response two cycles after
the response it gives for any other register, once it has the unit's
``write_hit``.

A read pulses ``read`` for one cycle, and the unit returns ``read_hit`` and
``read_data`` from flops in the next cycle. A read inside a window is
therefore answered two cycles later than a read of any other register. While
a window read waits for its answer, the block carries out no other read, and
while a window write waits, no other write, so responses stay in order.
Back-to-back reads of a window are answered at one every three cycles, and
so are back-to-back writes. A miss inside a window has the same latency as
a hit.

A read and a write of the same window can be carried out in the same cycle.
The unit must then return the value from before the write, as the rest of
the map does.

Reset
-----

The block uses the core reset. From the cycle in which it asserts until it
is released, ``awready``, ``wready``, ``arready``, ``bvalid`` and ``rvalid``
are low, because each is gated with the reset as well as driven from a
flop. A transfer in flight when the reset arrives is dropped without a
response. Every register returns to its reset value, so every port comes up
disabled. The units behind the windows share the core reset. An access
presented in the first cycle after the reset ends is accepted in that
cycle, inside a window too, and a window read then returns the unit's reset
state (the stream table shows ``STREAM_STATUS.BUSY`` while it clears).

Shadowed values
---------------

Values that span several words, or that a unit must see change all at once,
are written into shadow registers (access ``sh``). A read returns the shadow.
The values reach the unit when you write the group's command.

.. list-table:: Shadow groups
   :header-rows: 1

   * - Group
     - Command
     - Unit sees
   * - Time base increment
     - ``TB_CMD.APPLY_INCR``
     - the new increment from the next cycle
   * - Step offset
     - ``TB_CMD.STEP``
     - a one-cycle step request with the offset
   * - Synchronizer settings
     - ``SYNC_CMD.APPLY``
     - all four words at once
   * - Trigger
     - ``TRIG_CMD.APPLY``
     - ``TRIG_CTRL`` and ``TRIG_COUNT`` at once
   * - Each ring
     - ``RING_CMD.APPLY``
     - every ring word but ``RING_TAIL`` at once
   * - Each port
     - ``PORT_CMD.APPLY``
     - every port word at once
   * - Each schedule
     - ``SCHED_CMD.COMMIT``
     - the admin values, with a one-cycle commit request in the same cycle.
       The schedule unit keeps the values of a commit that it takes, and a
       refused COMMIT leaves the commit in progress on its own values

``RING_TAIL``, ``TB_PPS_WIDTH``, ``ALARM_HOLD`` and ``SCRATCH`` are single
words and take effect when written. The schedule unit checks a commit and
reports the outcome in ``SCHED_STATUS``. A ``SCHED_STATUS`` read issued after
the COMMIT write's response shows ``BUSY`` set until the commit is over. The
register path adds two cycles to the gate engine's commit times (see its
Commits). With the read channel free, the first read that shows ``BUSY``
clear has its AR handshake 81 cycles or fewer after the later of the COMMIT
write's AW and W handshakes for a commit rejected by checks 1 to 7 at its
pulse, and about 2,632 cycles after it for an accepted commit.

Admin list entries
------------------

Write ``GCL_ENTRY`` with the index and gate bits, then ``GCL_INTERVAL`` with
the interval. The interval write sends the entry to the schedule unit one
cycle later, and the index steps by one (from 255 it wraps to 0). To load a
whole list, write ``GCL_ENTRY`` once and then one ``GCL_INTERVAL`` per entry,
changing ``GCL_ENTRY.GATES`` between entries when the gate bits change.

The admin list of a port is locked while its commit is in progress, from the
cycle after the COMMIT write until ``SCHED_STATUS.BUSY`` reads 0. A
``GCL_INTERVAL`` write in that time is refused: it sends no entry, and
``GCL_ENTRY`` and ``GCL_INTERVAL`` keep their values, so you can write the
same word again once the port is idle. The refusal sets
``SCHED_STATUS.LIST_REFUSED``, which stays set until you write one to it.
Check it before each COMMIT, because a list with a refused entry is not the
one you wrote. ``GCL_ENTRY`` and the shadowed admin values can be written at
any time.

Trigger status
--------------

``TRIG_STATUS.ARMED`` follows the trigger. ``TRIG_STATUS.FIRED`` is set when
the trigger fires, on a selected record or on ``FORCE``, and stays set until
you write one to it, whatever the trigger does meanwhile (a re-arm or an
``ARM`` included). A fire in the cycle of the clear leaves it set.

Time words
----------

``TB_CAPT_*`` and ``TB_PPS_*`` each hold a time of four words. Reading the
fraction word returns the current fraction and latches the other three words
of the same time, so read the fraction first and the rest afterwards. A new
capture or 1PPS edge between those reads does not tear the value.

A step request sets ``TB_STATUS.STEP_BUSY`` until the time base reports the
step done. ``TB_STATUS.STEP_STATUS`` then holds the time base's status code
(for example 1 for a step refused as busy). The time base refuses a step as
busy while the step before it is in progress, while an active port has not
reached the current epoch, and while the previous step record has not left
the merge.

Interrupts
----------

Each event sets a sticky bit in ``IRQ_RAW``, whatever the enable.
``IRQ_STATUS`` reads ``IRQ_RAW`` and ``IRQ_ENABLE`` combined, and a one
written to a bit of ``IRQ_STATUS`` clears that bit. The ``irq`` output is a
level, high from one cycle after an enabled bit is set until one cycle
after the last enabled bit is cleared. An event in the same
cycle as the clear of its bit leaves the bit set.

.. list-table:: Interrupt events
   :header-rows: 1

   * - Bit
     - Event
   * - ``CAPTURE``, ``VIOLATION``
     - the ring's coalescing count or timer was reached
   * - ``CAPTURE_ERR``, ``VIOLATION_ERR``
     - the ring stopped on an error response
   * - ``TRIGGER``
     - the trigger's fired state rose
   * - ``SCHED``
     - any port's schedule event
   * - ``STEP``
     - a step finished
   * - ``PPS_IN``
     - a 1PPS input edge was timestamped
   * - ``PORT_DOWN``
     - any port went down
   * - ``LOCK``
     - any port's lock state changed either way
   * - ``ALARM``
     - any alarm line rose
   * - ``STREAM``, ``XTAP``, ``STATS``
     - the window's unit pulsed ``irq_event``

``PORT_EVENTS`` records which port raised the four per-port events, with the
same set and clear rules. Bit p of each field belongs to port p, at the
same position in every build size, and the bits of ports that a build does
not have read 0. It does not drive ``irq``.

Reset values
------------

The reset values below are chosen so that a port can be enabled for 10 Gb/s
traffic after only its enable bit is set and applied.

.. list-table:: Default settings
   :header-rows: 1

   * - Setting
     - Reset value
   * - Port enable
     - 0 (every port disabled)
   * - Core increment
     - 1.876172608 ns (``0x01_E04C_D918``)
   * - Receive increment
     - 6.4 ns (``0x06_6666_6666``)
   * - Byte time
     - 0.8 ns (``0x00_CCCD``)
   * - Snap length
     - 128 bytes
   * - Jabber limit
     - 9,600 bytes
   * - Priority to class map
     - priority n to class n
   * - Watermark tick interval
     - 16 receive cycles
   * - Down timeout
     - 533,333 core cycles (about 1 ms)
   * - Alarm hold
     - 533,333 core cycles (about 1 ms)
   * - Synchronizer gains
     - proportional shift 12, integral shift 18
   * - Jam threshold
     - 64 ns
   * - Lock threshold and count
     - 1.25 ns, 32 samples
   * - Synchronizer calibration
     - 9.215 ns (2,359 in 1/256 ns)
   * - 1PPS output width
     - 100 ms
   * - Ring size
     - 64 KB, disabled
   * - Ring coalescing
     - 64 records or 53,300 core cycles (about 100 µs)
   * - Partial-burst timeout
     - 512 core cycles

Tests
-----

``make test-regs`` and ``make vtest-regs`` run the unit testbench in
``dv/unit/regs``. It takes the register table from the same description as
the header and checks every reset value, a write and read back of every
writable register, byte strobes, unmapped addresses, the three handshake
orders, 16 back-to-back writes and reads at one per cycle, reads and writes
in flight together with random ready, every interrupt source with its
enable and clear, the event-over-clear rule, atomic apply and commit, the
command pulses, list writes refused while a port is busy and in the cycle
after its COMMIT write with ``LIST_REFUSED`` set and cleared, ``FIRED`` held
after a one-cycle fire and kept by a fire in the cycle of its clear, the
latched time words, and a reset in mid-transfer followed
by a write and a read in the first cycle after it. A test unit sits behind
each window, and the testbench checks hits and misses of reads and writes
with their pulses, byte strobes, the two extra cycles of read and write
latency, back-to-back window reads at one every three cycles mixed in order
with other reads under random ready, the window interrupt bits, a read and
a write of one window in the same cycle, and a window write and read in the
first cycle after a reset.

The port event testbench (``dv/unit/regs/tb_regs_events.sv``) drives the
interrupt block alone and runs at the full and at the reduced size (make
defines ``ETS_REDUCED`` for the second run). It raises each event of each
port, checks its bit at the map position and clears it by writing back
what was read, then checks a refused commit on port 0 (0x100), a down
event on port 1 and the lock events of both ports together (0x00030102),
clears of other fields and of absent ports that leave those bits, and
every event at once.
