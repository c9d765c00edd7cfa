Kaifeng-TM microarchitecture
============================

This note is for engineers who work on the RTL. The behaviour seen at the
ports is specified in the interface specification. Here we describe how the
units split the work, what passes between them, and why some choices were
made.

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Modules
     - Job
   * - Ingress
     - ``kf_ing_port`` (x10)
     - AXI4-Stream slave, parser and classifier, start-of-frame request,
       32-to-256-bit packer, cell requests, end-of-frame descriptor
   * - Duplicate discard
     - ``kf_ddt``
     - Four hashed sub-tables and a stash, lookup and commit with forwarding,
       aging sweep, own-frame entries, table clear after reset
   * - Frame pipeline
     - ``kf_eof_pipe``
     - Merge of the ten descriptor streams, table lookup, hold-off, end
       decision, sequence numbers, enqueue, metadata write and frame finish
   * - Buffer manager
     - ``kf_buf_mgr``
     - Two cell banks and their word arbiter, free lists, link RAM, metadata
       RAM, reference counts, free engine
   * - Admission
     - ``kf_admit``
     - Pool accounting, cell charge arbitration, start and end decisions,
       queue usage, PFC
   * - Queues
     - ``kf_queue_mgr``, ``kf_sched`` (x10)
     - 80 linked-list queues, strict priority and DWRR per port
   * - Egress
     - ``kf_egr_port`` (x10)
     - Metadata and word reads along the chain, egress FIFO, editor, AXI4-Stream
       master, release
   * - Registers
     - ``kf_regs``, ``kf_stats``
     - APB4 slave, configuration, counters, interrupt

``kf_tm_top`` only instantiates and wires these. Types and sizes live in
``kf_tm_pkg``. Configuration leaves ``kf_regs`` as one registered ``cfg_t``
struct that every unit reads. Every RAM sits behind ``kf_ram_1p`` or
``kf_ram_1r1w``. Read data appears the cycle after the read and goes straight
into a flop.

Path of a frame
---------------

1. The ingress port registers every beat on entry and parses the header one
   cycle later, as it arrives. The class is known with the beat that
   completes the EtherType (the fourth beat of an untagged frame, the fifth
   with a VLAN or HSR tag, the sixth with both), and the port then asks
   admission whether the frame may start (answer one cycle later). A refused
   frame is accepted and thrown away at full rate.
2. The port requests one cell at the start and one more whenever the frame
   crosses a 128-byte boundary. A frame that ends exactly at the boundary
   asks for no cell it will not fill, so it is charged one cell for every
   128 bytes, as the specification counts. A best-effort frame asks for its first cell once it is
   admitted. A lossless frame is always admitted, so it asks in the cycle
   after its start request, without waiting for the answer. Admission
   arbitrates the ten ports round robin, one grant per cycle, charges a pool
   and hands the grant to the buffer
   manager, which pops a cell from the wanted bank, or from the other bank
   when the wanted one is empty, and links it behind the previous cell of the
   frame. Consecutive cells of a port alternate banks.
3. Eight beats make a 256-bit word, written through the bank arbiter into
   (cell, word). Consecutive words of a cell lie in alternate banks. A word
   goes straight into the write request register when nothing waits ahead of
   it, and a word that waits for its cell is loaded in the cycle the cell is
   answered. A word is written as lossless when its frame is lossless or a
   lossless frame of the port has been classified behind it, and a waiting
   best-effort word turns lossless in the cycle after that (see Full-rate
   writes ahead below).
4. The port registers its end-of-frame descriptor in the cycle in which the
   last word is accepted (its ready), so the pipeline sees it one cycle
   later. Every frame that started sends one, dropped frames too, so the
   pipeline frees their cells and counts them.
5. The frame pipeline picks one descriptor per cycle, lossless first, into
   its take register, and the ingress port sees its ready in the next cycle.
   A port's oldest descriptor is promoted while a lossless frame waits
   behind it in the port (see Own post waits).
   A redundant frame from an interlink looks up the table from the take
   register and waits there until the table is ready, which holds every later
   best-effort pick. Its port holds the descriptor until the cycle after the
   table took the lookup, so a lossless pick may take the place of a
   best-effort frame that is still waiting, and that frame is picked again
   later. An edge frame in HSR mode bound for an interlink will post an own
   entry to the table after admission, so the merge picks it only while the
   pipeline holds a credit for the table's own post FIFO. The credit is spent
   at the pick and comes back when the table pops the post, or at the
   decision when the frame is not kept for an interlink. Without a credit the
   frame is parked (see Own post waits below), and other frames are picked.
   From the take register every descriptor follows the same
   fixed-length pipe of ``DDT_LKP_LAT + 2`` cycles, so no frame overtakes
   another once it has left the take register. Admission decides per
   destination, then the table
   is written with the destinations actually kept, the frame is appended to
   every kept queue in one cycle, its metadata is written, and its reference
   count is set to the number of destinations.
6. The scheduler of each port picks a queue once the frame in progress has at
   most the pick window left for the MAC. The head cell comes back one cycle
   later, and the egress port asks for the metadata and for the first word of
   the head cell in that same cycle. It then streams the other words,
   following the link RAM at each cell boundary, and releases the frame after
   its last word. Every read of a lossless frame is lossless, and a read
   turns urgent when a 1 Gb/s MAC would soon need its word (see Egress read
   priority). The last word of a frame is read only when its release has
   room in a twelve-entry FIFO (``kf_egr_release``). The free engine returns
   one cell every three cycles from long chains, so when many ports end long
   frames together the releases of short frames sent meanwhile wait in that
   FIFO (see Budgets). A port with ``TX_EN`` clear reads
   only the metadata of the frames it takes and puts each into a flush FIFO
   of two entries at once, from which it is released on a channel of its
   own (see Flushed releases). The last release brings the count to zero and
   the free engine walks the chain back onto the free lists.

Own post waits
~~~~~~~~~~~~~~

The credits cannot be made to last. The table issues an operation every
second cycle and keeps one slot in four for its sweep, so lookups and posts
together get at most three slots in eight cycles (0.375 a cycle), lookups
first. A 60-byte frame takes 15 cycles at the full stream rate, so seven edge
ports sending such frames to the ring bring 0.47 posts a cycle and eight
bring 0.53, more than the table could take even without the sweep. With
seven ports the backlog grows by about 1.4 posts a round of 15 cycles,
whatever the depth of the post FIFO. Frames therefore have to wait for
credits, and we keep the lossless frames behind them moving instead.

Each edge port has a park (``kf_eof_park``) in the merge, a queue of four
descriptors with its head in flops. A frame that would post finds no credit,
so it moves into the park with its age, and the port gets its ready and hands
over the next descriptor. From then on every descriptor of that port goes
into the park behind it, whatever it is, until the park is empty again. The
head of the park competes in the merge in place of the port, and a parked
frame that posts still needs a credit. The age matrix keeps one age per port,
that of its oldest frame, parked or not. A frame that becomes its port's
oldest when the head leaves is younger than every frame already waiting, as
a new descriptor is.

The descriptor at the port passes the park when it is lossless, goes to no
interlink, and no parked frame is lossless or of its class. It then competes
as the port's frame with the park's age, while the park stays as it is. Such
a frame never shares a queue with a parked frame, and it takes no sequence
number and posts nothing, so the frames of one port keep their order within
a class, and the numbers of one port keep the arrival order. Any other
lossless frame, parked, at the port or still in the ingress port, waits its
turn. The park head is then promoted, so that it gets a credit ahead of
the heads of other ports and the lossless frame behind it follows a few
cycles later. The promotion is only a matter of the merge. Admission, the queues and the counters still see the head by its own
class.

The merge sees one descriptor of each port, but a burst can leave more
frames in the ingress port, which keeps four frames in its slots besides the
one it presents. So each ingress port also drives a flag
(``o_lossless_wait``) that is set while any of its slots holds a lossless
frame with no drop cause found in the port. The parser sets the slot's class
in the cycle after the port accepted the beat that completes the EtherType,
and the flag comes from a flop one cycle later, so the merge sees it in the
third cycle after that beat was accepted. For a 60-byte untagged frame at
the full stream rate that is 8 cycles before its last beat. A cause found in
the port (a start bit, the error flag, framing, length or an empty
destination mask) clears the flag in the same way, and the hold-off, which
only the pipeline knows, does not. While the flag is set, the merge promotes
the port's park head, or the presented descriptor when nothing is parked.
The interlinks drive the flag too, and since they have no park it promotes
their presented frame, which is usually a best-effort frame waiting for its
lookup with a GOOSE or SV frame behind it.

For example, seven edge ports send thirty rounds of 60-byte frames to the
ring at the full stream rate, and port 0 follows with a GOOSE frame to idle
port 7. More than four frames of port 0 then wait for credits, so the GOOSE
frame arrives behind a full park and more frames in the ingress port.
From its EtherType on, port 0's park head is promoted, and port 0 takes
every credit. The frames ahead move into the park as it drains, and once
the GOOSE frame is presented it passes the park, leaving port 7 21 cycles
after its last byte, as it does with no load. If the GOOSE frame also goes
to the ring, it follows the frames ahead and takes the next credit itself,
and it leaves port 7 after 25 cycles. After twelve rounds the two take 21
and 22 cycles (``test_own_load.py::test_lossless_behind_post_wait``,
``make test``).

A lossless frame that cannot pass waits for one credit for every frame ahead
of it that posts, and for its own when it posts too. Credits come back at
most three in eight cycles, fewer while the interlinks bring lookups.
Lossless frames for the ring take them first, and the promoted heads of
several ports share the rest by age, so this wait has no fixed bound. A
steady stream of lossless frames for the ring from other ports can hold a
promoted head back for as long as it lasts. Several lossless frames of different ports that each wait behind
frames for the ring can miss the 40 cycles, and so can one that waits behind
many such frames while the table serves lookups. Two lossless frames that
end in the same cycle therefore go one per cycle only when neither needs a
credit.

The merge picks in four tiers, each by age: lossless frames that spend no
credit, lossless frames that spend one, promoted frames, and then every
frame. A credit that a lower tier could have used stays for the next cycle.
A lossless frame for the ring is an extra lossless pick, and in the
collisions of the latency budget one such pick in the cycle the last frame
is offered would add a cycle to them, so it goes after the quick ones. It
goes ahead of the promoted frames because otherwise a GOOSE frame for the
ring and an idle port, with nothing of its own port ahead, would wait for
the older park heads of every port with a lossless frame behind it, one
credit each.

A promoted frame that spends a credit is limited by the credits, three in
eight cycles at most, but one that spends none is limited only by the pick
rate. Six best-effort frames behind each of eight promoted park heads would
then keep the third tier busy for about 60 picks, and a best-effort frame
of an interlink, with a GOOSE frame behind it, would wait for all of them.
So after a promoted frame that spends no credit is picked from the third
tier, a flop (``yield_r``) moves such frames into the fourth tier, where
they compete by age, until a frame is picked there. Between two picks by
age at most one promoted frame that spends no credit goes ahead. A frame
that is not lossless therefore waits for the lossless picks, for promoted
picks that spend a credit, for at most one frame of each port older than
it, and for at most one promoted frame that spends no credit before each of
those and before itself. A promoted frame waits for the lossless picks, for
at most one frame of each older promoted port, and for at most one pick by
age after each promoted pick that spends no credit, so a lossless frame
behind k such frames of its port waits for at most about 2k picks when no
other port is promoted.

Only a pick that is lossless itself may take the place of a best-effort
lookup that waits in the take register. A promoted pick waits for the table
slot instead, which is a few cycles. The displaced frame keeps its port's
age, because the merge counts its port as waiting while the lookup is held,
so it is picked again ahead of every frame that arrived after it.

A burst long enough to fill the park and the ingress slots stalls the
port's stream. A lossless frame that arrives then is not in a slot yet, so
it promotes nothing until a slot frees. Four entries of 134 bits for each of
the eight edge ports come to about 4,300 flops.

In simulation the merge tags every descriptor a port hands over with the
port's next number, and a queue beside each park keeps the tags of its
frames. Assertions check that the picks of one port rise in tag within a
class and among the frames bound for an interlink, and that no pick passes
a parked lossless frame. Others check that a lossless pick that spends a
credit never goes ahead of a lossless frame that spends none, that no
promoted pick goes ahead of a lossless frame, that a best-effort frame
picked ahead of an older frame comes from a port with a lossless frame
parked, presented or flagged, and that between two picks by age at most one
best-effort frame that spends no credit goes ahead of an older one. The
ingress port checks that every lossless frame it keeps is flagged before
its descriptor is built.

Redundancy mode of a frame
--------------------------

Software may change ``RED_CTRL.MODE`` while frames are on their way, so no
unit handles a frame with the live register. We take the mode once, with the
first beat, and carry it with the frame.

The ingress port registers the whole configuration beside each beat it
accepts, in the beat register and again in the hold register when the beat
has to wait. The parser therefore sees the mode of the cycle in which the
start beat was accepted. It keeps that mode in the frame's slot and in a
frame register, and looks only for the header of that mode: the HSR tag at
the class point and the PRP trailer at ``tlast``. The mode leaves the port in
the end-of-frame descriptor (``desc_t.mode``), and the frame pipeline writes
it into the frame metadata (``meta_t.mode``) of every kept frame.

.. list-table::
   :header-rows: 1

   * - Where
     - Field read
     - Decides
   * - ``kf_ing_parse``
     - ``cfg.red_mode`` staged with the start beat, then its own copy
     - HSR tag and PRP trailer recognition
   * - ``kf_eof_merge``
     - ``desc_t.mode``
     - whether an interlink frame looks up the table, and whether an edge
       frame needs an own post credit
   * - ``kf_ddt``
     - ``o_lkp_mode`` of ``kf_eof_pipe``, valid with the lookup and carried
       with the operation to the table write
     - removal of a PRP entry once both LANs have been seen
   * - ``kf_eof_pipe``, result stage
     - ``desc_t.mode``
     - hold-off of an edge frame
   * - ``kf_eof_pipe``, decision stage
     - ``desc_t.mode``
     - sequence number and own-frame post
   * - ``kf_egr_plan``
     - ``meta_t.mode``
     - insert, pass or strip of the HSR tag or PRP trailer

A ``RED_CTRL`` write lands at the end of the cycle in which ``pready`` is
high, so ``cfg.red_mode`` changes one cycle later. For example, with
``pready`` high in cycle 100, a start beat accepted in cycle 100 is handled in
the old mode and one accepted in cycle 101 in the new mode, even if it then
waits in the hold register. Only the hold-off timer and the sequence counter
are shared between frames, and each frame applies its own mode to them.

The metadata RAM takes its width from ``meta_t``, which the mode makes 40
bits wide. Each bank still fits one 32-bit and one 16-bit two-port macro.

Admission timing
----------------

The table gives the timing at the ports of ``kf_admit``, which the unit
testbench holds the RTL to.

.. list-table::
   :header-rows: 1

   * - Input
     - Answer or effect
   * - Start request (``i_sof_valid``), cycle t
     - ``o_sof_rsp_valid`` and ``o_sof_admit`` in cycle t + 1
   * - End decision (``i_eod_valid``), cycle t
     - ``o_eod_keep`` in cycle t + 1
   * - Cell request (``i_cell_req``), held until ``i_cell_rsp_valid``
     - The pool is chosen in some cycle t and the grant shows on
       ``o_alloc_valid`` in t + 1. The buffer manager answers in t + 2, and the
       port may hold its request until t + 3 without being granted again
   * - Dequeue (``i_deq_valid``) or free (``i_credit_valid``), cycle t
     - Counted by every decision of cycle t + 1 and later
   * - Change of ``i_cfg`` in cycle t
     - Used by every decision of cycle t + 2 and later. ``i_cfg`` comes
       straight from the register flops, so t is the cycle after the
       write's ``pready``
   * - Change of ``xoff``, ``xon``, ``lossless``, ``pause_en`` or ``pfc_map``
       in ``i_cfg``, cycle t
     - ``o_pause_req`` follows in cycle t + 2, from a registered copy
   * - Pool choice or free credit for a pause pair, cycle t
     - ``o_pause_req`` and ``o_evt_pause`` follow by cycle t + 4

A decision here is a start or end decision, or the choice of a pool for a
cell. Each decision counts every event of the cycles before its own: the
cells charged by earlier pool choices, the destinations kept by earlier end
decisions, and every dequeue and free credit. Whether it counts an event of
its own cycle is free, but it counts each such event whole or not at all.
For example, with the shared pool full, a start request in the cycle after a
free credit of shared cells sees the freed room, while one in the same cycle
may be refused.

The end descriptor and the cell requests arrive late in the cycle, so we
register what they decide before it reaches the counters or the threshold,
and forward it into the next cycle's checks. An end
decision registers its kept destinations with the frame's class and cell
count, and the queue counters add them one cycle later. In that cycle every
threshold test reads each queue counter with the registered cells added, so
a start or end decision in the cycle after an end decision counts the cells
it kept. For example, an end decision in cycle t that keeps three cells for
queue (port 2, class 5) makes the start and end decisions of t + 1 test 3
cells more than ``queue_used_r`` holds, and from t + 2 the counter holds
them itself. The shared-pool threshold is registered twice, with and without
a shared cell charged by the pool choice of its cycle, because that choice
waits for the round robin. In the next cycle the charge in the grant flop
picks one of the two. The pool of every requesting port is chosen in
parallel, and the round robin only selects one.

The pair counters in ``kf_admit_pfc`` take a free credit in the next cycle,
but a charge only in the second cycle after its pool choice, because the
charge waits in the grant flop first. So that the pause request never sees a
credit without the charge of the same cycle, the XOFF update adds the charge
in the grant flop to its own pair. Every pair compares its own count against
``xoff`` and ``xon``, and the charge only turns the equal case (a count equal
to ``xoff``, or one below ``xon``) into its result, so no count passes a select
of all 64 before its compare. The headroom test of that pair sees the charged
headroom cell. A charge and a credit of
cycle t thus reach ``o_pause_req`` together, today in t + 2. Without this, a
pair that leaves XOFF by a credit in the cycle in which another pair on the
same wire priority takes a headroom cell would drop the request for one
cycle, and the MAC would send a resume and a new pause. The top level asserts (``a_pause_held``)
that a request bit never falls while its own copy of the pair states, built
from the counters and the charge in flight, has a mapped pair in XOFF.

Register and counter timing
---------------------------

``kf_regs`` answers every APB transfer from flops. It registers the address,
``pwrite``, ``pwdata`` and ``pstrb`` in the setup phase, so no APB input
other than ``psel`` and ``penable`` reaches the decode. In the first access
cycle it decodes the registered address, checks a write for refused values,
and registers the response and the write, which lands at the end of the cycle
in which ``pready`` is high. The counter address and read strobe that
``kf_stats`` sees come from these flops as well. The counters in
``kf_stats`` are too many to read through a multiplexer between two port
budgets, so ``kf_stats`` registers the read and the statistics window (0x800
to 0xFFF) takes one more wait state. Even one multiplexer from ``i_addr`` over
every counter left only 0.05 ns after clock tree synthesis, so the read is
picked in two steps: the flops take the addressed counter of every port and
the block counter, and a ten-way select after them drives ``o_rdata``. The table gives the timing at the ports
of ``kf_stats``, which its unit testbench holds the RTL to.

.. list-table::
   :header-rows: 1

   * - Input
     - Answer or effect
   * - Event (``i_rx_evt``, ``i_tx_evt``, ``i_evt_*``), cycle t
     - Registered on entry and counted at the end of cycle t + 1
   * - Read (``i_rd`` with ``i_addr``), cycle t
     - ``o_rdata`` in cycle t + 1 holds the count of cycle t, so it leaves
       out the events counted at the end of cycle t
   * - Any ``i_addr``, cycle t
     - ``o_hit`` in cycle t + 1
   * - Clear (``i_clr`` with ``i_addr``), cycle t
     - The count becomes zero at the end of cycle t + 1, plus the events
       counted in that cycle

``kf_regs`` raises ``i_rd`` in the first access cycle of a counter read and
``i_clr`` in the second access cycle of a counter write, so a read returns
the count of the first access cycle and a clear lands with ``pready``. Every
counter flop is fed from flops, which keeps the hold repair at the unit's
inputs to the entry registers.

Buffer manager timing
----------------------

Every request port of ``kf_buf_mgr`` (word writes, word reads, metadata
reads, link reads, releases and flushed releases) takes its valid and request
into a flop, and the arbiters pick among these flops. Ready is the pick,
delayed by one more flop. No ready or response of the unit depends on an
input of the same cycle, and an input passes at most a few gates before its
first flop, because the unit is placed on a die of 4.2 mm and its ports see
long wires. A requester still holds valid and request until ready. The write data is the exception:
only the word address and class wait in a flop. The write grants and the bank
requests are held one more cycle in flops, and the data is taken from the
port in that cycle, which is the cycle of its ready. Each bank has its own
write lane with its own select of the ten ports' data and its own data flop,
and the select starts at the lane's grant flop rather than at the end of the
pick. A word read goes from its pick straight into the bank request flops, so
it uses its bank one cycle before a write picked in the same cycle would. The
read data and its response flag then pass the capture flops and one
more flop after the bank select, which drives ``o_rd_data`` and ``o_rd_rsp``
and should be placed at the output pins. The finish waits one cycle in a flop
inside the reference counts before it enters their pipeline, so
``i_fin_valid`` reaches nothing else.

The lowest bit of a cell's number gives the bank of its word 0, and the
words of a cell alternate banks from there. Word w of cell c lies in bank
c[0] XOR w[0], at row {c[10:1], w[1], c[0]} of that bank. For example, rows
12 to 15 of bank 0 hold word 0 of cell 6, word 1 of cell 7, word 2 of cell 6
and word 3 of cell 7, and the same rows of bank 1 hold the other four words
of these two cells. Word 0 of a cell lies in the bank of the free list it
came from, so allocation picks the bank of a frame's first word. The words
of a frame then alternate banks, and when many frames end together their
final words split over both write lanes, whichever bank their cells came
from. The arbiter works out each request's bank where the request enters
its flop and keeps it in a flop beside it.

The capture flops are inside the RAM wrapper. Each bank of 4,096 words of
256 bits is built from two rows of four 2,048 x 64 macros, and the macros
take 9.0 ns from clock to data at the slow corner. That leaves no room for
the row select in front of a flop, so the banks set ``OUTPUT_REG`` on
``kf_ram_1p``. Every macro output bit then drives a flop of its own (512 per
bank), and the row select follows these flops together with the bank select
in front of the output flop. The behavioral model of the wrapper adds the
same flop, so simulation keeps the cycles of the macro build.

The table gives the timing at the ports of ``kf_buf_mgr``, which the unit
testbench holds the RTL to.

.. list-table::
   :header-rows: 1

   * - Input
     - Answer or effect
   * - Word, metadata, link, release or flushed release request raised in
       cycle t, with nothing ahead of it
     - Picked in t + 1, ``ready`` in t + 2
   * - Next request of the same port after a ready in cycle r
     - Raised in r + 1 at the earliest, so a port gets at most one transfer
       every three cycles on each request port
   * - Word writes of both banks waiting in their flops in cycle t, with no
       read kept on either bank
     - One write of each bank picked in t, two readies in t + 1
   * - Two or more lossless word writes of one bank waiting in their flops in
       cycle t, no write of the other bank waiting, and room in the holding
       buffer
     - One picked by the bank's own lane and one into its holding buffer in
       t, two readies in t + 1
   * - Word read with ``ready`` in cycle r
     - Uses its bank in cycle r. Response flag and data in r + 3
   * - Urgent word read (``i_rd_urgent`` high with ``i_rd_valid``) from cycle
       t, with n older urgent reads waiting
     - ``ready`` by t + 2 + n + 1, or by t + 2 + n + k + 2 when its word is
       held with k held words of its bank up to and including its own. n is
       at most nine and k at most eight
   * - Lossless word read of a held word raised in cycle t, with k held
       words of its bank up to and including its own and n older lossless
       reads waiting
     - ``ready`` by t + 2 + n + k + 2, with k at most eight, while at most
       one lossless write of its bank waits and its holding buffer has room.
       Otherwise a read that is not urgent may lose one more cycle before
       each of these n + 1 picks
   * - Metadata or link read with ``ready`` in cycle r
     - Response flag and data in r + 2
   * - Word write with ``ready`` in cycle r
     - Uses its bank in r + 1 and is written at the end of that cycle, so it
       is seen by every read whose ready comes later. A write taken into the
       holding buffer is written later, and no read of its word is picked
       before then, so the same holds for it
   * - Metadata write, or allocation grant that writes a link, in cycle t
     - Seen by every read of that cell with ``ready`` in t + 1 or later
   * - Release with ``ready`` in cycle r that leaves the count at zero
     - The frame is queued for the free engine in r + 2, in the flush queue
       when the release is a flushed one
   * - Allocation grant (``i_alloc_valid``) in cycle t
     - ``o_cell_rsp_valid`` in t + 1, as before
   * - Finish (``i_fin_valid``) in cycle t
     - Taken in its own cycle while ``o_fin_ready``, which comes from flops.
       It enters the count pipeline in t + 1, and a finish with no
       destination queues the frame for the free engine in t + 4

A port holds one word write at a time, so its words are written in the
order it raises them, and a frame's descriptor, which the port sends after
the ready of its last word, never overtakes one of its words.

Lossless reads (``i_meta_rd_lossless``, ``i_link_rd_lossless`` and the
class bit of the word read, valid with the request) of the metadata table,
the link table and the banks are picked oldest first, by the cycle in which
the request entered its flop. Requests that entered in one cycle go in port
order, lowest first. The three arbiters use the same pick module
(``kf_buf_pick``), so this order is the same in all of them. Word reads have
one tier more. An urgent read (``i_rd_urgent``) goes ahead of every lossless
and best-effort read, and urgent reads among themselves go oldest first in
the same age order. The flag may rise while the read waits, and the read then
keeps its age, so it also goes ahead of urgent reads that entered their flops
later. The flag waits in a flop of its own beside the request flop. Best-effort
reads are picked round robin, and only when no urgent or lossless read can be
picked. One read serves every
flopped read of the picked cell (or word) at once. Because a metadata read
and a word read raised together enter their flops together, a port that wins
the metadata read among lossless readers also comes ahead of the younger
ones in the word reads. For example, when ports 6, 1 and 4 raise lossless
metadata reads in cycles t, t + 1 and t + 1, with eight best-effort readers
waiting, the metadata reads are ready in t + 2, t + 3 and t + 4 in the order
6, 1, 4, and the word reads raised with them come in the same order. The
free engine's link reads count as best effort.

A metadata read and a word read raised together by one port are picked in
the same cycle when nothing of their class is ahead of them, because they
use different RAMs and different arbiters. The word of a frame's head cell
then arrives one cycle after its metadata.

Each cycle the word arbiter picks at most one read and one write per bank.
The writes picked in one cycle wait one cycle as slot writes and use their
banks together with the read picked in the next cycle, so that read takes a
bank without a slot write. In the rules below an urgent read counts as a
lossless read, and "oldest" means first in the order above, urgent reads
first. Before it picks
the writes, the arbiter keeps at most one bank free for the next read:

#. If a lossless read is left waiting after this cycle's pick, the bank of
   the oldest such read is kept. That read is then picked in the next cycle,
   because later requests are younger, unless a read turns urgent in that
   cycle and is picked instead. Held reads (see below) count here
   too, but keep no bank. When the oldest lossless read of a bank is held,
   that bank is kept for no younger read, so it goes to the drains. When
   the read that would keep a bank is not urgent and two or more lossless
   writes of that bank wait, or its holding buffer is full, the bank is not
   kept, unless it was put off
   this way in the cycle before. It then goes to a write, and the read
   follows a cycle later.
#. Otherwise, if no lossless read waits and best-effort reads are left
   waiting, one bank with waiting best-effort reads is kept: the bank other than that of the read picked
   now (or last picked, when none is picked now) when both banks have some.
   The bank is not kept when the read picked now takes it, so reads and
   writes that want one bank take turns. It is not kept either when a
   lossless write waits for it, unless the bank went to lossless writes in
   this way in the cycle before. In the next cycle the best-effort round
   robin serves the reads of the kept bank ahead of those of the other
   bank.

Within each bank, writes are picked lossless first and round robin within
each class. A lossless read therefore waits only for older lossless reads
and at most one cycle for a write picked before it was seen, and in a burst
of lossless writes to its bank, which puts it off, one more cycle before
each pick of its bank. An urgent read is never put off. A held
lossless read also waits for the drains of the held words of its bank up to
and including its own, at most eight, and two more cycles. A best-effort
read never sees its bank given to lossless writes twice in a row, so while
lossless writes and best-effort reads both want one bank, the reads get at
least one of every three cycles of that bank. When only best-effort traffic
wants a bank, reads and writes alternate on it. With no read waiting, both
banks write in every cycle.

A bank kept for a best-effort read must get that read. If the round robin
took a read of the other bank instead, the kept bank would have neither a
read nor a write in that cycle. For example, when the ten ports' writes are
all in bank 0 and most reads are in bank 1, bank 0 would be kept in almost
every cycle for the one port reading it, while the round robin went on
through the bank 1 readers, and the writes of bank 0 would get too few
cycles to keep up with the ingress ports at line rate.

One lane a cycle is not enough when many lossless frames end together with
their last words in one bank, as frames of up to 64 bytes whose cells all
lie in one bank do. Each bank therefore has a holding buffer of
eight lossless words in flops, filled through the other bank's lane. In a
cycle in which the other lane picks no write of a port and no lossless write
of its bank waits (its bank has no write of a port waiting, or is kept for a
read or drains with only best-effort writes waiting), a lossless
write of the bank that the bank's own lane did not pick is picked for the
buffer, round robin. It uses the other
lane's grant and data flops, gets its ready like any write, and is placed at
the buffer's tail in the next cycle. The buffer is written into its bank in
order by drains. A drain takes its bank's request flops in place of a slot
write, with the data of the buffer's head, and does not use the lane's grant
and data flops. So a drain counts as the pick of its bank's write, while the
other bank's fill may still use the same lane in that cycle:

#. A bank that is not kept for a read drains when no lossless write of a
   port can take its lane. A drain goes ahead of best-effort writes of
   ports.
#. A drain is urgent when the buffer is full or a read waits for a held
   word. It then goes ahead of lossless writes of ports too, and counts as
   a lossless write in rule 2 above. Other drains do not count there.
#. A best-effort read is not put off for lossless writes while they can go
   into the buffer instead, which is when the other bank has no write of a
   port waiting, the buffer has room and no drain is urgent.

Each holding buffer is a module of its own (``kf_buf_hold``), which shows
the arbiter the address and valid bit of every entry. It is not the common
FIFO, because every request must be compared with every entry and not only
with the head. It keeps no count beside the valid bits. The held words run
from the head without a gap, so the entry at the tail is valid only when the
buffer is full and the one after it only when at most one entry is free.
The room for a new word and the word left to drain are read from these bits
and from the entry at the head and the one after it.

Every word read and write request is compared with the eight entries and
with the word on its way in. A read of a held word is not picked until its
word has been drained. It keeps no bank either, so it never blocks the
drain it waits for. The bank of the oldest lossless read that is not held is
kept only when no older lossless read of that bank is held. Otherwise
younger reads of the bank would take it in every cycle while the drain
waits, and the held read would be overtaken. A held read makes the drains
urgent, so they go in every cycle the bank is not kept. When a held read is
let go in the same cycle and is older, it is picked instead.

A write of a held word, which happens when a cell is freed and handed out
again before its old word was drained, does not go to the bank directly.
A lossless one may follow the old word through the buffer, which keeps
their order, and a best-effort one waits for the drain. For
example, when ten 64-byte lossless frames end in one cycle with their cells
in bank 1, their last words (word 1) all lie in bank 0. With bank 1 having
nothing to write, bank 0 takes two of them a cycle while its buffer has
room, and once the buffer is full each drain makes room for one more.

Worked out in the order above, these rules would put the held compares,
the read pick, the kept bank, a write round robin and the spill round robin
in series within one cycle. The arbiter's control spreads across the die
between the port pins and the bank macros, so every level costs wire as
well as gate delay. We therefore work out most of it a cycle ahead, or
beside the read pick, and let the grants only select:

* The held flags come from flops. A request flop loads the word its port
  shows in every cycle, so we compare the words that the flops will hold
  with the buffer entries that stay, the spill placed at the tail and both
  words the spill pick may take now. The last two are selected once the
  lanes have picked.
* The spill pick finds the first and the second lossless write of its bank
  in its round-robin order. It takes the second when the bank's own lane
  took the first.
* Each lane's round robin picks among all writes of its bank. Keeping the
  bank for a read or draining it only closes the lane and holds its
  pointer.
* The bank kept for the next read is worked out both for the oldest
  lossless read and for the oldest one of another word, and a table of the
  ports that read the same word tells which reads each grant serves. Whether
  either keep is put off for a backlog of lossless writes is worked out
  beside it, from the write request flops, the holding buffer's valid bits
  and the put-off flop.

The longest path then runs from the request flops through the read pick,
the select of the kept bank and the lane and spill selects into the held
flags. No cycle of a read or write changes.

The reference counts take a release only in a cycle in which no finish
leaves the finish flop, and a flushed release only in a cycle in which
neither a finish nor a release is taken. The free lists decide their refill
read and bypass for both outcomes of an allocation pop, and the pop only selects one, which
keeps ``i_alloc`` off the adders in front of the RAM queue pointers without
changing any cycle.

A port gets one transfer every three cycles, 85 bits a cycle for words
against the 32 bits a cycle of its AXI4-Stream interface. The free engine
reads links through the same flops, so its walks together get one link read
every three cycles, and a chain of twelve cells takes 33 cycles of them.
A frame of one cell needs no link read. Its walk takes five cycles from one
load to the next (load, step and the three stages matched to the link read),
so four walks return up to 0.8 such frames a cycle. The walks take turns in
round robin, one step per turn, and the turn moves on at the pick even when
the step is a link read that waits for its ready. Ten ports at 1 Gb/s need
at most 0.20 cells a cycle, with 129-byte frames (two cells every 153 byte
times on each port).

Finishes and releases share one read-modify-write pipeline of the reference
counts (take, RAM read, RAM output, update), with one take a cycle. A finish
waits one cycle in a flop and then always enters, and a release is taken only
in a cycle without one, so their count writes never meet on the RAM's write
port. The update stage forwards the last three writes, which the RAM read
could not see yet. Releases of one frame in adjacent cycles therefore each
take the count one lower, and exactly one of them frees the frame.

Flushed releases
~~~~~~~~~~~~~~~~

A port with ``TX_EN`` clear can take a frame every few cycles, and a queue
left behind by a link that went down often holds long frames. Flushes can
therefore free chains much faster than the free engine returns them. A
1,518-byte frame has twelve cells, eleven link reads of three cycles each.
If flushed frames shared the free queue and the walks with sent frames, a
release of a sent frame would wait behind them, and once eight of a port's
releases waited, its reader would hold a started frame before its last word.
Flushed releases therefore take a path of their own at every stage:

* The egress reader passes a flushed frame from the pending slot to the
  two-entry flush FIFO of ``kf_egr_release`` as soon as its metadata is in,
  and it takes a frame with ``TX_EN`` clear only while that FIFO has room.
  The pending slot never waits for a release. It does wait for the
  metadata, which gives the length for ``TX_FLUSH`` and the queue report.
  That read is best effort while ``TX_EN`` is clear, and it turns lossless
  once ``TX_EN`` is set again, so a port enabled again waits for at most the
  older lossless metadata reads before it picks (see Lossless latency
  budget).
* ``kf_buf_mgr`` takes flushed releases through request flops of their own
  (``i_flush_rel_valid``, ``o_flush_rel_ready``, ``i_flush_rel_cell``), with
  the timing of the release port.
* The count pipeline takes a flushed release only in a cycle that no finish
  and no release of a sent frame uses. A frame that a flushed release frees
  goes to a four-entry flush queue of the free engine, and a flushed release
  is taken only while that queue has room after every flushed release in
  flight. The room for finishes and sent releases counts only the free queue
  and the operations in flight that may push into it.
* The free engine loads a walk from the flush queue only when the free queue
  is empty, and flushed frames hold at most two of its four walks. Walks of
  sent frames step ahead of flushed walks, so a flushed walk takes only the
  link reads that sent walks leave, and a sent walk waits at most for the
  flushed link read already picked.

A flush is slower for it, because it uses only the cycles and walks that
sent frames leave. The specification gives no bound on how long a flush
takes, and a flushed frame counts as passed once it is taken.

Egress read priority
--------------------

A MAC at 1 Gb/s has nothing to send when the next word of its frame is late,
and the frame goes out cut or with a bad FCS. Ports whose MACs take at the
full AXI rate can keep the read path busy on their own (eight of them take a
word a cycle), so the order of reads must give a started frame its words in
time whatever the others read. Each egress reader therefore flags a word read
as urgent when a 1 Gb/s line would soon need its word, and the word arbiter
serves urgent reads first. A read belongs to one of three tiers.

.. list-table::
   :header-rows: 1

   * - Tier
     - Word reads
     - Order
   * - Urgent
     - Word 0 of a lossless frame taken by an idle port, and any other read
       once it is due (below)
     - Oldest first
   * - Lossless
     - Every other word read of a lossless frame
     - Oldest first
   * - Best effort
     - The rest
     - Round robin

The tables have no urgent tier. A metadata read is lossless only for a
lossless frame taken by an idle port, as before. On a busy port the frame in
progress covers it, and the table serves one metadata read per frame. With
lossless metadata reads for busy ports too, the one-bank collision with
copies of a redundant frame (``test_idle_port_pick_collision_twin``) took
one to two cycles more. Every link read of a port is lossless, whatever the
frame's class, so it waits for at most nine others, and only the free
engine's link reads are best effort.

The port keeps a model of a 1 Gb/s line fed by the beats its MAC takes. It
is a count in 1/25 of a cycle, which every taken beat raises by 16 per byte,
a last beat by 24 byte times more, and which falls by 25 every cycle but
never below zero. A first beat restarts it at zero, so a MAC faster than the
line carries no lead from one frame into the next. With the bytes still to
send of the frames ahead, the count gives the line time until a 1 Gb/s MAC
reaches any byte of the frame being read. Stored word k first shows in
output beat 8k - s, where s is the beats that the edit strips ahead of the
body (0 to 3, from the plan's shift, and 0 when tags are inserted). The MAC
must find the word in the FIFO when it takes the beat before that one. The
read of word k is due once that beat is at most 28 cycles of line time away:
23 for the urgent read bound below, 4 from ready to the word FIFO, and 1
because the model rounds the line time up to whole cycles. For example, in a
frame without strips the MAC takes beat 15 at least 38.4 cycles after the
first beat, so the read of word 2 is due from about 10 cycles after the
first beat. Word 1 of a frame whose first beat the MAC has not taken yet is
due at 18 cycles instead, the 13 cycles of a read that is not held and the
same five. A busy port reads that word while the frame in progress and its
gap go out. At 28 cycles it turned urgent at almost every frame start of a
1 Gb/s port, ahead of the word 0 reads of other ports that took in the same
cycle, and with every quantum at its minimum one first beat in 390 came 8
cycles late (``test_first_beat_deadline_at_minimum_quantum``). The reader
keeps the flag from the cycle after the read is due until its ready, so it
never falls early. The schedule starts once the frame's plan is in. Word 1 is
read before that (see Frame start below), so until the plan is in its due
time is taken for the largest strip, three beats, and its flag is set in a
flop of its own before the read is raised.

Word 0 has a due time of its own, because a best-effort read goes only when
no urgent or lossless read can, and ports reading lossless frames at the full
AXI rate would otherwise hold it off for as long as they have frames. It must
be in the FIFO when a 1 Gb/s MAC would take beat 0, and its read is due at 18
cycles like word 1. Before a frame's plan is in, the port counts that time
from the count, the bytes left of the frames ahead and the gap after them,
which is the line continued past the frame ahead. Once the plan is in it is
the line time to byte 0 given above. Either way the flag takes one flop of
its own, and a flag raised ahead of the plan passes to the active frame with
the read. For example, a 1 Gb/s MAC wants the first beat of a busy port's
next frame about 21 cycles after the pick window opens (Queues and scheduling
in the interface specification), so word 0 turns due within a few cycles of
the take. On an idle port whose MAC takes at 1 Gb/s the count holds at most
the gap after the last frame, so word 0 is due from the cycle after the take.
A MAC faster than the line leaves a lead in the count, and word 0 is due that
much later.

The word FIFO stays four words deep. A read of word k is raised once word
k - 4 has left the FIFO, which at 1 Gb/s is 24 beats (61 cycles) before the
MAC needs word k, so inside a frame a read waits 33 cycles at its own
priority before it turns urgent. In normal traffic no read waits that long,
and only a port whose reads are held off by others has urgent reads there.
A deeper FIFO would not help at a frame start, which is where the budget
below is tight, because there the words are missing, not the room.

Changes from the first plan
---------------------------

A second review of the plan found cases that the first plan lost frames in.
The design differs from it as follows.

* **No shared queue-entry pool.** Each egress port has its own next-frame RAM
  indexed by head cell, since a frame sits in at most one queue per port. A
  frame is appended to all its queues in one cycle, so a broadcast costs one
  pipeline slot instead of nine, and a stored frame can always be queued on
  every port. With one entry per cycle, nine ports of 64-byte broadcasts need
  1.5 entries per cycle, and lossless multicast frames held by paused ports
  would run out of entries inside the headroom budget.
* **PFC map per port.** A class can be carried on a wire priority other than
  its own (a relay tags GOOSE with PCP 4, we classify it to 6), so pause
  requests and pause states go through ``PFC_MAP``.
* **Pause release.** A pair holding headroom cells stays in XOFF until they
  are gone, because a level test against XON alone released it at once.
* **End decision.** A best-effort frame held entirely in its guaranteed pool
  is kept without the threshold test. Its own cells filled the pool, so the
  start test repeated at the end would always fail.
* **Hold-off.** After reset, edge frames are kept off the interlinks for
  ``HOLDOFF`` ticks, because our sequence numbers restart at 0 while peers
  still hold entries for the old ones.

Memories
--------

.. list-table::
   :header-rows: 1

   * - Memory
     - Wrapper
     - Size
     - Users
   * - Cell banks
     - ``kf_ram_1p`` x2
     - 4,096 x 256 each
     - two writes, or one write and one read, per cycle in opposite banks
   * - Free lists
     - ``kf_ram_1r1w`` x2
     - 1,024 x 10 each
     - allocation pop, free engine push
   * - Link RAM
     - ``kf_ram_1r1w`` x2
     - 1,024 x 11 each
     - written at allocation, read by egress and the free engine
   * - Metadata
     - ``kf_ram_1r1w`` x2
     - 1,024 x ``meta_t`` each
     - written once per frame, read once per destination
   * - Reference counts
     - ``kf_ram_1r1w`` x2
     - 1,024 x ``rc_entry_t`` each
     - set at finish, decremented at release
   * - Next-frame RAMs
     - ``kf_ram_1r1w`` x10
     - 2,048 x 11 each
     - enqueue writes, dequeue reads
   * - Table sub-tables
     - ``kf_ram_1p`` x4
     - 256 x four entries each
     - lookup read, commit write, sweep

The free lists keep a few cells in flops in front of their RAM, so a freed
cell can be handed out again in the next cycle. The metadata, link and count
stores answer several ports at once when they ask for the same cell, as the
cell banks do for words.

Budgets
-------

At 1 Gb/s a 64-byte frame takes 84 byte times, one frame per 53.76 cycles per
port. The worst case for words is a 65-byte frame, three words in 89 byte
times, about 0.53 words per cycle over all ports against one read and one
write per cycle. Ten ports of 64-byte frames bring 0.19 descriptors per cycle
into a pipeline that takes one per cycle. The interlinks need at most 3
million lookups a second and own-frame posts 1.5 million more, against 40
million table operations a second.

Flushed releases never take the count pipeline or room in the free queue from
a release of a sent frame, so at the count pipeline they add no cycle to it.
What a flush can still take is walks and link reads. Sent walks step ahead of
flushed ones, so a sent chain gets every link read of the engine that it can
use, and loses at most the wait of a flushed link read that was picked while
every sent walk was waiting on its own step.

The free queue takes every frame that a sent release frees and every frame
that is freed at its finish because it has no destination (dropped, or a
discarded copy), so its load follows the ingress rate, whatever flushes. Ten
ports of 64-byte frames at 1 Gb/s bring at most 0.19 frames a cycle. A walk
of a one-cell frame takes five cycles from one load to the next, and while
flushed frames hold two walks, a flushed link read picked in between can hold
the step pick for about two cycles more. The two walks left therefore return
at least 2 / 7 = 0.29 one-cell frames a cycle, 50% above the load, and the
free queue does not build up in steady traffic. The unit test
``sent_release_beside_flushes`` of ``tb_buf`` (``make unit``) holds this
part: while nine ports flush 1,518-byte frames and fill the flush queue and
both walks, every release of a one-cell frame from port 0 is ready two cycles
after it is raised, and the frame is credited at most 11 cycles later,
against a limit of 14.

A release of a sent frame is taken only while the free queue and the count
pipeline hold at most seven frames, because the other nine entries are kept
for the finishes in the frame pipeline. When long frames end together, the
releases of a port that sends short frames queue behind them. The engine gets
one link read every three cycles, so 12-cell chains leave the walks one every
33 cycles on average, whether two walks or four hold them, and the first of
four chains loaded together leaves only after about 132 cycles. Take ports 1
to 9 ending 1,518-byte frames together while port 0, whose MAC takes at the
full AXI rate, sends 60-byte frames, one every 21 cycles (15 beats, the take
two beats before the end and the first beat eight cycles after the take). The
queue has room for port 0's releases only as queued chains are loaded into
walks, two at first and four more when the first four chains are done, about
132 cycles on. When the next four are done, about 264 cycles on, port 0 has
read the last words of about 13 frames and six releases were taken, so about
seven wait in its release FIFO. A flush makes this no worse, because sent
walks take every link read they can use. Eight entries left no margin, so the
FIFO has twelve, which hold 252 cycles of such frames and 645 cycles of
64-byte frames at 1 Gb/s. The unit test ``sent_backlog_beside_flushes`` of
``tb_buf`` runs the case with flushes: port 9 holds the flush queue and both
flushed walks with 12-cell frames, ports 1 to 8 release 12-cell frames
together, and port 0 has a one-cell frame to release every 21 cycles. At most
six of port 0's releases wait at once, for 122 cycles at most, and the test
fails above twelve. The free engine's link reads are best effort and wait
behind the ports' link reads, which the unit test does not drive, so the top
level can wait somewhat longer.

``kf_sched`` makes one pass of the round robin per cycle and only once the pick
window is open, so the passes that only add quanta delay the take. The
smallest quantum keeps them at two, which with the reads of ten ports taking
in one cycle just fits before the MAC wants the next frame. The interface
specification gives the count in Queues and scheduling.

Lossless latency budget
~~~~~~~~~~~~~~~~~~~~~~~

A lossless frame must leave an idle port within 40 cycles of its last byte
in. The table gives the stages of that path with the latency each has alone,
from the timing tables above and the egress path, and what contention adds in
the three cases we design for. The plan's worst case is one redundant
lossless frame from an interlink, multicast to nine idle ports, whose last
beat meets a best-effort frame end on every other port. The collision is ten
65-byte lossless frames ending in one cycle, one of them for idle port 1,
while eight busy ports take their next best-effort frames
(``test_idle_port_pick_collision``). With ten idle ports, every port sends a
65-byte lossless frame to another port and all ten end in one cycle
(``test_ten_idle_ports``).

.. list-table::
   :header-rows: 1

   * - Stage
     - Alone
     - Added, plan's worst case
     - Added, collision
     - Added, ten idle ports
   * - Last beat through the beat register and packer to the last word's
       write request (straight into the request register when no word waits)
     - 1
     - 0
     - 0 at 1 Gb/s. At the full AXI rate the last words wait for the
       lanes and for one write per port every three cycles, overlapping
       the next two rows (see Full AXI rate below)
     - as in the collision
   * - Write request flop, pick and ready (lossless first, two write lanes
       and the holding buffers)
     - 2
     - up to 1 (one best-effort read per bank)
     - up to 10 (the final words lie ten in each bank, see below)
     - about 5 for the first final word, because the lanes write every
       port's word before the last first
   * - Written, finish offered and taken into the take register (lossless
       first, the descriptor registered with the last word's ready)
     - 1
     - 0
     - up to 9 (ten lossless descriptors, one a cycle, overlapping the
       writes above)
     - 9 after the first take
   * - Fixed pipe: lookup, admission, commit, enqueue
     - ``DDT_LKP_LAT`` + 2 = 7
     - up to 3 for a table slot
     - 0
     - 0
   * - Queue not empty to the pick, and the head cell back
     - 2
     - 0
     - 0
     - 0
   * - Metadata and word 0 raised with the head, request flops to ready
       (metadata lossless, word 0 urgent, oldest first)
     - 2
     - 0 (one read serves the nine ports)
     - up to 9 (the word 0 reads of the eight busy ports, which turn due
       within a few cycles of their take, and a write picked before the
       read was seen)
     - up to about 5 (older urgent reads, see below)
   * - Word read, ready to data through the output flop
     - 3
     - 0
     - 0
     - 0
   * - Word FIFO, editor, output register to ``tvalid``
     - 2
     - 0
     - 0
     - 0
   * - Later word read of the frame when its word is held, after older
       lossless reads (not on the path to ``tvalid``)
     - 2
     - 0
     - up to 10 (the drains up to its word, at most eight, and 2)
     - not traced

Alone the path to ``tvalid`` takes 20 cycles, and a single frame to an idle
port measures 21 to 24 (``test_idle_port_latency``). The last row covers the
reads of words 1 and 2, which the read priority budget below follows to
the MAC.

The final words of a 65-byte frame are words 1 and 2 of its cell, which lie
in different banks. The twenty final words of the collision therefore lie
ten in each bank, whichever bank the ten first cells came from, and each
lane takes its ten in at most ten cycles. The write spread and the
descriptor queue overlap, because each descriptor waits only for its own
last word, so the frame taken last is enqueued at most 10 cycles later than
alone. Its word 0 read then waits for the word 0 reads of busy ports that
took shortly before it, which are due by then and older. That gives
20 + 10 + 9 = 39 cycles. The collision tests measure up to 37 cycles with
the first cells in both banks or all in one, with the ingress beats paced
at 1 Gb/s or handed over once their bytes are in, and with two copies of a
redundant frame among the ten (``test_idle_port_pick_collision``,
``test_idle_port_pick_collision_one_bank``,
``test_idle_port_pick_collision_twin``, ``make test``).

With ten idle ports the writes and the takes add up instead of overlapping.
Each lane writes round robin, and the word before the last of every frame
is ready before any final word, so the first descriptor can be taken only
about five cycles after the last beat would allow alone, and the ten takes
then run one a cycle. The frame taken last also reads word 0 after the
urgent reads of the ports that took before it. Urgent reads go oldest first,
and word 1 of a frame whose first beat has not gone out is due as soon as it
is raised, so the word 0 read of the last port waits for the word 0 reads of
the ports that took just before it and for the word 1 reads of ports that
took earlier, about five reads in a trace of ``test_ten_idle_ports[line]``.
That gives 20 + 5 + 9 + 5 = 39 cycles, with one to spare, and the tests
measure up to 37 at 1 Gb/s. Word 0 reads of idle ports could be served
ahead of these word 1 reads, which saved three to five cycles in our runs,
but it let nine such reads pass the word 1 read of a frame already on the
wire, and a 1 Gb/s MAC then saw ``tvalid`` low before beat 5 of a frame
whose tags were stripped (``test_start_reads.py``), so the design keeps the
oldest-first order.

*Port enabled again.* A port that flushed a frame X just before ``TX_EN`` was
set again holds X in its pending slot until X's metadata is in, and picks the
lossless frame G only after that. Take the collision with G for idle port 1
entering its queue last, in E = L + 21. Port 1 took X with ``TX_EN`` still
clear in E - 1, and the write that sets it has its ``pready`` in E - 2. X's
head is back in E, and its metadata read is raised then, as lossless because
``TX_EN`` is set by then. With m older lossless metadata reads it is ready in
r = E + 2 + m. The response comes in r + 2, X goes to the flush FIFO in r + 3,
and G is picked in r + 4 with its head back in r + 5 = E + 7 + m, instead of
E + 2. The metadata reads of the busy ports are best effort and do not count
in m. Only idle ports that take lossless frames, and ports enabled again with
a flushed frame, read metadata as lossless, which in the collision is port 0
alone, so m is at most 1. The word 0 reads of the busy ports, which the
collision column counts, are older than G's either way and go one a cycle from
about E on, so by E + 8 at most three of them are left. G's word 0 is then
ready by E + 13 as without the flush, and its first beat goes in E + 18 =
L + 39. These figures are derived, not measured. When ``TX_EN`` is set later
than X's read is raised, the read turns lossless two cycles after the write's
``pready`` and counts from there. Each port has one metadata read at a time,
so m is at most nine. Once the busy ports' reads are done, the first beat goes
in E + 15 + m, which passes L + 40 for m of five or more. Several idle ports
take lossless frames of different cells in one cycle only when their pauses
fall together, because frames enter their queues one a cycle.

*Full AXI rate.* Take ten untagged 65-byte lossless frames whose first beats
arrive in cycle F at the full stream rate, so their last beats arrive in
L = F + 16. Their start requests go out at F + 5 and their first cell
requests at F + 6, and admission answers them one a cycle from L - 8 to
L + 1. Every port writes word 0 as soon as its cell is in, but words 1 and
2 are complete only at L and L + 1 on every port, so twenty words meet on
the two lanes after the last beat, ten in each bank whichever bank the first
cells came from, and each port gets one write every three cycles. The word 0
read of the frame taken last waits for the urgent reads of the ports that
took before it. What the bound relies on is that the first descriptor is
taken by L + 11, which needs one port's last word ready by L + 9, and that
the ten are then taken one a cycle. The tests measure up to 39 cycles with
the first cells in both banks and up to 37 with all of them in one
(``test_ten_idle_ports[full]``, ``test_ten_idle_ports_one_bank``,
``make test``). A frame of 129 or 257 bytes asks for its last cell with its
last beat, so its last word waits for that cell, and ten such frames ending
together were not run.

*Full-rate writes ahead.* When every ingress port writes at the full stream
rate right up to the lossless frames (``test_full_rate_writes``), two waits
come in that the rows above do not show. In a trace of the run with
best-effort frames ahead and split first cells, the GOOSE frame of port 6
has its last byte in at cycle L = 49,426. It is classified and asks for its
first cell at L - 9. At L - 6 the last word of the best-effort frame ahead of
it enters the port's write request, for bank 0, where the first and last
words of the nine other GOOSE frames are written in the same cycles. As a
best-effort write it is ready only at L + 19, and the GOOSE words behind it
in the port wait for it. They are ready at L + 22, L + 25 and L + 28, the
descriptor is taken at L + 30, and the frame leaves its idle port at L + 45. In the run
with SV frames ahead, the GOOSE frame of interlink 9 (L = 26,960) gets the
last of the ten first cells, at L + 2, and its words are ready only at
L + 17, L + 21 and L + 24. From L + 3 on, every cycle gives one bank to a
read and the other to a write, because five busy ports have just taken SV
frames and fill their word FIFOs with lossless reads, and the bank of the
oldest of them is kept in every cycle. The descriptor waits for a table slot
behind that of interlink 8 and is taken at L + 30, and the frame leaves at
L + 44.

We close these two waits as follows. The ingress port writes a word as
lossless when a lossless frame of the port has been classified behind it,
and raises the class of a word that already waits, so a lossless frame
never waits for a best-effort write that the lossless writes of other ports
hold off. The word arbiter gives the bank of a lossless read that is not
urgent to the writes every other cycle while two or more lossless writes of
that bank wait or its holding buffer is full, so a burst of lossless writes
gets at least half of each bank against such reads. A full holding buffer
counts because the writes that wait for its drains are held and count for
nothing, and a bank kept for lossless reads in every cycle would never drain
it (``tb_buf``, ``lossless_read_put_off``). An urgent read is never put off, so the read
priority budget below keeps its urgent terms, and a read that is not
urgent has until it turns urgent to lose these cycles. With both, the
frames of the two traces leave their idle ports 34 and 39 cycles after their
last byte in, which the ingress ports now take in cycles 49,427 and 26,955
because they hold back different beats. Over the four runs of the test the frames to
idle ports leave 35 to 39 cycles after it (``make test``).

The added terms are bounded as follows. Once a lossless frame is classified,
at least 10 cycles before its last byte for a frame of 64 bytes or more at
the full stream rate, every word its port still has to write is lossless.
The first cells come one a cycle, the last by L + 2. While lossless reads
that are not urgent wait, a burst of lossless writes gets three of every four
bank cycles (a put-off cycle writes both banks, the next writes one and reads
the other), and each urgent read takes one more. After L the ten frames have
at most 30 words to write and their ports at most one earlier word each,
which at that rate take up to 27 cycles. Added to the 20 cycles of the path
alone, less the few that overlap, this is more than 40, so for this case the
bound is not shown by hand. What holds it in the runs is that the first
words of most frames go in before L and that the busy ports refill their
FIFOs a few at a time.

The measured figures of every case are in the README. The per-stage split
under contention comes from traces of single runs and from a probe of the
buffer manager, so the rows of added cycles are bounds we derived, not
figures.

Read priority budget
~~~~~~~~~~~~~~~~~~~~

The urgent read bound counts from the cycle in which the reader finds a
read due. The table adds up what an urgent read can wait for.

.. list-table::
   :header-rows: 1

   * - Term
     - Cycles
   * - Flag flop in the reader and urgent flop in the buffer manager
     - 2
   * - Pick and ready flop
     - 1
   * - A write picked before the read turned urgent, on its bank
     - 1
   * - Older urgent reads, at most one from each other port, because a port
       has one word read waiting at a time and its next one is younger
     - 9
   * - Drains of its bank up to its word when the word is held, and two
       cycles
     - 10
   * - Total
     - 23

A read that is not held is ready within 13 cycles. After the 23 the word
needs 4 cycles to reach the FIFO and the model rounds up by one, which gives
the due level of 28 cycles of line time. Only lossless words are ever held,
and best-effort words written as lossless because a lossless frame of their
port follows them.

A due word 0 read adds at most one urgent read per port, and the count of
nine still holds. The reader raises words 0 and 1 ahead of the plan only
once the frame ahead has issued its last read, one after the other, and the
active frame asks for the same word when it takes a request over, so a port
still has one word read waiting at a time.

*Frame continuity inside a frame.* A read turns due 28 cycles before the MAC
needs its word and is then ready in time. The read of word k is raised once
word k - 4 has left the FIFO, 61 cycles ahead at 1 Gb/s, so it turns urgent
only when others hold it off, which is the case the urgent tier covers. The
read of word k + 1 cannot be raised before the ready of word k. If that
ready came at the last moment, word k + 1 is raised 19.5 cycles before it is
needed and is ready within 13 cycles when its word is not held. A held word
costs its bank's drains once, since the holding buffer drains in order, but
two reads in a row of one frame that are both held and both behind nine
urgent reads would exceed 19.5 cycles. We have not ruled this out. A word is
held only for a short time after a lossless burst in its bank, so only the
last words of a lossless frame that has just been written can be held.

*Frame start.* The first beat of a frame goes out once word 0 is in the FIFO
and the plan is in. If word 0 has its ready in cycle r0, its response comes
in r0 + 3, it is in the FIFO in r0 + 4, and the editor and the output
register offer the first beat in F >= r0 + 5. A 1 Gb/s MAC takes beat 8 - s,
the first that carries word 1, 2.56 (8 - s) cycles after the first beat, and
the word must be in the FIFO a cycle before, so the read of word 1 must be
ready by F + 8 when the edit strips three beats (10 bytes), and by F + 11,
F + 13 and F + 16 for two, one and no beats.

The reader therefore raises the read of word 1 in r0 + 1, the first cycle a
port may ask again, whether or not the metadata is in. Word 1 lies in the
head cell of every frame, because no stored frame is shorter than 60 bytes.
Until the plan is in, the read is due when the line would reach beat 4 within
the 18 cycles of a start read, which is the case for beat 5 of a frame that
strips three beats, and on an idle port whose line is free the read is
urgent from the cycle it is raised. When its word and the older reads of its
bank are not held, it is then ready by r0 + 1 + 2 + 9 + 1 = r0 + 13 (the
request flop and pick, nine older urgent reads, one write picked before it
was seen, and the ready flop). That is F + 8 for the earliest F, so the read
is in time with no cycle to spare, and a later first beat only adds margin.
When the line is not free, the read turns due from the line schedule and is
ready 13 cycles later, which is in time by the same count as any start read.

.. list-table::
   :header-rows: 1

   * - Term, from the ready of word 0 (r0)
     - Cycles
   * - Word 1 raised, urgent with its flag already set
     - 1
   * - Request flop and pick
     - 1
   * - Older urgent reads, one from each other port
     - 9
   * - A write picked before the read was seen
     - 1
   * - Ready flop
     - 1
   * - Ready of word 1, at the latest
     - r0 + 13
   * - Ready needed, first beat at the earliest (r0 + 5) and three beats
       stripped
     - r0 + 13

Word 1 used to be raised only once the frame was active, two cycles after
the metadata response, and the metadata read waits for older lossless
metadata reads or for best-effort ones. In round 10 of
``test_continuity.py::test_strip_start_nine_busy[both-best-line-held65]`` the
idle port's word 0 was ready in cycle 13,707 and its first beat went out in
13,712, but word 1 was raised only in 13,710. Nine busy ports had raised their
word 0 reads in 13,709, and all ten turned urgent together, so the read of
word 1 came ninth after them, ready in 13,721, and the MAC found beat 5
missing in 13,725. Now the same frame has word 0 ready in 13,705 and word 1
raised in 13,706, ahead of the busy ports, and ready in 13,709, and its first
beat leaves in 13,710.

A read that waits for the drains of a holding buffer (its own word held, or
an older read of its bank whose word is held) can take the 23 cycles of the
bound, r0 + 22, against the r0 + 13 needed with three beats stripped and
r0 + 21 with none. The frame start is therefore still not covered when word
1 of a frame that strips tags, or an older read of its bank, waits for a
holding buffer while nine other ports have urgent reads. A word is held only
for a short time after a lossless burst in its bank, and the reads of word 1
and word 0 lie in different banks. Holding the first beat until word 1 is
ready would close it, but it adds up to eight cycles to the latency of a
frame whose word 1 waits behind urgent reads (one to three cycles in the
one-bank collisions when it was tried), so the design does not do it.

On a busy port the first beat comes at least 17 cycles after the take,
because the frame in progress has at most 8 bytes left and the gap follows.
Word 0 turns due 18 cycles before a 1 Gb/s MAC would take the first beat, so
a read that is not held is in the FIFO in time, and word 1 follows it one
cycle after its ready, with the same margin. The editor and the output
register can offer the first beat up to two cycles after the line would
take it, which moves the frame start but leaves no gap inside the frame.

*Link reads.* A link read of a port is lossless, waits for at most nine
older link reads, and is answered within 14 cycles. It is raised when the
first word of a cell is ready and needed for the read of the first word of
the next cell, which is raised at the earliest when that cell's first word
has left the FIFO, about 60 cycles later at 1 Gb/s.

*Load.* Ten 1 Gb/s MACs need 0.49 words a cycle against one read a cycle, so
urgent reads do not pile up. An urgent read keeps its bank free for one
cycle, as a lossless read does, and the ingress writes keep the two lanes
and the holding buffers.

*Target 4, idle port.* Word 0 of an idle port's lossless frame is urgent, so
it comes before the reads of lossless frames on busy ports, which now read as
lossless too, as the idle port's lossless reads came before the busy ports'
best-effort reads before. A busy port's read is urgent only when it is due,
which inside a frame at 1 Gb/s means it has waited 33 cycles, and at a frame
start that word 0 or word 1 is still missing 18 cycles before the MAC needs
it. Word 0 of a busy port turns due within a few cycles of its take, so when
busy ports take shortly before an idle port and their word 0 reads still
wait, up to eight of them are older urgent reads and go first. The
collision column of the lossless latency budget counts them.

*Target 4, busy port.* A lossless frame taken by a busy port reads as
lossless, so full-rate MACs reading lossless frames on idle ports no longer
hold its word 0 off, and the frame in progress keeps its 1 Gb/s pace, so it
ends in its line time. A best-effort frame that the port took in the last 8
bytes of the frame in progress starts within its line time too, because its
word 0 turns due like the later words. The lossless frame then waits for at
most those two frames and their gaps, as the interface specification states.
With nine full-rate ports reading lossless frames meanwhile, the best-effort
frame starts 16 cycles after the frame ahead ends and the lossless frame
behind it leaves 348 cycles after its last byte in
(``test_starved_best_effort_line``), and 22 and 309 cycles with the busy
port's MAC at the full AXI rate (``test_starved_best_effort_full``), against
1,038.

*Line rate.* At line rate the ports read at most 0.53 words a cycle, reads
wait only a few cycles, and inside a frame none turns due. When all ten ports
take in one cycle, their reads of word 0 still go one a cycle, those that
turn due while they wait oldest first, and the first-beat budget of Queues
and scheduling in the interface specification holds as before. The reads of
word 1 turn due only 18 cycles before they are needed, when the word 0 reads
are done.
