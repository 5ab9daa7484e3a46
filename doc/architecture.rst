================================
offing-gbdt Microarchitecture
================================

1. Design
=========

offing-gbdt is one clock domain at 390.625 MHz. Frames pass through ``ofg_rx``
into a 4 KB payload FIFO, ``ofg_msg`` frames the feed messages and lands up to
eight template features per cycle, and ``ofg_ist`` lands the six features
derived from the instrument's state in one beat. ``ofg_fsb`` tracks eight
message contexts, looks up each landed feature's run in every group and pushes
the landing into the group landing queues of ``ofg_cmp``. ``ofg_cmp`` compares
the packed node records and resolves trees, ``ofg_acc`` fetches exit leaves,
keeps the score bounds and decides each message as soon as its trees allow, and
``ofg_trg`` turns decisions into regulated trigger records. ``ofg_mdl`` loads
profile images into the idle bank, runs canary vectors and switches banks at
message boundaries, ``ofg_log`` writes a record of every decided message to a
ring in host memory, and ``ofg_csr`` holds the registers, the command queue,
the counters and the interrupts.

.. code-block:: text

   XGMII ─► rx ─► FIFO ─► msg ─8 features─► fsb ─group pushes─► cmp ─exits─► acc
                           │ key, price, size ▲  │ ▲                            │
                           ▼                  │  │ └──── decisions ──────────────┘
                          ist ──6 derived─────┘  ├─► trg (decision stream) ─► AXIS
                                                 └─► log (retire stream)  ─► AXI4 write
   AXI4-Lite ─► csr ─commands─► mdl ─profile writes─► msg, ist, fsb, cmp, acc
                                 ├─ canary vectors ─► fsb
                                 └─ AXI4 reads (images, canary vectors)

Every unit is reset by the synchronized reset ``rst_sync_n``. Memories are
placed only through ``ofg_ram_sp`` (one port) and ``ofg_ram_1r1w`` (one read
and one write port). Both return read data in the cycle after the address, and
a 1R1W read of the word being written returns the old word. The read data is
valid in that cycle only. An array over 4,096 bits is tiled from ASAP7 macros,
which give no read data after a cycle without a read or after a write cycle of
a one-port macro, so a unit that needs a word later must read it again or
register it.

2. Units
========

2.1 Receive (ofg_rx)
--------------------

The XGMII word is registered and decoded for ``/S/`` in lane 0 or 4, the
preamble, the frame end and error characters. A frame ends in the first lane
that holds a control character other than ``/E/``, which is ``/T/`` for a good
frame. The error check looks only for ``/T/``, so a frame that ends on any
other character also counts as an error. A ``/S/`` inside a frame ends it in
its own lane or earlier, and the next frame starts in the same word, as after a
``/T/``. Every header field after the destination MAC address starts at an
offset of 2 modulo 4 for both start lanes, so the header checks work on 32-bit
halves of each word with no byte shifter. The IPv4 checksum is kept in
carry-save form modulo 2^16 - 1, so its final check is an equality. The CRC
data term is registered one stage ahead of the 32-bit state loop, and a short
last word is zero padded and compared with the residue advanced by the padding.

The admission decision is taken in the word that completes the 32-bit half
holding the UDP length and checksum, which is the word with the last byte of
the UDP header. A frame that ends in that word is still decided when its UDP
length field is complete, and its datagram then gives a start item, the payload
bytes that arrived and an end item. One count is given per datagram, with the
VLAN check ahead of the IPv4 header and UDP length checks, and these ahead of
the destination checks. A datagram is admitted when the FIFO occupancy plus its
items (a start item, one data item per 8 payload bytes and an end item) is at
most 512. The FIFO is 512 words of 80 bits behind a two-entry output register
stage. An empty FIFO passes an arriving item straight to msg in the cycle it is
formed, so every term that selects the item is registered one cycle ahead.
The XGMII lanes are decoded before the input register. The UDP length and
destination port are compared with the word entering the input register, and
the admission is formed from these compares and from the next state of the
header checks and of the FIFO room. The next data item and its byte count for
each lane in which the frame can end are registered in the same way, and the
end lane of the arriving word only selects one of them. An item goes into the
output registers when the RAM part is empty, so a non-empty FIFO adds no cycle
beyond the items already waiting. The RAM read is
issued while fewer than two items are in the registers or in flight, which
keeps one item per cycle flowing out of a backlog.

The ports of ``ofg_rx`` are listed in the table below. The ``cfg_*`` inputs
come straight from the registers.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Clock
   * - ``rst_n``
     - in
     - 1
     - Synchronized reset, active low
   * - ``xgmii_rxd``
     - in
     - 64
     - XGMII receive data, lane 0 in bits 7:0
   * - ``xgmii_rxc``
     - in
     - 8
     - XGMII control flags, bit n for lane n
   * - ``tod_ns``
     - in
     - 64
     - Time of day, only bits 47:0 are kept as the frame stamp
   * - ``cfg_udp_port``
     - in
     - 16
     - UDP destination port (UDP_PORT)
   * - ``cfg_vlan_untagged``
     - in
     - 1
     - Accept untagged frames (VLAN bit 0)
   * - ``cfg_vlan_tagged``
     - in
     - 1
     - Accept tagged frames (VLAN bit 1)
   * - ``cfg_vlan_match``
     - in
     - 1
     - Tagged frames must carry ``cfg_vlan_id`` (VLAN bit 2)
   * - ``cfg_vlan_id``
     - in
     - 12
     - VID to match (VLAN bits 27:16)
   * - ``cfg_group_en``
     - in
     - 8
     - Enable of each group address
   * - ``cfg_group_addr``
     - in
     - 256
     - Eight IPv4 group addresses, address n in bits 32n+31:32n as a number
       (239.1.1.1 is 0xEF010101)
   * - ``rx_msg_valid``
     - out
     - 1
     - Item presented to msg
   * - ``msg_rx_ready``
     - in
     - 1
     - msg takes the item
   * - ``rx_msg_kind``
     - out
     - 2
     - Item kind, 0 data, 1 start, 2 end
   * - ``rx_msg_data``
     - out
     - 64
     - Payload bytes or start fields
   * - ``rx_msg_bytes``
     - out
     - 4
     - Payload bytes in a data item, 1 to 8
   * - ``rx_msg_last``
     - out
     - 1
     - Last data item of the datagram
   * - ``rx_msg_frame``
     - out
     - 8
     - Frame tag, the count of earlier admitted datagrams modulo 256
   * - ``rx_msg_ok``
     - out
     - 1
     - Frame good, in the end item
   * - ``rx_busy``
     - out
     - 1
     - Frame in progress, from the ``/S/`` word in the input register up to
       the frame end, for mdl
   * - ``rx_csr_event``
     - out
     - 10
     - One-cycle event pulses for the statistics counters

An item is taken in a cycle in which ``rx_msg_valid`` and ``msg_rx_ready`` are
both high. Once presented, an item and all its fields stay unchanged until
it is taken, and ``rx_msg_valid`` does not depend on ``msg_rx_ready`` in the
same cycle. msg may hold its ready low for any number of cycles. Every
admitted datagram gives a start item, its data items in payload order and an
end item, and the items of two datagrams never interleave. A datagram with no
payload gives a start item and an end item only. The table below gives the
fields of each kind. Fields not listed are 0, except that the data of an end
item is undefined and is not read.

.. list-table::
   :header-rows: 1

   * - Kind
     - Fields
   * - Start (1)
     - ``rx_msg_data[63:48]`` is the UDP payload length (UDP length minus 8),
       ``rx_msg_data[47:0]`` the frame stamp, ``rx_msg_frame`` the new tag
   * - Data (0)
     - Payload byte k of the item in ``rx_msg_data[8k+7:8k]``, ``rx_msg_bytes``
       valid bytes from lane 0, the bytes above them undefined,
       ``rx_msg_last`` on the datagram's last data item, ``rx_msg_frame`` the
       datagram's tag
   * - End (2)
     - ``rx_msg_ok`` high when the frame is good (preamble, FCS, control
       characters, length and truncation), ``rx_msg_frame`` the datagram's tag

The event pulses of ``rx_csr_event`` are listed in the table below. Each pulse
is one cycle wide and feeds the counter given with it.

.. list-table::
   :header-rows: 1

   * - Bit
     - Event
     - Counter
   * - 0
     - Frame received
     - 0
   * - 1
     - Bad FCS
     - 1
   * - 2
     - Error character
     - 2
   * - 3
     - Runt or oversize frame
     - 3
   * - 4
     - Datagram header error
     - 4
   * - 5
     - Datagram filtered
     - 5
   * - 6
     - Datagram dropped by admission
     - 6
   * - 7
     - Datagram admitted
     - 7
   * - 8
     - Frame good
     - 43
   * - 9
     - Frame cut short
     - 44

The item latency, the effect of a stall and the time the FIFO needs to drain
again at line rate are given in the Interface Specification, section 4.5.

2.2 Messages and features (ofg_msg)
-----------------------------------

msg takes every rx item into a ring of eight payload words and a queue of four
start and end items. Its ready is a register that depends on the room in these
two and on the framer's distance from the newest word, so it never waits on the
walk. No item is taken while the framer is two words or more behind the next
word. A framer that falls behind therefore leaves its lag in the rx payload
FIFO, where counter 15 counts it, and not in the ring. After reset the ready is
also held low until ist is first ready, so items that arrive while ist clears
its memories stay in the rx payload FIFO. The framer reads one word per cycle
from the ring, or the word arriving from rx once it has caught up, and tracks
the feed header, the length prefixes and the type byte. It makes at most one
message record per cycle and stays on a word while a further prefix lies wholly
inside it. A record starts in the next cycle: it allocates a context in
fsb and takes the bank and epoch from mdl, and by then every message check of
the Interface Specification is decided.

Each type's template is held as a landing list written at load. Fields that
land or carry a role fill the list from entry 0 in template order, constants
fill it from entry 31 down, and derived and unused entries are left out, so
the list read from its first constant and wrapping at 32 has the constants
ahead of the fields. A field entry keeps its last body byte. The lists are one
1R1W memory per bank of 64 rows of eight entries, and registers per type hold
the list length, its first entry, the template extent and the summary for ist.
A loader reads one row per cycle, in start order, into a ring of eight rows and
adds the message's position in the word stream to every last byte. The sum is
formed for the rows of both banks, and the bank from mdl, which arrives late,
selects one. While it
has no other work it reads the first row of the record waiting to start, so
the walk of a message usually begins two cycles after its type byte arrives.
Fields that complete before then land in that first cycle, unless constants
fill the first row of the landing list. The list then wraps to a second row,
which the fast start path writes one cycle later, so those fields land one
cycle after the constants.

The walk looks at the eight list entries from its position onwards, taken from
the two rows that hold them. An entry is ready when it is a constant or when
the framer has seen the word with its last byte, and the ready entries up to
the first one that is not make the beat. A beat therefore lands up to eight
entries of one message, across receive words and rows. A message ends when all
its entries have landed and its last body byte has arrived, and the next
message is walked in the following cycle. A message of unknown type, without
a bank or refused by a check lands nothing and ends in the cycle its walk
starts, without waiting for its body. Field select reads the word with the
last byte and the word before it, from the ring or straight from rx (cycle 1),
the quantizer offset is subtracted in cycle 2, and shift and saturation in
cycle 3 are the landing. Eight quantizer copies give eight reads per cycle.
Each beat is announced to fsb two cycles ahead.

The byte count of the word that rx hands over in the announce cycle settles
too late to pass through msg, so the announce leaves msg in parts and fsb
completes it with ``rx_msg_bytes`` taken straight from rx. The parts are
given in the table below, where slot s is entry s of the walk's window.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Content
   * - ``msg_fsb_ann_open``
     - 1
     - The walk can announce a beat of the current message
   * - ``msg_fsb_ann_now``
     - 8
     - Bit s set for a landing slot s when slots 0 to s are all ready
       without the count of the word arriving from rx
   * - ``msg_fsb_ann_wait``
     - 8
     - Bit s set for a landing slot s when each of slots 0 to s is ready
       without that count or has its last byte in the arriving word
   * - ``msg_fsb_ann_lane``
     - 24
     - Bits 3s+2:3s, the highest lane among the last bytes of slots 0 to s
       that are not ready without that count
   * - ``msg_fsb_ann_rx``
     - 1
     - msg takes an rx data item in this cycle

Slot s is in the rebuilt mask when it is in ``msg_fsb_ann_now``, or when
``msg_fsb_ann_rx`` is high, it is in ``msg_fsb_ann_wait`` and its lane is
below ``rx_msg_bytes``. The announce is valid when ``msg_fsb_ann_open`` is
high and the mask is not empty. The rebuilt valid and mask must equal the
walk's own announce in every cycle.

The ring keeps every word from the oldest byte still needed: the first byte
of the walk's next field, or else the body start of the oldest message not yet
walked, but never a word the framer has not read. A type offset of at most 15
keeps the fields ahead of a type byte within three words, so eight words hold
them together with the walk's start latency. When a frame ends early, every
record that reaches past its last byte is shortened to it and marked cut.
Entries past the cut are never ready, also after the next datagram's words
enter the ring, and the message ends with ABORT once the entries that arrived
have landed.

2.3 Instrument state (ofg_ist)
------------------------------

ist runs a five-stage pipeline: map read, key compare, state read, derive and
update. Each map way is a 1R1W memory of 1,024 bucket words of 180 bits, and
the eight compares of a lookup run in one stage. The selected slot is
registered before it addresses the slot-state memory, because compare, select
and the address of a memory of 96 macros do not fit one cycle. Map edits take a pipeline slot that no
message key uses, and an edit's bucket write is forwarded to the pass behind
it. The slot state is one 4,096 × 167 memory with its last write forwarded from
a register. A pass that reads a slot the pass ahead will write spends one
extra cycle, because the new EWMA is not ready in time to forward. Each derived
select has its own quantizer memory. After reset ist walks both memories for
4,096 cycles to clear them and is not ready during the walk.

Every map word and quantizer word is used in the cycle after its read. In the
cycle a pass waits in the state-read stage no pass issues and no move probes,
so both read ports are free. The waiting pass reads its quantizer words again
in that cycle, and a key pass or edit held behind it in the compare stage
reads its two buckets again. The second read of a bucket meets the map writes
as any read does. An edit write in the cycle before the wait is seen in the
word and is also forwarded. The first write of a move can fall in the wait
cycle, and then the held pass gets the bucket without the moved resident,
which is harmless because the resident keeps its old entry until the second
pass, which cannot issue in the wait cycle.

A message looks its key up only in its key pass, and a later price or size
pass reads the slot state at the slot kept in its record. An ``inst_map`` is
therefore not issued while a record that has found the edit's slot still owes
a derived beat or an update and its message has not ended. A key pass in the
compare stage has no slot in its record yet, so such a pass that leaves work
for later holds an ``inst_map`` for that one cycle whatever its slot. Every
pass issued ahead of the edit reaches the slot state before the edit's
read-modify-write, so the message sees the slot wholly before the edit. The
hold compares registered slots only and stays off the map compare path.
``inst_unmap`` writes no slot state and is never held.

A key starts a pass, and so does a price or size that arrives after its
message's key pass has issued. The derived features of a message travel in
the one pass that has all their sources and land as one beat, in which lane i
carries select i. The beat is announced from the state-read stage and lands
from the update stage, four cycles after ist takes the key (or the price,
when selects 3 or 4 wait for it). With the key handed over in cycle 2 of the
latency table, the beat lands in cycle 6. A context has at most one beat, so
the beat queue holds one entry per context and never fills.

The map result (slot, mapped, group, enable) leaves from the derive stage of
the key pass, four cycles after ist takes the key, whatever the derived beat
of the message waits for. A message that looks no key up gets an unmapped
result two cycles after ist takes its start, and one that ends before its key
once its end has arrived. Done carries the derived count alone, never comes before
the map result and does not wait for the message's end. A message that ends
before its passes are complete is done once none of its passes is left.
Because the done can come before the message's last fields, a start on a
context whose previous message still has a pass in flight is held until that
pass has left, which costs a few cycles at most.

When an ``inst_map`` finds its key absent and both buckets full, its compare
stage gives no status and hands the edit to the move engine (ofg_ist_move).
The engine registers the eight residents and the bucket each one has in the
other way. Probe p reads the other bucket of resident p from way 1 and that
of resident p + 4 from way 0, so four probes cover the eight residents. A
probe takes a cycle in which no pass needs the map read: the head of the
request queue is not a key, no key is offered to an empty queue, no edit is
pending and no pass waits in the state-read stage. A price or size pass at
the queue head ignores the word it reads, so its cycle is free for a probe.
Each returning word is reduced to a room flag and its lowest free entry. The
memories have no write mask, so the first word with room in each way is also
kept whole.

A priority pick over the eight registered room flags chooses the resident in
the cycle after the last probe returns. With no room anywhere the edit ends
with MAP_FULL and nothing written. Otherwise the next cycle writes the kept
word back with the resident in its free entry, and the edit is made pending
again. Its second pass issues like any edit, reads the key's buckets afresh,
and in its compare stage writes the key over the resident's old entry. The
existing write forwarding covers that write for the pass behind it. The first
write is never forwarded, because a lookup reads both ways in the same cycle
and the first write is at least one cycle ahead of the second, so a lookup
of the resident sees it in its old entry, in both, or in its new one. The
second pass carries the slot's group, enable and reset through the state
stages as an edit without a move does, and its status has detail bit 1 set.
The command port stays not ready until the status of an edit is taken, so the
next edit reads the map only after both writes.

The table gives the move's timing from the cycle E in which the edit's first
pass is in the compare stage, when no message uses the map.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Step
   * - E
     - Both buckets found full, residents and their other buckets registered
   * - E + 1 to E + 4
     - Probes 0 to 3
   * - E + 6
     - Pick over the eight room flags, MAP_FULL status when none has room
   * - E + 7
     - First write, second pass issued
   * - E + 8
     - Second write in the compare stage of the second pass
   * - E + 9
     - Status valid

An ``inst_map`` with a move therefore gives its status 11 cycles after the
command handshake, against 3 without one. Each cycle in which a lookup or a
waiting pass holds the map read delays a pending probe by one cycle, and each
cycle in which a message pass issues or a key is offered delays the second
pass by one. The second pass is also held like any ``inst_map`` while a
message on the new key's slot owes a pass. At the line rate of 32-byte
messages (4.25 cycles each) a message holds the map read for at most three
cycles (its key read, a second read when its key is queued behind another
message's price or size pass, and one wait) and the issue slot for at most
four (three passes and one wait).
In steady state four messages, 17 cycles, therefore leave at least five
cycles for probes and one for the second pass, and a move that starts with
the request queue empty ends within 40 cycles of E.

2.4 Feature scoreboard (ofg_fsb)
--------------------------------

fsb has two landing ports. Port 0 takes a msg beat of up to eight features, or
a canary beat from mdl in a cycle in which the msg announce rebuilt by fsb
(section 2.2) is not valid. Port 1 takes the derived beat of up to six features
from ist. Both ports accept an announce only while ``cmp_fsb_ready`` is high,
which guarantees every group queue room for the pushes two cycles later, so a
landing is never lost. ``msg_fsb_ann_rx`` arrives late in its cycle, so the
msg and canary takes are registered for both of its values, and its registered
value selects between them in the next cycle. The take report to mdl has a
register of its own, with ``msg_fsb_ann_rx`` as the select in front of it.

The announce is registered, and in the next cycle its feature ids and the
context's bank address the directory. The directory gives, per bank, feature
and group, the start and length of the feature's run in the group's node list.
It is kept as one copy per landing slot, so each of the fourteen landings of a
cycle has its own read port. A copy is two memories addressed by bank and
feature, one for groups 0 to 7 and one for groups 8 to 15, which is the split
of the image's directory beats, so a profile write fills one word. All copies
are written together from the profile write bus. The organisation is given in
the table.

.. list-table::
   :header-rows: 1

   * - Copies
     - Memories
     - Organisation
     - Word
   * - 8, landing port 0
     - 16 1R1W
     - 128 × 120 (two register-file macros)
     - Start and length of eight groups
   * - 6, landing port 1
     - 12 1R1W
     - 128 × 120 (two register-file macros)
     - Start and length of eight groups

A store addressed by type and template entry would need the template position
of every landing, which the announce does not carry, and at 16 types of 32
entries it would be no smaller than 64 features. The reads are issued from
registers, so no handshake reaches a macro enable or address, and the data
leave the macros in the landing cycle. There fsb pushes one beat per port to
cmp with the context, the bank and, for every slot and group, the run start
and length. A slot that does not land gets length 0. The values do not pass
through fsb. msg, ist and mdl wire them to cmp as well, and the push of port 0
carries ``fsb_cmp_push_cny``, the registered canary take, which selects the
canary vector in front of the landing register of cmp.

The eight contexts are allocated in ring order. Each keeps its bank, flags,
announced and landed counts, end event, map result, decision, score and
decision cycle. The epoch and flags of a msg allocation arrive late in the
cycle, so they are registered first and written to the context one cycle
later, and every read of the context takes them from those registers until
then. An end event with ABORT queues the context for an abort, and one abort
per cycle goes to acc. The decision is settled in that cycle: a
decision of acc in that cycle or earlier stands, and otherwise the context
gets none with ABORT. A context of unknown type or without a bank gets none at
its end event.

Every context other than a canary sends exactly one decision beat to trg. The
stream takes one beat per cycle in the priority order of the table.

.. list-table::
   :header-rows: 1

   * - Priority
     - Beat
     - Condition
   * - 1
     - Decision of acc, in its own cycle
     - None, or the context already holds its map result
   * - 2
     - Waiting beat, oldest context first
     - Decided, and none or holding its map result
   * - 3
     - Frame end
     - Every context that owed a beat when the frame end arrived has sent it

A decision of acc reaches trg in its own cycle with no register in between,
and it arrives late in that cycle. Whether each context may pass a none or a
buy or sell is therefore formed from registers beforehand, as are the waiting
beat and the frame end. The decision's context, decoded to a one-hot, only
selects one of those terms and one context's fields, and the pass then
selects between those fields and the prepared beat.

The oldest context is released when its end event has arrived and every landing
it announced has been counted, its map result has arrived (canary contexts have
none), ``cmp_fsb_busy`` and ``acc_fsb_busy`` are clear for it, its decision
beat has been sent, any abort has been handed to acc, and its score is complete
or it was aborted. Because the busy flags are read in the cycle after the last
landing is counted, cmp must assert ``cmp_fsb_busy`` from the cycle after a
push. ``acc_fsb_busy`` does not cover the exit cycle (section 2.6), so cmp must
also hold ``cmp_fsb_busy`` for the context of every exit in the cycle of that
exit. At release fsb writes the retire record for a non-canary context, returns
the bank to mdl for a context that holds one, or reports a canary's score and
abort to mdl. The record's score is 0 when the message was aborted before its
score completed, and its cycle is a free-running 32-bit counter sampled at the
decision.

2.5 Comparator lanes (ofg_cmp)
------------------------------

Each group has 32 lanes, a landing queue, the alive and evaluated vectors of
the eight contexts and the resolution logic. Record k of a group's node list
is held by lane k mod 32 in slot k div 32. A lane has eight slots of 23 bits,
four per bank, kept as flops behind the flop-array wrapper because every slot
is read in every cycle. A node table beat holds four records of one group and
is written into the idle bank in one cycle, so ``cmp_pw_ready`` is high
whenever the unit is out of reset.

A beat pushed by fsb enters the queue of every group in which one of its
features has a run. The beat is registered in its landing cycle together
with the values, which come straight from their sources (section 2.4), and in
the next cycle each group turns the runs of the beat into a mask of the records
they cover, selects each covered record's value and compares it with the
record's threshold. A queue entry therefore holds the context, the bank and
two bits per record, pending and right. The unit thus has 4,096 comparators,
128 per group for each of the two landing ports (msg and ist), and the 512
lanes each apply one comparison result per cycle to the vectors. The
requirements' "512 comparator lanes on banked SRAM" is met by the lanes, with
the records in flops rather than SRAM.

Comparing at landing replaces a value select in every lane over every queued
value with one eight-way select per record. The two are compared in the
table by their select inputs of 16 bits, counted from the organisation at a
queue depth of 16 and eight values per landing.

.. list-table::
   :header-rows: 1

   * - Organisation
     - Selects
     - Two-input select cells
     - Comparators
   * - Value select in every lane
     - 512 lanes x one of 128 values
     - 512 x 16 x 127 = 1,040,384
     - 512
   * - Compare at landing (built)
     - 2 ports x 2,048 records x one of 8 values
     - 4,096 x 16 x 7 = 458,752
     - 4,096

The built queue entry holds 256 pending and result bits per group where a
value queue would hold eight values of 16 bits, so the saving is in the
selects. ``make synth`` on commit 26fe47d gave the built unit as 2,463,218
cells and 307,930 µm² at full size.

Each lane keeps its own place in the queue as its pending bits. In every cycle
a lane takes its oldest pending record, looking at the queue entries from the
head and then at the beats landing in this cycle, and in an entry the lowest
slot first. Entries that hold none of its records cost it no cycle. The lane
reads the node position from its slot and clears the pending bit, and in the
next cycle the evaluated bit and, for a right-going node, the left-subtree
mask update the vectors. An entry leaves the cycle after its last pending bit
clears, and the head moves to the oldest entry still live. Every legal profile
puts at most four records per bank in each lane (section 2.8), so a lane
finishes a message in at most four evaluation cycles after its last landing.

Merging 32 lanes into the vectors of every context would take eight 32-input
OR planes of 256 bits per group, so each group updates two contexts per cycle.
The two are the oldest contexts with pending records in the group, and lanes
take only their records. A lane with records of a third context waits until
one of the two has none left in the group. This happens only when three
messages have records waiting in one group, for example a late derived beat
behind two messages that each keep a lane busy.

The pipeline of a landing is given in the table.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Step
   * - 3
     - Push, runs and values registered per group
   * - 4
     - Run decode, value select and compare of every covered record, lane
       pick over the queue and the landing beats, slot position read
   * - 5
     - Position decode, left-subtree masks, vector update
   * - 6
     - Tree resolution and exit leaf, registered
   * - 7
     - Exit ports, at most two contexts per cycle, the older first

Each queue has 16 entries and ``cmp_fsb_ready`` is registered. It is high
when, in every group, the entries from the head to the tail plus the beats in
the landing stage leave at least eight entries free, which is room for the
beats of the current cycle and of the three cycles that ready admits, two
ports each. Entries left by the bypass or by lanes behind the head are
counted until the head passes them.

A full queue cannot deadlock with context release. The lanes wait on nothing
downstream, because the vector update and the exit ports have no
back-pressure, and the oldest context with pending records is always one of
the two a group updates. Every queued record is therefore evaluated within a
bounded number of cycles whether or not any context is released, the queues
drain and ready returns. Release waits for ``cmp_fsb_busy`` to fall, never for
queue room, and entries of an aborted message drain by being evaluated like
any other.

``cmp_fsb_busy`` is set for a context in the cases of the table, and fsb reads
it from the cycle after a push.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Condition
   * - 4 and later
     - A beat of the context is in a landing stage, or a queue entry of the
       context has a pending record
   * - 5
     - A lane result of the context updates the vectors
   * - 6
     - The vectors of the context were updated in the cycle before
   * - 7 and later
     - A resolved tree of the context waits for the exit ports or leaves on
       them in this cycle

2.6 Leaves and bounds (ofg_acc)
-------------------------------

Each group has two leaf memories of 128 × 48 bits (even and odd trees, or the
two halves of a depth-7 tree). In the leaf read cycle, each of the two context
slots reduces the 32 distances of its exits to a sum and a carry word in a
carry-save tree, and L, U and four threshold tests are formed from these words
in the same cycle. Each test is the sign of one 26-bit sum (L + Σ − B,
L + Σ − S − 1, S − U + Σ and B − U + Σ − 1), so no bound is propagated before
it is compared. The decision is registered at the end of the leaf read cycle.
Two slots carry two contexts per cycle, and an exit of a third context waits in
cmp.

acc keeps the registers in the table for each of the eight contexts. They are
loaded at allocation. The bounds only narrow, so starting bounds that already
clear a threshold are decided at the first exit, and no test is made at
allocation.

.. list-table::
   :header-rows: 1

   * - Register
     - Bits
     - Content
   * - ``low_q``, ``high_q``
     - 24 each
     - L and U
   * - ``remaining_q``
     - 8
     - Trees still to exit
   * - ``ctx_bank_q``, ``ctx_shape_q``, ``ctx_early_q``
     - 1, 2, 1
     - Bank, shape and early flag of the message
   * - ``ctx_open_q``
     - 1
     - Live, not yet decided and not aborted
   * - ``dec_wait_q``, ``dec_hold_q``
     - 1, 27
     - Decision waiting for the output register
   * - ``score_wait_q``
     - 1
     - Completed score waiting for the output register

Decisions and scores each leave through one output register, one per cycle.
Waiting decisions go first, then slot 0, then slot 1, and a decision that is
not sent waits in its context. An abort closes the context and drops its
waiting decision, and a decision taken in the abort cycle is dropped too,
because it would leave after that cycle. ``acc_fsb_busy`` is a register,
loaded with the next values of its terms. It covers the leaf read cycle after
an exit and every waiting decision and score, but not the exit cycle itself,
in which fsb relies on ``cmp_fsb_busy`` (section 2.4).

2.7 Triggers (ofg_trg)
----------------------

trg holds the 65 regulators, the output stage with one waiting-trigger
register, and the 64-entry outstanding table. Admission, token take and table
fetch follow the Interface Specification, section 7. A decision beat from
fsb is admitted and its record registered in the cycle it arrives. The output
stage counts as free when its record completes its handshake in the same
cycle, so triggers can leave back to back.

A confirm or cancel held by ``m_axis_tready`` cannot be withdrawn, so a
trigger admitted in that state is registered in the waiting register instead
of the output stage. It moves to the output stage in the cycle after the held
record's handshake, ahead of the prefetch queue of confirm and cancel
records. While it waits, the output-busy term refuses the next decision and
its group and global tokens count as owed. Admission reads ``m_axis_tready``
only in the output-busy term, and every output of trg is a register. The
table lists the registers of the output stage.

A halt withdraws a waiting trigger. In the halt's first cycle the waiting
register clears and does not load the output stage, even when the held record
completes its handshake in that cycle, and the allocation pointer steps back
by one. The waiting trigger is always the newest allocation, because the
output-busy term refuses every decision while it waits, and the table fetch
does not read the newest entry while a trigger waits. Stepping the pointer
back therefore frees the entry with nothing queued for it and leaves the
order of the confirm and cancel records already fetched unchanged. The
halted event can meet a decision refused as halted in that cycle, so a
two-bit count carries the second event to the first cycle that refuses no
decision.

.. list-table::
   :header-rows: 1

   * - Register
     - Bits
     - Content
   * - ``out_valid_q``, ``out_trigger_q``, ``out_cancel_q``
     - 1 each
     - Record presented, and whether it is a trigger or a cancel
   * - ``out_group_q``
     - 6
     - Group regulator of the presented trigger
   * - ``out_data_q``
     - 128
     - Presented record (``m_axis_tdata``)
   * - ``wait_valid_q``
     - 1
     - Trigger waiting behind a presented confirm or cancel
   * - ``wait_group_q``
     - 6
     - Group regulator of the waiting trigger
   * - ``wait_data_q``
     - 128
     - Record of the waiting trigger

Decisions arrive out of message order, so the entries of two frames can be
interleaved in the table. A frame-end beat resolves the open entries tagged
with its frame, and the table is read in trigger order, waiting on the oldest
entry until it is resolved. Confirm and cancel records are taken from it
whenever no trigger takes the output stage.

The beats from fsb are formed from the decision of acc with no register in
between, so they arrive late in the cycle. The ready bit of every group
regulator is therefore formed from registers before the beat arrives, with the
token owed by a presented or waiting trigger already taken into account, and
``fsb_trg_rgroup`` only selects one of the 64 bits. The beat then decides
admission with its other terms, and admission selects between the trigger
record and values already prepared from registers. An admitted trigger holds
back the pop of the prefetch queue of confirm and cancel records, so that
queue is a ring of two slots, in which a pop moves only the head pointer. The
waiting register is loaded in every cycle that the output stage is held with
no trigger waiting, and the free entry at the allocation pointer takes the
frame tag of every beat. Neither is read before admission makes it valid, so
admission does not gate these loads.

2.8 Model banks (ofg_mdl)
-------------------------

The AXI4 read engine issues bursts of up to 16 beats that never cross 4 KB,
keeps up to 16 bursts in flight on one ID, so beats return in order, and stops
issuing at the first error response. It serves the loader and the canary, and
the command that runs owns it. The loader counts beats, sends each table beat
to its unit on the profile write bus, and checks every section as it streams.
The CRC-32 of each 128-bit beat is a balanced XOR tree per output bit. The bank
state, holder counts and armed switch follow the rules checked by the Murphi
models. In every cycle mdl answers msg with the bank, valid flag and epoch that
a message starting in that cycle would get (``mdl_msg_bank``,
``mdl_msg_bank_valid``, ``mdl_msg_epoch``). The answer is formed from
``msg_mdl_seq`` and registers and never from ``msg_mdl_start``, which settles
late in msg. msg reads the answer only in its start cycle, the cycle of its
allocation handshake with fsb. It classifies the message with it and passes the
bank and epoch straight on as ``msg_fsb_alloc_bank`` and
``msg_fsb_alloc_epoch``. An armed switch is decided from the starting sequence,
so the answer already carries the new bank and epoch, and the engine's own bank
and epoch change only in a cycle with ``msg_mdl_start``. A command from csr is
taken into a one-entry register, so the ready to csr is a register, and it runs
from there in the first cycle with no message start, no load or canary running
and room for its status.

A beat goes out with its index within its section as the address. The table
gives the units that take each section.

.. list-table::
   :header-rows: 1

   * - Section
     - Beats
     - Units
   * - Type table
     - 2
     - msg, fsb
   * - Quantizers
     - 64
     - msg, ist
   * - Templates
     - 128
     - msg, fsb
   * - Directory
     - 128
     - fsb, cmp
   * - Node lists
     - 512
     - fsb, cmp
   * - Leaves
     - 1,024
     - acc

The bus runs from register to register. A beat is checked as it enters a
one-beat output register in the loader, which drives ``mdl_pw_*``, and it
stays there until every unit of its section is ready in the same cycle. Each
unit registers the bus in its own input copy before any use, and its ready is
a register with no path from the bus. A unit that is ready in a cycle must
write the beat offered in that cycle, from the copy in the next cycle or later
from a buffer. A beat that waits for another unit is copied again, so each
unit keeps the section, bank and address of the last beat it copied until the
bus shows no beat, and does not write a copy with that key a second time.

The load status is written only when the output register is empty, the last
beat was taken at least two cycles before and every unit is ready, so every
write has landed before the bank can be run by a canary or committed. Each
unit therefore keeps its ready low while it owes a write beyond its copy. The
table gives the writes and the ready of each unit.

.. list-table::
   :header-rows: 1

   * - Unit
     - Writes from the copy
     - Ready low
   * - msg
     - Type table, quantizers, template beat into the landing list staging
     - While the four list rows of a type are written after its last template
       beat, and while a template beat waits in the copy for them
   * - ist
     - Quantizer copies
     - In reset
   * - fsb
     - Directory copies
     - In reset
   * - cmp
     - Node records
     - In reset
   * - acc
     - Leaf write buffer, one word per cycle in which the memory's exit port
       is free
     - While the buffer holds a beat or the copy waits for it

The directory and node checks use bitmaps and never search. Each group keeps
a 128-bit bitmap of the list records its runs cover. A run outside records 0
to n - 1, where n is the group's node count, fails 0x17, and a run that meets
a bit already set fails 0x1D. After the directory, a bitmap that is not
exactly records 0 to n - 1 fails 0x1F, which given the two checks before it
is the same as run lengths that do not add up to n. A feature drives nodes
when either of its two directory beats holds a non-zero length, and a count
of driving features above 32 fails 0x1E. Node beats arrive group by group, so
one bitmap of seen positions, cleared at each group's first beat, serves
every group. A record below the count whose position is not a node of the
shape or is already seen fails 0x18. n such records that all pass hold every
position of the shape exactly once. The run sum, the driving count, delivery
and the CRC are checked one cycle after the last beat.

Record k of a group is compared by lane k mod 32 in its slot k div 32. Check
0x17 keeps every run inside records 0 to n - 1, and n is at most 127, so k
is at most 127 and k div 32 at most 3. Every legal profile therefore puts at
most four records per bank in each lane (lane j holds records j, j + 32,
j + 64 and j + 96), whatever the features and run lengths. A message lands
each feature once and each record is one node, so a lane evaluates at most
four records per message.

The canary engine (``ofg_mdl_canary``) keeps two vector slots of eight feature
beats in a 16 × 128 one-read one-write array and the expected scores in flops.
A slot is filled by one nine-beat read and freed when its vector ends without
abort, so an abandoned vector is rerun from its slot without a new read. The
injector is a four-state machine (idle, announce, ending, drain) driven only by
its own registers and the take report of fsb, which is a register too, so no
logic of msg, fsb or rx reaches its requests in the same cycle. ``rx_busy`` is
registered into a four-cycle idle counter. A vector context is allocated and
announced only while the counter is full, and the announce reads the slot's
beat. fsb gives no ready for the canary announce, because the msg announce
valid settles too late to reach mdl in the same cycle. It raises
``fsb_mdl_cny_ann_taken`` exactly in the cycle after it takes a canary
announce, and an offered beat stays on the announce until it is taken or the
vector turns to drain. The engine holds its stage and beat without the take and
adds the report in the cycle it arrives, so in that cycle it already offers the
next beat or moves to ending. The landing leaves a register two cycles after
the take. Drain waits for the landings in flight and sends the end event with
the abort flag and the count of landed features. A two-entry record of the
vector contexts in allocation order holds each vector's index, expected score
and abort mark, and the score returned by fsb is compared with the head entry.

The table gives the canary engine's timing from the cycle t in which
``rx_busy`` rises.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Canary engine
   * - t
     - Last cycle in which an allocation or announce can be taken
   * - t + 1
     - Idle counter at 0, no request, the open vector turns to drain
   * - t + 2
     - Last landing of the vector
   * - t + 3
     - End event with the abort flag at the latest

An urgent command stops the canary through ``csr_mdl_urgent``, a flop in
csr that is high from the stop cycle s until mdl takes the last urgent
command. The flag enters the engine without a register. It blocks new reads,
allocations and announces in cycle s, turns an announcing vector to drain as
a frame start does, and sets a stopped flag at the end of cycle s. From then
on returned scores are not compared, read errors are not recorded and no
vector is rerun, so the result registers hold what was known in cycle s. A
canary started while the flag is high sets the stopped flag at its start and
finishes in the next cycle with no read. The status word is OK, MISMATCH or
the read error when that result was complete in cycle s, and otherwise
STOPPED with bits 7:0 of the compared count.

A read in flight in cycle s is discarded in the read engine. The engine issues
no further burst, empties its skid buffer, drops every later beat with
``rready`` high and stays busy until the last burst has returned. The canary
ends its read only when the engine is idle, and its status waits for that, so
the next load or canary cannot start while a discarded beat is still due.

The table gives the canary engine's timing from the stop cycle s.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Canary engine
   * - s - 2
     - Last vector read start, whose address can still appear in cycle s
   * - s
     - Last cycle whose returned score is compared or whose error response
       is recorded, no request, discard sent to the read engine, the
       announcing vector turns to drain
   * - s + 1
     - Last landing of an abandoned vector
   * - s + 2
     - End event with the abort flag at the latest
   * - f
     - Last vector context returned and read engine idle (finish)
   * - f + 1
     - Status word written into the mdl status FIFO
   * - f + 2
     - Status word pushed into the csr status FIFO

With no read in flight, the last comparison in cycle c gives finish in cycle
c + 1, so the word enters the csr status FIFO in cycle c + 3.

2.9 Decision log (ofg_log)
--------------------------

The retire beat is registered, and in the next cycle it is either written into
the record FIFO or dropped. A record claims its ring slot on entry, so the full
check compares the slot after the newest claim with the host read index and
covers records still queued or in flight. That next slot and its phase are
kept in registers, and the wrap compares with LOG_SIZE instead of dividing.
The FIFO is a 128 × 128 memory behind the 1R1W wrapper (two register-file
macros) with two output registers. A read is issued only when its word will
find a free register, so data beats can leave every cycle.

The burst engine issues one address from registers per cycle at most. A
burst takes the records not yet covered by an earlier burst, limited to 16 and
to the slots left before the ring end and the next 4 KB boundary. The issue
slot, the slots left to the ring end and the address are registered, and the
wrap is found by comparing the slots left with the burst length. Each issued
burst books its end slot, end phase and length in a 16-entry queue, which the
write responses pop in order. A second 16-entry queue holds the lengths of
bursts whose address has been accepted and drives ``wlast``. After an error
response the engine issues nothing more, waits for the last response, flushes
the FIFO and restarts the claim and issue positions from the write index in
the following cycle.

2.10 Registers and commands (ofg_csr)
-------------------------------------

csr decodes the AXI4-Lite port, holds the staging window and dispatches
commands into three in-order queues (model, map, regulator) that share the 16
credits. Status words from the three units enter a 16-entry FIFO. A word of
csr itself (BAD_OPCODE) goes first, mdl's words go ahead of ist and trg, and
ist and trg take turns. mdl writes at most one word per command, so the
priority starves neither, and a canary status reaches the FIFO a fixed number
of cycles after its last comparison.

csr counts the urgent commands (``mdl_rollback``, and ``mdl_commit`` with
force) in the model queue. The count rises at the doorbell and falls when mdl
takes the command from the offer register. The flag ``csr_mdl_urgent`` is a
register loaded with the count after this cycle's take and before this
cycle's doorbell. It therefore rises two cycles after the doorbell write, in
the cycle after the first cycle in which BVALID is high, and falls in the
cycle after mdl takes the last urgent command, before mdl can take another
command.

The statistics sources are registered once at the csr boundary and counted in
the next cycle. csr counts the retire stream (``fsb_log_*``), the trigger
stream handshakes for confirm records, the status words entering the FIFO and
epoch changes of ``mdl_csr_engine`` itself, and takes the other counts from the
event vectors of rx, msg, trg and log. The 45 counters are flops with one
incrementer each. The log written counter adds the length of a burst whose
write response moves the write index. The read data is selected straight from
the address and registered. The log ring registers are held here and drive
ofg_log. Base and size take writes only while the log is off and idle.

3. Unit interfaces
==================

The units are joined by the interfaces in the table. Every handshake is
valid/ready unless the table says there is no back-pressure.

.. list-table::
   :header-rows: 1

   * - From, to
     - Interface
     - Rule
   * - rx, msg
     - Payload items (start, data, end)
     - Start carries the frame tag, the time stamp and the UDP payload
       length, data carries 1 to 8 bytes from lane 0, end carries the frame
       status. msg takes an item whenever its word ring and item queue have
       room
   * - msg, mdl
     - Message start
     - mdl's bank, valid and epoch hold for a start in the current cycle and
       do not depend on ``msg_mdl_start`` (section 2.8), no back-pressure
   * - msg, fsb
     - Allocation, announce in parts, land, end, frame end
     - Up to eight features of one context per beat, values land exactly two
       cycles after an accepted announce. fsb rebuilds the announce valid and
       mask from the parts and ``rx_msg_bytes`` (section 2.2)
   * - ist, fsb
     - Announce, land, map result (``ist_fsb_map_*``), done
     - Every derived feature of a message in one beat, lane i for select i,
       same landing protocol as msg. The map result (slot, mapped, group,
       enable) leaves four cycles after ist takes the key, whatever the
       derived beat waits for, and fsb registers it before any use. Done
       carries the derived count, never precedes the map result and can come
       before the message ends. No back-pressure on map result or done
   * - mdl, fsb
     - Canary allocation, announce, land, end, result
     - Shares landing port 0, announce taken only in a cycle in which msg
       announces nothing. fsb gives no ready and reports the take one cycle
       later on ``fsb_mdl_cny_ann_taken`` (section 2.8)
   * - fsb, cmp
     - Group queue pushes, one beat per landing port
     - ``cmp_fsb_ready`` high in cycle t admits pushes in cycles t+1 to t+3.
       ``fsb_cmp_push_cny`` with the port 0 push selects the canary values
   * - msg, ist and mdl, cmp
     - Landing values (``msg_cmp_land_value``, ``ist_cmp_land_value``,
       ``mdl_cmp_cny_land_value``)
     - Valid in the landing cycle of their source, which is the push cycle,
       no handshake
   * - cmp, acc
     - Exits, two context slots
     - No back-pressure
   * - acc, fsb
     - Decisions, scores, busy flags, abort
     - At most one decision per cycle, none for a context after its abort
       cycle. ``acc_fsb_busy`` is a register (section 2.6)
   * - fsb, trg
     - Decision stream
     - One beat per cycle, decisions out of message order, frame end after
       its messages' decisions, no back-pressure
   * - mdl, units
     - Profile write bus, registered at both ends
     - Address is the beat index within the section, a beat is taken when
       every unit of its section is ready, each unit writes a beat once
   * - csr, units
     - Command and status
     - One status word per accepted command
   * - csr, trg
     - Halt level (``csr_trg_halt``)
     - Register, rises at the edge at which ``s_axil_bvalid`` of the
       ``eng_halt`` doorbell rises and falls at that of ``eng_resume``, no
       handshake
   * - csr, mdl
     - Urgent flag (``csr_mdl_urgent``)
     - Register, high while an urgent command is queued, from the cycle after
       the first cycle in which BVALID of its doorbell is high, no handshake
   * - fsb, log and csr
     - Retire stream (``fsb_log_*``)
     - One beat per live message, in message order, no back-pressure
   * - log, csr
     - Ring registers, write index, events
     - No back-pressure

4. Budgets
==========

4.1 Latency
-----------

Cycle 0 is the receive cycle carrying the last byte of the last feature the
decision needs. For a derived feature this is the last byte of its source
field, the key or, for selects 3 and 4 with a later price, the price. The
table gives the base pipeline, which holds for a field whose data item is
presented in cycle 1, after its message's first landing beat, with records
that are first in their lanes.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Step
   * - 0
     - rx input register
   * - 1
     - Field select, byte order and sign extension
   * - 2
     - Offset subtract
   * - 3
     - Shift and saturate, landing, queue push
   * - 4
     - Compare at landing, lane pick with the queue bypass, slot read
   * - 5
     - Alive and evaluated vector update
   * - 6
     - Tree resolution, exit leaf, registered
   * - 7
     - Exit ports, leaf address
   * - 8
     - Leaf read, bounds, threshold tests, decision registered
   * - 9
     - Decision through fsb, admission, record registered
   * - 10
     - ``tvalid`` with the trigger record

Resolution and exit selection are registered separately, because resolving a
tree and picking the two oldest contexts in one cycle is about 30 gate levels.
The bounds, the threshold tests and the decision fit in the leaf read cycle,
which wins that cycle back, so a buy or sell whose map result is already in
fsb is admitted in cycle 9 and leaves with ``tvalid`` in cycle 10.

The terms in the table add to the base. The first five follow from the
message alone. The next two are waits for other messages, which arise at
line rate, and the last is the wait for the key lookup.

.. list-table::
   :header-rows: 1

   * - Term
     - Cycles added
     - Cause
   * - Data item window
     - 0 or 1
     - A data item is presented only when its 8-byte window of payload
       closes (Interface Specification, section 4.5). A field whose last
       byte arrives a word before its window closes is presented with the
       next word, so its field select is in cycle 2.
   * - First landing beat
     - 0 to 2, one more with constants
     - The first landing beat of a message is held four cycles after the
       framer takes the data item with the type byte, two cycles later than
       a field of that item would land. A field that ends in the type byte's
       item lands in cycle 5, and one in the next item in cycle 4. A
       template with constants lands them in that beat and its fields from
       the next cycle on.
   * - Derived features
     - 3
     - Derived features land three cycles after their source field (map
       read, compare with the slot registered, state read, derive), so in
       cycle 6 when the source lands in cycle 3, and every derived feature of
       a message lands in that one beat. A wait of the source field carries
       over, and passes of earlier messages in ist can delay the beat
       further.
   * - Lane sharing
     - 0 to 3
     - Lane i of a group holds records i, i + 32, i + 64 and i + 96 and
       compares one record per cycle. When several features land in one
       beat, their records share the group's 32 lanes, so a lane compares up
       to four records in turn. Each record of the same lane compared ahead
       of the needed one adds one cycle.
   * - Leaf memories
     - 0 to 3
     - A group exits at most one tree of each leaf memory per cycle, so the
       eight trees of a shape-0 group that resolve together exit over four
       cycles and the four of a shape-1 group over two. Shapes 2 and 3 add
       nothing.
   * - Earlier landings
     - Waits
     - A record waits while records of earlier landings are pending in its
       lane, and of two landings in one cycle the fields and constants go
       ahead of the derived features. A lane with records of a third context
       waits while two older contexts have records in the group.
   * - Exits and decisions
     - Waits
     - Trees of at most two messages exit in one cycle, the oldest first,
       and acc takes one decision per cycle. A decision that meets another
       waits for its turn.
   * - Map result
     - Waits
     - A buy or sell taken before its map result has reached fsb leaves from
       the cycle after the result, which comes four cycles after ist takes
       the key.

The terms add up. Take shape 2 (32 trees of depth 6) and a template without
constants whose key ends in the type byte's data item, presented in cycle 1,
and feeds four derived features of 504 nodes each, so that their beat covers
all 126 records of every group. The key lands in cycle 5, the derived beat in
cycle 8, the last of four records per lane is compared in cycle 12, and
``tvalid`` rises in cycle 18, two cycles over the 16-cycle target for up to
32 trees. ``top.test_latency_limit`` measures this case (Verification Plan,
section 12.2).

4.2 Throughput
--------------

A 32-byte message with its prefix takes 4.25 cycles back to back and 4.58
cycles on average over a 1,500-byte datagram. The evaluator finishes a message
every four cycles in steady state, because a lane evaluates at most four
records per message for every legal profile and a landing never waits for a
lane.

5. Memories
===========

The table lists the memories of the design.

.. list-table::
   :header-rows: 1

   * - Unit
     - Array
     - Organisation
   * - rx
     - Payload FIFO
     - 1R1W, 512 × 80
   * - msg
     - Landing lists
     - Two 1R1W, 64 × 248, one per bank
   * - msg
     - Quantizers
     - Eight 1R1W, 128 × 70
   * - ist
     - Key map
     - Two 1R1W, 1,024 × 180
   * - ist
     - Slot state
     - 1R1W, 4,096 × 167
   * - ist
     - Derived quantizers
     - Six 1R1W, 128 × 70
   * - fsb
     - Directory
     - 28 1R1W, 128 × 120
   * - cmp
     - Node records
     - Flops, 16 groups of 64 × 92 (four records per word, both banks)
   * - cmp
     - Landing queues
     - Flops, 16 groups of 16 entries × 260
   * - acc
     - Leaves
     - 32 single-port, 128 × 48
   * - log
     - Record FIFO
     - 1R1W, 128 × 128

6. Formal proofs
================

The proofs run under SymbiYosys from ``make formal``, most of them at small
sizes. Each proof reads the unit's RTL and a harness from ``dv/formal`` that
drives the unit's inputs within the protocol of its neighbours, and the acc
proof also reads the unit's bound checker with its immediate assertions. Every
property proved also holds as a concurrent assertion in the unit's checker,
which runs in the Verilator tests. There are four exceptions. ``fsb_mapped``
compares the design with a mutant, the invariants that close the acc, csr and
``trg_halt`` inductions are stated on internal registers, the ``trg_halt``
properties on the source and record of a newly presented trigger and on the
sent and cancel events have no twin in the trg checker, and the counter and
cycle count properties of ``csr_stats`` and ``csr_cycle`` have no twin in the
csr checker. None of these has a counterpart in simulation.

The table lists the proofs, their configuration and what the engine
establishes. pdr and k-induction proofs hold in every reachable state. The
inductions run at the depth that the Engine column gives, so a fault there
shows as a failed induction step and not as a trace from reset.

.. list-table::
   :header-rows: 1

   * - Proof
     - Configuration
     - Properties
     - Engine
   * - ``acc_early``
     - ``ofg_acc`` with two groups of one depth-2 tree (``GROUPS`` 2,
       ``POS_W`` 2, ``DEPTH_MIN`` 2), two contexts, two banks with free leaf
       values from −2 to 1 and free thresholds from −16 to 15 with S < B
     - Every decision, early or not, is the decision on the sum of the
       message's exit leaves, a full-score decision and every score carry
       that sum, and the bound of an early buy or sell lies between its
       threshold and the sum. The checker's decision, score and bound
       assertions hold as well. Invariants tie the bounds, read pipeline,
       held decisions and outputs of each context and the checker's shadow
       to the harness shadow.
     - bitwuzla, 1-induction, unbounded
   * - ``acc_csa``
     - Carry-save tree with 4 operands of 19 bits, the acc configuration
     - Sum plus carry equals the sum of the operands modulo 2\ :sup:`19`
     - bitwuzla, combinational, complete
   * - ``acc_csa_full``
     - Carry-save tree with 32 operands of 22 bits, the full ofg_acc
       configuration
     - Every 3:2 compressor keeps the sum of its three words modulo
       2\ :sup:`22`, words left over pass unchanged, each level reads the
       words of the level before and the last level gives sum and carry, so
       sum plus carry equals the sum of the operands modulo 2\ :sup:`22`.
       Each compressor is exact while its words add to less than
       2\ :sup:`22`, and the operands of ofg_acc_bound stay below
       2\ :sup:`16`, so the sum has no wrap.
     - bitwuzla, combinational, level by level
   * - ``trg_bucket``
     - One ``ofg_trg_bucket`` behind an output stage that presents triggers,
       confirms and cancels and holds one waiting trigger, with ``reg_set``
       at any time, σ up to 7 and den up to 10
     - At most σ + ρt triggers in any window of t cycles (a window deficit
       of at most den × σ), with deficit + den × tokens + fraction at most
       den × σ, tokens at most σ, one token held for a presented or waiting
       trigger, and a trigger waiting only behind a confirm or cancel
     - yices, 3-induction, unbounded
   * - ``trg_halt``
     - ``ofg_trg`` at full size (65 regulators, 64-entry table) with every
       input free, any pattern of halt and resume and any ``m_axis_tready``
     - From the cycle after the halt's first cycle and while the halt lasts,
       no trigger or confirm is newly presented, so the only trigger handed
       over is one presented in the halt's first cycle, and a stalled record
       stays unchanged. Every newly presented trigger carries the record of
       a decision admitted in the cycle before, or of the waiting trigger
       once the record ahead of it is taken, so a withdrawn trigger never
       leaves. The halted event follows one event per cycle with a
       withdrawal carried past a halted refusal, the sent and cancel events
       follow the handshakes, and no confirm or cancel is handed over beyond
       the triggers that have left. Invariants tie the waiting register, the
       halted carry, the table count, the fetch pointer and the prefetch
       queue to the harness shadow.
     - bitwuzla, 1-induction, unbounded
   * - ``fsb_ctx``
     - ``ofg_fsb_ctx`` with four contexts and every input free
     - A context is allocated only when free and in ring order and released
       once in order, and it keeps the bank and epoch given at allocation.
       The allocation pulse, the bank release to mdl and the log record carry
       that bank and epoch.
     - abc pdr, unbounded
   * - ``mdl_epoch``
     - ``ofg_mdl`` with up to eight messages in flight
     - A message starts on a clean bank that is not under load and gets the
       bank and epoch the engine holds from then on. Bank and epoch change
       only at a message start, a bank under load is neither active nor
       held, and the draining flag follows the messages in flight.
     - abc pdr, unbounded
   * - ``mdl_wrap``
     - The ``mdl_epoch`` configuration
     - The epoch steps by one modulo 2\ :sup:`16` at a message start where
       the armed flag (ENGINE bit 3) falls and is unchanged in every other
       cycle, and a message starts on the epoch that the engine holds after
       its start.
     - bitwuzla, 1-induction, unbounded
   * - ``log_fifo``
     - ``ofg_log_fifo`` with four records of 2 bits and flush
     - The count equals the records taken less those popped, no record is
       lost or duplicated, two marked records leave in order, and a stored
       record reaches the head within two cycles.
     - abc pdr, unbounded
   * - ``csr_fifo``
     - ``ofg_csr_fifo`` with four entries, as used for the command queues
     - The count equals the entries taken less those popped, no entry is
       lost or duplicated, and two marked entries leave in order.
     - abc pdr, unbounded
   * - ``rx_fifo``
     - ``ofg_rx_fifo`` with a RAM of four words (``DEPTH`` 4) and items of
       2 bits, and a neighbour that offers an item only while fewer than six
       are held or one leaves in the same cycle
     - The used count equals the items taken less those delivered and the
       RAM holds at most four. The FIFO is empty exactly when it holds
       nothing, and then offers the arriving item in the same cycle, and a
       held item is always offered. No item is lost or duplicated, and two
       marked items leave in order, whether they pass the bypass or not.
     - abc pdr, unbounded
   * - ``csr_cmd``, ``csr_owner``, ``csr_slot``
     - ``ofg_csr_cmd`` at full size (16 credits, 16 descriptor slots, three
       queues of 16), descriptors with a free opcode, force bit and 2-bit
       tag, and units that take an offer at any time and answer each command
       with one status word
     - The credits in use equal the commands queued, taken and not yet
       answered, held as csr's own status word or in the status FIFO, and
       never exceed 16. A doorbell is refused exactly when 16 credits are in
       use, and each queue count equals the accepted commands of its unit
       less those taken, so a refused doorbell queues nothing. At most one
       unit is offered a command, only from a queue that holds one, and the
       status FIFO is never pushed while full. Each queued command names a
       busy descriptor slot that no other queued command names, as many slots
       are busy as commands are queued, and an offer carries the slot at the
       head of its unit's queue.
     - bitwuzla, 1-induction, unbounded, three jobs that each prove a part
       of the assertions and take the others as assumptions (Verification
       Plan, section 8)
   * - ``csr_order``, ``csr_urgent``
     - The ``csr_cmd`` configuration, with two marked commands for one unit
     - A marked command is offered only when it is the oldest in its unit's
       queue, and two marked commands are taken in doorbell order, so no
       command is lost, duplicated or reordered. The urgent count equals the
       rollbacks and forced commits accepted for mdl and not yet taken. A
       queued descriptor carries a mark exactly at the place the shadow gives
       that mark, the urgent count equals the urgent descriptors in the mdl
       queue, and the offer carries its slot's descriptor.
     - bitwuzla, 1-induction, unbounded, with the properties of the three
       jobs above taken as assumptions, the urgent count in ``csr_urgent``
   * - ``csr_stats``
     - ``ofg_csr`` at full size with every input free
     - Each of the 45 counters equals a reference that steps it modulo
       2\ :sup:`32` by its event registered once, the log written counter by
       the records of the write response, and a STATS read returns the count
       of its handshake cycle, or 0 for counters 45 to 63.
     - bitwuzla, 2-induction, unbounded
   * - ``csr_cycle``
     - ``ofg_csr`` at full size with every input free
     - The cycle count equals a 64-bit reference that counts from the reset
       release. A CYCLE_LO read returns bits 31:0 of the count in its
       handshake cycle, and a CYCLE_HI read returns bits 63:32 of the count
       that the CYCLE_LO read before it saw, or 0 before the first.
     - bitwuzla, 1-induction, unbounded
   * - ``fsb_mapped``
     - ``ofg_fsb_ctx`` and ``ofg_fsb_stream`` with four contexts and every
       input free, beside a copy whose mapped flag is set at allocation
       (mutant M37)
     - Every output of the pair is equal in both copies from reset, except
       the mapped flag to trg, compared on buy and sell beats, and the log
       slot, compared when the log record is valid. trg and log read these
       two in no other cycle.
     - abc scorr and pdr, unbounded

``make formal`` runs the nineteen proof jobs two at a time, longest first.
Their run times are given in the Verification Plan, section 8.

The acc proof replaces the leaf memories by read-only models whose contents
the proof script ties to the harness's leaf words, which stands for a
completed load, and replaces the carry-save tree by a plain adder, which
``acc_csa`` proves equal at this size. The harness holds only the free bits
of the leaf values and thresholds and derives the leaf words and starting
sums from them, which keeps the state small enough for the induction. It
also releases no context in a cycle with an exit of that context, which is
what ``cmp_fsb_busy`` gives fsb in the block. The two mdl proofs replace the
loader, the canary engine and the read engine by models that finish at any
time with any result.

The rx proof runs the FIFO at a depth of four words through the ``DEPTH``
parameter, which ``ofg_rx`` sets to the 512 words of the include file. The
FIFO holds its RAM depth plus two items in the output stage, and the proof
allows a push at any fill below that, so it also shows that the RAM count
cannot overflow while the neighbour keeps to it. ``ofg_rx`` admits a
datagram only when the FIFO has room for all of its items, and the checker
asserts the same bound at 512 words in every test.

The csr properties are stated on the ports of ``ofg_csr_cmd``, including
the queue counts, credit count and status FIFO state that it exports for its
checker. ``csr_order`` marks two commands for one unit and follows their
place in that unit's queue, as the FIFO proofs do. The invariants that make
the proofs inductive read the busy mask, descriptor slots, offer slot and
queue words and pointers of the unit through hierarchical references.
``csr_cmd``, ``csr_owner`` and ``csr_slot`` prove their properties and the
slot invariants in every state for any doorbell tag. ``csr_order`` and ``csr_urgent`` only narrow the
doorbells, so they take those as assumptions and prove the order, mark and
urgency properties on top of them.

The ``trg_halt`` proof runs ``ofg_trg`` at full size, because the unit has
no size parameters, and states its properties on the ports. The harness
takes a buy or sell offered outside a halt as admitted when no refusal event
follows it in the next cycle, so it knows from the ports alone which trigger
waits behind a stalled confirm or cancel. The regulators, the frame tags and
the table RAM, read as the plain array of ``ofg_ram_1r1w``, stay free in the
induction step, because no invariant reads them.

The ``fsb_mapped`` proof builds the mutant copy from the source with
``sed`` and fails if the mutated line is not found. Registers without reset
start at zero in both copies, so the payload outputs agree before their
first write. abc ``scorr`` merges the registers that are equal in both
copies before pdr runs.

A direct comparison of the full carry-save tree with a plain sum of
32 operands does not finish, so ``acc_csa_full`` proves it level by level.
