=====================================
offing-gbdt Interface Specification
=====================================

1. Design
=========

offing-gbdt scores every message of one UDP market-data feed with a
gradient-boosted tree ensemble while the message is still arriving. Frames
enter on a 64-bit XGMII receive interface. Message fields become signed 16-bit
features as their last byte arrives, 512 comparator lanes evaluate up to 2,048
nodes in 16 to 128 trees, and a buy or sell decision becomes a trigger record
on a 128-bit AXI4-Stream port. Each trigger is followed by one confirm or
cancel record once the frame's FCS is known. A host drives the block through
commands written over AXI4-Lite, and the block fetches profile images from
host memory over AXI4.

The block has one clock, ``clk``, at 390.625 MHz. All ports are synchronous to
it. Every number in this document that describes time is in ``clk`` cycles.

2. Ports
========

The top level ``ofg_top`` has the ports in the table below. Directions are
seen from the block.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Clock, 390.625 MHz
   * - ``rst_n``
     - in
     - 1
     - Reset, active low, asynchronous assert, synchronized release
   * - ``xgmii_rxd``
     - in
     - 64
     - XGMII receive data, lane 0 in bits 7:0 is first on the wire
   * - ``xgmii_rxc``
     - in
     - 8
     - XGMII receive control, bit i marks lane i as a control character
   * - ``tod_ns``
     - in
     - 64
     - Time of day in nanoseconds
   * - ``s_axil_*``
     - in/out
     - 32-bit data, 16-bit address
     - AXI4-Lite subordinate: ``awaddr awprot awvalid awready wdata wstrb
       wvalid wready bresp bvalid bready araddr arprot arvalid arready rdata
       rresp rvalid rready``
   * - ``m_axi_*``
     - in/out
     - 128-bit data, 64-bit address, 4-bit ID
     - AXI4 manager with all five channels (``ar r aw w b``), incrementing
       bursts of 16-byte beats
   * - ``m_axis_tdata``
     - out
     - 128
     - Trigger, confirm and cancel records
   * - ``m_axis_tvalid``, ``m_axis_tready``, ``m_axis_tlast``
     - out, in, out
     - 1
     - AXI4-Stream handshake, ``tlast`` is 1 on every beat
   * - ``irq``
     - out
     - 1
     - Interrupt, level, high while an unmasked cause is set

2.1 Port timing
---------------

``xgmii_rxd`` and ``xgmii_rxc`` are sampled on every rising edge and are never
stalled. ``tod_ns`` is sampled in the cycle that carries a frame's start
character, and that sample is the frame's time stamp. All AXI ports follow the
AXI4 and AXI4-Stream handshake rules. Reads on ``m_axi`` never cross a 4 KB
boundary and keep at most 16 reads in flight. During a load the block holds
``m_axi_rready`` low in some cycles while read data is owed, because the
loader takes beats at the pace of its table writes. During a canary
``m_axi_rready`` is high whenever read data is owed, since a vector read is
issued only when a buffer slot is free (section 11.3). The write channels
carry only decision log records, with the rules of section 8.3.

The address channels of ``m_axi`` carry the values in the table. Every read
and every write uses ID 0, so the host memory returns read data and write
responses in issue order.

.. list-table::
   :header-rows: 1

   * - Field
     - Read (``ar*``)
     - Write (``aw*``)
   * - ``id``
     - 0
     - 0
   * - ``len``
     - 0 to 15
     - 0 to 15
   * - ``size``
     - 4 (16 bytes)
     - 4 (16 bytes)
   * - ``burst``
     - INCR
     - INCR
   * - ``lock``
     - 0
     - 0
   * - ``cache``
     - 0b0011
     - 0b0011
   * - ``prot``
     - 0
     - 0

3. Reset
========

There is one clock domain, so a reset is always a reset of the whole block.
``rst_n`` is released through a two-stage synchronizer, so the logic leaves
reset two cycles after ``rst_n`` rises. While ``rst_n`` or the synchronized
reset is low, no port accepts a transfer: ``s_axil_awready``,
``s_axil_wready``, ``s_axil_arready``, ``m_axi_rready``, ``m_axis_tvalid`` and
``m_axi_arvalid``, ``m_axi_awvalid``, ``m_axi_wvalid`` and ``m_axi_bready``
are 0, and received XGMII words are ignored. A frame whose
start character arrives in the first cycle after the synchronized release is
received. The synchronized reset is released at the second rising edge of
``clk`` after ``rst_n`` rises, so the XGMII word sampled at the third rising
edge is the first one received. The ready outputs that are registered
(``s_axil_awready``, ``s_axil_wready``, ``s_axil_arready`` and
``m_axi_bready``) rise at the third rising edge, one cycle after the release,
and ``m_axi_rready`` rises at the second. A frame cut by reset is lost.

``rst_n`` is also the reset of both AXI4 interfaces, so the host memory and
its interconnect must be reset with the block. They must never return a read
beat or a write response, after the release, for a transaction that the block
issued before the reset. The block does not filter such responses. A stale
read beat would be taken as data of the next load or canary, and a stale
write response would be counted against the next log burst.

``ofg_ist`` clears its key map and slot state after reset by walking both
memories for 4,096 cycles. The walk starts at the synchronized release, so
with the release at rising edge R, ofg_ist takes its first map command at
edge R + 4,097. A map command rung during the walk therefore has its status
word in the status FIFO from edge R + 4,100 (section 5.1). Messages wait in
the payload FIFO during the walk, and map commands wait in the command queue.
The message framer takes its first item from the payload FIFO at edge
R + 4,099 at the earliest, so a map command that waits for the walk enters
the map lookup ahead of the key of every waiting message, and those messages
see the map after the edit. Datagrams that arrive while the FIFO is full are
dropped by admission and counted.

After reset both profile banks are empty and not clean, no bank is active, the
epoch is 0, the instrument map is empty and every slot state is zero, every
regulator is closed (σ = 0, no tokens), the engine is not halted, and every
queue and FIFO is empty. Registers take the reset values of section 8.

4. Receive path
===============

4.1 Frames
----------

A frame starts with ``/S/`` (0xFB) in lane 0 or lane 4, followed by six
preamble bytes 0x55 and the SFD 0xD5, and ends with ``/T/`` (0xFD) in any
lane. A frame is received after a gap of any length from the end character of
the previous frame, also when its ``/S/`` directly follows that ``/T/``.
Between frames, a ``/S/`` in any other lane starts no frame, and the
characters from it up to the next ``/S/`` in lane 0 or lane 4 are ignored and
counted nowhere. A frame with a bad preamble is not received and gets no
datagram checks. It counts under counters 0 and 4 (section 8.1). The table
lists the checks applied to every frame. The datagram checks (VLAN, IPv4
header, UDP length and destination) are applied in the order of the table, and
the first one that fails decides the datagram's one count.

.. list-table::
   :header-rows: 1

   * - Check
     - Rule
     - Outcome when it fails
   * - FCS
     - CRC-32 of IEEE 802.3
     - Frame bad
   * - Control characters
     - No ``/E/`` inside the frame, and the frame ends with ``/T/``
     - Frame bad
   * - Length
     - 64 to 1518 bytes with FCS, 1522 with one 802.1Q tag
     - Frame bad
   * - VLAN
     - Untagged accepted if VLAN[0], tagged (TPID 0x8100) if VLAN[1], VID
       equal to VLAN[27:16] if VLAN[2]
     - Datagram dropped, FILTER count
   * - IPv4 header
     - EtherType 0x0800, version 4, IHL of 5 or more (options skipped),
       header checksum, total length at least IHL × 4 + 8, MF 0 and fragment
       offset 0, protocol 17
     - Datagram dropped, HEADER count
   * - UDP length
     - Equal to the IP total length minus the IP header length
     - Datagram dropped, HEADER count
   * - Destination
     - Destination address equal to an enabled GROUP register, UDP
       destination port equal to UDP_PORT
     - Datagram dropped, FILTER count
   * - Truncation
     - Frame holds the IP total length and the four FCS bytes after it
     - Frame bad

A datagram that passes the header checks is admitted only if the payload FIFO
(4 KB) can hold its whole UDP payload (section 4.5). Otherwise it is dropped
whole and counted (ADMIT count), so a datagram is either evaluated completely
or not at all. Bytes after the IP total length are Ethernet padding and are ignored.

A frame is bad when its FCS, control characters, length or truncation check
fails. Its messages are still evaluated, and every trigger of the frame is
cancelled (section 7.4). State updates of its messages are not undone.

A frame that ends before its IP total length plus the four FCS bytes (a cut
or runt frame) fails the truncation check. A frame that ends 0 to 3 bytes
after its IP total length is therefore cut, because it has no room for its
FCS. Every byte that arrived before the frame's end is UDP payload, up to the
IP total length, and this includes the four bytes that a complete frame
carries as its FCS. The payload is forwarded as it arrives, so those bytes
have been passed on before the end shows where the frame stops. The messages
of a cut frame follow section 4.2.

A frame also ends at the first control character other than ``/E/``, in any
lane, that comes before its ``/T/``. A 10GBASE-R receiver ends a frame this
way after a bad block, with ``/E/`` followed by ``/I/``. Such a frame fails the
control-character check, holds only the bytes before that character, and is
counted at that character like a frame that ends with ``/T/``. An ``/E/``
never ends a frame and takes the place of one frame byte of value 0xFE. A
``/S/`` in lane 0 or lane 4 inside a frame ends the frame in the same way and
starts the next frame in the same word, and that frame is received like any
other.

4.2 Feed header and messages
----------------------------

The UDP payload begins with a feed header of FEED.hdr_len bytes. The header
sequence is the big-endian field of FEED.seq_width bytes (1 to 8, 0 means 8)
at header byte FEED.seq_off. Only its low 32 bits are used. After the header,
messages follow back to back. Each message has a two-byte big-endian length
prefix L and a body of L bytes. Message i of the datagram, counting from 0,
has the sequence (header sequence + i) mod 2^32.

Only the bytes of the sequence field below FEED.hdr_len are header bytes, and
the field is taken from those alone. A field that runs past the header is
therefore shortened to its bytes inside it, and a field that starts at or past
FEED.hdr_len gives a header sequence of 0, as does a FEED.hdr_len of 0, in
which case the first length prefix is payload byte 0. FEED accepts such
layouts. A payload shorter than the feed header carries no message and counts
only under counters 7 and 13.

A length prefix of 0 ends the datagram's messages, and the rest of the payload
is ignored. A message whose prefix is not complete at the end of the payload,
or at the last byte of a cut frame, gets no context and no decision.

Every other message is checked before any of its features lands. The checks
are applied in the order of the table below, and the first one that applies
gives the outcome. The UDP payload here is the length given by the UDP header.
A message refused by a check lands nothing, and its end carries a landing
count of 0. Its outcome is fixed by the check, so a message of unknown type
whose frame is cut after its type byte has arrived carries UNKNOWN alone and
is not counted as aborted.

.. list-table::
   :header-rows: 1

   * - Check
     - Outcome
   * - No bank is active
     - NO_MODEL
   * - L is at most FEED.type_off, or the type byte lies past the UDP payload
       or past the last byte of a cut frame
     - ABORT
   * - The type byte is not in the bank's type table
     - UNKNOWN
   * - The L bytes run past the UDP payload
     - ABORT
   * - A field entry of the template, landing or not, has offset + width
       greater than L
     - ABORT

A message of a cut frame whose last body byte did not arrive is still open
when the frame ends. It lands every entry whose bytes arrived, and then it is
aborted. An aborted message lands no more features and gets decision none with
the ABORT flag, unless it was decided before the abort. Such a decision
stands, and its log record carries the ABORT flag.

A message is decided as soon as its decision is fixed (section 6.3), so
decisions can leave out of message order. Every message gets exactly one
decision, and log records are written in message order.

The type byte is body byte FEED.type_off, which is 0 to 15. It is looked up in
the 16-entry type table of the message's bank, and the matching entry selects
the template. A type with no entry is unknown. Body byte 0 is the byte after
the length prefix.

4.3 Templates and fields
------------------------

A template has up to 32 entries. An entry is a message field, a derived
feature or a constant (section 10.5 gives the encoding). A field has a body
offset, a width of 1 to 8 bytes, a byte order and a sign. Its bytes are
assembled in the given order and sign- or zero-extended to a 64-bit value x.
A field may also carry one role: key (the low 32 bits of x), price or size (x
itself). A field with the land bit set becomes feature ``feature_id`` through
that feature's quantizer. Fields must appear in the template in order of their
last byte. A field lands two cycles after the message framer reads the data
item (section 4.5) that carries its last byte, but not ahead of its message's
first landing beat or an earlier entry of the message, and not while
back-pressure (counter 14) holds it. Up to eight entries of a message land per
cycle, constants first and then fields in template order.

A constant entry lands the 16-bit value in its entry, without a quantizer. The
constants of a template land ahead of its fields, in the message's first
landing beat, and a template with more than eight constants lands the rest in
the beats that follow. The first landing beat never waits for a field. It
comes at the earliest four cycles after the framer reads the data item with
the type byte, and when it comes that early, the fields of a template with
constants land from the next cycle on. A derived entry is landed from the
instrument state (section 5). A template that lands one feature id from two
entries fails load check 0x15 (section 10.8), so every feature id lands at
most once per message.

4.4 Quantizer
-------------

Each bank holds a quantizer for each of the 64 features, a signed 64-bit
offset and a shift of 0 to 63. The feature value is

.. code-block:: text

   q = sat16((x - offset) >>> shift)

The subtraction is exact (65 bits), the shift is arithmetic, and sat16 limits
the result to the range -32768 to 32767.

4.5 Receive latency and back-pressure
-------------------------------------

The receive front end passes every admitted datagram to the message framer as
a stream of items: one start item, one data item for each 8 bytes of UDP
payload and one end item. The items and their handshake are described in the
Microarchitecture, section 2.1. Items of a datagram are never dropped once it
is admitted, and they leave in the order of arrival.

In this section an XGMII word is in cycle t when it is sampled at the rising
edge that ends cycle t. The unstalled cycle of an item is the cycle in which
``rx_msg_valid`` is first high for that item when the framer is always ready.
It is given in the table below for a frame that is not cut. Payload byte 0 is
the first byte after the UDP header, and data item j holds payload bytes 8j
to 8j + 7.

.. list-table::
   :header-rows: 1

   * - Item
     - Reference word (cycle t)
     - Unstalled cycle
   * - Start
     - Word holding the last byte of the UDP header
     - t + 1
   * - Data j
     - Word holding payload byte 8j + 7, counted on past the end of the
       payload for the last item
     - t + 1
   * - End
     - Word holding ``/T/``, or the character that ends the frame
       (section 4.1)
     - t + 4, or t + 5 when the frame started in lane 4 and ends in lane 5,
       6 or 7

The last data item of a datagram therefore waits for the word in which its
8-byte window closes, even when its last payload byte came a word earlier. A
feature whose last byte is in data item j reaches the framer in the unstalled
cycle of item j.

When the framer holds ``msg_rx_ready`` low, items wait in the 4 KB payload
FIFO. The FIFO adds no cycle of its own. The framer reads at most one word and
makes at most one message record per cycle, and a record waits while no message
context is free. msg takes a data item only while the framer is at most one
word behind, so at most two data items are taken ahead of the framer and the
rest of its lag waits in the FIFO, where counter 15 counts it. Once the framer
reads a word in every cycle again, it has read every item taken within two
cycles, and every later feature reaches it in the cycle its data item is taken.
With u(i) the unstalled cycle of item i and h(i - 1) the cycle in which the
previous item was taken, item i is presented from cycle max(u(i), h(i - 1) + 1)
and stays presented, with unchanged fields, until it is taken. It follows that:

* A stall of N consecutive cycles that starts with the FIFO empty, while the
  data items of a datagram arrive at line rate, holds N items. Every later
  data item of that datagram is presented exactly N cycles after its
  unstalled cycle.
* The number of items held falls by one in every cycle in which the framer is
  ready and no item arrives, and only in such a cycle.
* The FIFO is empty in a cycle when every item whose unstalled cycle has
  passed has been taken. From then on every item is presented in its
  unstalled cycle until the next stall.

Items arrive in every cycle of a datagram's payload, so the FIFO drains at
frame boundaries. Back-to-back frames that carry untagged IPv4 datagrams
without options leave at least five cycles without an item between the last
data item of one datagram and the start item of the next. This holds for an
inter-frame gap of 12 bytes from ``/T/`` up to ``/S/``, padded to the next
start lane, and also for a gap shortened by the deficit idle count of
IEEE 802.3 clause 46 to no less than 9 bytes. A VLAN tag or IPv4 options add
to these cycles. After a stall of N cycles in datagram d, with the framer
ready from then on, every item from the start item of datagram
d + ceil(N / 5) onwards is presented in its unstalled cycle. A stall of one to
five cycles is therefore absorbed by the next frame boundary. Maximum-size
frames arrive every 192 or 193 cycles at this gap.

A stall does not lose a datagram that is already admitted. The admission
decision of the next datagram is taken in cycle t of its start item in the
table above, the cycle of the word that holds the last byte of its UDP header,
and is counted under counter 6 or 7 (section 8.1). The datagram is admitted
when the items held in the cycle before its decision plus its own items are at
most 512. An item counts as held in every cycle from its unstalled cycle to
the cycle before the one in which it is taken. An item that the framer takes
in the decision cycle is therefore still counted, and a datagram that would
fit only without that item is dropped. Counter 15 (section 8.1) counts every
cycle in which an item is presented and not taken, and the number of items
held never exceeds the increase of that counter since the FIFO was last empty.
A stall of up to 326 cycles that starts with the FIFO empty therefore never
drops a datagram of 1,472 payload bytes (186 items).

5. Instrument state
===================

5.1 Key map
-----------

The key map holds up to 8,192 keys in two ways of 1,024 buckets with four
entries each. An entry holds a 32-bit key, a 12-bit slot and a valid bit. The
bucket of key k in way 0 is h0(k) and in way 1 is h1(k), where ``^`` is
bitwise exclusive or and ``{}`` is concatenation.

.. code-block:: text

   h0(k) = k[9:0]  ^ k[19:10] ^ k[29:20]           ^ {8'b0, k[31:30]}
   h1(k) = k[14:5] ^ k[24:15] ^ {k[4:0], k[31:27]} ^ {8'b0, k[26:25]}

A lookup compares the key with all eight entries of its two buckets.
``inst_map`` updates the entry of a key that is present. Otherwise it inserts
the key into the bucket with fewer valid entries, way 0 on a tie, at the
lowest free entry. ``inst_unmap`` removes a key and fails with NOT_MAPPED when
it is absent.

A message looks its key up once, and a price or size that arrives later uses
the slot found then. An ``inst_map`` therefore enters the map lookup only once
every message that has found the edit's slot has made its derived beat and
its update, or has ended without them. Such a message sees the slot state,
group and enable from before the edit, and the edit's write follows the
message's update. Each such message holds the edit until its last price or
size field has arrived, so a stream of them on one slot can hold it longer.
An ``inst_unmap`` writes no slot state and does not wait. A message whose key
was looked up before the unmap stays mapped to the slot it found and makes
its update there, even when its price or size arrives after the unmap.

When both buckets of a new key K are full, ``inst_map`` moves one resident to
make room. The eight residents are taken in a fixed order: entries 0 to 3 of
K's way-0 bucket, then entries 0 to 3 of its way-1 bucket. A resident R in way
w can move to its bucket in the other way, h1(R) for w = 0 and h0(R) for
w = 1. The edit reads those eight buckets, in cycles that lookups leave free,
and takes the first resident in the order whose other bucket has a free
entry. It then writes two words:

1. R, with its slot, into the lowest free entry of R's other bucket;
2. K, with its slot, over R's old entry.

The status is OK with detail bit 1 set and bit 0 giving w, the way that now
holds K. When no resident can move, ``inst_map`` fails with MAP_FULL and
leaves the map and the slot state unchanged. Keys that all share one pair of
buckets therefore still fail after eight, because every resident's other
bucket is the full bucket of the pair.

The map edits run one at a time. A map edit, both writes of a move included,
ends before the next map edit reads the map, so an ``inst_map`` or
``inst_unmap`` queued behind a move sees the map the move left. Lookups for
messages keep flowing during a move and see, at every step, the map in the
table below.

.. list-table::
   :header-rows: 1

   * - Lookup reads the map
     - Key R (moving resident)
     - Key K (new key)
   * - Before the first write
     - Found in its old entry
     - Not found
   * - After the first write, before the second
     - Found in both entries, with the same slot
     - Not found
   * - After the second write
     - Found in its new entry
     - Found

A lookup never misses R during a move. The slot state of R is not touched by
the move, so message updates of R's slot go on as before. ``inst_map`` writes
K's group, enable and, with ``reset_state``, the cleared state in the
read-modify-write pass of the second write, so a message that finds K mapped
also sees its new group and enable, and a message of K's slot taken ahead of
that pass sees the state before the edit.

The reads are made two at a time, one from each way, in four cycles in which
no message key is looked up and no message pass waits for the slot state. The
second write is made by a pass of its own, which starts in a cycle in which no
message pass starts and no key is offered, and waits for the messages on K's
slot as the pass of any ``inst_map`` does. A map edit enters the map lookup
only in a cycle in which no message key is offered and no message pass is
waiting. With no messages, a move adds eight cycles to the edit, so the status
of an ``inst_map`` with a move comes 11 cycles after ofg_ist takes the command
(3 without a move), and a MAP_FULL after the reads comes after 9. An
``inst_unmap`` answers 3 cycles after ofg_ist takes it, with OK or NOT_MAPPED.
Every cycle that messages take from a pending edit, a pending read or the
waiting second pass adds one. At the line rate of 32-byte messages back to
back, a move ends within 40 cycles of its first read of the map.

Both hashes are linear over GF(2), and together they take only 32,768
distinct pairs of buckets, so 131,072 keys share each pair. For keys drawn
uniformly at random, the reference model gives the refusals and moves in the
table, counted over 10,000 sets of 4,096 keys inserted into an empty map by
``make capacity`` with the model of commit 2e2533b.

.. list-table::
   :header-rows: 1

   * - Per set
     - Sets with that many refused keys
     - Sets with that many moves
   * - 0
     - 10,000
     - 9,821
   * - 1
     - 0
     - 172
   * - 2
     - 0
     - 7
   * - 3 or more
     - 0
     - 0

The capacity stated for 4,096 random keys is therefore all 4,096 keys. No set
refused a key, which puts the share of sets that refuse one below 3 in 10,000
at 95 % confidence.

``inst_map`` reports every refused key with MAP_FULL, and messages carrying
that key are unmapped.

5.2 Slot state
--------------

Each of the 4,096 slots holds the fields in the table. ``inst_map`` writes the
slot's group and enable, and with ``reset_state`` set it clears the other
fields. The map entry of a key holds only its slot, so keys mapped to one slot
share its state, group and enable. An ``inst_map`` of any of them writes the
group and enable of all, and each message sees the updates made by messages of
the others.

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - last_price
     - 48
     - Price of the last update, low 48 bits
   * - last_size
     - 32
     - Size of the last update, low 32 bits
   * - ewma
     - 48
     - EWMA of the price
   * - last_time
     - 32
     - Time stamp of the last update, ``tod_ns[31:0]`` at the frame start
   * - group
     - 6
     - Regulator group of the instrument
   * - enable
     - 1
     - Triggers allowed

A message is mapped when its template has a key field and the key is in the
map. A message refused by a check of section 4.2 looks no key up, so it is not
mapped and makes no update, also when its key bytes lie within its length. The
enable bit gates triggers only (section 7.2), and a mapped message on a
disabled slot updates the state like any other. A mapped message updates its
slot when the last of its template's key, price and size fields has been
extracted. A message aborted before that point makes no update, and a message
aborted after it keeps its update. The update, with t the message's time
stamp, price p and size s as 64-bit values and k the EWMA setting of the
message's bank, is

.. code-block:: text

   last_time  = t[31:0]
   last_price = p[47:0]                                     (template has a price)
   ewma       = trunc48(sext(ewma) + ((p - sext(ewma)) >>> k))   (template has a price)
   last_size  = s[31:0]                                     (template has a size)

The arithmetic is 64-bit two's complement. Back-to-back messages on one slot,
also across datagrams, each see the previous message's update.

5.3 Derived features
--------------------

A derived entry selects one of six values, computed from the slot state before
the message's own update. An unmapped message uses a zero state and makes no
update. Each value is quantized with its feature's quantizer.

All derived entries of a message land together, three cycles after the key
field lands or, when the template uses select 3 or 4 and the price field lands
later, three cycles after the price field. Passes of earlier messages that
still occupy the instrument state can delay them further. For the latency
target the source field of every derived feature of such a template is
therefore the later of the key and the price. A message that is aborted before
that point lands no derived feature.

.. list-table::
   :header-rows: 1

   * - Select
     - Value
   * - 0
     - sext(last_price)
   * - 1
     - last_size
   * - 2
     - sext(ewma)
   * - 3
     - p - sext(last_price)
   * - 4
     - p - sext(ewma)
   * - 5
     - (t[31:0] - last_time) mod 2^32

6. Evaluation
=============

6.1 Trees and shapes
--------------------

The profile selects one of four shapes. The 2,048 leaves form 16 groups of 128,
and every group holds whole trees.

.. list-table::
   :header-rows: 1

   * - Shape
     - Depth d
     - Trees
     - Trees per group
     - Group position of a node
   * - 0
     - 4
     - 128
     - 8
     - {tree[2:0], heap[3:0]}
   * - 1
     - 5
     - 64
     - 4
     - {tree[1:0], heap[4:0]}
   * - 2
     - 6
     - 32
     - 2
     - {tree[0], heap[5:0]}
   * - 3
     - 7
     - 16
     - 1
     - heap[6:0]

Nodes are numbered in heap order from 1 at the root, and the children of node
h are 2h (left) and 2h + 1 (right). Leaf j of a tree, counting from 0 at the
left, is heap index 2^d + j, and its index in the group is {tree, j}. Global
tree number = group × trees per group + tree. A message goes right at a node
when the node's feature value is greater than its signed 16-bit threshold.

6.2 Resolution rule
-------------------

Nodes are applied in any order. Each node that sends the message right removes
the leaves of its left subtree from the tree's alive set. A tree is resolved
as soon as every node whose left subtree holds the tree's leftmost alive leaf
has been evaluated, and the tree then exits at that leaf. These nodes are the
nodes of the path from the root to that leaf at which the path goes left. The
exit leaf is always the leaf that full evaluation would reach.

A tree exits at the earliest four cycles after the landing that resolves it.
Each lane of a group compares one record per cycle, the earliest landing
first, so a record waits while records of earlier landings are pending in its
lane. Of two landings in one cycle, the fields and constants of a message, or
the features of a canary vector, go ahead of the derived features in every
lane they share, whichever message is older. Lane i holds records i, i + 32,
i + 64 and i + 96 of the group's list (section 10.6), so the records of a
landing that covers more than 32 records of a group are compared over up to
four cycles.

Each group exits at most one tree of each leaf memory per cycle, of the oldest
message first and then the lowest tree first. The even and the odd trees of a
group use one leaf memory each, so the eight trees of a shape-0 group that
resolve together exit over four cycles. Trees of at most two messages exit in
one cycle, those of the two oldest messages (canary vectors included) that
have a resolved tree waiting, and a resolved tree of any younger message
waits.

6.3 Score and decision
----------------------

A leaf is a signed 16-bit value. The score is the signed 24-bit sum of the exit
leaves of all trees. The profile holds a buy threshold B and a sell threshold
S, with S < B. The decision on the score is buy when score ≥ B, sell when
score ≤ S, and none otherwise. A message that is aborted before it is decided,
of unknown type or without an active bank gets decision none. A message with
no active bank or of unknown type is decided none five cycles after the framer
takes the data item that holds its type byte (section 4.5). A message refused
by a length or template check of section 4.2 is decided none seven cycles
after that item is taken, whatever the size of its template. Both hold when
no other decision waits, and neither decision waits for the later bytes of
the message.

The block keeps a lower bound L and an upper bound U per message. They start at
the sums of every tree's minimum and maximum leaf, and each exit moves them by
the leaf's distances to its tree's minimum and maximum. When every tree has
exited, L = U = score, and the message is decided on its score.

Early decision is the profile's header flag (section 10.2). With it set, a
message is decided at the first exit after which its bounds fix the decision.
When the starting bounds already fix it, that is the message's first exit, so
a message that lands no feature is never decided early. The rules are given in
the table and are tested in the order listed.

.. list-table::
   :header-rows: 1

   * - Bounds
     - Decision
     - Score in the trigger record
   * - L ≥ B
     - buy
     - L
   * - U ≤ S
     - sell
     - U
   * - L > S and U < B
     - none
     - no trigger

Since L ≤ score ≤ U, an early decision always equals the decision on the
score. The score still completes for the log record and the canary. A decision
taken before the last tree has exited is early, and its trigger record has the
early bit set (section 7.3). A decision taken at the last exit is a decision on
the score, with the early bit clear, also when early decision is on.

Trees that exit in the same cycle move the bounds together. The rules are
tested once per cycle, on L and U after every exit of that cycle, and the
trigger record carries that L (buy) or U (sell). When the cycle holds the last
exit, the decision is on the score and not early, even when the bounds after
some of that cycle's exits would already have fixed it.

The bounds are tested in the cycle after the exits, and a decision that the
test fixes is taken in the next cycle, so a message is decided two cycles
after the exit that fixes its decision. Decisions are taken one per cycle. A
decision that cannot be taken in the cycle after its test waits, and waiting
decisions are taken ahead of those fixed later. When the tests of one cycle
fix the decisions of two messages and no decision waits, the decision of the
older message is taken in the cycle after the tests and the other one cycle
later. The order among several waiting decisions is free. The cycle in which
a decision is taken is the cycle its log record holds (section 8.3), and a
decision whose key lookup has returned is offered for admission in that cycle
(section 7.2).

Each abort reaches the evaluator in one cycle, the cycle of the abort. The
abort wins over a decision of its message that has not been taken by then,
which includes a decision whose bounds are tested in the cycle of the abort
and a decision that waits. The message then gets decision none with the ABORT
flag in the cycle of the abort. A decision taken in the cycle of the abort or
earlier was fixed by a test before the abort, and it stands (section 4.2).

Exits follow no data-item order. Because of the exit and lane rules of
section 6.2, a tree resolved by a feature of a later data item can exit
before, or in the same cycle as, a tree resolved by an earlier item, and a
derived feature lands three cycles after its source field (section 5.3). The
bound in an early trigger record follows the order in which the trees
actually exit.

7. Triggers
===========

7.1 Regulators
--------------

Each of the 64 group regulators and the global regulator follows the (σ, ρ)
flow regulation of "Design and Implementation of AXI-based Network-on-Chip
Systems for Flow Regulation", section 2.5. A regulator holds σ (0 to 255),
ρ = num/den (num ≤ den ≤ 255, den ≥ 1), a token count and a fraction. Every
cycle in which tokens < σ, the fraction grows by num, and when it reaches den,
den is subtracted and one token is added. At σ tokens the fraction is held at
zero. ``reg_set`` keeps the token count, limited to the new σ, and clears the
fraction, so it never refills or overdraws the bucket.

Within one cycle the refill is judged on the token count at the start of the
cycle, and a token taken at a handshake is subtracted after the refill, with
the count floored at zero. ``reg_set`` takes effect in the cycle after the
trigger unit takes its command from the command queue. There it sets the
count to the smaller of the new σ and the count left after that cycle's take,
clears the fraction and adds no token in that cycle. A trigger admitted in or
before that cycle counts as presented before the ``reg_set``. When the command
queue holds no earlier command, the trigger unit takes a ``reg_set`` in the
cycle after the first cycle in which its doorbell's ``s_axil_bvalid`` is high,
so the ``reg_set`` takes effect one cycle later.

Since a token is taken at every trigger handshake, the triggers that draw on
one regulator number at most σ + ρt in any window of t cycles in which its
settings do not change.

7.2 Admission
-------------

Decisions are offered for admission in the order they are taken, which is not
message order (section 4.2), and each decision is offered once. A buy or sell
waits until the key lookup has returned the message's slot, group and enable,
which can be after the decision when the key comes late in the message. A
decision none is not offered.

The lookup returns in cycle L + 4, where L is the cycle in which the key field
lands (section 4.3), whether or not the field has its land bit set. It does
not wait for the message's derived features, its price or size, or its end.
The lookup shares the instrument state pipeline with the passes of other
messages and with map edits, and every cycle it waits there delays it by one.
It waits behind a pass requested ahead of it (a key, or a price or size that
arrived after its message's key), and for one cycle when the pass ahead of it
writes the slot it has found. A message without a key field, of unknown type
or without an active bank is unmapped, and its lookup returns before any
decision of the message can be taken. A message that ends before its key
field lands is unmapped, and its lookup returns after its end. A buy or sell
taken before its lookup returns is offered in the cycle of the return, and
one taken later in the cycle in which it is taken.

A decision is admitted as a trigger when all of these hold:

* it is buy or sell,
* the message is mapped and its slot is enabled,
* the slot's group regulator and the global regulator each hold a token at
  the start of the cycle, before that cycle's refill,
* the engine is not halted,
* no trigger waits behind the output stage (section 7.3), and the output
  stage holds no trigger or its trigger completes its handshake in this
  cycle,
* the outstanding-trigger table (64 entries) has a free entry.

An entry of the table is held from the trigger's admission until the
handshake of its confirm or cancel record, and a decision offered from the
next cycle on can use it.

A canary vector makes no decision and is never offered. A buy or sell taken
in or before the cycle of its message's abort stands. It is offered and
admitted by the list above, also when its key lookup returns after the abort,
and its log record carries the ABORT flag. The frame of an aborted message is bad, so a trigger that has
left gets a cancel (section 7.4).

At most one decision is offered per cycle, and a second decision ready in
the same cycle is offered in a later one. A decision whose key lookup has
returned is offered in the cycle in which it is taken, the cycle its log
record holds (section 8.3), and a buy or sell that waits for the lookup is
offered in the cycle the lookup returns or, when another decision is offered
then, later. An admitted trigger is presented from the next cycle when the
output stage is free. A decision that is not admitted is
suppressed and counted once, under the first failing reason of the list:
halted, disabled or unmapped, no group token, no global token, output busy,
table full. An unmapped or disabled instrument is such a reason, and the
message keeps its one decision. Output busy applies only while a trigger is
presented or waiting and does not complete its handshake in this cycle. A
confirm or cancel in the output stage is never a reason, because a decision
admitted behind it waits. The two tokens are taken at the AXI4-Stream
handshake of the trigger record. When a presented or waiting trigger draws on
the same regulator as the decision, its token counts as already spent. The
token count never goes below zero. A trigger has left once ``m_axis_tvalid``
is asserted with it, and a waiting trigger has not yet left. The trigger
counter (counter 16) counts at the handshake, and the cancel counter
(counter 23) at the cancel's handshake. A waiting trigger that a halt
withdraws is counted under halted (counter 17) only (section 7.5).

7.3 Records
-----------

Every stream beat is one 128-bit record, with ``tlast`` set. The fields are
given in the table.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Trigger
     - Confirm, cancel
   * - 127:126
     - kind
     - 1
     - 2 confirm, 3 cancel
   * - 125:124
     - side
     - 1 buy, 2 sell
     - side of the trigger
   * - 123
     - early
     - 1 when decided early (section 6.3)
     - 0
   * - 122:111
     - slot
     - instrument slot
     - slot of the trigger
   * - 110:79
     - seq
     - message sequence
     - sequence of the trigger
   * - 78:55
     - score
     - signed score, or the deciding bound when early
     - 0
   * - 54:39
     - epoch
     - epoch of the message
     - epoch of the trigger
   * - 38:0
     - stamp
     - ``tod_ns[38:0]`` at the frame's start character
     - stamp of the trigger

A trigger record has strict priority over confirm and cancel records. A
presented record is never withdrawn, so a trigger admitted while a confirm or
cancel is presented and not taken waits behind that record. It is presented
in the cycle after that record's handshake, ahead of every other queued
confirm or cancel, unless a halt withdraws it first (section 7.5). Its frame's
status can arrive while it waits, and its confirm or cancel follows it on the
stream.

7.4 Confirm and cancel
----------------------

When a frame's status is known and every message of the frame has been
decided and its decision admitted or refused, each trigger of the frame that
has left gets a confirm if the frame is good or a cancel if it is bad. A
frame's status is delivered after the decisions of all its messages, whatever
their order, also when the FCS arrives long after the last of them. Confirm
and cancel records leave in trigger order, and every trigger that has left
gets exactly one confirm or cancel. A trigger withdrawn at a halt before it
left gets none (section 7.5).

Because decisions are taken out of message order, a trigger of the next frame
can leave before the last trigger of the current one. The frame's status then
resolves only its own triggers, and their records wait in trigger order
behind the earlier trigger of the next frame until that frame's status is
known.

7.5 Halt
--------

``eng_halt`` acts at its doorbell write, which takes effect at the rising edge
at which its ``s_axil_bvalid`` rises (section 8). The halt's first cycle is the
first cycle in which that ``s_axil_bvalid`` is high, and the cycle before it is
called the cycle of the write below. The AW and W handshakes of the doorbell
come earlier. From the halt's first cycle no decision is admitted, so a
decision offered for admission in the cycle of the write can still be
admitted, and one offered from the halt's first cycle on is counted as halted
(section 7.2).

The triggers outstanding in the halt's first cycle are treated by where they
stand in that cycle.

* A trigger presented on the stream (``m_axis_tvalid`` high with it) has left.
  It stays presented until its handshake, as every presented record does, and
  then gets a cancel.
* A trigger waiting behind a presented confirm or cancel has not left, also
  when it was admitted in the cycle of the write. It is withdrawn and never
  presented, even when the record ahead of it completes its handshake in the
  halt's first cycle. Its outstanding-table entry is freed without a record,
  it takes no token, and no confirm or cancel is sent for it.
* Every other trigger that has left without its confirm or cancel gets a
  cancel, and nothing more is sent for it. These cancels are queued at once
  and do not wait for the status of their frames.

A confirm or cancel presented in the halt's first cycle completes its
handshake unchanged, and every confirm queued behind it is replaced by a
cancel. Tokens are not refunded. From the cycle after the halt's first cycle
until ``eng_resume``, no trigger record is newly presented on the stream.

A withdrawn trigger is counted once under halted (counter 17) and under
neither counter 16 nor counter 23. The halted counter takes one event per
cycle, so when a decision is also refused as halted in the halt's first
cycle, the withdrawal is counted in the first later cycle in which no decision
is refused as halted. The bound of section 8.1 then runs from that cycle.

``eng_resume`` reopens admission from the first cycle in which its doorbell's
``s_axil_bvalid`` is high. A trigger admitted after the resume waits for its
own frame's status. An ``eng_halt`` while the engine is halted and an
``eng_resume`` while it runs have no effect.

7.6 Latency and throughput
--------------------------

The trigger latency runs from the receive word (cycle t of section 4.5) that
carries the last byte of the last feature the decision needed, to the cycle in
which the trigger's ``m_axis_tvalid`` rises. The needed byte is never earlier
than the type byte. For a decision on the score it is the latest byte among
the features on the paths of all trees, and for an early decision the latest
among the features on the paths of the trees that had exited when the bounds
fixed it. A derived feature counts with its source field (section 5.3). The
key always counts, because a buy or sell is admitted only once its lookup has
returned (section 7.2).

The latency target is given in the table. It applies while no feature drives
more than 512 nodes, and it assumes a free output stage, because a record held
by ``m_axis_tready`` holds every trigger behind it. Messages shorter than
32 bytes back to back and profiles close to the node limit miss the target,
and the Verification Plan, section 12, lists the cases measured.

.. list-table::
   :header-rows: 1

   * - Shape
     - Trees
     - Latency target
   * - 0
     - 128
     - 20 cycles
   * - 1
     - 64
     - 20 cycles
   * - 2
     - 32
     - 16 cycles
   * - 3
     - 16
     - 16 cycles

Back-to-back frames of 1,518 bytes, each carrying 32-byte messages back to
back in its 1,472 payload bytes, are received at line rate with no datagram
dropped by admission, and every message is decided. This holds for the
largest profiles, with 32 features that drive nodes and templates of 32
entries.

8. Registers
============

The AXI4-Lite port decodes the byte addresses in the table. Every register is
32 bits wide and word aligned. Address bits 1:0, ``awprot`` and ``arprot`` are
ignored. An access to an unlisted address returns SLVERR, a read of it returns
0 and a write has no effect.

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Description
   * - 0x0000
     - ID
     - RO
     - 0x4F464731
     - Block identifier
   * - 0x0004
     - VERSION
     - RO
     - 0x00020100
     - Register map version
   * - 0x0010
     - IRQ_STATUS
     - RO, W1C
     - 0
     - Interrupt causes 6:0, section 8.2
   * - 0x0014
     - IRQ_MASK
     - RW
     - 0
     - Interrupt enables 6:0, bit per cause
   * - 0x0020
     - ENGINE
     - RO
     - 0
     - Bit 0 halted, bit 1 active bank valid, bit 2 active bank, bit 3 commit
       armed, bits 31:16 epoch
   * - 0x0024
     - BANKS
     - RO
     - 0
     - Byte b for bank b: bit 0 clean, bit 1 canary passed, bit 2 active,
       bit 3 draining, bit 4 loading, bit 5 intact previous bank, bit 6
       canary running
   * - 0x0028
     - CYCLE_LO
     - RO
     - 0
     - Cycle count bits 31:0; a read also captures bits 63:32 for CYCLE_HI
   * - 0x002C
     - CYCLE_HI
     - RO
     - 0
     - Cycle count bits 63:32 as captured by the last CYCLE_LO read
   * - 0x0030
     - CANARY_INDEX
     - RO
     - 0
     - Bit 31 mismatch found by the last canary, bits 15:0 index of its first
       mismatching vector
   * - 0x0034
     - CANARY_EXPECTED
     - RO
     - 0
     - Expected score of that vector, sign-extended from 24 bits
   * - 0x0038
     - CANARY_SCORE
     - RO
     - 0
     - Score the evaluator gave that vector, sign-extended from 24 bits
   * - 0x003C
     - CANARY_CHECKED
     - RO
     - 0
     - Bits 15:0 vectors compared with their expected score by the running
       or last canary
   * - 0x0100 to 0x011C
     - DESC0 to DESC7
     - RW
     - 0
     - Command staging window
   * - 0x0120
     - DOORBELL
     - WO
     - 
     - A write pushes the staged descriptor
   * - 0x0124
     - CREDIT
     - RO, W1C
     - 16
     - Bits 4:0 free command credits, bit 8 doorbell refused (sticky)
   * - 0x0128
     - STATUS
     - RO, pop
     - 0
     - Oldest status word; a read removes it, an empty FIFO reads 0
   * - 0x012C
     - STATUS_CNT
     - RO
     - 0
     - Unread status words
   * - 0x0200
     - FEED
     - RW
     - 0x00040010
     - hdr_len 7:0, seq_off 15:8, seq_width 19:16, type_off 31:24 (0 to 15).
       A write that would leave type_off above 15 returns SLVERR and
       leaves FEED unchanged
   * - 0x0204
     - UDP_PORT
     - RW
     - 0
     - UDP destination port 15:0
   * - 0x0208
     - VLAN
     - RW
     - 0x00000003
     - Bit 0 accept untagged, bit 1 accept tagged, bit 2 match VID, VID
       27:16
   * - 0x0210
     - GROUP_EN
     - RW
     - 0
     - Enable bit per GROUP register
   * - 0x0220 to 0x023C
     - GROUP0 to GROUP7
     - RW
     - 0
     - Accepted IPv4 destination addresses
   * - 0x0300
     - LOG_CTRL
     - RW
     - 0
     - Bit 0 enable; cleared by a log write error
   * - 0x0304
     - LOG_STATUS
     - RO
     - 0x2
     - Bit 0 busy, bit 1 ring full (1 while LOG_SIZE is below 2), bit 2
       stopped by a write error
   * - 0x0308
     - LOG_BASE_LO
     - RW
     - 0
     - Ring base address bits 31:4, bits 3:0 read 0
   * - 0x030C
     - LOG_BASE_HI
     - RW
     - 0
     - Ring base address bits 63:32
   * - 0x0310
     - LOG_SIZE
     - RW
     - 0
     - Ring size in records, bits 23:0
   * - 0x0314
     - LOG_WR_INDEX
     - RO
     - 0
     - Slot the next written record takes, bits 23:0
   * - 0x0318
     - LOG_RD_INDEX
     - RW
     - 0
     - Slot the host reads next, bits 23:0
   * - 0x0400 to 0x04FC
     - STATS0 to STATS63
     - RO
     - 0
     - Event counters, section 8.1

A write takes effect at the rising edge at which its ``s_axil_bvalid`` rises.
The register holds the new value from that edge, and the block acts on it from
that edge or the next one. The next one applies to FEED in the message framer,
to UDP_PORT in the frame receiver, to the ring restart of a LOG_SIZE write
(LOG_WR_INDEX and the phase) and to ``irq`` (section 8.2). A read whose address handshake follows the write's
response handshake therefore sees the whole effect, and an earlier read may
see the old or the new value. A frame whose start character arrives after that
edge is received with the new FEED, UDP_PORT, VLAN, GROUP_EN and GROUP0 to
GROUP7. A frame in progress at the write, or a datagram still in the payload
FIFO, can be handled with the old values, the new ones or both.

A write changes only the bytes whose wstrb bit is set. The range checks of
FEED and LOG_RD_INDEX apply to the value the register would hold after the
write, with the bytes whose wstrb bit is clear taken from the current value.
A type_off above 15 in a byte that is not strobed is therefore not written
and refuses nothing, and a write that fails its check changes no byte. The
push of a DOORBELL write and the ring restart of a LOG_SIZE write take place
whatever wstrb holds. A write to a register of access RO, or RO with pop, is
answered OKAY and has no effect. A read of DOORBELL returns 0 with OKAY and pushes
nothing, and only a read of STATUS removes a status word. Bits that the table
does not name are reserved. They read 0, and writing them has no effect.

8.1 Statistics
--------------

Every counter is 32 bits wide, counts up from 0 after reset and wraps from
0xFFFFFFFF to 0. No counter saturates and none is cleared by software, so the
host takes differences of two reads modulo 2^32. A counter at 85 million
events per second (messages at line rate) wraps in about 50 s. Each counter is
read in one access, so a read never mixes two counts. The only two-word value
is the cycle count. A read of CYCLE_LO returns bits 31:0 and copies bits 63:32
into a holding register in the same cycle, and CYCLE_HI returns that holding
register, so reading CYCLE_LO and then CYCLE_HI gives one 64-bit value. The
cycle count is 0 until the synchronized release of section 3 and increments
at every rising edge after it, not at the rise of ``rst_n``. With the release
at rising edge R, a read of CYCLE_LO whose address handshake is at edge R + k
returns k - 1.

A counter includes its event at most four cycles after the event's handshake
at a port or its pulse inside the block, so a read after the traffic has
drained sees every count. The table lists the counted events. Counters 45 to
63 are reserved and read 0. Counters 24 to 32 count the retire stream, one
event per live message in message order, and a message with several flags
counts once under each flag. Counters 38 to 40
count status words as they enter the status FIFO. A load that fails its checks
(codes 0x10 to 0x1F) counts under 39, and every other status word with a
result code other than OK counts under 40. Counter 13 counts an admitted
datagram when the message framer takes its start, so counter 7 minus counter
13 is the number of admitted datagrams that the framer has not yet started,
and the two are equal once the traffic has drained.

Counters 0 to 3, 43 and 44 count a frame once, at its end, which is its
``/T/`` or the control character that ends it (section 4.1). The frame checks
finish three or four cycles after the word that carries the end, so these
counters include the frame at most seven cycles after the rising edge of
``clk`` that samples that word. A frame is good
(counter 43) when its preamble is correct and it passes the FCS,
control-character, length and truncation checks of section 4.1. A frame that
ends without ``/T/`` counts under 2. The truncation check applies only to a
datagram that passed the IPv4 header, UDP and destination checks, because its
IP total length is trusted only then. Such a frame that ends before its IP
total length plus the four FCS bytes counts under 44, whether or not it was
admitted. A bad frame counts once under every reason that applies (1, 2, 3
and 44). A frame with a bad preamble counts under 0 and 4 only. Counter 0 therefore equals counter 43
plus the bad frames plus the frames with a bad preamble.

A frame that ends before the last byte of its UDP length field gets no
datagram checks and counts under 4, besides any frame check it fails. Every
byte before the frame's end counts here, the bytes a complete frame would
carry as FCS included. The datagram checks therefore need at least
40 + 4 × (IHL − 5) bytes untagged and 4 bytes more tagged, which is 40 and 44
bytes with an IHL of 5 and 80 and 84 bytes with an IHL of 15. An IHL below 5
places the field as an IHL of 5 does. A frame with a correct preamble counts
exactly once under 4, 5, 6 or 7.

.. list-table::
   :header-rows: 1

   * - Counter
     - Event
   * - 0
     - Frame received
   * - 1
     - Bad FCS
   * - 2
     - Error character
   * - 3
     - Runt or oversize frame
   * - 4
     - Datagram header error
   * - 5
     - Datagram filtered
   * - 6
     - Datagram dropped by admission
   * - 7
     - Datagram admitted
   * - 8
     - Message started (every message that gets a context, also one without
       an active bank, of unknown type or refused by a check)
   * - 9
     - Message of unknown type
   * - 10
     - Message aborted
   * - 11
     - Message without an active bank
   * - 12
     - Zero length prefix
   * - 13
     - Datagram framed (start taken by the message framer)
   * - 14
     - Cycle in which back-pressure holds a template entry that has arrived
   * - 15
     - Cycle with the payload stream stalled
   * - 16
     - Trigger sent
   * - 17
     - Suppressed, halted
   * - 18
     - Suppressed, disabled or unmapped
   * - 19
     - Suppressed, no group token
   * - 20
     - Suppressed, no global token
   * - 21
     - Suppressed, output busy
   * - 22
     - Suppressed, table full
   * - 23
     - Cancel record sent
   * - 24
     - Message retired (decided live message)
   * - 25
     - Retired with ABORT
   * - 26
     - Retired with UNKNOWN
   * - 27
     - Retired with NO_MODEL
   * - 28
     - Retired with UNMAPPED (not mapped, section 8.3)
   * - 29
     - Decision buy
   * - 30
     - Decision sell
   * - 31
     - Decision none
   * - 32
     - Early decision
   * - 33
     - Confirm record sent (at its handshake)
   * - 34
     - Log record written (at a write response that moves the write index)
   * - 35
     - Log record dropped, ring full
   * - 36
     - Log record dropped, FIFO full or log recovering
   * - 37
     - Log write error response
   * - 38
     - Status word OK
   * - 39
     - Status word of a failed load
   * - 40
     - Status word with any other error
   * - 41
     - Doorbell refused
   * - 42
     - Epoch change (commit or rollback switch)
   * - 43
     - Frame good
   * - 44
     - Frame cut short (ends before its IP total length plus four FCS bytes)

8.2 Interrupts
--------------

IRQ_STATUS holds the causes in the table. Cause 0 follows the status FIFO.
Every other cause is sticky. It is set by its event, cleared by writing 1 to
its bit, and an event in the same cycle as the clear wins. IRQ_STATUS bit 1
and CREDIT bit 8 are one flag, and writing 1 to either clears it. ``irq`` is
registered. It rises in the cycle after a cause with its IRQ_MASK bit set
appears and falls in the cycle after the last such cause is gone. A read of
STATUS removes its word at the rising edge of its address handshake, also
while ``s_axil_rready`` is low. When that leaves the FIFO empty, cause 0 is
gone from that edge and ``irq`` falls at the next one, which is the earliest
edge of the read's data handshake.

.. list-table::
   :header-rows: 1

   * - Bit
     - Cause
     - Set by
   * - 0
     - Status word available
     - STATUS_CNT above 0 (level, not sticky)
   * - 1
     - Doorbell refused
     - A doorbell refused for lack of credit
   * - 2
     - Load done
     - The status word of an ``mdl_load`` entering the status FIFO, whatever
       its result
   * - 3
     - Commit switched
     - A change of the epoch (ENGINE bits 31:16), at a commit or rollback
       switch
   * - 4
     - Canary done
     - The status word of an ``mdl_canary`` entering the status FIFO,
       whatever its result
   * - 5
     - Log ring full
     - A record dropped because the ring was full
   * - 6
     - Log write error
     - A write response of SLVERR or DECERR on the log's bursts

A cause is set at most four cycles after its event at the ports.

8.3 Decision log
----------------

The block writes one 128-bit record for every live message, in message order,
into a ring of 16-byte slots in host memory. Canary vectors write no record.
The record is taken from the retire stream when the message is released, and
its fields are given in the table.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Content
   * - 127:96
     - seq
     - Message sequence
   * - 95:64
     - cycle
     - Cycle count (CYCLE_LO) in the cycle the decision was taken
       (section 6.3). For a message given decision none by its abort, this
       is the cycle of the abort
   * - 63:40
     - score
     - Signed full score, 0 when the message was aborted before its score
       completed
   * - 39:24
     - epoch
     - Epoch of the message
   * - 23:12
     - slot
     - Instrument slot of a mapped message, 0 otherwise. The unmapped bit
       tells a mapped message on slot 0 from an unmapped one
   * - 11:10
     - decision
     - 0 none, 1 buy, 2 sell
   * - 9
     - early
     - Decision taken early on the bounds
   * - 8
     - canary
     - Always 0
   * - 7
     - unmapped
     - Message not mapped (section 5.2), which includes every message of
       unknown type or without an active bank
   * - 6
     - abort
     - Message aborted
   * - 5
     - unknown
     - Unknown message type
   * - 4
     - no model
     - No active bank
   * - 3
     - gap
     - One or more records were dropped, or lost to a write error, since the
       record before this one
   * - 2:1
     - reserved
     - 0
   * - 0
     - phase
     - 1 on the first pass through the ring after LOG_SIZE is written, and
       inverted on every later pass

Record n of the ring is at LOG_BASE + 16 n. LOG_WR_INDEX is the slot the next
record is written to, and LOG_RD_INDEX is the slot the host reads next. The
records from LOG_RD_INDEX up to LOG_WR_INDEX (modulo LOG_SIZE) are in memory
and may be read. The write index moves only when the write response of a burst
arrives with OKAY, so every record before it has been written. The host frees
slots by writing LOG_RD_INDEX. A write that would leave bits 23:0 at or above
LOG_SIZE returns SLVERR and leaves LOG_RD_INDEX unchanged (section 8). On a
16-slot ring with LOG_RD_INDEX at 0, a write of 0x105 with wstrb 0001 sets it
to 5. The phase bit lets the host find new records by polling memory instead
of LOG_WR_INDEX.

Logging is started by writing LOG_BASE_LO, LOG_BASE_HI and LOG_SIZE, then
LOG_CTRL.enable. Writing LOG_SIZE sets LOG_WR_INDEX and LOG_RD_INDEX to 0 and
the phase to 1, so the new ring starts empty. It leaves the gap bit pending,
so when records were dropped after the last one written, the first record of
the new ring carries the gap bit. LOG_BASE and LOG_SIZE take a write only
while LOG_CTRL.enable is 0 and LOG_STATUS.busy is 0, and a write at any other
time is ignored with an OKAY response. LOG_STATUS.busy is 1 while records are
queued or a burst waits for its response. It falls at the edge of the write
response handshake of the last burst when no record is queued. A LOG_SIZE
write whose ``s_axil_bvalid`` rises at that edge still finds busy at 1 and is
ignored. A message released while LOG_CTRL.enable is 0 gets no record, is not
counted as dropped and sets no gap bit. Clearing LOG_CTRL.enable stops new
records, and the records already queued are still written.

**Ring full and drops.** A record claims its ring slot when it enters the
record FIFO, which holds 128 records. A record released while logging is on is
dropped and counted when its slot is the last free one, that is when the slot
after it is LOG_RD_INDEX (ring full, counter 35, cause 5), or else when the
FIFO holds 128 records (counter 36). A ring of LOG_SIZE slots therefore holds at
most LOG_SIZE - 1 records, and a LOG_SIZE below 2 drops every record as ring
full. The check compares with LOG_RD_INDEX one cycle after the record's
retire beat. Drops never stall the retire stream or any other unit, and the next
record written has its gap bit set. LOG_STATUS.full shows the ring full
condition at the time of the read.

**Write errors.** A write response of SLVERR or DECERR is counted (counter
37), sets cause 6 and LOG_STATUS bit 2, and clears LOG_CTRL.enable. No new
burst is issued. Bursts already issued complete, and their responses are
counted when they are errors but never move the write index. When the last
response has arrived, the records still queued are discarded, and LOG_WR_INDEX
stays at the first slot of the failed burst. Discarded records are counted under
no counter, and only the gap bit of the next record written marks their loss. The host re-enables logging by
writing 1 to LOG_CTRL.enable, which clears LOG_STATUS bit 2. The next record
is written at LOG_WR_INDEX, over the failed slots, with its gap bit set.
Records released after the re-enable but before the discard has finished are
dropped and counted under counter 36. An error response to a burst issued
before the re-enable clears LOG_CTRL.enable again, so logging stays off until
a write of LOG_CTRL that follows the last of those responses. An error
response clears LOG_CTRL.enable at the rising edge after its handshake, so it
overrides a write of LOG_CTRL whose ``s_axil_bvalid`` rises at the handshake
edge or at that next edge.

**AXI4 use.** The log uses only the write channels of ``m_axi``, and the
loader and canary use only the read channels, so reads and writes never wait
for each other. When both are busy, both proceed at the rate the host memory
accepts, and their order in memory is free, because the ring and the images
must not overlap. Every write burst has the address fields of section 2.1 and
``wstrb`` all ones. A burst holds the records queued when it is issued, up to
16 beats, and ends at the last slot of the ring and at every 4 KB boundary. At
most 16 bursts are waiting for a response. The first data beat of a burst
follows its address handshake by at least one cycle, ``wlast`` marks its last
beat, and ``bready`` is 1 from the first cycle after the release of reset
(section 3).


9. Commands
===========

9.1 Doorbell and credit
-----------------------

The host writes a descriptor into DESC0 to DESC7 and then writes DOORBELL,
which copies the eight words into the command queue. DESC0 to DESC7 keep their
contents, so a write after the doorbell changes only later commands, and a
second doorbell queues the same descriptor again. ``eng_halt`` and
``eng_resume`` act at the doorbell, are never refused and write no status
word. Every other doorbell is accepted only while queued commands, running
commands and unread status words together number fewer than 16. A refused
doorbell is answered OKAY, sets CREDIT bit 8 and IRQ_STATUS bit 1 and queues
nothing. An accepted command writes exactly one status word.

Commands are dispatched by unit: model commands, map edits and regulator
commands each run in queue order within their unit, and a command waiting for
a busy unit never holds back another unit's commands. An unknown opcode is
answered with BAD_OPCODE.

A status word enters the status FIFO when its command ends, so the words
follow the progress of the units and not queue order. The host matches a word
to its command by the tag. When commands of two units end in one cycle, both
words enter the FIFO and their order is free, except for the canary word of
section 11.4.

On an idle block (no traffic, the command queue empty and the reset walk of
section 3 over) a status word enters the FIFO at the edge given in the table.
Edge D is the edge at which the doorbell's ``s_axil_bvalid`` rises. ofg_ist
therefore takes an idle map command at edge D + 2 (section 5.1).

.. list-table::
   :header-rows: 1

   * - Command
     - Status word enters at
   * - Unknown opcode (BAD_OPCODE)
     - D + 1
   * - ``reg_set``
     - D + 4
   * - Model command refused when mdl takes it
     - D + 4
   * - ``inst_unmap``, and ``inst_map`` without a move
     - D + 5

A read of STATUS or STATUS_CNT sees the FIFO as it was before the edge of its
address handshake. A word that enters at that edge is therefore left for the
next read of STATUS. The word that a STATUS read removes frees its credit for
a doorbell whose ``s_axil_bvalid`` rises at a later edge. A doorbell whose
``s_axil_bvalid`` rises at the edge of that address handshake still counts
the word as unread.

9.2 Descriptor
--------------

The descriptor fields are given in the table. Every bit outside the fields
of the command being rung is ignored, so the regulator index of ``reg_set`` is
DESC1 bits 6:0 whatever bits 31:7 hold. Software should write such bits as 0.

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - DESC0
     - 7:0
     - opcode (1 to 9, any other value is answered BAD_OPCODE)
   * - DESC0
     - 15:8
     - tag, returned in the status word
   * - DESC0
     - 16
     - bank
   * - DESC0
     - 17
     - force (``mdl_commit``)
   * - DESC0
     - 18
     - next (``mdl_commit``, switch at the next message)
   * - DESC0
     - 19
     - enable (``inst_map``)
   * - DESC0
     - 20
     - reset_state (``inst_map``)
   * - DESC1
     - 31:0
     - ``mdl_load``, ``mdl_canary``: source address low; ``mdl_commit``:
       target sequence; ``inst_map``, ``inst_unmap``: key; ``reg_set``:
       regulator index 6:0 (0 to 63 group, 64 global)
   * - DESC2
     - 31:0
     - ``mdl_load``, ``mdl_canary``: source address high; ``inst_map``:
       slot 11:0, group 21:16; ``reg_set``: σ 7:0, num 15:8, den 23:16
   * - DESC3
     - 31:0
     - ``mdl_load``: length in bytes; ``mdl_canary``: vector count, 1 to
       65,535
   * - DESC4
     - 31:0
     - ``mdl_load``: expected CRC-32

The opcodes are listed in the table.

.. list-table::
   :header-rows: 1

   * - Opcode
     - Command
   * - 1
     - ``mdl_load bank src len crc``
   * - 2
     - ``mdl_canary bank src count``
   * - 3
     - ``mdl_commit bank target|next force``
   * - 4
     - ``mdl_rollback``
   * - 5
     - ``inst_map key slot group enable reset_state``
   * - 6
     - ``inst_unmap key``
   * - 7
     - ``reg_set index sigma num den``
   * - 8
     - ``eng_halt``
   * - 9
     - ``eng_resume``

9.3 Status word
---------------

A status word has bit 31 set, the opcode bits 3:0 in bits 27:24, the tag in
bits 23:16, the result code in bits 15:8 and a detail byte in bits 7:0. The
detail byte is the way for an ``inst_map`` answered OK, the regulator index
for ``reg_set``, the opcode byte for BAD_OPCODE, bits 7:0 of the vector index
for MISMATCH and bits 7:0 of the vectors compared for STOPPED, and 0
otherwise. The codes are listed in the table.

.. list-table::
   :header-rows: 1

   * - Code
     - Name
     - Meaning
   * - 0x00
     - OK
     - Done; ``inst_map`` detail bit 0 is the way that holds the key, bit 1
       is set when a resident entry was moved to make room (section 5.1)
   * - 0x01
     - BUSY
     - Refused: bank active or draining, or a switch armed
   * - 0x02
     - BAD_OPCODE
     - Unknown opcode
   * - 0x03
     - BAD_ARG
     - Argument out of range
   * - 0x04
     - UNSUPPORTED
     - Reserved and never returned by this build, in which opcodes 1 to 9
       are all implemented
   * - 0x10 to 0x1F
     - Load errors
     - Section 10.8. A canary whose vector read returns SLVERR or DECERR
       answers 0x1B or 0x1C.
   * - 0x20
     - NOT_CLEAN
     - Commit or canary of a bank that did not load clean
   * - 0x21
     - NO_CANARY
     - Commit without a passed canary and without force
   * - 0x22
     - SUPERSEDED
     - An armed commit or rollback was replaced by a later ``mdl_commit`` or
       ``mdl_rollback``
   * - 0x23
     - ACTIVE
     - Commit or canary of the bank that is already active
   * - 0x24
     - MISMATCH
     - A canary vector's score differs from its expected score
   * - 0x25
     - STOPPED
     - A canary ended by an urgent command before its result was known
       (section 11.4)
   * - 0x30
     - NO_PREVIOUS
     - Rollback without an intact previous bank
   * - 0x40
     - MAP_FULL
     - Both buckets of the key are full and no resident entry can move
   * - 0x41
     - NOT_MAPPED
     - Unmap of an absent key
   * - 0x50
     - REG_ARG
     - Regulator index over 64, den 0 or num over den

9.4 Canary vectors
------------------

A canary vector is 144 bytes (nine 16-byte beats), and vector i of an
``mdl_canary`` is read from src + 144 i. Its layout is given in the table.
Multi-byte fields are little endian.

.. list-table::
   :header-rows: 1

   * - Byte
     - Size
     - Field
   * - 0 to 127
     - 2 each
     - Feature f (0 to 63) at byte 2 f, signed 16-bit
   * - 128
     - 3
     - Expected score, signed 24-bit
   * - 131
     - 13
     - Reserved, ignored

A vector carries all 64 features and lands them straight into the evaluator,
so templates, quantizers and derived features play no part. Its score is the
full score of section 6.3 under the canary's bank, also when early decision is
on. A vector makes no trigger, no log record and no slot-state update.

The status word is OK when every vector matched, or MISMATCH for the vector
with the lowest index whose score differs. CANARY_INDEX, CANARY_EXPECTED and
CANARY_SCORE (section 8) then give that index and both scores. The three
registers read 0 from the start of a canary until it finds a mismatch. A
canary that ends at once with STOPPED (section 11.2) has started, so it also
leaves them and CANARY_CHECKED at 0.

10. Profile image
=================

10.1 Layout
-----------

A profile image is 29,824 bytes (0x7480). Multi-byte fields are little
endian. Its sections are listed in the table.

.. list-table::
   :header-rows: 1

   * - Offset
     - Size
     - Section
   * - 0x0000
     - 64
     - Header
   * - 0x0040
     - 32
     - Type table, 16 entries of 2 bytes
   * - 0x0060
     - 32
     - Reserved, zero
   * - 0x0080
     - 1,024
     - Quantizers, 64 entries of 16 bytes
   * - 0x0480
     - 2,048
     - Templates, 16 of 32 entries of 4 bytes
   * - 0x0C80
     - 2,048
     - Directory, 64 features × 16 groups × 2 bytes
   * - 0x1480
     - 8,192
     - Node lists, 16 groups × 128 records × 4 bytes
   * - 0x3480
     - 16,384
     - Leaves, 16 groups × 128 leaves × 8 bytes

10.2 Header
-----------

The header fields are listed in the table. Unlisted header bytes must be 0.

.. list-table::
   :header-rows: 1

   * - Byte
     - Size
     - Field
   * - 0
     - 4
     - Magic 0x4247464F ("OFGB")
   * - 4
     - 2
     - Version, 2
   * - 6
     - 1
     - Shape 0 to 3
   * - 7
     - 1
     - Flags, bit 0 early decision, bits 7:1 0
   * - 8
     - 4
     - Buy threshold B, signed, within 24 bits
   * - 12
     - 4
     - Sell threshold S, signed, within 24 bits
   * - 16
     - 1
     - EWMA k, 0 to 15

10.3 Type table
---------------

Entry t is a 16-bit word: type byte in bits 7:0, template entry count (0 to
32) in bits 13:8, valid in bit 15, and bit 14 must be 0. Valid entry t uses
template t. The count and bit 14 are checked in every entry, valid or not.

10.4 Quantizers
---------------

Entry f holds the offset of feature f in bytes 0 to 7 (signed) and the shift in
byte 8 (0 to 63). Bytes 9 to 15 must be 0.

10.5 Templates
--------------

Template t is at 0x480 + 128 t and entry e at 4 e within it. Entries at or
beyond the entry count of type table entry t must be 0, also when the entry
is not valid. The entry is a 32-bit word.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 31:30
     - kind: 1 field, 2 derived, 3 constant
   * - 29:24
     - feature id
   * - 23
     - land (a field with land 0 only carries a role)
   * - 22:21
     - role: 0 none, 1 key, 2 price, 3 size (fields only)
   * - 20
     - signed
   * - 19
     - little endian
   * - 18:16
     - width - 1
   * - 15:0
     - field: body offset; derived: select (0 to 5); constant: value

10.6 Directory and node lists
-----------------------------

Each group's nodes form one list of records. The records of one feature are
one contiguous run of the list, the runs follow each other with no gap in any
order of features, and together they hold exactly the group's nodes (120, 124,
126 or 127 for shapes 0 to 3). Record k of group g is at 0x1480 + 4 (128 g + k).
It holds the threshold (bits 15:0, signed) and the group position of its node
(bits 22:16), and bits 31:23 must be 0. Records at or beyond the group's node
count must be 0.

Directory entry (f, g) at 0xC80 + 2 (16 f + g) gives the run of feature f in
group g: the start record (bits 6:0) and the length (bits 14:7, 0 to 128).
Bit 15 must be 0, and an entry of length 0 must be 0. The runs of one group
can appear in any order of features. A feature drives nodes when it has a run
of non-zero length in some group. At most 32 features drive nodes.

Record k of a group is compared by lane k mod 32 of the group. A list holds at
most 128 records, so each lane compares at most four records of a message,
whatever the features and runs.

10.7 Leaves
-----------

Leaf word (g, i) at 0x3480 + 8 (128 g + i) holds the leaf value (bits 15:0,
signed), its distance to its tree's minimum leaf (bits 31:16) and to its tree's
maximum leaf (bits 47:32). Bits 63:48 must be 0.

10.8 Load checks
----------------

The loader checks every image as it streams in. The bank is clean only when
every check passes. When several checks fail, the status gives the one listed
first in the table. Code 0x11 is a refusal of section 11.2 rather than a
load check. It is tested when mdl takes the command, ahead of the BAD_ARG and
BUSY refusals, so a load refused with it issues no read and leaves the bank's
flags and its previous-bank mark unchanged. The checks below it run on every
load that has started.

A read response other than OKAY stops the image. No read is issued after it,
the reads in flight are drained and their data is dropped, and the status is
0x1B or 0x1C for the first such response in image order (SLVERR or DECERR),
whatever the later ones are.

.. list-table::
   :header-rows: 1

   * - Code
     - Check
   * - 0x11
     - Length equal to 29,824 (a refusal, no read issued)
   * - 0x1B, 0x1C
     - Every read returned OKAY (SLVERR, DECERR)
   * - 0x10
     - CRC-32 (the zlib polynomial) of the whole image equal to DESC4
   * - 0x12
     - Magic, version, shape 0 to 3, flag bits 7:1 0, EWMA k 0 to 15, header
       bytes 17 to 63 0, and the reserved bytes 0x60 to 0x7F 0
   * - 0x13
     - Thresholds within 24 bits and S < B
   * - 0x14
     - Type table: in every entry the count up to 32 and bit 14 0, and the
       type bytes of valid entries distinct
   * - 0x15
     - Templates, all 16 of them: entries below the count of kind 1 to 3 and
       entries from the count on 0. Fields, land 0 included, in order of their
       last byte (offset + width - 1, equal allowed) and at most one field per
       role. Derived and constant entries with land 1 and bits 22:16 0.
       Derived selects (bits 15:0) 0 to 5, each at most once, a key field for
       any derived entry and a price field for selects 3 and 4. The feature
       ids of landing fields, derived and constant entries distinct. Every
       width of a field (1 to 8 bytes) and every constant value is legal, and
       the feature id of a field with land 0 is not checked
   * - 0x16
     - Quantizers: shift 0 to 63, reserved bytes 0
   * - 0x17
     - Directory: every run inside its group's list (start + length no more
       than the group's node count), bit 15 0, and an entry of length 0 equal
       to 0
   * - 0x1D
     - Directory: no two runs of one group share a record
   * - 0x1F
     - Directory: the run lengths of every group add up to its node count
   * - 0x1E
     - Directory: at most 32 features drive nodes
   * - 0x18
     - Node lists: every node position of the shape present exactly once
       among the records below the group's node count, bits 31:23 of those
       records 0, and records at or beyond the node count 0
   * - 0x19
     - Leaves: bits 63:48 of every leaf word 0, and in every tree the value
       minus its distance to the minimum is one constant, the value plus its
       distance to the maximum is one constant, and both smallest distances
       are 0
   * - 0x1A
     - Every feature that drives nodes is delivered by every valid type's
       template, as a landing field, a derived entry or a constant

11. Model banks
===============

11.1 Bank state
---------------

The block keeps two profile banks. Each bank is clean when its last load
passed every check, active when messages starting now use it, and draining
when it is not active but a message that uses it is still in flight. A bank's
canary flag is set when a canary passes on it, and cleared by the start of a
load or of another canary on it. The previous bank is the bank that was active
before the last switch. It stays intact until a load into it starts.

11.2 Commands
-------------

The model commands run one at a time in queue order, and their rules are given
in the table. Refusals are checked in the order listed.

.. list-table::
   :header-rows: 1

   * - Command
     - Refused when
     - Effect
   * - ``mdl_load``
     - Length not 29,824 (0x11), source not 16-byte aligned (BAD_ARG), bank
       active or draining or a switch armed (BUSY)
     - Clears the bank's flags, fetches the image into the bank's tables
       through free memory cycles, and checks it. Status at the end.
   * - ``mdl_canary``
     - Count 0 or above 65,535, or source not 16-byte aligned (BAD_ARG),
       bank not clean (NOT_CLEAN), bank active (ACTIVE), a switch armed
       (BUSY)
     - Clears the bank's canary flag and runs the vectors of section 9.4
       through the bank (section 11.3). Status at the end, OK, the first
       mismatch or STOPPED. OK sets the canary flag. A canary that passes
       these checks while an urgent command is queued ends at once with
       STOPPED and no vector compared.
   * - ``mdl_commit``
     - Bank not clean (NOT_CLEAN), canary flag clear and force 0
       (NO_CANARY), bank already active (ACTIVE)
     - Arms the switch. A switch that is already armed is replaced and
       answers SUPERSEDED. A refused commit leaves the armed switch in
       place. The status is written at the switch.
   * - ``mdl_rollback``
     - No intact previous bank (NO_PREVIOUS)
     - Arms a switch back to the previous bank at the next message, like a
       commit with ``next`` and ``force``. It replaces an armed switch,
       which answers SUPERSEDED. A refused rollback leaves the armed switch
       in place. The status is written at the switch.

``force`` waives the canary only. A bank that did not load clean is never
committed, because the load checks are what keep the evaluator's own
invariants. A rollback needs no canary flag, because its bank was active
before.

An armed commit switches at the first message whose sequence s satisfies
(s - target) mod 2^32 < 2^31, or at the next message when ``next`` is set.
That message and every later one use the new bank, and the epoch increments
by one at the switch. The epoch is 16 bits wide and wraps from 0xFFFF to 0.
At the switch the bank that was active becomes the previous bank. A message
uses exactly one bank and one epoch, chosen at its type byte. Every accepted
model command writes exactly one status word: at the end of a load or canary,
at the switch, when it is superseded, or at once when it is refused.

A load or a canary runs until its status is written, and model commands behind
it wait in the queue, unless an urgent command stops the canary (section
11.4). A load's status is written only after every table write of the image
has landed, so a canary or commit behind it sees the whole bank. Nothing waits
behind an armed switch: a load and a canary are refused while a switch is
armed, so a stopped feed can never hold the queue. A load that is not refused
clears the bank's previous-bank mark at its start, whatever the outcome of its
load checks, so a rollback to that bank is refused from then on. A refused
load (0x11, BAD_ARG or BUSY) issues no read and changes no flag of its bank. A
model command runs only in a cycle without a message start, and it sees the
bank state left by every earlier message start. When no earlier model command
is queued, an ``mdl_commit`` can switch at a message only when the framer
takes the data item that holds the message's type byte (section 4.5) in the
second cycle after the first cycle in which the doorbell's ``s_axil_bvalid``
is high, or later. With ``next`` set it switches at the first such message.

A rollback while a commit is armed replaces that commit. With two banks the
previous bank, when intact, is the bank the commit targets, so the rollback
brings the switch forward to the next message and the commit answers
SUPERSEDED. When the commit's bank was loaded since it was last active, there
is no intact previous bank, the rollback answers NO_PREVIOUS and the commit
stays armed.

11.3 Canary
-----------

A canary reads its vectors one at a time over the AXI4 read channels, with the
read engine of the loader, into a buffer of two vectors, so the read of the
next vector overlaps the run of the current one. Each vector is one read of
nine beats, issued only when a buffer slot is free. The reads use only the
read channels of ``m_axi`` and never wait for log writes (section 8.3).

A vector runs only while no frame is received. It starts after ``rx_busy``,
the receive unit's frame-in-progress signal that rises in the cycle of a
start character, has been low for four cycles, so the gap between
back-to-back frames never starts one. It takes a message context of the
canary's bank with the canary flag, lands its 64 features eight per cycle in
feature order, and ends with its landing count. Live messages have priority
for contexts and landings. At most two vector contexts are held at a time.

A frame start abandons the vector in flight, also in the cycle of the
vector's first landing. When the start character arrives in cycle t, the
vector takes no landing slot after cycle t, its last landing is in cycle t + 2
and its abort event, which ends it like a message cut by its frame, comes by
cycle t + 3, before the frame's first feature can land. The vector is run
again from its buffer once the receive side is idle. A vector whose last
landing slot was taken by cycle t is not abandoned. Under sustained
traffic a canary therefore makes no progress, and it finishes once traffic
stops, or is stopped by an urgent command (section 11.4).

Scores return in context order, so the vectors that ran to their end are
checked in index order, and CANARY_CHECKED counts them as they are compared.
A vector already in flight at the first mismatch is still compared and
counted, so after a mismatch at index i CANARY_CHECKED reads i + 1 or i + 2.
After the first mismatch, or a read error, no vector is started, and the
status is written once every vector context has returned and the read in
flight has ended, so no vector still uses the bank when the next command
starts.

A read error is seen when the failing vector read has ended. The vectors that
had started by then run to their end, unless a frame start abandons them, and
are compared and counted, and a vector still waiting in the buffer is not run.
Once the error is seen no vector is run again, so a vector that a frame start
has abandoned and that has not yet run again is neither compared nor counted,
and a mismatch in it is not reported.
After a read error on the read of vector j, CANARY_CHECKED therefore reads j -
1 or j (0 for j = 0), and CANARY_INDEX, CANARY_EXPECTED and CANARY_SCORE read
0. When a compared vector mismatches, the status is MISMATCH for it, whether
the read error came before or after the comparison, so a mismatch at an index
below j - 1 always gives MISMATCH. A read error gives 0x1B or 0x1C for the
first response other than OKAY, as for a load (section 10.8), and the detail
byte is 0.

11.4 Canary stop
----------------

``mdl_rollback`` and ``mdl_commit`` with ``force`` set are urgent. csr counts
the urgent commands in its queue from their doorbell until mdl takes them,
whether they are later refused or not. The stop cycle s of an urgent command
is the cycle after the first cycle in which BVALID of its doorbell write is
high. From cycle s until mdl takes the last urgent command, no canary starts,
and a running canary stops:

* A vector that has not taken its last landing slot by cycle s is abandoned
  through its abort event, as at a frame start, and is not run again. A vector
  that has taken it runs to its end, but its comparison is not counted.
* No vector read is issued after cycle s. A read whose address was taken by
  cycle s - 1 can still raise ARVALID in cycle s, because an AXI4 address
  cannot be withdrawn. The responses of a read in flight are taken and
  discarded, and the next model command that reads (a load or a
  canary) starts only after the last of them has returned, so no command ever
  receives another's data.
* The canary writes exactly one status word once its vector contexts have
  returned and its read has ended. When its result was known by cycle s (the
  last vector compared, a mismatch found, or a read error seen) the word
  carries that result. Otherwise it is STOPPED, with bits 7:0 of the number
  of vectors compared by cycle s in the detail byte, CANARY_CHECKED holds that
  number, and the bank's canary flag stays clear.

A canary's comparisons are timed by its status word: when no read is in
flight, the word of a canary whose last comparison is in cycle c enters the
status FIFO in cycle c + 3, or in c + 4 when csr answers a BAD_OPCODE
doorbell in that cycle, because its own word goes first. A stop with s = c
therefore keeps the result, and a stop with s = c - 1 ends STOPPED.

The model commands queued ahead of the urgent one then run in queue order as
usual. A canary among them ends at once with STOPPED, and a commit without
``force`` finds the canary flag clear and is refused with NO_CANARY. A load
among them runs to its end. The urgent command therefore reaches mdl within
137 cycles of cycle s, plus the time of the loads ahead of it and one cycle
for each message start that meets a command ahead, when the host memory
returns the last beat of every read within 32 cycles of its ARVALID. A
rollback or forced commit then arms its switch as in section 11.2, and its
status is written at the switch. Without an urgent command queued, model commands behind a canary
wait for it to end, so the usual load, canary and commit can be queued at
once.

An urgent command meets no armed switch at a canary, because a canary is
refused while a switch is armed and a commit cannot arm while a canary runs.

11.5 Protocol check
-------------------

The bank protocol was model-checked in Murphi with four models under
``dv/murphi`` (``make model``). The message model covers commands with one
command queued behind the running one, load ends, canary vectors, urgent
doorbells, frame starts and ends, message starts and releases with three
contexts, two vectors of two landings and at most two vector contexts. The
queue model is the message model with two commands queued behind the running
one and the urgent count, commits at the next message only, two contexts, and
traffic that either stops at some point or never leaves the receive side idle
long enough to start a vector. The bank pipeline model covers commands,
switches and releases cycle by cycle with two contexts. The message and bank
pipeline models use a 2-bit sequence, so a target skipped by a gap and a
target across the wrap are covered, and they and the queue model count the
epoch modulo 4.
The canary pipeline model covers the canary cycle by cycle against frame
starts, the frame's first message, context and landing stalls, score returns,
vector reads of two beats with up to two in flight and an urgent doorbell in
any cycle, with two vectors of two beats.

The models check that a bank under load is never active, held, armed or used
by a vector, that every live message's and vector's bank is clean, that bank
holder counts are exact, that epochs never decrease in message order, that no
switch takes a bank without a passed canary unless forced, that the canary's
bank stays clean, idle and unarmed while it runs, that no vector lands during
a frame, that a vector ends with exactly the landings it made, that every
vector is checked exactly once and in order before a pass, that every
accepted command gets exactly one status, and that the command queue and the
canary can always finish once traffic stops. For the canary stop they check
that the urgent count equals the urgent commands queued, that no canary runs
while one is queued, that no vector starts and no comparison counts after the
stop cycle, that a canary ends STOPPED only when its result was not known by
then, that no read is in flight when a canary's status is written, that every
read beat reaches the command that issued it, and that an urgent command
always reaches mdl under traffic that never stops. They leave out the
16-entry queue and other units' commands, the load's own checks, AXI write
traffic and read errors, the evaluation itself (a score matches or not), the
cycle of the status word after the last comparison, halt and reset.

The rules drafts that failed are directed tests (Verification Plan, section 4):
a canary status written before a later vector returned (a load then overwrote
a bank in use), a frame start that did not abandon the vector, an abandoned
vector counted as done, and a canary accepted while a switch was armed (the
switch made its bank active during the run). The drafts of the canary stop
that failed are these:

* A queue that held an urgent command behind a running canary. Under traffic
  that never stops, the rollback never reached mdl.
* A canary that reached mdl with an urgent command queued and ran. Under the
  same traffic it never ended, and the urgent command behind it waited.
* A rollback that stopped the canary only when a previous bank was intact at
  its doorbell. A refused rollback then waited behind the canary.
* A stopped canary that wrote its status at once. A vector context of its
  bank was still live when the next command started.
* Comparisons counted after the stop cycle. A canary stopped one cycle before
  its last comparison answered STOPPED with every vector compared.
* A canary status written before its read had ended. The next canary took
  the old beats as its own vector.

The canary pipeline model also fails when a frame's first message can start
two cycles after the start character and passes from three cycles on, which
real headers far exceed.

12. Requests that meet
======================

The table gives the outcome wherever two requests can meet on one resource.

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - Map edit and message on one key or slot
     - Applied in the order they enter the map lookup. The message sees the
       map and slot state either wholly before or wholly after the edit, and
       which one is free. An ``inst_map`` enters the lookup after the last
       state pass of every message that has found its slot (section 5.1).
   * - Commit doorbell against the type byte of a message
     - The commit can switch at the message only when the framer takes the
       data item of its type byte two or more cycles after the first cycle
       of the doorbell's ``s_axil_bvalid`` (section 11.2).
   * - Commit against messages in flight
     - Messages that started before the switch finish on the old bank. The
       old bank drains and cannot be loaded until its last message retires.
   * - Load against live traffic
     - The load writes only the idle bank and never delays a live read.
   * - Halt against a frame end in one cycle
     - Halt wins. Triggers of the frame that have left get a cancel.
   * - Halt against a presented trigger
     - The trigger completes its handshake and gets a cancel.
   * - Halt against a trigger waiting behind a presented confirm or cancel
     - The waiting trigger is withdrawn and never presented, and gets no
       confirm or cancel. The held record completes its handshake.
   * - Halt against the handshake of the record a trigger waits behind, in
       the halt's first cycle
     - Halt wins. The record completes, and the waiting trigger is withdrawn.
   * - Halt against the handshake of the record a trigger waits behind, in
       the cycle of the doorbell write
     - The trigger is presented in the halt's first cycle, so it has left. It
       completes its handshake and gets a cancel.
   * - ``reg_set`` against a presented trigger
     - The trigger completes, its token is taken at the handshake, and the
       count stays at zero or above.
   * - Doorbell against a full queue
     - Refused with CREDIT bit 8, except ``eng_halt`` and ``eng_resume``.
   * - Doorbell against a STATUS read on a full queue
     - The doorbell is accepted when the read's address handshake is at an
       earlier edge than the rise of its ``s_axil_bvalid``, and refused when
       it is at the same edge or later (section 9.1).
   * - Status word entering the FIFO against a read of STATUS or STATUS_CNT
       at the edge of the entry
     - The read sees the FIFO without the word, and the next read of STATUS
       returns it.
   * - Status words of two units in one cycle
     - Both enter the FIFO, in a free order (section 9.1).
   * - Frame start against the end of the previous frame
     - Both frames are received at any gap, also with ``/S/`` in the lane
       after ``/T/`` (section 4.1).
   * - ``/S/`` outside lanes 0 and 4 between frames
     - No frame starts, and nothing is counted up to the next ``/S/`` in
       lane 0 or lane 4 (section 4.1).
   * - Write of DESC0 to DESC7 against a command already rung
     - The command keeps the descriptor copied at its doorbell.
   * - Commit against a later commit
     - The later one replaces the armed one, which answers SUPERSEDED.
   * - Rollback against an armed commit
     - The rollback replaces the commit, which answers SUPERSEDED, and
       switches to the previous bank at the next message. Without an intact
       previous bank the rollback is refused and the commit stays armed
       (section 11.2).
   * - Canary vector against a frame start, also in the cycle of the
       vector's first landing
     - The frame wins. The vector is abandoned through its abort event by
       three cycles after the start character and runs again once the
       receive side is idle (section 11.3).
   * - Canary against a commit
     - A canary is refused with BUSY while a switch is armed, and a commit
       queued behind a running canary waits for its status. A commit
       without force then sees the canary flag the canary left.
   * - Urgent command against a running canary
     - The canary stops at the stop cycle s (section 11.4). It keeps its
       result when the result was known by cycle s, and otherwise ends
       STOPPED. It writes exactly one status word either way.
   * - Urgent command against a frame start
     - Both abandon the vectors that have not taken their last landing
       slot. A stopped canary does not run them again.
   * - Urgent command against a vector's last landing
     - A vector that took its last landing slot by cycle s runs to its end,
       but only comparisons finished by cycle s count.
   * - Urgent command against an armed switch
     - A canary never runs while a switch is armed, so no stop meets one.
       The urgent command replaces the armed switch when mdl takes it
       (section 11.2).
   * - Rollback that will be refused, against a running canary
     - The canary stops all the same, because the refusal depends on the
       commands ahead of the rollback. The rollback then answers
       NO_PREVIOUS.
   * - Urgent command behind a load and a canary
     - The load runs to its end, the canary then ends at once with
       STOPPED, and the urgent command runs after them.
   * - Stopped canary's read responses against the next read command
     - The responses are discarded, and the next load or canary issues its
       first read after the last of them has returned.
   * - Map edit against a map edit
     - The later edit reads the map only after the earlier one, both
       writes of a move included, has ended.
   * - Lookup against a move
     - The moving key is found in its old entry, in both entries with the
       same slot, or in its new entry, never in none. The new key is found
       from the second write on (section 5.1).
   * - Canary against a load
     - Commands run one at a time, so a load behind a canary starts after
       every vector has returned, and a load clears the canary flag.
   * - Canary vectors against live messages for contexts and landing slots
     - Live messages go first. Vectors hold at most two of the eight
       contexts and land only in cycles that msg leaves free.
   * - Decision of a message against its abort, in one cycle
     - A decision taken in the cycle of the abort stands, and its log record
       carries the ABORT flag. A trigger that has left gets a cancel. The
       abort wins when it comes in the cycle of the test that fixes the
       decision, one cycle before the decision would be taken. The decision
       is then not taken, and the message gets decision none with the ABORT
       flag (section 6.3).
   * - Two decisions fixed in one cycle
     - With no decision waiting, the decision of the older message is taken
       first and the other one cycle later (section 6.3). Each is offered in
       the cycle it is taken when its key lookup has returned. A decision
       none given by an abort can be taken in the same cycle as another
       decision, and it is not offered. The same holds for the decision none
       of a message with no active bank, of unknown type or refused by a
       check, which is taken in the cycle that section 6.3 gives.
   * - Log writes against image or canary reads on ``m_axi``
     - Writes use AW, W and B and reads use AR and R, so neither waits for the
       other. Their order in host memory is free.
   * - Host write of LOG_RD_INDEX against a record's ring check
     - The check uses the index in force one cycle after the record's retire
       beat (section 8.3).
   * - Write of LOG_SIZE against the end of LOG_STATUS.busy
     - A write whose ``s_axil_bvalid`` rises at the edge at which busy falls
       is ignored (section 8.3).
   * - Log write error against a write of LOG_CTRL
     - The error wins and LOG_CTRL.enable is 0 (section 8.3).
   * - Interrupt cause event against its clear
     - The cause stays set.
