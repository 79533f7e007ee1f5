Stream table
============

The stream table (``ets_stream_table``) holds up to 4,096 streams. The
checker looks up every frame's stream key in it when the frame's start
token is taken, and a frame that hits gets the stream's id in its capture
header and is checked against the stream's arrival window. You insert,
delete and read streams through commands in the ``STREAM`` register group.
Commands run while traffic flows, and they never hold up a lookup.

Table
-----

The table has two ways of 1,024 buckets, and each bucket holds 4 entries,
which gives 8,192 slots. Each way indexes its buckets with its own hash of
the key. A key therefore has two candidate buckets, one per way, and eight
candidate slots. A lookup reads both buckets in the same cycle and compares
all eight entries with the key.

.. list-table:: Entry
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - valid
     - 1
     - The slot holds a stream
   * - kind
     - 2
     - Key kind: 1 L2, 2 IPv4, 3 IPv6 (``ets_key_kind_e``)
   * - port
     - 3
     - Receive port
   * - data
     - 296
     - Key data, laid out as the parser builds it (see the receive front end)
   * - id
     - 12
     - Stream id, 0 to 4,095, chosen by you
   * - offset
     - 32
     - Window offset in ns from the start of the port's cycle
   * - length
     - 32
     - Window length in ns
   * - bin shift
     - 5
     - Histogram bin width, 2^shift ns

The key is the triple (kind, port, data). The same data on two ports, or
with two kinds, are two streams. Every valid entry has a key of its own and
an id of its own. The id is kept whole in every build size, and a table
built for fewer streams (the parameter ``STREAMS``) still keeps a place for
each of the 4,096 ids, so two ids never share one. A frame of key kind none (an IP-mode frame that is neither
IPv4 nor IPv6) never hits, whatever the table holds.

Hash
~~~~

The hashed value K is the 301-bit key {kind, port, data}, with kind in bits
300:299, port in 298:296 and data in 295:0, as in ``ets_stream_key_t``. Bit
i of way w's bucket index (i = 0 to 9) is the parity of K AND M(w, i). The
masks come from a 32-bit xorshift sequence. Start with s = 0x2545F491 for
way 0 and s = 0x9E3779B9 for way 1. For i = 0 to 9 and, inside that, for
j = 0 to 9, step s (s ^= s << 13, s ^= s >> 17, s ^= s << 5, all modulo
2^32) and take the new s as bits 32j + 31 to 32j of M(w, i). Mask bits above
300 are unused. You need the hash only to build keys that share buckets.

Placement
~~~~~~~~~

Slots are numbered 0 to 3 in way 0's bucket and 4 to 7 in way 1's bucket.
An insert takes the lowest free slot of the eight. When all eight are full,
it tries the occupants in slot order. For each occupant, it reads the
occupant's bucket in the other way, and the first occupant with a free
entry there is moved to the lowest free entry of that bucket. The new
stream then takes the freed slot. If no occupant can move, the insert fails
with ``TABLE_FULL`` and the table is unchanged. A move is at most one level
deep.

Commands
--------

Load the operand registers, then write ``STREAM_CMD.OP``. The command runs
while ``STREAM_STATUS.BUSY`` is set. When it finishes, ``BUSY`` clears,
``STREAM_STATUS.STATUS`` takes the command's status code and the ``STREAM``
interrupt bit (``IRQ_RAW`` bit 11) is set.

.. list-table:: Commands
   :header-rows: 1

   * - OP
     - Command
     - Operands
     - Outcome
   * - 1
     - Insert
     - key, id, offset, length, bin shift
     - OK, or DUPLICATE when the key or the id is already in the table, or
       TABLE_FULL
   * - 2
     - Delete
     - key
     - OK, or NOT_FOUND
   * - 3
     - Read by key
     - key
     - OK with the entry in the read-back registers, or NOT_FOUND
   * - 4
     - Read by id
     - id
     - OK with the entry in the read-back registers, or NOT_FOUND

Other OP values do nothing. A command written while ``BUSY`` is set is
refused: it has no effect, ``STATUS`` becomes BUSY (1) at once, and the
command in progress still finishes and raises the interrupt, but leaves
``STATUS`` at BUSY. Poll ``BUSY`` or wait for the interrupt before you write
the next command. Only a read that finds its entry changes the read-back
registers. ``STREAM_COUNT`` gives the number of
valid entries.

After the core reset the table clears itself, one bucket and one word of
the id table per core cycle, which takes 1,024 cycles in both builds. ``BUSY``
is set during that time, commands are refused, and every lookup misses.

Every command changes the table with single-entry writes, and each write
replaces one whole entry. A lookup that meets a command therefore sees
either the old or the new entry, never a mix. A moved stream is written to
its new slot before its old slot is reused, so it hits throughout. The
table reads and writes of a command wait for cycles with no lookup. A
command that finishes before a frame's SFD applies to that frame. One whose
``STREAM_CMD`` write handshake comes more than 85 ns after the ``rx_clk[p]``
edge that samples the word holding the frame's last byte does not, and in
between the order is free.

Registers
~~~~~~~~~

The ``STREAM`` group of the register map, at 0x3000, holds the operands, the
command, the status and the read-back registers. ``STREAM_KEY_n`` and
``STREAM_RD_KEY_n`` hold key data bits 32n + 31 to 32n. Unlisted addresses
in the group answer SLVERR.

Stream verdict
--------------

A frame whose key hits gets ``stream hit`` and ``stream id`` in its capture
header. A frame that misses gets neither, and no stream kind. A hit frame
that is unscheduled (no oper schedule, or its first bit before the base
time) gets ``stream hit`` and ``stream id`` but no stream kind.

For a scheduled hit frame, let R be the first bit's remainder in 1/256 ns
(the ``remainder`` field of the violation record) and C the cycle time in
ns of the bank the frame was checked in. The offset is taken modulo C, so an
offset at or above C acts as offset mod C. With

d = (R - 256 x (offset mod C)) mod 256 C

the frame is:

.. list-table:: Stream kinds
   :header-rows: 1

   * - Condition
     - Verdict
   * - length >= C
     - in window
   * - d < 256 x length
     - in window
   * - otherwise, 2d < 256 x (C + length)
     - ``stream_late``
   * - otherwise
     - ``stream_early``

A frame is late when its first bit is nearer the end of its window than
the start of the next one, and early otherwise. A window may wrap the cycle
boundary. Both kinds go into the capture header, the violation record, the
alarm and the trigger like every other kind. A window of length 0 is never
met.

The statistics histogram uses the signed arrival offset s, in 1/256 ns:
s = d for a frame in window or late, and s = d - 256 C for an early frame.
The bin is 16 + floor(s / (256 x 2^shift)), clamped to 0 to 31, with shift
the entry's bin shift. Bin 16 therefore starts at the window start. The
checker sends the bin on ``update_bin`` of its statistics update, with
``update_stream_hit`` and ``update_stream_id``. Unscheduled and missing
frames send bin 0.

Lookup interface
----------------

The checker presents a key with ``lookup_valid`` on ``ets_stream_if`` in the
cycle after the start token's take. The result comes back exactly 5 cycles
later with ``result_valid`` and the lookup's tag. The table accepts a
lookup in every cycle and never stalls. The stream verdict is ready before
the frame's context is complete, so the latencies in the checker's timing
table do not change.

Commands use the table only in cycles without a lookup, so the checker must
leave at least one cycle free in every 33. It issues at most 32 lookups in a
row, and the bound checker asserts that limit at the table's ports. Under
that limit each table access of a command waits at most 32 cycles.

A command makes at most 19 table accesses. The longest is an insert into a
full bucket pair that tries every occupant: one read of both candidate
buckets, two reads for each of the eight occupants (its entry and its other
bucket) and two writes (the copy and the new entry). With the engine's own
steps between accesses (hash, read latency and id update, up to 8 cycles
each) a command finishes within 19 x 40 = 760 core cycles (1.43 us) of its
start, whatever the traffic. This figure is a bound from the command
engine's states, not a measurement. The longest command that ``make
test-stream`` saw, with lookups in bursts of 32 and the relocation case,
took 554 cycles.

Bound assertions
----------------

``rtl/sva/ets_stream_table_sva.sv``, bound by
``rtl/sva/ets_stream_table_bind.sv``, checks that every lookup result comes
back 5 cycles after its lookup with its tag, that no result comes
without one, and that no more than 32 lookups come in a row. Every table write of a command is a single entry, in a cycle
with no table read, and its data holds for the cycle of the write. A read,
and any command that fails, writes nothing, a delete writes one entry and
an insert one or two. No two valid entries hold the same key, except the
moved stream while its command runs. ``BUSY`` is set from a command's start
until it finishes.

Results
-------

.. list-table:: Unit test results (seed 1)
   :header-rows: 1

   * - Make target
     - Run
     - Result
   * - test-stream
     - table, from reset values
     - 2,639,113 passed, 0 failed
   * - test-stream
     - table, from a random start state
     - 2,639,113 passed, 0 failed
   * - test-stream
     - stream verdict, from a random start state
     - 600,000 passed, 0 failed
   * - test-stream
     - ids of a table of 256 streams
     - 359 passed, 0 failed
   * - vtest-stream
     - table, stream verdict, and ids of a table of 256 streams
     - 2,637,750, 600,000 and 359 passed, 0 failed

The table testbench (``dv/unit/stream/tb_stream.sv``) checks every lookup
against a C model of the table that is keyed by value and knows nothing of
the hash (``dv/unit/stream/stream_model.c``), at the fixed latency and with
its tag, and checks the hash of every lookup against the model's own
implementation of the hash above. Its cases are: the clearing after reset,
with lookups missing and a command refused; the register window's decode,
byte strobes and the short key word; L2, IPv4 and IPv6 keys read back by key
and by id; the same key on two ports as two streams (DR-1); a duplicate key,
a duplicate id, and a delete and reads of a missing key and id; a key of
kind none; a command refused while one runs; a bucket pair filled so that
four inserts each move a stream to its other bucket and a fifth finds the
table full (DR-13); and 4,096 random streams inserted, every one looked up
and found, then 256 deletes and inserts. Lookups run throughout, in bursts
of 32 with one free cycle (the most the checker can issue) or in half the
cycles. A lookup of a stream that no command is changing must match the
model exactly, the moved streams included (840 such lookups in the
relocation case), and a lookup of the key a command is changing may show
the old or the new entry. The 4,096 inserts took 405,608 cycles with the
lookups running.

The id testbench (``dv/unit/stream/tb_stream_ids.sv``) builds the table
with ``STREAMS`` = 256, as the reduced build does, and needs no model. It
inserts ids 44, 300 and 4,095, reads each back by id and finds each by a
lookup, reads a missing id whose low 8 bits are those of id 44, refuses a
second insert of id 300, and takes id 44 again after its delete.

The verdict testbench (``dv/unit/stream/tb_stream_verdict.sv``) drives
``ets_checker_stream`` with 200,000 frames placed on window edges, on the
late and early half-way point and anywhere, with cycle times of 1 to
2^30 - 1 ns, offsets at and above the cycle time, lengths of 0, of the cycle
time and above, and every bin shift, against the model's verdict and bin.

.. list-table:: Synthesis at the slow corner, 1.876 ns (make synth-ets_stream_table)
   :header-rows: 1

   * - Figure
     - Value
   * - Cells, registers, macros
     - 28,797, 5,264, 68
   * - Slack by the estimate of the layout
     - +39 ps, from ``lookup_valid`` to the stage 1 key
   * - Worst register-to-register slack by that estimate
     - +42 ps, in the command engine's bucket index
   * - Worst slack before repair
     - -2,584 ps, on the write data that fans out to the 64 data macros,
       which the estimate buffers

The stream table's constraints (``syn/ets_unit_stream.sdc``) give the window
address and hit ports a quarter period each, because the hit flags are
decoded from the address without a flop.
