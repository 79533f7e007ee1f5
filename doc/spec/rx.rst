Receive front end and parser
============================

Each port has one receive front end (``ets_rx_frontend``) in its own rx clock
domain. It decodes the XGMII-style tap, realigns every frame so that the
destination MAC address starts in lane 0, stamps the frame at its SFD, checks
its FCS and length, parses its headers and writes four kinds of entries into
the port's crossing: one start token and one end descriptor per accepted frame,
key items after a start token whose stream key came late, the first snap
bytes of the frame as 64-bit data words, and idle watermark ticks. The parser
(``ets_parser``) sits inside the front end.

Ports
-----

==============  =========  ============================================================
Port            Direction  Description
==============  =========  ============================================================
clk             in         rx clock of the port, 156.25 MHz
rst_n           in         synchronous active-low reset of the rx domain
rx_valid        in         the word carries data; words with ``rx_valid`` low are skipped
rx_data[63:0]   in         lane i is ``rx_data[8i+7:8i]``
rx_ctrl[7:0]    in         ``rx_ctrl[i]`` marks lane i as a control character
slave           in         ``ets_slave_time_if.frontend``: slave time, unlocked flag
wr              in/out     ``ets_rx_wr_if.frontend``: the crossing's write side, the
                           configuration and its ``cfg_applied`` pulse
==============  =========  ============================================================

The parameter ``PORT`` is the receive port number placed in every stream key.

Frame recognition
-----------------

The front end looks at a word only when ``rx_valid`` is high, the applied
configuration has ``enable`` set and ``wr.ready`` is high. Lanes are taken in
order from lane 0 to lane 7, and a frame may start and end in any lane. A word
may end one frame and start the next.

A start character /S/ (control, 0xFB) begins a frame. It is followed by six
preamble positions and the SFD position. Preamble values are not checked. If
the byte in the SFD position is not 0xD5, the frame is kept and its ``no_sfd``
flag is set. The byte after the SFD position is the first byte of the
destination MAC address.

A control character in a preamble or SFD position cancels the start, and if
that character is /S/, a new frame begins there. A cancelled start is a frame
with a code error that never had a timestamp, so no record can carry it.
Nothing is written for it, and it is counted as a lost frame: the drop counter
grows by one, so the ``drops`` field of the next accepted frame includes it.
Like a frame, it is counted only if its stamp is not below ``accept_from``.
Its stamp is taken as for an SFD in the lane of the cancelling character, or
is the SFD stamp when the same word holds an SFD. Every start on the tap
therefore gets a record or is counted, unless the port is disabled or the
start is below ``accept_from``.

After the SFD position, lanes are frame bytes until a closing character:

=========================  =========================================================
Character in a frame       Effect
=========================  =========================================================
/T/ (0xFD)                 closes the frame
/I/ (0x07)                 closes the frame and sets ``code``
/S/ (0xFB)                 closes the frame, sets ``code`` and begins a new frame
/E/ (0xFE) or any other    counted as a frame byte with the character's value, and
control character          sets ``code``
=========================  =========================================================

A missing /T/ therefore shows up as a ``code`` error at the idles or at the next
/S/.

The frame length is the number of bytes from the destination MAC address to
the end of the FCS. When the length reaches ``jabber_limit``, the frame is
closed at exactly that length with the ``jabber`` flag, and lanes up to the
next /T/, /I/ or /S/ are ignored (an /S/ there begins a new frame). Note that
a frame whose length equals the limit is flagged, so you program the limit one
above the longest frame you accept. Limits below 64 act as 64.

Timestamp
---------

The SFD timestamp is

``ts = S + lane x byte_time - phy_latency``

where S is ``slave.now`` presented with the word that holds the SFD byte (the
value sampled by the same rx edge), and lane is the lane of the SFD byte in
that word. A start in lane 0 puts the SFD in lane 7 of the same word. A start
in lane s of 1 to 7 puts it in lane s - 1 of the next valid word. The sum is
exact in units of 2^-16 ns, with the nanoseconds kept below 10^9 by a carry or
borrow into the seconds. The epoch is ``slave.now.epoch`` and the unlocked
flag is ``slave.unlocked``, both from the same word.

Admission at the SFD
--------------------

At the SFD each frame is checked in this order:

#. If its key {epoch, ts} is below ``accept_from`` by ``ets_pkg::key_less``,
   the frame is ignored. Nothing is written and nothing is counted.
#. If the crossing has room, the frame is accepted. Room means at least two
   free start entries and at least one free end entry beyond those already
   reserved, and at least ceil(snap/8) free data words beyond those already
   reserved.
#. Otherwise the frame is dropped whole and the drop counter grows, saturating
   at 2^32 - 1.

The compare with ``accept_from`` is made only until the first SFD or tick
after a configuration is applied whose key is not below it. From then on no
stamp is below ``accept_from`` until the next configuration is applied. This
is needed because ``key_less`` orders two epochs correctly only while they are
at most seven steps apart, and a port stays up across any number of steps.
Without the latch, a stamp taken nine steps after ``T_en`` would read as older
than ``T_en``, and the port would stop writing frames and ticks.
``make test-rx`` enables a port and then takes twelve steps, with idle ticks
expected in every epoch.

Entries are reserved at admission and released as they are pushed. A frame
reserves two start entries, one for its start token and one for a final key
item, because at the SFD it is not known whether a key item will follow. A start
token written without ``key_late`` returns the second entry in the rx cycle
in which it is written, so a frame holds one start entry from then on. A
frame reserves ceil(snap/8) data words, and when the frame closes, its length
fixes the ceil(captured/8) words it will push, so the rest of its reservation
is released one rx cycle after the word holding the closing character is
sampled.
An admitted frame therefore always fits, and a run of short frames holds little
more than one snap of reservation at a time. Provisional key items (see Key
items) have no reservation.

An accepted frame takes a copy of the drop counter into its end descriptor and
clears it. The ``drops`` field therefore counts the frames dropped and the
starts cancelled since the previous accepted frame. Losses that no later frame
carries stay pending.

Data words
----------

Data word k of a frame holds frame bytes 8k to 8k + 7, with byte 8k in bits
7:0. Only the first ``captured`` bytes are written, where ``captured`` is the
smaller of the length and the snap length. The snap length is ``snap_len``
limited to 64 to 256, and need not be a multiple of 8. An accepted frame writes
ceil(captured/8) words, and bytes at or past ``captured`` in the last word
are zero. The CRC, the parser and the signature always see the whole frame.

Start token
-----------

The start token (``ets_start_t`` with ``is_tick`` and ``is_key`` clear) is
written as soon as the parser has the frame's class, which it takes from the
outer tag or from the absence of a tag. The parser has it with realigned word
1 (frame bytes 8 to 15, counted from the destination MAC address), so the
token is written one rx cycle after that word passes the parser. A frame that
ends earlier has its token written with its end (see Frames without a class
below).

============  ===========================================================
Field         Value
============  ===========================================================
epoch, ts     SFD timestamp and its epoch
unlocked      ``slave.unlocked`` with the SFD word
pcp, vid      from the outer tag; an untagged frame has ``default_pcp`` and VID 0
tclass        ``pcp_class[3 pcp + 2 : 3 pcp]``
key_late      set when the key, tags or ptp field is not final yet
tags          number of VLAN tags, 0 to 2
ptp           PTP event frame (see below)
key           stream key (see below)
============  ===========================================================

The ``tags``, ``ptp`` and ``key`` fields of a token with ``key_late`` set
hold what the parser had so far, and you must take them from the final key
item instead.

Key items
~~~~~~~~~

A start token with ``key_late`` set is followed by exactly one final key item
in the start FIFO, and a token without it by none. The final key item is
written one rx cycle after the parser has every field it needs, or with the
frame end if that comes first, and never after the frame's end descriptor.
When the prepared end descriptor is used (see below), the final key item is
written in the same rx cycle as the descriptor.

Between the token and its final key item, the front end can write
provisional key items, so that the core can look up the stream before the
frame ends on a slow link. After every valid word that leaves the key owed,
if the next rx cycle has no valid word, the parser reads the key, tags and
PTP flag as if the frame ended with that word. A provisional key item with
these values is written 3 rx cycles after the word when both of the
following hold:

* no provisional key item has been written for the frame yet, or the values
  differ from those of the last one written;
* the start FIFO has a free entry beyond every reservation and the two
  entries that the admission of a further frame reserves.

A provisional key item is never reserved, and one that finds no room is not
written, so provisional key items cannot cause a frame to be dropped at its
SFD. At most one is written per valid word. At 10 Gb/s the valid words of
a frame follow each other without a gap, so no provisional key item is
written. Fields that the frame has not reached read as zero. A frame whose
next word holds none of its bytes (/T/ in lane 0) therefore carries the same
values in its final key item, which then has ``key_same`` set unless
provisional key items of the frame were skipped for lack of room. Nothing but key items of the frame is written into the
start FIFO between a token and its final key item, so every key item of a
frame comes before the start token of the next.

============  ============================  =================================
Field         Provisional key item          Final key item
============  ============================  =================================
is_key        1                             1
is_tick       0                             0
key_late      1                             0
key_same      0                             1 when tags, ptp and key equal
                                            those of the last provisional key
                                            item of the frame
epoch, ts     as in the frame's token       as in the frame's token
tags, ptp     values so far                 final values
key           stream key so far             final stream key
other fields  zero                          zero
============  ============================  =================================

The parser needs the following bytes (offsets from the destination MAC
address, h = 14 + 4 x tags, l4 the transport header):

==================================================  ===============================
Frame                                               Last byte needed
==================================================  ===============================
EtherType other than IPv4, IPv6 and 0x88F7          EtherType
EtherType 0x88F7, or IP with a bad version or IHL   byte h
IPv4 without ports (not TCP or UDP, or a fragment)  h + 19
IPv6 without ports                                  h + 39
TCP                                                 l4 + 3
UDP                                                 l4 + 8
==================================================  ===============================

A frame whose last byte needed lies in realigned word 1 gets no key item,
which holds for every untagged frame other than IPv4 and IPv6 with a good
version and IHL. Every tagged frame and every such IP frame that is still
open after realigned word 1 is ``key_late``, in ``MODE_L2`` as well, because
the tag count and the PTP flag travel with the key. One that ends with
realigned word 1 (an untagged IP frame of 15 bytes, or a 16-byte frame,
tagged or not, whose /S/ is not in lane 0) has its token written with its
end, with every field final, so it is not ``key_late``.

Frames without a class
~~~~~~~~~~~~~~~~~~~~~~

A frame that ends before the parser has its class (under 16 bytes with a
tag, under 14 without) has its start token written with its end, one rx
cycle before its end descriptor, and never has ``key_late`` set. Its
first-bit path therefore starts after its last byte (see Alarm latency).

End descriptor
--------------

The end descriptor (``ets_end_t``) is written no earlier than the frame's
last data word: one rx cycle or more after it, or in the same rx cycle when
the prepared descriptor is sent (see below). Every data word of a frame is
therefore in the crossing no later than its end descriptor. The core learns a
frame's word count only from ``captured`` in its end descriptor.

==============  ===========================================================
Field           Value
==============  ===========================================================
length          bytes from the destination MAC to the end of the FCS
captured        bytes written as data words
errors.crc      the CRC-32 register after all ``length`` bytes is not the
                residue 0xDEBB20E3 (a frame under 4 bytes always fails)
errors.runt     ``length`` below 64
errors.jabber   closed at ``jabber_limit``
errors.code     control character or missing /T/ inside the frame
errors.no_sfd   SFD position did not hold 0xD5
drops           frames dropped at the SFD and starts cancelled before their SFD
                since the previous accepted frame
signature       CRC-32 (IEEE 802.3, as for the FCS) over bytes 12 + 4 x tags
                up to ``length`` - 5, or of no bytes (0) when that range is empty
sig_length      ``length`` - 4 x tags
==============  ===========================================================

Write latency
-------------

======================================================  =============
Event                                                   rx cycles
======================================================  =============
Word holding frame byte 15 to start token               2
Word that completes the realigned word holding the      2
last byte needed to final key item
Word followed by an rx cycle without a valid word to    3
provisional key item
/T/ alone in lane 0 of a word, the frame's last bytes   1
in an earlier word, no valid word in the two rx cycles
before it, to end descriptor and key item (the
prepared descriptor, see below)
Word holding the closing character to end descriptor    3
The same when the frame's last bytes fill a second      4
realigned word (start lane s above 0 and more than s
frame bytes in the closing word)
======================================================  =============

Cycles are counted from the rx edge that samples the word to the edge that
writes the entry. A start token or key item that goes with the frame end
(a frame without a class, or a key that the frame does not complete) is
written one rx cycle before the end descriptor on the paths of the last two
rows. A run of frames shorter than 8 bytes can add one more cycle.
At 1 Gb/s an accepted frame whose last byte is in lane 7 takes the row of
the prepared descriptor for every start lane and length, once its start
token is written. At 10 Gb/s the word with /T/ follows the last data word directly,
so the other rows apply. ``make test-rx`` checks the first row for every
frame of 16 bytes or more, and the descriptor rows for every start lane and
final byte count at 10 Gb/s and for every start lane at 1 Gb/s, with lengths
around snap lengths of 100 and 256 bytes.

Prepared end descriptor
~~~~~~~~~~~~~~~~~~~~~~~

While a frame is open, the front end keeps an end descriptor prepared as if
the frame ended with the bytes it has taken so far. These include the bytes
that the realignment still carries when /S/ was not in lane 0, so the
prepared length is ``8 x`` (words passed on) ``+`` (bytes carried). The FCS
check, the runt flag, ``captured``, the drop count and the signature are
formed for that length, the signature's last step in the sending cycle as for
any end entry. In every rx cycle in which no entry arrives and the
realignment holds nothing but carried bytes, the parser reads those bytes as
the frame's last word without storing them. The tag count behind the
signature bounds and the untagged length is taken from that reading, and a
key item still owed is written from it in the same rx cycle as the
descriptor. When the next valid word carries /T/ in lane 0,
that descriptor is written from flops in the rx cycle after the word is sampled,
with the code flag of the frame so far. The carried bytes, masked by the
snap length, are written as the frame's last data word in the same rx cycle
as the descriptor, and the end entry that follows through the realignment
writes neither a word nor a descriptor. The prepared descriptor is used only when
all of the following hold, and otherwise the descriptor takes the path of the
other rows:

* the realignment holds nothing but carried bytes (no second entry waiting,
  and the frame has passed on at least one entry),
* ``rx_valid`` was low in the two rx cycles before the /T/ word,
* the frame was accepted at its SFD and its start token has been written.

At 1 Gb/s the second condition always holds, because valid words come ten rx
cycles apart.

Alarm latency
~~~~~~~~~~~~~

Target 4 asks for an alarm within 64 core cycles of the violating frame's
last byte, counted from the rx edge that samples the word holding it. The
front end's share of the end path is its write latency above. The whole
budget is given in the checker chapter (Alarm budget), with the measured
figures.

Because the start token is written at the outer tag, the first-bit path of
every frame of 16 bytes or more runs while the frame is still arriving. A
frame without a class has its token written with its end, so its first-bit
path (39 core cycles from the start take in the checker) runs after the last
byte. Such a frame is a runt, so its alarm comes from its end descriptor's
error flags without waiting for that path (see the checker's Alarm budget).
Only frames shorter than 16 bytes are without a class.

Parser
------

The parser works on the realigned bytes. A field is taken only if all its
bytes lie within the frame, and a field that the frame does not reach reads
as zero.

A VLAN tag is a TPID of 0x8100, 0x88A8 or 0x9100. The first is at bytes 12 and
13, and a second is recognized at bytes 16 and 17 only after a first. At most
two tags are recognized, and PCP and VID always come from the outer tag. The
EtherType follows the last tag.

==================  =======================================================
Header              Fields taken
==================  =======================================================
IPv4 (0x0800)       version 4 and IHL 5 to 15 required; protocol, source
                    and destination addresses; ports only for a whole
                    datagram (MF clear and fragment offset 0)
IPv6 (0x86DD)       version 6 required; next header (no extension headers
                    are followed), source and destination addresses
TCP (6), UDP (17)   source and destination ports as one 4-byte field at
                    l4 = h + 4 x IHL (IPv4) or h + 40 (IPv6)
==================  =======================================================

A frame is a PTP event frame when its EtherType is 0x88F7 and the low nibble
of byte h is 0 to 3, or when it carries UDP to destination port 319 with ports
taken and the low nibble of the first UDP payload byte is 0 to 3, and the
frame reaches that byte.

The stream key has ``port`` = ``PORT`` and, by the applied ``key_mode``:

===========  =====================  ==========================================
Mode         kind                   data
===========  =====================  ==========================================
MODE_L2      KEY_L2, every frame    [62:15] destination MAC (first byte in
                                    [62:55]), [14:3] VID, [2:0] PCP
MODE_IP      KEY_IPV4 or KEY_IPV6   [295:168] source, [167:40] destination
                                    (IPv4 in the low 32 bits of each),
                                    [39:32] protocol, [31:16] source port,
                                    [15:0] destination port
MODE_IP      KEY_NONE, other frame  zero
===========  =====================  ==========================================

Ports are zero when they are not taken, so a frame that ends inside the
destination port has both ports zero. An IPv6 address that the frame ends
inside reads as zero as a whole.

Idle ticks
----------

While no frame is in progress, a counter counts rx cycles. Every
``tick_interval`` cycles (0 disables ticks) a tick is made with ``is_tick`` = 1
and

``ts = S - phy_latency - 7 x byte_time``

where S is the slave time sampled at the edge where the interval ends. This is
a lower bound on the timestamp of any later frame. The tick is written if its
key is not below ``accept_from`` and the start FIFO has a free entry beyond
those reserved, and is skipped otherwise. The counter restarts after each tick
and is held at zero from a frame's /S/ until its entries have been written, so
the start FIFO stays in time order.

Configuration
-------------

A pulse on ``wr.cfg_update`` marks ``wr.cfg`` as pending. It is copied at the
rx edge that samples the first word at a frame boundary: a word that holds no
SFD and after which no frame is past its SFD. A word in which one frame ends
with /T/ and the next begins with /S/ is such a boundary, so the update never
waits for a word free of frames. A word with ``rx_valid`` low qualifies when no
frame is open, and so does a word in the ignored tail after a jabber close. A
frame whose SFD comes before that word is admitted and stamped with the old
configuration, and every later frame with the new one. The snap length, PCP
map, default PCP and key mode are fixed for each frame at its SFD. When the new
configuration clears ``enable``, a start that was seen but has not reached its
SFD is forgotten and not counted. After reset the configuration is zero, so
the port is disabled until the first update.

Once the configuration is applied and every entry of the frames stamped before
it has been pushed, ``wr.cfg_applied`` pulses for one rx cycle, at least one
rx cycle after the last such push. The crossing turns the pulse into the
core's acknowledge. The pulse waits while a newer update is pending, so one
pulse answers both. For an update that arrives while a frame is open, the pulse
is high in the rx cycle after the one that writes the frame's end descriptor,
which ``make test-rx`` checks at 10 Gb/s and 1 Gb/s.

================  =======================================================
Field             Use
================  =======================================================
enable            words are decoded only while set
accept_from       frames and ticks below this key are ignored, until one passes
byte_time         ns with 16 fractional bits
phy_latency       ns with 16 fractional bits
snap_len          64 to 256, values outside are limited
jabber_limit      64 to 16,383, smaller values act as 64
pcp_class         3 bits per PCP
default_pcp       PCP of untagged frames
key_mode          MODE_L2 or MODE_IP
tick_interval     rx cycles between ticks, 0 for none
================  =======================================================

Crossing and reset
------------------

The free counts ``start_free``, ``data_free`` and ``end_free`` must count every
push made at an earlier rx edge. The front end pushes at most one entry per
FIFO and edge, and never pushes into a full FIFO.

While ``wr.ready`` is low (the crossing is being flushed), rx words are
ignored, an open frame is abandoned, and the reservations and the drop
counter are cleared. The push strobes come straight from flops and are not
gated by ``wr.ready``, so a push can still be presented in the first cycle
of a flush. The crossing drops it, and from the second cycle on nothing is
pushed. The applied configuration is
kept. An rx reset clears the configuration as well, so the port stays disabled
until the core sends it again.

Verification
------------

``make test-rx`` runs ``dv/unit/rx/tb_rx.sv`` in the simulator of record, and
``make vtest-rx`` runs it in Verilator. The frames and their expected fields
come from ``dv/unit/rx/gen_rx_cases.py`` (``make cases-rx``), and the
testbench computes expected timestamps from the slave time it drives. Besides
the cases above, it checks that every configuration update is answered by one
``cfg_applied`` pulse, that no frame stamped before an update ends after the
pulse, and that updates written in the middle of a 1,500-byte frame at
10 Gb/s and 1 Gb/s, and during back-to-back frames whose /T/ and next /S/
always share a word, take effect at the next frame. Cancelled starts must
appear in the next frame's ``drops`` field. A run of 150 frames of 1 to 30
bytes at a snap length of 256, with the crossing drained every cycle, must
see no drop.

Each frame's expected ``key_late`` comes from the generator, by the realigned
word in which the parser has the class and the one in which it has every
field. The testbench checks the token's class, PCP and VID always, its tags,
PTP flag and key when ``key_late`` is clear, and otherwise every field of the
final key item that follows. It checks that the final key item was written no
later than the end descriptor, that no key item comes without a ``key_late``
token, and that final key items were written with the prepared descriptor at
1 Gb/s. The generator also gives, for every ``key_late`` frame at 1 Gb/s, the
provisional key items due after each word, from the frame cut at that word.
The testbench matches every provisional key item against that list in order
and checks its write latency, checks ``key_same`` of every final key item
against the last provisional one, and checks that no provisional key item is
written at 10 Gb/s. The late key phases send IPv4 with options, IPv6 with two
tags, TCP, UDP, runts, frames whose key completes in their last word and
frames cut inside their addresses or ports, after every start lane, at
10 Gb/s and at 1 Gb/s with the last byte in lane 7, and one phase in
``MODE_L2``. A last phase at 1 Gb/s stalls the start FIFO behind four tokens,
so that provisional key items are skipped for lack of room, and there the
testbench only requires the items written to appear in the list in order.

Limitations
-----------

* A frame that is still open when the tap stops delivering valid words holds
  back ticks, a configuration update and its ``cfg_applied`` pulse until it
  closes.
* A cancelled start and a frame dropped for lack of room add to the same drop
  counter, so a record's ``drops`` field does not tell them apart.
