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
   cycle later, as it arrives. After 24 bytes the class is known and it asks
   admission whether the frame may start (answer one cycle later). A refused
   frame is accepted and thrown away at full rate.
2. The port requests one cell at the start and one more whenever the frame
   crosses a 128-byte boundary. Admission arbitrates the ten ports round robin,
   one grant per cycle, charges a pool and hands the grant to the buffer
   manager, which pops a cell from the wanted bank, or from the other bank
   when the wanted one is empty, and links it behind the previous cell of the
   frame. Consecutive cells of a port alternate banks.
3. Eight beats make a 256-bit word, written through the bank arbiter into
   (cell, word).
4. Once the last word has been accepted, the port sends its end-of-frame
   descriptor. Every frame that started sends one, dropped frames too, so the
   pipeline frees their cells and counts them.
5. The frame pipeline picks one descriptor per cycle, lossless first, into
   its take register, and the ingress port sees its ready in the next cycle.
   A redundant frame from an interlink looks up the table from the take
   register and waits there until the table is ready, which holds every later
   pick. From the take register every descriptor follows the same
   fixed-length pipe of ``DDT_LKP_LAT + 2`` cycles, so no frame overtakes
   another. Admission decides per destination, then the table
   is written with the destinations actually kept, the frame is appended to
   every kept queue in one cycle, its metadata is written, and its reference
   count is set to the number of destinations.
6. The scheduler of each port picks a queue once the frame in progress has at
   most the pick window left for the MAC. The head cell comes back one cycle
   later, and the egress port asks for the metadata and for the first word of
   the head cell in that same cycle. It then streams the other words,
   following the link RAM at each cell boundary, and releases the frame after
   its last word. Only a lossless frame taken by an idle port marks its reads
   lossless, because a busy port cannot start a frame before the one in
   progress ends. The last release brings the count to zero and the free
   engine walks the chain back onto the free lists.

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

Register and counter timing
---------------------------

``kf_regs`` answers every APB transfer from flops. In the first access cycle
it decodes the address, checks a write for refused values, and registers the
response and the write, which lands at the end of the cycle in which
``pready`` is high. The counters in ``kf_stats`` are too many to read through
a multiplexer between two port budgets, so ``kf_stats`` registers the read
and the statistics window (0x800 to 0xFFF) takes one more wait state. The
table gives the timing at the ports of ``kf_stats``, which its unit testbench
holds the RTL to.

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
---------------------

Every request port of ``kf_buf_mgr`` (word writes, word reads, metadata
reads, link reads and releases) takes its valid and request into a flop, and
the arbiters pick among these flops. Ready is the pick, delayed by one more
flop. No ready or response of the unit depends on an input of the same cycle,
and an input passes at most a few gates before its first flop, because the
unit is placed on a die of 4.2 mm and its ports see long wires. A requester
still holds valid and request until ready. The write data is the exception:
only the word address and class wait in a flop. The write grant and the bank
request are held one more cycle in flops, and the data is taken from the port
in that cycle, which is the cycle of its ready. The select of the ten ports'
data therefore starts at a flop rather than at the end of the pick, and word
reads pass the same extra flop, so they answer one cycle later than the
tables. The finish waits one cycle in a flop inside the reference counts
before it enters their pipeline, so ``i_fin_valid`` reaches nothing else.

The table gives the timing at the ports of ``kf_buf_mgr``, which the unit
testbench holds the RTL to.

.. list-table::
   :header-rows: 1

   * - Input
     - Answer or effect
   * - Word, metadata, link or release request raised in cycle t, with
       nothing ahead of it
     - Picked in t + 1, ``ready`` in t + 2
   * - Next request of the same port after a ready in cycle r
     - Raised in r + 1 at the earliest, so a port gets at most one transfer
       every three cycles on each request port
   * - Word read with ``ready`` in cycle r
     - Response flag and data in r + 3
   * - Metadata or link read with ``ready`` in cycle r
     - Response flag and data in r + 2
   * - Word write with ``ready`` in cycle r
     - Written at the end of r + 1, seen by every read whose ready comes
       later
   * - Metadata write, or allocation grant that writes a link, in cycle t
     - Seen by every read of that cell with ``ready`` in t + 1 or later
   * - Release with ``ready`` in cycle r that leaves the count at zero
     - The frame is queued for the free engine in r + 2
   * - Allocation grant (``i_alloc_valid``) in cycle t
     - ``o_cell_rsp_valid`` in t + 1, as before
   * - Finish (``i_fin_valid``) in cycle t
     - Taken in its own cycle while ``o_fin_ready``, which comes from flops.
       It enters the count pipeline in t + 1, and a finish with no
       destination queues the frame for the free engine in t + 4

The arbitration itself is unchanged. Each cycle the word arbiter grants one
read and one write in opposite banks, lossless before best effort and round
robin within each, and serves every flopped read of the picked word at once.
A write that was left waiting gets the next cycle's bank choice, so reads and
writes that want one bank take turns. The metadata and link tables pick round
robin among their flops, and the reference counts take a release only in a
cycle in which no finish leaves the finish flop. The free lists decide their
refill read and bypass for both outcomes of an allocation pop, and the pop
only selects one, which keeps ``i_alloc`` off the adders in front of the RAM
queue pointers without changing any cycle.

A port gets one transfer every three cycles, 85 bits a cycle for words
against the 32 bits a cycle of its AXI4-Stream interface. The free engine
reads links through the same flops, so a chain returns one cell every three
cycles, and frames of one cell one per cycle. Ten ports at 1 Gb/s need at
most 0.20 cells a cycle, with 129-byte frames (two cells every 153 byte
times on each port).

Finishes and releases share one read-modify-write pipeline of the reference
counts (take, RAM read, RAM output, update), with one take a cycle. A finish
waits one cycle in a flop and then always enters, and a release is taken only
in a cycle without one, so their count writes never meet on the RAM's write
port. The update stage forwards the last three writes, which the RAM read
could not see yet. Releases of one frame in adjacent cycles therefore each
take the count one lower, and exactly one of them frees the frame.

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
     - one write and one read per cycle in opposite banks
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
