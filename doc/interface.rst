Kaifeng-TM interface specification
==================================

Kaifeng-TM is a store-and-forward traffic manager for ten 1 Gb/s Ethernet ports.
Ports 0 to 7 are edge ports and ports 8 and 9 are the redundancy interlinks A
and B. Every frame is written into a shared buffer of 2,048 cells of 128 bytes
as it arrives. Once its last byte is in, the frame is checked against the
duplicate discard table (redundant frames only) and against the buffer pools,
and is then linked into one queue on every egress port it is kept for, or
freed. Each egress port has eight queues, one per traffic class, served by
strict priority for the lossless classes and deficit weighted round robin for
the others. The egress port edits the VLAN tag and the redundancy tag or
trailer on the way out.

This document is what verification works from. It gives every rule that is
seen at the ports and registers, the outcome wherever two requests meet on one
resource, and the freedom of order where there is one.

Ports
-----

The block has one clock (``i_clk``, 80 MHz) and one synchronous active-low
reset (``i_rst_n``). Every other port is sampled or driven on the rising edge of
``i_clk``. Per-port signals are packed arrays indexed by port number.

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Width per port
     - Description
   * - ``i_rx_tvalid``, ``o_rx_tready``
     - in, out
     - 1, 1
     - Ingress AXI4-Stream handshake
   * - ``i_rx_tdata``
     - in
     - 32
     - Ingress data, bits [7:0] are the first byte on the wire
   * - ``i_rx_tkeep``
     - in
     - 4
     - Byte enables, all ones except on the last beat, where they are
       contiguous from bit 0
   * - ``i_rx_tlast``
     - in
     - 1
     - Last beat of a frame
   * - ``i_rx_tuser``
     - in
     - 2
     - Bit 0 marks the first beat of a frame. Bit 1 is the MAC's error flag,
       valid with ``tlast``
   * - ``i_rx_tdest``
     - in
     - 10
     - Destination port mask from the forwarding lookup, valid on the first
       beat
   * - ``o_tx_tvalid``, ``i_tx_tready``
     - out, in
     - 1, 1
     - Egress AXI4-Stream handshake
   * - ``o_tx_tdata``, ``o_tx_tkeep``, ``o_tx_tlast``
     - out
     - 32, 4, 1
     - Egress data with the same byte order and ``tkeep`` rules as ingress
   * - ``o_tx_tuser``
     - out
     - 1
     - Abort, valid with ``tlast``. The MAC ends an aborted frame with a bad
       FCS
   * - ``o_pause_req``
     - out
     - 8
     - 802.1Qbb pause request per priority, toward the MAC
   * - ``i_pause_state``
     - in
     - 8
     - Pause state per priority received from the link partner
   * - ``i_psel`` ... ``o_pslverr``
     - 
     - 
     - APB4 slave, 12-bit byte address, 32-bit data, ``pprot`` ignored
   * - ``o_irq``
     - out
     - 1
     - Level interrupt, the OR of enabled interrupt status bits

Frames on the streams carry no FCS. The MAC appends it on egress. A stream
frame is 60 to ``MAX_LEN`` bytes (reset 1,524). The egress editor can add at
most 10 bytes.

Ingress
-------

Frame delineation
~~~~~~~~~~~~~~~~~

A frame starts with a beat that has ``tuser[0]`` set and ends with ``tlast``.
The destination mask is ``tdest & FWD_MASK & ~(1 << port)``, sampled on the
first beat, so a frame is never sent back out of its own port. The port's
``PORT_CTRL`` register is sampled on the first beat too. With ``RX_EN`` clear
the frame is accepted and discarded, and nothing is counted.

``o_rx_tready`` is low while the block is in reset and until the table clear
after reset has finished (``STATUS.INIT_DONE``). After that the port accepts
one beat per cycle. A refused or dropped frame is still accepted at the full
rate and thrown away, so a drop never stalls the link. ``tready`` can fall
briefly when the buffer is slow to take words. At 1 Gb/s pacing it does not
fall.

``tready`` can also stay low for longer on an edge port whose frames wait
for room in the own post queue (Duplicate discard). Besides the frames that
wait inside the frame pipeline (Order and meetings), the port holds the
descriptor it presents and four more frames, the one arriving among them.
While all four are taken, the next frame stops at its first beats with
``tready`` low until the pipeline takes a descriptor of the port.

Every receive input (``tvalid``, ``tdata``, ``tkeep``, ``tlast``, ``tuser``
and ``tdest``) is registered at the port. The parser sees a beat one cycle
after it is accepted, which adds one cycle to the latency of every frame. The
port's view of the configuration is registered as well, so a register write
applies to the same beats as it would if the beat went straight to the parser.
When the parser cannot take a beat, that beat waits in a hold register, and
``tready`` is low exactly while the hold register is full. Up to two accepted
beats wait, and neither is lost or overwritten. For example, with a beat in
every cycle, a parser stall in cycle t makes ``tready`` low in cycles t + 1
and t + 2.
A beat that waits is parsed with the configuration of the cycle in which it
was accepted. A ``PORT_CTRL`` write whose ``pready`` is high in the cycle a
frame's first beat is accepted, or later, applies from the next frame, even
when that beat still waits in the hold register.

Parsing
~~~~~~~

Byte offsets count from the first byte of the frame. Multi-byte fields are in
network order.

.. list-table::
   :header-rows: 1

   * - Field
     - Position
   * - DA, SA
     - 0 to 5, 6 to 11
   * - 802.1Q tag
     - EtherType 0x8100 at 12, TCI (PCP, DEI, VID) at 14
   * - HSR tag
     - EtherType 0x892F after the SA or after the 802.1Q tag, then
       {path id (4 bits), LSDU size (12 bits)}, sequence number (16 bits) and
       the inner EtherType. Recognized in HSR mode only
   * - PRP trailer
     - The last six bytes: sequence number (16), {LAN id (4), LSDU size (12)},
       suffix 0x88FB. Recognized in PRP mode only, and only when the LSDU size
       equals the frame length minus 14, minus 4 more when the frame has an
       802.1Q tag
   * - EtherType
     - The first EtherType after the 802.1Q and HSR tags

Classification
~~~~~~~~~~~~~~

The internal priority is the tag's PCP when the port has ``TRUST`` set and the
frame is tagged, and the port's default priority otherwise. When the EtherType
equals an enabled ``GOOSE_TYPE``, ``SV_TYPE`` or ``PTP_TYPE`` register, checked
in that order, the priority becomes that register's ``PRIO``. The traffic class
is ``PRIO_CLASS[priority]``. A class is lossless when its bit is set in
``LOSSLESS``. With the reset values GOOSE frames get priority 6 and SV frames
priority 5, and classes 5 and 6 are lossless.

A frame is *pausing* when it is lossless, comes from an edge port, and that
port has ``PAUSE_EN`` set.

Errors
~~~~~~

A frame is dropped whole for the first of these reasons that applies. Each
dropped frame is counted once, in ``RX_FRAMES`` and in the counter named.

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
     - Counter
   * - Start bit in the middle of a frame
     - The frame so far is dropped, a new frame starts with this beat
     - ``DROP_FRAMING``
   * - Error flag with ``tlast``
     - Dropped
     - ``DROP_ERROR``
   * - Shorter than 60 bytes, ``tkeep`` not all ones before the last beat,
       not contiguous on the last, or ``tkeep`` 0 on the last beat
     - Dropped
     - ``DROP_FRAMING``
   * - Longer than ``MAX_LEN``
     - The rest of the frame is accepted and discarded, then the frame is
       dropped
     - ``DROP_LONG``
   * - Empty destination mask
     - Dropped
     - ``DROP_NODEST``
   * - Refused at its start, or out of pool in mid-frame, or kept for no
       destination at its end, or left without destination by the hold-off
     - Dropped
     - ``DROP_ADMIT`` and ``DROP_CLASS``
   * - Duplicate with no destination left, or own frame back from the ring
     - Dropped
     - ``DROP_DUP``, and ``DUP_DISCARD`` or ``OWN_REMOVED``

A beat without the start bit that arrives outside a frame (after reset, or
after ``tlast``) is discarded and not counted. The length of a frame is the
number of bytes with ``tkeep`` set, so a partial ``tkeep`` on a middle beat
counts only its enabled bytes.

Buffer and admission
--------------------

Pools
~~~~~

Cells are charged to a pool when they are allocated, one cell for every 128
bytes of the frame as it arrives, and credited when the frame is freed. There
is a guaranteed pool per class (``GUAR_SIZE``), one shared pool
(``SHARED_SIZE``) and one headroom pool (``HEAD_SIZE``). Each cell is charged to
the first pool in its row that has room.

.. list-table::
   :header-rows: 1

   * - Frame
     - Pools in order
   * - Not pausing
     - Class guaranteed, shared
   * - Pausing
     - Shared, headroom

A pausing frame may take a headroom cell only while its (port, class) pair
holds fewer than ``HEAD_PAIR`` headroom cells. The guaranteed pools of the
lossless classes thus serve only frames that cannot be paused: frames from the
interlinks and from edge ports without pause.

The dynamic threshold of a queue is ``alpha * (SHARED_SIZE - shared cells in
use)``, zero when that difference is negative. ``ALPHA`` selects alpha from
1/8 (0) to 8 (6) in powers of two. The compare is exact, with no rounding:
a queue is below its threshold when ``usage * 8 < room * 2^ALPHA``. Queue usage counts the cells of every frame
in the queue, charged when the frame is enqueued and credited when an egress
port has read its metadata.

* **Start of frame.** A lossless frame is always admitted. A best-effort frame
  of class c is admitted when the guaranteed pool of c has room, or when at
  least one of its destinations has queue c below its threshold.
* **During the frame.** When no pool has room for the next cell, the frame is
  out of pool. A cell request that finds no free cell is out of pool too. The
  frame is dropped at its end and its cells are freed. It does not touch the
  duplicate discard table and counts no ``TX_DROP``.
* **End of frame.** A lossless frame is kept for every destination. A
  best-effort frame is kept for a destination when none of its cells came from
  the shared pool, or when that destination's queue is below its threshold.
  Destinations not kept are counted in ``TX_DROP`` of that egress port.

Decisions are made one frame at a time in the order of the frame pipeline, and
each sees the effect of every earlier decision. The shared cells in use include
the cells of frames still arriving on other ports, so a threshold decision
depends on what the other ports have received so far. Credits from dequeues and
frees reach the counters a few cycles after the event. A decision sees each
charge and each credit whole, so it sees a count from just before it or just
after it, never a partial or any other value. A write to a pool size,
``HEAD_PAIR`` or ``ALPHA`` whose ``pready`` is high in cycle w is used by every
decision from cycle w + 3, and never changes a usage count. A size below its
usage only stops new charges.

Priority flow control
~~~~~~~~~~~~~~~~~~~~~

Each (edge port, lossless class) pair counts the cells of its pausing frames
that are in the buffer. A pair enters XOFF when its count exceeds ``XOFF`` or
when it holds any headroom cell. It leaves XOFF only when its count is below
``XON`` and it holds no headroom cell. The request toward the MAC is

``o_pause_req[p][q] = OR over lossless classes c in XOFF on port p of PFC_MAP[p][c][q]``

where ``PFC_MAP`` maps each class to the wire priorities that carry it on that
port. A cell counts in its pair from its allocation until its frame is freed.
The request follows every pair of a port with the same delay, so a bit of
``o_pause_req`` never falls while a pair mapped to it is in XOFF. This holds
also when one pair leaves XOFF in the cycle in which another pair on the same
wire priority enters it. Admission registers its settings before it uses them, so a write of
``XOFF``, ``XON``, ``LOSSLESS``, ``PAUSE_EN`` or ``PFC_MAP`` whose ``pready``
is high in cycle w reaches ``o_pause_req`` in cycle w + 3. For example, the
request of a port is zero from cycle w + 3 of the write that clears its
``PAUSE_EN``, while its pairs keep counting the pausing frames still in the
buffer. The reset map is the identity (class c to priority c). Program it as the
inverse of ``PRIO_CLASS`` for the traffic the link partner sends, so that a
relay whose GOOSE frames are tagged PCP 4 is paused on priority 4 although the
frames are reclassified to priority 6.

The ring ports never pause, so the ring cannot build a cyclic pause
dependency. A write that sets ``PAUSE_EN`` on port 8 or 9 is refused with
``pslverr`` and changes nothing.

Headroom must cover every cell that arrives after a pair enters XOFF. The
request waits behind our frame in progress, at most a 1,534-byte stream frame
at the reset ``MAX_LEN`` (1,524 bytes and the 10 the editor can add). With
FCS, preamble and gap it takes 1,558 byte times. Then the PFC frame takes 84
byte times, the cable round trip 125 at 100 m and the partner's reaction 480.
The partner's MAC receive FIFO and our own pipeline add 2,048 bytes, which we
count as byte times of wire. That gives the response delay, 4,295 byte times
or 2,748.8 cycles at 1 Gb/s. A partner that keeps to it starts no frame of a
priority from 2,749 cycles after that bit of ``o_pause_req`` rises, finishes
the frame it has already started, and starts frames of the priority again
2,749 cycles after the bit falls. Frames of priorities that are not paused
keep flowing in the meantime.

While cells are free, the request rises at most 40 cycles (63 byte times)
after the first byte of the cell that puts the pair into XOFF has arrived.
Counted from the start of that cell the partner can thus start frames for
4,358 byte times. Every frame is charged whole cells, so the densest arrival
is not the longest frame but the 129-byte one, which takes two cells for 153
byte times on the wire. In the worst case the partner sends 28 such frames
(4,284 byte times) and then starts a maximum-size frame (12 cells) just before
its time is up. That is 68 cells, the reset value of ``HEAD_PAIR``. With one
more cell the frames ahead of the last one would take at least 4,368 byte
times (28 frames of 129 bytes and one of 60), past the end of the window.
``HEAD_SIZE`` resets to 1,088, which is 68 cells for each of sixteen pairs
(eight edge ports, two lossless classes), and ``SHARED_SIZE`` to 704, what is
left of the 2,048 cells after eight guaranteed pools of 32. The burst budget
for lossless traffic is the class's guaranteed pool for frames that cannot be
paused and ``HEAD_PAIR`` per pair for pausing frames.

A partner that keeps sending after the request rose gets no more than that.
Once the shared pool is full and its pair holds ``HEAD_PAIR`` headroom cells,
its next cell is out of pool, and the lossless frame is dropped and counted
like any other frame out of pool (see Errors). With ``HEAD_SIZE`` below
``HEAD_PAIR`` times the number of pausing pairs, such a pair can take
headroom that another pair needs, and that pair can then lose frames
although its partner keeps to the response delay.

Duplicate discard
-----------------

Every frame handled in PRP or HSR mode (see Mode of a frame) that arrives
on an interlink carrying the redundancy header of that mode, with no error and
admitted at its start, is looked up in the duplicate discard table by its
source MAC address and sequence number. Other frames do not touch the table.

An entry records the interlinks the frame has arrived from, the ports it has
been enqueued to, and whether it is an own-frame entry. A copy may go only to
destinations not yet in its entry, and the entry is updated with the
destinations that admission actually kept. So a copy dropped by a full queue
leaves the other copy free to be delivered.

* **PRP.** The second copy goes only to destinations the first did not
  reach, so it is normally discarded. The entry is removed once both LANs have
  been seen.
* **HSR.** A copy may still go around the ring to the interlink it has not
  been sent to, but never to an edge port that a copy has reached. HSR
  entries live until they expire, so a frame that keeps circulating is
  discarded for the whole forget time.
* **Own frames.** In HSR mode, once an edge frame has been enqueued on an
  interlink, an entry for its (SA, sequence number) is posted as an own
  entry. A copy that matches it is removed entirely and counted in
  ``OWN_REMOVED``. Every such frame posts exactly one entry, and no post is
  lost, whatever the traffic. The posts queue for the table in 8 entries,
  and an edge frame in HSR mode with an interlink among its destinations is
  taken into the frame pipeline only while that queue has room for it and
  for every post still ahead of it. Otherwise the frame waits, and frames of
  other ports are taken ahead of it. Such frames also wait through the table
  clear after reset. The queue drains one post per free table slot, so
  eight frames ending in the same cycle with the queue empty never wait, and
  a ninth, or a longer burst at the full stream rate, can. No queue depth would avoid the wait, because the table
  takes at most three operations in eight cycles, lookups first, while
  seven edge ports sending 60-byte frames at the full stream rate bring
  seven posts in fifteen cycles. What the later frames of the waiting
  frame's port do is given in Order and meetings.
* **Aging.** A tick occurs every ``DDT_TICK`` cycles. A new ``DDT_TICK`` value
  may apply to the tick period in progress or from the next one. A new
  ``DDT_FORGET`` value reaches the expiry checks of the table one cycle after
  the write takes effect. The table is
  swept for expired entries, one row at a time, so that every row is visited
  within 2,048 cycles. A stamp is 8 bits, so the registers refuse settings
  under which a stamp could wrap before the sweep has been round. An entry expires once
  more than ``DDT_FORGET`` full ticks have passed since it was first written
  (later copies do not renew it), so a
  copy that arrives within ``DDT_FORGET`` ticks of the first is discarded and a
  copy that arrives more than ``DDT_FORGET`` + 1 ticks later is treated as new.
* **Both copies at once.** Two copies arriving in the same or adjacent cycles
  see each other, and exactly one of them is delivered to each destination.
* **Capacity.** The table holds 4,096 entries in four sub-tables with a 32
  entry stash. When the stash is full its oldest entry is evicted. If that
  entry is still live, the eviction is counted in ``DDT_OVERFLOW`` and
  ``IRQ_STATUS.STASH_OVERFLOW`` is set. An expired entry is dropped without
  a count.

The sequence number is a 16-bit value compared for equality, so 0xFFFF and 0
are unrelated keys. The table layout, hashes and pipeline are described in the
duplicate discard design note.

Mode of a frame
~~~~~~~~~~~~~~~

Every frame is handled wholly in one redundancy mode, the value of
``RED_CTRL.MODE`` in the cycle its first beat is accepted (``tvalid``,
``tready`` and the start bit high). A write of ``RED_CTRL`` whose ``pready``
is high in cycle w applies to every frame whose first beat is accepted in
cycle w + 1 or later, and to none accepted in cycle w or earlier. The frame's
mode decides all of the following, whatever the mode is later:

* whether the parser recognizes an HSR tag (HSR mode) or a PRP trailer (PRP
  mode), and so whether the frame carries a redundancy header;
* whether it is looked up in the duplicate discard table, and whether its
  entry is removed once both LANs have been seen (PRP mode);
* whether an edge frame takes a sequence number, is held off after reset, and
  posts an own entry (HSR mode);
* the redundancy edit of every egress port that sends it (Egress editing),
  even when the frame is taken from its queue after the mode has changed.

For example, an untagged edge frame to interlink 8 whose first beat is
accepted in PRP mode leaves with a PRP trailer and the sequence number it
took, even when software sets HSR mode while it waits in the queue.

A mode write leaves the duplicate discard table as it is. An entry made in
one mode also matches copies handled in the other until it expires, or until
a copy handled in PRP mode removes it.

Sequence numbers and hold-off
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The block has one 16-bit sequence counter, reset to 0. Every edge frame
without a redundancy header that is kept for at least one interlink in PRP or
HSR mode takes the current value and the counter increments, wrapping from
0xFFFF to 0. The frames of one ingress port take their numbers in the order
their last beats arrived. An edge frame that already carries a header keeps
its own number, takes none from the counter, and its own-frame entry uses the
number it carries. Both interlinks send the frame with the same number.
``NODE_SEQ`` shows the counter.

After a reset our sequence numbers start again at 0, while peers may still
hold entries for our old numbers. So in PRP and HSR mode, for ``HOLDOFF`` ticks
after reset, no edge frame is sent to the interlinks. With the mode off the
hold-off has no effect. Those destinations are removed and counted in
``TX_DROP`` of the interlink, and a frame left with none is dropped and counted
in ``DROP_ADMIT``. The reset value (254 ticks) exceeds the longest possible
forget time. Writing ``HOLDOFF`` restarts the wait with the written value, so
software that knows the ring is clean writes 0.

Queues and scheduling
---------------------

Each egress port has eight queues, one per class. A kept frame is appended to
queue ``class`` of every port it is kept for, in one cycle. A queue of class c
on port p is paused while ``i_pause_state[p] & PFC_MAP[p][c]`` is not zero. A
queue is eligible when it is not empty and not paused. This applies on the
interlinks too, although they never send pause themselves. A change of
``i_pause_state`` affects the port's picks from the cycle it arrives, and a
frame that has started always finishes.

A port takes its next frame from its queues only near the end of the frame it
is sending. It can take a frame in cycle t only when the frames it has taken
before have at most 8 bytes left to pass to the MAC, counted after the
transfers of cycle t - 1 and earlier. The bytes are those of the edited frame
as it leaves, and a beat has passed when ``tvalid`` and ``tready`` are both
high. Every frame is longer than 8 bytes, so a port holds at most one frame
that has not started. For example, a 100-byte frame leaves in 25 beats. If the
MAC takes its 23rd beat in cycle t, 8 bytes are left, and the port can take
the next frame from cycle t + 1 on. When a pause rises, the frames still sent
are the frame on the wire and at most one frame taken in its last 8 bytes,
or on an idle port the frame it took before the rise. Every frame taken
before the rise is sent. A
lossless queue that is eligible in the cycle of a take is served before any
best-effort queue, whatever was eligible earlier.

When the egress port can take another frame:

1. If a lossless class is eligible, the highest such class is served.
2. Otherwise the best-effort classes are served by deficit round robin. Each
   has a signed deficit D (reset 0) and a quantum Q (``QUANTUM``, in bytes).
   A pointer starts at class 7 and moves downward, from 0 back to 7. At the
   pointer's class: if it is eligible and D > 0, its head frame is served and
   D decreases by the frame's stored length, and the pointer stays. If it is
   eligible and D <= 0, D increases by Q and the pointer moves on. If it is
   empty, D is set to 0 and the pointer moves on. If it is paused or lossless,
   the pointer moves on. This repeats until a frame is served or no
   best-effort class is eligible. When no best-effort class is eligible, no
   pass is made.

The round robin makes one full pass over the eight classes per cycle. A take
that first needs n passes in which no class is served comes n cycles after the
window opens, so every quantum must be at least ``QUANTUM_MIN`` (1,024 bytes)
for the ports to keep line rate. We get that figure as follows.

* The window opens in cycle t, the cycle after the MAC took a beat that left 5
  to 8 bytes. A MAC at 1 Gb/s (0.64 cycles a byte time) that takes each beat as
  its first byte goes on the wire wants the next frame's first beat at the
  earliest 33 byte times after it took that one (the 4 bytes of that beat, the
  5 or more left, 4 bytes of FCS and 20 byte times of preamble and gap). That
  is 21.1 cycles, so the beat must be valid in cycle t + 20.
* A frame taken in cycle t + n has its first beat valid in cycle t + n + 8 when
  its reads wait for nothing. When all ten ports take in the same cycle, the
  buffer manager answers their word reads one a cycle, so the last port's
  first beat is valid 10 cycles later, in t + n + 18, or later still when
  writes hold the bank it reads. So n may be at most 2.
* The longest stored frame is 1,536 bytes (``MAX_LEN`` at its ceiling). A class
  served with D = 1 and such a frame is left at D = -1,535 and needs
  ceil(1,536 / Q) passes before it is served again, which is 2 or less for
  Q >= 768. The smallest power of two above that is 1,024. The editor's growth
  does not count, because D is charged with the stored length.

For example, with Q = 512 a class served with a 1,533-byte frame can need
three passes, and when all ten ports take such frames in the same cycle the
last one can be one cycle late for the MAC. At Q = 1,024 the same case has no
cycle to spare, and at the reset value of 1,536 it has one.

A disabled egress port (``TX_EN`` clear in the cycle before a frame is taken)
still takes frames from its queues in this order and releases them without
sending them, counting each in ``TX_FLUSH``. This is how software flushes a
port whose link is down. Its takes do not wait for the 8-byte window, so it
flushes its queues while a frame taken before ``TX_EN`` was cleared is still
leaving. A flushed frame adds no bytes to the window and counts as passed once
it is taken, so when ``TX_EN`` is set again the port picks as soon as the
frames it has sent have at most 8 bytes left.

Egress editing
--------------

The outgoing frame is built from the stored frame in this order: DA, SA,
optional 802.1Q tag, optional HSR tag, EtherType, payload, optional padding,
optional PRP trailer.

.. list-table::
   :header-rows: 1

   * - Egress port
     - Stored frame
     - Redundancy edit
     - VLAN policy
   * - Edge port
     - HSR tag or PRP trailer
     - Removed
     - Applied
   * - Edge port
     - None
     - None
     - Applied
   * - Interlink, frame in PRP or HSR mode
     - HSR tag or PRP trailer
     - Frame passes unchanged
     - Not applied
   * - Interlink, frame in PRP or HSR mode
     - None, from an edge port
     - Inserted
     - Applied first
   * - Interlink, frame in PRP or HSR mode
     - None, from an interlink
     - None
     - Applied
   * - Any port, frame in mode off
     - Any
     - None
     - Applied

The VLAN policy is ``PORT_CTRL.VLAN_MODE`` of the egress port. Keep leaves the
tag as it is. Tag inserts 0x8100 with PCP = internal priority, DEI = 0 and VID
= the egress port's ``DEFAULT.VID`` into an untagged frame. Strip removes the
tag. With ``PCP_REMARK`` set, a frame that leaves tagged carries the internal
priority as its PCP. A frame that passes an interlink unchanged is not
remarked.

The inserted HSR tag is 0x892F, {``RED_ID``, LSDU size}, sequence number. The
inserted PRP trailer is sequence number, {``RED_ID``, LSDU size}, 0x88FB, after
padding the frame to 60 bytes. In both cases the LSDU size is the outgoing
frame length minus 14, minus 4 more when the frame leaves tagged (the PRP
trailer is part of the length). A frame that would leave shorter than 60 bytes
without a trailer is zero-padded to 60. A frame that gets its HSR tag from the
block is zero-padded to 66 bytes instead, so that it still has 60 once the
node that delivers it removes the tag. A frame that passes an interlink
unchanged is not padded. For example, a 60-byte tagged edge frame that leaves
an interlink in HSR mode with its VLAN tag stripped is 62 bytes with the HSR
tag, and leaves as 66 bytes with 4 bytes of zeros at the end (LSDU size 66 -
14 = 0x034).

Example: an untagged 100-byte GOOSE frame from port 2 to interlink 8 in HSR
mode, with ``NODE_SEQ`` at 0x0010 and ``RED_ID`` 0xA, leaves as DA, SA,
``89 2F A0 5C 00 10 88 B8`` and the 86 bytes that followed the EtherType, 106
bytes in all (LSDU size 106 - 14 = 0x05C).

Order and meetings
------------------

.. list-table::
   :header-rows: 1

   * - Requests that meet
     - Outcome
   * - Frames of one ingress port to one egress queue
     - Leave in the order their last beats arrived
   * - Frames of different ingress ports to one egress queue
     - The order is free. The frame pipeline takes lossless frames first and
       otherwise the frames in the order their descriptors reach it, which
       under write contention can differ from the order of their last beats
       by tens of cycles. Frames that wait for own post credits change it
       further (see below)
   * - Frames of different classes on one egress port
     - Scheduled as above. The order follows from the queue states, which
       depend on timing, so tests fix the order only with paused or saturated
       queues
   * - Copies of one multicast frame on several ports
     - Each port sends its copy independently. The cells are freed once,
       after the last copy has been read
   * - Two copies of a redundant frame on both interlinks, any skew within
       the forget time
     - Exactly one copy reaches each destination
   * - A table aging sweep and a lookup of the same entry
     - The lookup sees the entry either live or expired, never a mix. If
       the entry expired in that tick the copy is treated as new
   * - An APB read of a counter and an event counted in its first access
       cycle
     - The read returns the count without the event. The next read includes
       it
   * - An APB write to a counter and an event counted in the cycle the
       clear lands (``pready`` high)
     - The counter is cleared and the event counted, so it reads 1 (or the
       byte count) afterwards
   * - An APB write of 1 to an interrupt status bit and the event that sets
       it in the same cycle
     - The bit stays set
   * - A configuration write while frames are in flight
     - Port settings apply from the next frame that starts on that port
       (ingress) or is taken from a queue (egress). Global classification
       settings written during a frame's first 24 bytes may or may not apply
       to it
   * - Frames of one edge port behind a frame that waits for room in the
       own post queue (Duplicate discard)
     - Up to four frames of the port, the waiting one first, wait inside
       the pipeline in the order of their last beats, and the port presents
       its next frame. That frame is taken ahead of them only when it is
       lossless, goes to no interlink, and none of the waiting frames is
       lossless or of its class. Otherwise it joins them. While a waiting
       frame, the presented frame or a frame held in the port behind it is
       lossless, the oldest waiting frame is promoted (see the next rows).
       This applies only to the pipeline's pick and its credits. Admission,
       queues and counters treat every frame by its own class
   * - Frames of one port beyond those four and the presented one
     - They stay in the ingress port and reach the pipeline in order as the
       waiting frames leave. A lossless frame among them counts from the
       third cycle after the port accepts the beat that completes its
       EtherType (the fourth beat of an untagged frame, the fifth with one
       tag, the sixth with a VLAN and an HSR tag), later by the cycles that
       beat waits with ``tready`` low. For a 60-byte untagged frame at the
       full stream rate that is 8 cycles before its last beat. It stops
       counting from the third cycle after the port finds a start bit in
       it, the error flag, a framing fault, a length over ``MAX_LEN`` or an
       empty destination mask (see Errors). A frame with an empty mask
       never counts. Causes found in the pipeline, the hold-off among them,
       do not stop it. While such a frame counts, the port's oldest waiting
       frame, or its presented frame when none waits, is promoted. This
       holds for the interlinks too, which have no waiting frames
   * - Frames that compete in the same cycle
     - The pipeline takes one per cycle in four tiers, and by age within a
       tier, where a port's age is that of its oldest waiting or presented
       frame: lossless frames that need no own post credit, lossless frames
       that need one, promoted best-effort frames, then every frame. After
       a promoted frame that needs no credit is taken from the third tier,
       frames like it compete in the fourth until a frame is taken there.
       So a frame that is not lossless waits for the lossless frames, for
       promoted frames that need a credit, for at most one frame of each
       older port, and for at most one promoted frame that needs no credit
       before each of those and before itself
   * - A lossless frame that waits for an own post credit, for itself or for
       waiting frames ahead of it
     - The frames that post leave one per credit, so the lossless frame is
       taken after one credit for each of them and, when it posts, one for
       itself. A lossless frame that needs a credit takes it ahead of every
       promoted frame. Promoted frames of several ports share the other
       credits by age. For example, a GOOSE frame from port 0 to port 7 is
       taken at once, ahead of port 0's waiting best-effort frames for the
       ring. A GOOSE frame to port 7 and the ring is taken after them, and
       each of them is promoted
   * - Two lossless frames ending in the same cycle
     - Taken one per cycle, lossless before best effort, when neither needs
       an own post credit. A lossless frame that needs none is taken ahead
       of one that needs a credit, which keeps the credit and is taken in a
       later cycle. Otherwise the older goes first
   * - A lossless frame and a best-effort redundant frame that waits for its
       duplicate discard lookup
     - The lossless frame goes first, and the best-effort frame waits for a
       later table slot with the age it had. A promoted frame or any other
       frame that is not lossless does not take its place

Latency
-------

A lossless frame leaves an idle egress port within 40 cycles of its last byte
in. A port is idle when every frame it has taken has passed to the MAC. On a
busy port the frame waits for the end of the frame in progress and for at most
one more frame, which the port took in the last 8 bytes of the frame in
progress, before the lossless frame became eligible (see Queues and
scheduling). A lossless frame becomes eligible when it enters its queue, at
most 31 cycles after its last byte in, which leaves 9 cycles for an idle
port to pick it and offer its first beat. Best-effort frames have no latency
bound.

Both bounds hold while the ports together ask the two cell banks for no more
than two words a cycle over any 64 cycles, which 1 Gb/s lines never do. An
ingress port asks for a word as its MAC offers the word's beats, and a beat
that the block holds back (``tready`` low while ``tvalid`` is high) counts in
the cycle it is offered. An egress port asks for a word as its MAC takes the
word's beats. At the full AXI rate a port asks for one word in eight cycles
each way, so seven ports at the full rate both ways stay within the load and
ten do not. Beyond it, a lossless frame also waits for the words of earlier
frames of its ingress port.

A lossless edge frame that waits for own post credits, for itself or for
frames of its port ahead of it, is not covered by this bound. It waits for
the credits as given in Order and meetings.

The bound includes the cycles that the frame's word writes and its metadata,
link and word reads spend in the request flops of the buffer manager, which
add two cycles before each ready, and the one cycle more that a word read
takes to answer. The cycle timing at the buffer manager's ports is given in
the microarchitecture note, section Buffer manager timing.

Frame continuity
----------------

Once an egress port has offered the first beat of a frame, ``tvalid`` stays
high up to and including the beat with ``tlast``, as long as the port's MAC
takes beats no faster than a 1 Gb/s line. That line is counted in time. A
beat of b bytes occupies it for b x 16/25 cycles from the moment the line
became free, the last beat of a frame adds 24 byte times for the FCS,
preamble and gap, and the MAC takes its next beat in the first cycle that
starts at or after the line is free again. A beat taken in that cycle keeps
the fraction of a cycle, so the line does not drift. The rule holds whatever
the MACs of the other ports take, the full AXI rate included, and whatever
the ingress load and pause state. A reset in mid-frame ends the frame
instead, and the abort beat after reset closes it (see Reset).

A MAC that takes beats faster than 1 Gb/s can see ``tvalid`` low inside a
frame. The read path gives 20.48 Gb/s, while ten ports taking at the full
AXI rate would need 25.6 Gb/s, so a port gets its words ahead of the others
only as far as a 1 Gb/s line needs them. Every beat is offered no later than
the cycle in which a 1 Gb/s line would take it, counting that line from the
beats the MAC has actually taken in the frame. A MAC that never lets its
line go idle therefore has the whole frame within the frame's line time at
1 Gb/s from its first beat. For example, the last beat of a 1,518-byte frame
that leaves unchanged is offered at most 971 cycles after the MAC took the
first beat, the time a 1 Gb/s line takes for the 1,516 bytes ahead of it.

Reset
-----

A reset clears all control state. After ``i_rst_n`` rises the duplicate
discard table is cleared by a sweep of 256 row writes, during which every
``o_rx_tready`` stays low and ``STATUS.INIT_DONE`` is 0. When the sweep ends,
``INIT_DONE`` and ``IRQ_STATUS.INIT_DONE`` are set. The APB slave works from
the first cycle after reset, with every register at its reset value. The MACs
are not reset with the block, so each ingress port discards beats until one
carries the start bit. Each egress port sends one beat with ``tlast`` and
``tuser`` set (``tkeep`` 0xF, data 0) before its first frame after reset,
which ends any frame the MAC was given before the reset. That beat counts in
no counter. No port accepts a transfer, and no egress port offers a beat, in
any cycle in which ``i_rst_n`` is low, the first one included. An APB
transfer in progress when ``i_rst_n`` falls is lost, and the master starts it
again, from its setup phase, after reset.

Registers
---------

Registers are 32 bits wide at 4-byte aligned addresses. An APB transfer
takes one wait state, so ``pready`` is low in the first cycle of the access
phase and high in the second. A transfer to the statistics window (0x800 to
0xFFF, mapped or not) takes two wait states, with ``pready`` high in the
third cycle. The block registers ``paddr``, ``pwrite``, ``pwdata`` and
``pstrb`` in the setup phase, so they must be valid there, as APB4 requires,
and held until ``pready``. A write takes effect at the end of the cycle in
which ``pready`` is high. ``pstrb`` selects the bytes written to RW
registers. A write to an RO register is ignored. An address not in the tables,
or not 4-byte aligned, returns ``pslverr`` with read data 0. A write is
refused when the value it would leave, after ``pstrb``, has a refused field.
A refused write returns ``pslverr`` and changes nothing. Bits outside the
listed fields read as 0 and ignore writes.

Access types: RW read and write, RO read only, W1C write one to clear, RC a
counter that any write clears.

Global registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Field
     - Bits
     - Reset
     - Description
   * - 0x000
     - ID
     - RO
     - ID
     - 31:0
     - 0x4B46544D
     - Block identifier
   * - 0x004
     - VERSION
     - RO
     - VERSION
     - 31:0
     - 0x00010000
     - Release 1.0
   * - 0x008
     - RED_CTRL
     - RW
     - MODE
     - 1:0
     - 0
     - 0 off, 1 PRP, 2 HSR. 3 is refused
   * - 0x00C
     - STATUS
     - RO
     - INIT_DONE
     - 0
     - 0
     - Table clear finished
   * - 0x00C
     - STATUS
     - RO
     - FREE_CELLS
     - 27:16
     - 2048
     - Free buffer cells, 2,048 when empty
   * - 0x010
     - IRQ_STATUS
     - W1C
     - INIT_DONE
     - 0
     - 0
     - Table clear finished
   * - 0x010
     - IRQ_STATUS
     - W1C
     - STASH_OVERFLOW
     - 1
     - 0
     - The table stash evicted an entry
   * - 0x010
     - IRQ_STATUS
     - W1C
     - DROP
     - 2
     - 0
     - A frame was counted in a ``DROP_*`` counter or a destination in
       ``TX_DROP``
   * - 0x010
     - IRQ_STATUS
     - W1C
     - PAUSE
     - 3
     - 0
     - A pair entered XOFF
   * - 0x014
     - IRQ_ENABLE
     - RW
     - ENABLE
     - 3:0
     - 0
     - One enable per status bit
   * - 0x018
     - NODE_SEQ
     - RO
     - SEQ
     - 15:0
     - 0
     - Next sequence number
   * - 0x01C
     - DDT_STATUS
     - RO
     - STASH_USED
     - 5:0
     - 0
     - Stash entries in use, including expired ones that the aging sweep has
       not yet removed
   * - 0x020
     - GOOSE_TYPE
     - RW
     - ETYPE
     - 15:0
     - 0x88B8
     - EtherType
   * - 0x020
     - GOOSE_TYPE
     - RW
     - PRIO
     - 18:16
     - 6
     - Priority given on a match
   * - 0x020
     - GOOSE_TYPE
     - RW
     - EN
     - 24
     - 1
     - Match enable
   * - 0x024
     - SV_TYPE
     - RW
     - ETYPE
     - 15:0
     - 0x88BA
     - EtherType
   * - 0x024
     - SV_TYPE
     - RW
     - PRIO
     - 18:16
     - 5
     - Priority given on a match
   * - 0x024
     - SV_TYPE
     - RW
     - EN
     - 24
     - 1
     - Match enable
   * - 0x028
     - PTP_TYPE
     - RW
     - ETYPE
     - 15:0
     - 0x88F7
     - EtherType
   * - 0x028
     - PTP_TYPE
     - RW
     - PRIO
     - 18:16
     - 7
     - Priority given on a match
   * - 0x028
     - PTP_TYPE
     - RW
     - EN
     - 24
     - 1
     - Match enable
   * - 0x030
     - PRIO_CLASS
     - RW
     - MAP
     - 23:0
     - 0xFAC688
     - Class of priority q in bits [3q+2:3q], identity at reset
   * - 0x034
     - LOSSLESS
     - RW
     - MASK
     - 7:0
     - 0x60
     - Lossless classes
   * - 0x038
     - MAX_LEN
     - RW
     - LEN
     - 10:0
     - 1524
     - Longest stream frame in bytes. Values outside 60 to 1,536 are refused
   * - 0x040
     - DDT_TICK
     - RW
     - CYCLES
     - 23:0
     - 160000
     - Cycles per table tick (2 ms)
   * - 0x044
     - DDT_FORGET
     - RW
     - TICKS
     - 7:0
     - 200
     - Forget time in ticks. 0 and values above 253 are refused, and so is
       any ``DDT_TICK`` or ``DDT_FORGET`` write that would make
       ``DDT_TICK * (255 - DDT_FORGET)`` smaller than 2,048
   * - 0x048
     - HOLDOFF
     - RW
     - TICKS
     - 15:0
     - 254
     - Ticks after reset with no edge frame sent to the interlinks
   * - 0x080 + 4c
     - GUAR_SIZE[c]
     - RW
     - CELLS
     - 11:0
     - 32
     - Guaranteed pool of class c
   * - 0x0A0
     - SHARED_SIZE
     - RW
     - CELLS
     - 11:0
     - 704
     - Shared pool
   * - 0x0A4
     - HEAD_SIZE
     - RW
     - CELLS
     - 11:0
     - 1088
     - Headroom pool
   * - 0x0A8
     - HEAD_PAIR
     - RW
     - CELLS
     - 11:0
     - 68
     - Headroom cap per (port, lossless class) pair
   * - 0x0AC
     - ALPHA
     - RW
     - SHIFT
     - 2:0
     - 3
     - Alpha 2^(SHIFT-3). 7 is refused
   * - 0x0B0
     - XOFF
     - RW
     - CELLS
     - 11:0
     - 24
     - Pair count above which pause is requested. A value below ``XON`` is
       refused
   * - 0x0B4
     - XON
     - RW
     - CELLS
     - 11:0
     - 16
     - Pair count below which pause may be released. 0 and values above
       ``XOFF`` are refused, because a pair could then never leave XOFF or
       would enter and leave it in turn

Per-port registers
~~~~~~~~~~~~~~~~~~

Port p (0 to 9) has its registers at 0x400 + 0x40 * p.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Field
     - Bits
     - Reset
     - Description
   * - 0x00
     - PORT_CTRL
     - RW
     - RX_EN
     - 0
     - 1
     - Receive enable
   * - 0x00
     - PORT_CTRL
     - RW
     - TX_EN
     - 1
     - 1
     - Transmit enable. Clear flushes the port's queues
   * - 0x00
     - PORT_CTRL
     - RW
     - TRUST
     - 2
     - 1
     - Take the priority from the tag's PCP
   * - 0x00
     - PORT_CTRL
     - RW
     - PAUSE_EN
     - 3
     - 0
     - Pause enable. Setting it on port 8 or 9 is refused
   * - 0x00
     - PORT_CTRL
     - RW
     - VLAN_MODE
     - 5:4
     - 0
     - 0 keep, 1 tag, 2 strip. 3 is refused
   * - 0x00
     - PORT_CTRL
     - RW
     - PCP_REMARK
     - 6
     - 0
     - Write the internal priority into the PCP of tagged frames
   * - 0x04
     - FWD_MASK
     - RW
     - MASK
     - 9:0
     - 0x3FF
     - Ports this port may forward to
   * - 0x08
     - DEFAULT
     - RW
     - VID
     - 11:0
     - 1
     - VID of an inserted tag
   * - 0x08
     - DEFAULT
     - RW
     - PRIO
     - 14:12
     - 0
     - Priority of untagged or untrusted frames
   * - 0x0C
     - PFC_MAP_LO
     - RW
     - MAP
     - 31:0
     - 0x08040201
     - Wire priorities of classes 0 to 3, 8 bits each, class 0 in bits 7:0
   * - 0x10
     - PFC_MAP_HI
     - RW
     - MAP
     - 31:0
     - 0x80402010
     - Wire priorities of classes 4 to 7
   * - 0x14
     - QUANTUM01
     - RW
     - Q0
     - 15:0
     - 1536
     - Round-robin quantum of class 0 in bytes. A write that leaves any field
       of these registers below 1,024 (``QUANTUM_MIN``) is refused
   * - 0x14
     - QUANTUM01
     - RW
     - Q1
     - 31:16
     - 1536
     - Quantum of class 1
   * - 0x18
     - QUANTUM23
     - RW
     - Q2
     - 15:0
     - 1536
     - Quantum of class 2
   * - 0x18
     - QUANTUM23
     - RW
     - Q3
     - 31:16
     - 1536
     - Quantum of class 3
   * - 0x1C
     - QUANTUM45
     - RW
     - Q4
     - 15:0
     - 1536
     - Quantum of class 4
   * - 0x1C
     - QUANTUM45
     - RW
     - Q5
     - 31:16
     - 1536
     - Quantum of class 5
   * - 0x20
     - QUANTUM67
     - RW
     - Q6
     - 15:0
     - 1536
     - Quantum of class 6
   * - 0x20
     - QUANTUM67
     - RW
     - Q7
     - 31:16
     - 1536
     - Quantum of class 7
   * - 0x24
     - RED_ID
     - RW
     - ID
     - 3:0
     - 0xA on port 8, 0xB on port 9, 0 elsewhere
     - Path id or LAN id of inserted tags and trailers
   * - 0x28
     - PAUSE_REQ
     - RO
     - PRIO
     - 7:0
     - 0
     - Current ``o_pause_req`` of the port

Statistics
~~~~~~~~~~

Counters are 32 bits, wrap at 2^32, reset to 0, and are cleared by any write.
Reading a counter does not change it. A read returns the count as it stood in
the first access cycle, before that cycle's events are added. A write clears
the counter at the end of the cycle in which ``pready`` is high. Events reach
the counters a few cycles after they are seen at the ports. A frame that
waits inside the frame pipeline for own post credits, or behind frames of its
port that do (Order and meetings), reaches its receive and drop counters only
when the pipeline takes it, and a dropped frame waits there like any other.
Port p has its counters at 0x800 + 0x40 * p.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Counts
   * - 0x00
     - RX_FRAMES
     - RC
     - Frames received, dropped or not
   * - 0x04
     - RX_BYTES
     - RC
     - Bytes of those frames as received, at most 2,047 per frame
   * - 0x08
     - TX_FRAMES
     - RC
     - Frames sent
   * - 0x0C
     - TX_BYTES
     - RC
     - Bytes sent, after editing
   * - 0x10
     - DROP_ERROR
     - RC
     - Frames with the error flag
   * - 0x14
     - DROP_FRAMING
     - RC
     - Runts, bad ``tkeep``, frames cut by a start bit
   * - 0x18
     - DROP_LONG
     - RC
     - Frames longer than ``MAX_LEN``
   * - 0x1C
     - DROP_NODEST
     - RC
     - Frames with an empty destination mask
   * - 0x20
     - DROP_ADMIT
     - RC
     - Frames dropped by admission or the hold-off
   * - 0x24
     - DROP_DUP
     - RC
     - Duplicates and own frames discarded
   * - 0x28
     - TX_DROP
     - RC
     - Destinations on this egress port refused at a frame's end or removed
       by the hold-off
   * - 0x2C
     - TX_FLUSH
     - RC
     - Frames released without sending by a disabled egress port
   * - 0x30
     - PAUSE_EVENTS
     - RC
     - Cycles in which at least one pair of this ingress port entered XOFF

Block counters:

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Counts
   * - 0xC00 + 4c
     - DROP_CLASS[c]
     - RC
     - Frames of class c dropped by admission
   * - 0xC20
     - DUP_DISCARD
     - RC
     - Duplicate copies discarded with no destination left
   * - 0xC24
     - OWN_REMOVED
     - RC
     - Own frames removed from the ring
   * - 0xC28
     - DDT_OVERFLOW
     - RC
     - Live entries evicted from a full stash
