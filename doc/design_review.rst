Design review
=============

The plan was reviewed before design work by reviewers who had no part in it,
working concrete cases through it. A second review of the plan followed with
six more cases, and a third one after the timing changes for 80 MHz. Each row
gives the failing case, its severity, the fix or the reason for none, and the
test or run that covers it. Tests are pytest tests in
``dv/tests`` unless the row names a unit testbench (``dv/unit``) or a proof
(``dv/formal``).

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Test or run
   * - A single-hash four-way table at 75% occupancy overflows in about 18%
       of sets, and lockstep PRP sources with similar MACs put six live keys in
       one set. Each eviction lets a later duplicate through.
     - high
     - Four sub-tables with independent hashes, insert into the emptiest
       candidate set, a 32-entry stash, eviction only from a full stash.
     - ``tb_ddt`` (``test_occupancy``, ``test_lockstep``, ``test_stash``),
       ``test_review.py::test_edge_flood_into_hsr_interlink``
   * - Copy A is recorded as delivered, then admission drops it for a full
       queue. Copy B arrives after the queue drained and is discarded, so the
       frame is lost.
     - high
     - Admission decides between the table read and the table write, and the
       entry records the ports actually enqueued. Errored and refused copies
       skip the table.
     - ``tb_ddt`` (``test_drop``), ``test_review.py::test_copy_a_dropped_copy_b_delivered``,
       ``test_errors.py::test_errored_copy_skips_table``, Murphi ``ddt_msgs``
   * - In HSR mode the entry is removed after both copies. When the source is
       reset and forwards its own returning copies, they are delivered again on
       every lap.
     - high
     - HSR entries live until they expire. Early removal in PRP mode only.
     - ``tb_ddt`` (``test_circulating``), ``test_review.py::test_hsr_circulating_copies``,
       Murphi ``ddt_msgs``
   * - With the shared pool full every dynamic threshold is zero, so a GOOSE
       frame to an empty queue is dropped. Edge GOOSE bursts also empty the
       class's guaranteed pool, so a GOOSE frame from a ring port is dropped.
     - high
     - Lossless frames are never held to a dynamic threshold. Their guaranteed
       pools serve only frames that cannot be paused. Pausing frames use
       shared, then headroom with XOFF.
     - ``test_corner.py::test_shared_at_limit_lossless`` (edge and ring port),
       ``test_targets.py::test_oversubscribed_lossless_bursts``
   * - Ten frames ending in one cycle, a two-cycle merge, a nine-way fan-out
       and a single read port push a lossless frame to 48 to 56 cycles.
     - high
     - Merge one per cycle with lossless first, lossless first in the write,
       read and dequeue paths, one read serving every port that asks for the
       same word, and (since the second review) all destinations enqueued in
       one cycle. Budget 28 cycles.
     - ``test_targets.py::test_worst_case_latency``
   * - The MAC is not reset with the block, so after reset the block takes the
       middle of a frame as a new frame, and at egress the MAC joins a cut-off
       frame to the next one.
     - high
     - Ingress start bit in ``tuser``, beats discarded after reset until a
       start. Egress abort bit, one abort beat after reset.
     - ``test_reset.py`` (every test)
   * - Own-frame entries inserted before admission leave one entry per
       dropped frame, about 40,000 entries when one edge port floods an
       interlink with 64-byte frames.
     - high
     - Own entries are posted only after an interlink enqueue.
     - ``test_review.py::test_edge_flood_into_hsr_interlink``, ``tb_ddt`` (``test_own``)
   * - An entry stamped just before a tick lives only F - 1 ticks, so a copy
       inside the forget time is delivered.
     - medium
     - Expire when the age exceeds F, and F is at most 253.
     - ``tb_ddt`` (``test_expiry``)
   * - Metadata, counts and pool splits in one single-port RAM need five
       accesses per frame, 93% of its cycles at line rate.
     - medium
     - Counts and pool splits in a separate store, metadata split by bank,
       written once and read once per destination.
     - ``tb_buf`` (``test_multicast_release``, ``test_release_burst``); the
       RAM mapping in ``make synth``
   * - Ports that start in step can lock ingress and egress onto one bank,
       giving each side half a word per cycle against 0.53 needed.
     - low
     - Port p starts on bank p mod 2, and cells alternate banks.
     - ``tb_buf`` (``test_bank_alternation``),
       ``test_targets.py::test_line_rate_sweep`` (all ports started in the same
       cycle)

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Test or run
   * - Nine ports of 64-byte broadcasts need 1.5 queue entries per cycle
       against one, so the merge backs up and GOOSE frames are lost in the
       MAC FIFOs.
     - high
     - No shared entry pool. Each egress port has its own next-frame RAM
       indexed by head cell, and a frame is appended to all its queues in one
       cycle.
     - ``test_review.py::test_goose_among_broadcasts``
   * - Pause is requested for the internal priority, not the one the sender
       uses on the wire, and a received pause stops the wrong queue.
     - high
     - ``PFC_MAP`` per port, used for ``o_pause_req`` and ``i_pause_state``.
     - ``test_review.py::test_goose_pcp4_pfc_map``
   * - A pause caused by headroom use is released at once (level test) or
       never (crossing test).
     - high
     - XOFF is left only when the pair is below XON and holds no headroom
       cell.
     - ``test_review.py::test_headroom_pause_holds``
   * - Lossless multicast frames held by paused ports run out of queue entries
       while their cell budget still has room.
     - high
     - Per-port next-frame RAMs, so every stored frame can be queued on every
       port.
     - ``test_review.py::test_multicast_seven_paused``
   * - A best-effort frame that fills its guaranteed pool is dropped at its
       end, because its own cells now fill the pool and the shared pool is
       full.
     - medium
     - A frame with no shared-pool cell is kept without the threshold test.
     - ``test_review.py::test_best_effort_fills_guaranteed_with_shared_full``
   * - After a reset, our sequence numbers restart at 0 while HSR peers still
       hold entries for the old numbers, so new frames are discarded.
     - high
     - Hold-off of ``HOLDOFF`` ticks after reset in PRP and HSR mode, reset
       value above the longest forget time.
     - ``test_review.py::test_hsr_holdoff_after_reset``

Found in verification
---------------------

The closed pause loop, with MAC models that stop sending after the response
delay, showed a fault in the plan's headroom budget. The plan was fixed as
below.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Test or run
   * - Headroom was sized by dividing the bytes in flight by 128, but every
       frame takes whole cells. A partner sending 129-byte frames and then a
       maximum-size frame delivers 61 cells per pair after XOFF against a
       ``HEAD_PAIR`` of 46, so lossless frames are dropped at the reset
       values.
     - high
     - Headroom counted in cells at the densest frame size, with the partner's
       frame in progress as 12 cells, and the window counted from the cell that
       puts the pair into XOFF, so the request's rise of up to 40 cycles is
       included. ``HEAD_PAIR`` 68, ``HEAD_SIZE`` 1,088, ``SHARED_SIZE`` 704.
     - ``test_pfc.py::test_headroom_limit``,
       ``test_pfc.py::test_sustained_oversubscription``

Timing changes for 80 MHz
-------------------------

Request flops in the buffer manager, a registered counter read with one more
APB wait state in the statistics window, registered admission settings and a
registered lookup request in the frame pipeline changed the plan's cycle
timing, so the plan was reviewed again in the same way. The review read the
plan with the first form of the buffer manager's request flops. The write
grant flop in front of the banks and the beat register at the ingress port
came later, add one cycle each to the path of a frame, and were not
reviewed. Two findings (the lossless latency cases) are requirement misses
that the design does not fix yet, and their tests fail, as the README's
known issues say.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Test or run
   * - Ten 65-byte lossless frames end in one cycle, one of them for idle
       port 1, while eight busy ports pick their next frame in the cycle that
       frame reaches its scheduler. Twenty word writes, nine descriptors ahead
       in the pipeline and eight metadata reads of the same bank (picked round
       robin) put it at least 42 cycles plus the lookup latency after its
       last byte, against 40.
     - high
     - Not fixed. Picking metadata and link reads lossless first, and
       reading the first word of the head cell with the metadata, would
       remove up to 13 cycles. The test measures 49 to 52 cycles.
     - ``test_targets.py::test_idle_port_pick_collision`` (fails, known
       issue)
   * - A lossless frame for a busy port is enqueued just after the last word
       of frame A was read, and the port has already picked the next
       best-effort frame B while words of A wait in its FIFO. The lossless
       frame waits for the rest of A and all of B, about 1,061 cycles against
       40 plus one maximum-size frame (1,038 at line rate). This was in the
       plan before the timing changes.
     - high
     - Not fixed. Keeping the pick open until its metadata read is issued
       would let a lossless queue that becomes eligible replace it. The test
       measures 1,088 cycles.
     - ``test_targets.py::test_busy_port_pick_ahead`` (fails, known issue)
   * - A multicast frame stored for two ports gets releases in adjacent
       cycles. If each reads the count before the other's write lands, the
       count stays at 1 and the frame is never freed.
     - high
     - The plan did not say so, but the reference count pipeline forwards the
       last three writes into the update stage, so each release takes the
       count one lower. The plan now states it.
     - ``tb_buf`` (``test_multicast_release``: nine copies released in nine
       adjacent cycles), ``make formal`` (buffer counts)
   * - A release takes the count down two cycles after it is taken, while a
       finish arriving then writes its count on the same RAM write port.
     - high
     - Not a fault of the design, which the plan did not describe.
       Finishes and releases share one read-modify-write pipeline with one
       take a cycle, so their writes never meet. The plan now states it.
     - ``tb_buf`` (``test_random``, ``test_finish_burst``), ``make formal``
       (buffer counts)
   * - Lossless cells that all land in one bank empty it while the other bank
       and the pools still have room, and the next grant finds no cell.
     - high
     - The allocation takes the other bank when the wanted one is empty. The
       plan now states it.
     - ``tb_buf`` (``test_fresh_then_reuse`` fills both banks to the last
       cell, and the model checks the bank of every allocation, allowing the
       other bank only when the wanted one is empty)
   * - The specification counted configuration timing from "the cycle the
       register changes" and the plan from a change of ``i_cfg``, which can be
       read one cycle apart.
     - medium
     - Both now count from the cycle in which the write's ``pready`` is high:
       decisions and ``o_pause_req`` use the new value from that cycle + 3.
     - ``test_cfg_traffic.py::test_pause_en_toggled_in_xoff``, ``tb_adm``
       (``config_timing``, ``pause_enable_timing``)
   * - The free engine's demand was given as 0.12 cells a cycle, which holds
       only for maximum-size frames.
     - low
     - The plan now gives 0.20 cells a cycle (129-byte frames) against one
       cell every three cycles for chains.
     - ``test_targets.py::test_line_rate_sweep``

Lossless latency in every case
------------------------------

The pick window at egress, the early first-word read, two write lanes with
lossless reads oldest first, the aligned pause request, the take-register
overwrite in the frame pipeline, the held ingress configuration and the
registered APB inputs changed the plan's arbitration and cycle timing. A
reviewer who had no part in them read the requirements, the microarchitecture
note, the specification and the README (no RTL), worked the collision case,
the busy-port case, the pick window meeting a pause, a port disable and a
reset, and recomputed the budget. The findings and what was done with them
follow.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Test or run
   * - Ten 65-byte lossless frames end in one cycle and the one for idle
       port 1 is served last by every round robin. With one write a cycle
       and round-robin table reads it leaves 45 to 52 cycles after its last
       byte. If all ten first cells sit in one bank, the write wait is about
       ten cycles longer than with an even split.
     - high
     - Two write lanes, one per bank. Lossless reads oldest first in the
       word, metadata and link arbiters, and word 0 read with the
       metadata. For the one-bank variant each bank has a holding buffer of
       eight lossless words, filled through the other bank's lane and
       drained into its bank, with reads of a held word waiting for the
       drain, reviewed on its own in Holding buffers below.
     - ``test_targets.py::test_idle_port_pick_collision``,
       ``test_idle_port_pick_collision_one_bank``, ``tb_buf``
   * - The documents gave no stage-by-stage budget, so the 40-cycle bound
       could not be recomputed.
     - medium
     - Budget table in the microarchitecture note, section Lossless
       latency budget.
     - ``test_worst_case_latency``, ``test_idle_port_pick_collision``
   * - On a busy port the bound depends on the time from a take to the
       first beat and on the part of the idle latency before the take.
     - medium
     - None needed beyond the measured figures. The window is 8 bytes,
       and the busy case leaves 1,022 to 1,026 cycles against 1,038.
     - ``test_targets.py::test_busy_port_pick_ahead``,
       ``test_pick.py::test_lossless_behind_one_frame``
   * - At full AXI rate nine idle ports reading nine lossless maximum-size
       frames need more than one word read a cycle. Best-effort reads then
       wait, and a busy port's ``tvalid`` can fall inside a frame.
     - medium
     - Not fixed. At 1 Gb/s the nine ports need 0.44 words a cycle. Listed
       in the known issues.
     - none
   * - Line rate with an 8-byte window when ten ports take in one cycle.
     - medium
     - None needed. The window was sized by a ten-port line-rate check at
       every size, where 6 bytes fell behind and 7 and 8 held.
     - ``test_targets.py::test_line_rate_sweep``
   * - With a small ``QUANTUM`` (64 bytes is legal) and 1,518-byte frames,
       the round robin needs many turns after the window opens, one a cycle,
       and a port fed at line rate falls behind.
     - medium
     - The register block refuses quanta below 1,024 bytes
       (``QUANTUM_MIN``). The specification derives the figure from the
       window, the gap and the read wait of ten ports taking together. The
       line-rate test with ten ports in step also showed short frames
       stalling behind a full release FIFO, which is now 8 deep.
     - ``test_quantum.py`` (line rate at the minimum, first-beat deadline,
       refused writes)
   * - A port flushes a frame with ``TX_EN`` clear and is enabled again.
       Read literally, the window never opens again.
     - medium
     - The specification states that a flushed frame counts as passed.
     - ``test_pick.py::test_disable_meets_pick``
   * - A pause rises after an idle port took a frame and before its first
       beat. The specification did not say whether it is sent.
     - low
     - The specification states that every frame taken before the rise is
       sent.
     - ``test_pick.py::test_pause_meets_pick`` (pause before the take only)
   * - The bound on best-effort reads put off by writes was stated per bank
       and read as both banks.
     - low
     - Not changed. ``tb_buf`` measures it per bank.
     - ``tb_buf`` (``read_put_off``)
   * - ``RED_CTRL.MODE`` is registered at the frame pipeline's entry, and a
       mode write meeting a frame between its parse and the pipeline has no
       stated outcome.
     - low
     - Every frame is handled in the mode of its first beat, carried in the
       descriptor and the metadata to the table and the egress edit.
     - ``test_mode.py::test_mode_write_meets_frame``
   * - The README and the specification disagreed in places, and the
       response delay counts our frame in progress as 1,538 byte times where
       preamble and gap make it 1,558.
     - low
     - README corrected. The specification now counts the frame in progress
       as 1,558 byte times, so the response delay is 4,295 byte times (2,749
       cycles) and the window from the cell that enters XOFF 4,358.
       ``HEAD_PAIR`` 68 still covers it.
     - ``test_pfc.py::test_headroom_reset_values``,
       ``test_pfc.py::test_headroom_limit``

Duplicate discard table with one-entry writes
---------------------------------------------

The table now writes only the entry an operation changes, through the RAM
write mask, and its forwarding registers hold one change each. A reviewer
who had no part in the change read the requirements, the duplicate discard
design note and the specification (no RTL) and worked these cases through
the note cycle by cycle: an insert into a way that a sweep is clearing, two
operations one slot apart writing different ways of one row, a commit mask
arriving after a younger operation changed another way of the row, reset in
mid-pipeline, both copies in the same and adjacent cycles into a shared row,
and a stash overflow meeting a sweep. Those came out correct. The findings
were places where the note allowed a wrong reading, or where the
specification and the note disagreed. In the first four the RTL already
did the right thing, and the note now states it. The reviewer also found
the own-frame post handshake unstated. In the RTL a newer post overwrote one
the table had not taken, and a new top-level test showed the loss, so that
row is a design fault.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Test or run
   * - Every candidate set and the stash are full. A PRP copy B removes its
       key's entry in a way, and a further lookup of that key one slot later
       treats the way as still live, so it appends to the stash and evicts a
       live entry.
     - low
     - The verdict applies the older operation's change to the ways it
       covers before the key test, for every key. The note gives the
       verdict as three ordered steps.
     - ``tb_ddt`` (``test_removal_refill``)
   * - A full append drops the stash head that the next lookup hit in its
       compare. Keeping the hit index would give that lookup the entry that
       moved down into the slot.
     - low
     - A hit on a slot the older operation removed, dropped or popped is
       replaced by the hit on the slot above it, and the top slot has none.
     - ``tb_ddt`` (``test_stash_drop_hit``)
   * - Stash slots at or above the fill level keep old entries after a
       removal or a reset. Qualified by their valid bit only, they would
       give two hits for one key, or an entry from before a reset.
     - low
     - Only slots below the fill level take part in the compare, the pop
       and the overflow. The proof starts the stash flops arbitrary.
     - ``tb_ddt`` (``test_stash_fill_level``),
       ``test_ddt.py::test_reset_redundant``
   * - The note gave two rules for the liveness of a way the older operation
       hit. Taken as valid alone, an entry hit in the last tick of its forget
       time stays uncleared and comes back to life when its stamp wraps.
     - low
     - One rule: valid, and age at the younger operation's tick at most
       ``DDT_FORGET``.
     - ``tb_ddt`` (``test_hit_at_forget``)
   * - The specification called ``STASH_USED`` the live stash entries and
       counted every eviction as an overflow, where the table counts its
       fill level and drops an expired head without a count.
     - medium
     - The specification now states the fill level and counts only live
       entries evicted.
     - ``tb_ddt`` (``test_stash_sweep``),
       ``test_ddt.py::test_copies_shared_row``
   * - Eight edge frames kept for the interlinks end in one cycle in HSR
       mode. Their own-frame posts reach the table faster than it takes
       them, and a newer post overwrote one not yet taken. That frame's
       copies come back around the ring with no own entry and are delivered
       to the edge ports.
     - high
     - The table's own-post FIFO is 8 deep and returns a credit for every
       post it takes. The frame pipeline picks a frame that could post only
       while it holds a credit, so no post waits or is overwritten. Other
       frames pass it, lossless first, and one port's frames keep their
       order.
     - ``test_own.py::test_own_post_burst`` (failed before the change: 50 of
       96 own entries missing at the full stream rate)
   * - The Murphi pipeline model had one way per set and a one-entry stash,
       so two operations writing different ways of one row, the verdict's
       correction per way and the stash slot shift could not occur in it.
     - medium
     - The model has one sub-table of one two-way set and a two-entry
       stash, and applies the verdict's steps as written. A run from a full
       table with three lookups did not finish and was cut to two.
     - ``make model`` (``ddt_pipe``)

Holding buffers
---------------

The holding buffers of the word arbiter had a review of their own, from the
requirements, the microarchitecture note and the specification. Bank 0 takes
the burst and L is the cycle of the last beat in.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Test or run
   * - Port 1 reads word 1 of a lossless frame while that word is held in
       bank 0's buffer, and five idle ports stream lossless reads of bank 0.
       Bank 0 is kept for the younger reads in every cycle, so no drain is
       picked and the held read waits about 30 cycles instead of 2, which
       leaves a gap inside the lossless frame at the MAC.
     - high
     - An older held lossless read of a bank keeps that bank from younger
       reads and from best-effort claims, so the urgent drains go in every
       cycle. A held read is ready after the older lossless reads, the
       drains up to its word (at most eight) and 2 cycles. Rule and budget
       row in the microarchitecture note.
     - ``tb_buf`` (``test_held_read_streams``, failed before the change:
       the held read was not taken in 60 cycles)
   * - The write-spread row (up to 10, about 1.5 a cycle) ignored
       best-effort readers of the burst bank. They take every other cycle
       while the buffer has room and one in three once the drains are
       urgent, so the last word is ready at L + 21, and the rows summed to
       about 35 against the measured 40.
     - medium
     - The words of a cell now alternate banks, so the final words of the
       collision lie ten in each bank whichever bank the first cells came
       from, and the row gives up to 10. The note works the case through
       to 39 cycles, and the one-bank collision measures up to 36.
     - ``test_idle_port_pick_collision_one_bank``
   * - The fill condition did not say whether a drain of the other bank
       uses its lane, so a drain and a fill seemed to claim one lane.
     - low
     - A drain takes its bank's request flops with the data of the buffer
       head and does not use the lane's grant and data flops, so the fill
       may share the cycle. The note now states this, and the RTL is
       unchanged.
     - None of its own

Own post parks
--------------

The parks of the frame pipeline, which let a lossless frame pass frames of
its port that wait for an own post credit, were reviewed from the
requirements, the microarchitecture note and the specification, with no RTL
read. Every case needs edge frames faster than the 1 Gb/s line, because at
line rate no frame waits for a credit. The figures are the reviewer's,
worked by hand from the documents. L is the cycle of the last beat in.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Test or run
   * - All eight edge ports send 60-byte frames to the ring at the full
       stream rate in HSR mode until every park holds four frames. Port 0
       then has a fifth frame at the port and a GOOSE frame to an idle edge
       port behind it, inside the ingress port. The merge cannot see that
       frame, so port 0's head waits its turn by age for the eighth credit
       and the GOOSE frame leaves at L + 41 or later. When ports 1 to 7 send
       lossless frames to the ring instead, they take every credit and no
       bound follows.
     - medium
     - The ingress port flags a lossless frame in its slots from its
       EtherType on (``o_lossless_wait``), and the merge promotes the port's
       park head, or its presented frame, while the flag is set. The case
       with ports 1 to 7 sending lossless frames to the ring still has no
       bound and is in the README's known issues.
     - ``test_own_load.py::test_lossless_behind_post_wait[full-30-*]``
       (21 and 25 cycles),
       ``test_own_credit.py::test_goose_behind_full_park`` (21 cycles) and
       ``test_own_credit.py::test_goose_behind_parked_frames`` (29 to 38
       cycles with the table serving posts alone, known failures at 43 and
       57 cycles with peer frames on both interlinks)
   * - The specification said the oldest parked frame is served as lossless
       while a lossless frame waits behind the parked frames, but the note
       said the merge cannot see a lossless frame still in the ingress port.
     - medium
     - The specification now has a row for frames beyond the park and the
       presented frame. A lossless frame among them is flagged by the
       ingress port and promotes the oldest waiting frame.
     - None of its own (wording)
   * - Ports 0, 1 and 2 each have two best-effort ring frames parked and
       then send a GOOSE frame to the ring and an idle edge port, ending in
       one cycle. Each GOOSE frame needs a credit after the parked frames of
       its port, and the last one is taken after the ninth credit, at
       L + 42 or later. The budget had no row for a credit wait.
     - medium
     - None in the design. The specification states that a lossless frame
       that waits for credits is outside the 40-cycle bound and how the
       credits are shared. The case is a known issue in the README. Posting
       at the interlink's take instead of the pipeline would remove the
       wait and needs its own review.
     - ``test_own_load.py::test_lossless_meets_parked_frame[lossless]``
       (an SV frame behind a parked GOOSE frame, 35 cycles),
       ``test_own_credit.py::test_goose_behind_parked_frames`` (29 to 37
       cycles after 10 or 14 load rounds, known failures at 36 to 44 cycles
       after 20 rounds, and at 30 to 68 cycles with peer frames on both
       interlinks)
   * - The one-bank collision in HSR mode with port 0's head promoted: a
       credit returns in the cycle the victim frame is offered, the promoted
       head wins by age and the victim leaves at L + 41.
     - medium
     - The merge picks in three tiers: lossless frames that spend no credit,
       then lossless frames that spend one with the promoted heads, then the
       rest. An unused credit waits for the next cycle. Assertion
       ``a_quick_first`` in ``kf_eof_merge``.
     - ``test_targets.py::test_idle_port_pick_collision_one_bank``,
       ``test_own_load.py::test_lossless_behind_post_wait``
   * - "Served as a lossless frame" could be read as applying at admission,
       where a promoted best-effort frame would then be kept over its
       queue's threshold.
     - low
     - The specification says the promotion applies only to the frame
       pipeline's pick and credits.
     - None of its own (wording)
   * - Two sentences had become false: frames are taken in the order their
       last words reach the buffer, and no frame waits while the post queue
       has room (a ninth frame that needs a credit waits for one).
     - low
     - Both sentences reworded.
     - None of its own (wording)
   * - A dropped frame behind a park is counted only when it leaves the
       park.
     - low
     - The specification says so under Statistics.
     - None of its own (wording)
   * - The ingress stall once a park is full was not in the specification,
       which said ``tready`` falls only briefly when the buffer is slow.
     - low
     - Frame delineation gives the port's capacity (the presented frame and
       four parked ones) and the stall behind it.
     - ``test_own.py::test_own_post_burst``
   * - A parked frame of class c and a lossless frame of class c behind it
       on the same port, and a parked GOOSE frame with an SV frame behind
       it. The tag checks of the merge had never been shown to fire.
     - low
     - Directed test with both cases. Each was shown to fail on a copy
       whose pass rule ignored the class or the parked lossless frame
       (``a_class_order``, ``a_lossless_not_passed``).
     - ``test_own_load.py::test_lossless_meets_parked_frame``

Egress read priority
--------------------

The read priority with its urgent tier was reviewed from the requirements,
the microarchitecture note and the specification, with no RTL read. The
figures are the reviewer's, worked by hand from the documents, and none of
the faults below is fixed in the design yet. F is the cycle of a frame's
first beat.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Test or run
   * - An idle edge port takes a lossless HSR-tagged GOOSE frame whose VLAN
       tag it strips (10 bytes ahead of the body), with nine older urgent
       reads waiting. The read of word 1 is due at F - 1 and may be ready
       at F + 12, so the word reaches the FIFO after the 1 Gb/s MAC wants
       beat 5 at F + 12.8. The same holds for a held word 1 on a busy port,
       which may take 23 cycles against 18, and for a busy port whose
       best-effort word 0 came after its gap.
     - high
     - The reader asks for word 1 in the cycle after the ready of word 0,
       before the metadata is in, urgent from then on an idle port, so
       behind nine older urgent reads it is ready at F + 8, in time for
       beat 5. Nine such reads were built with nine busy ports taking
       together. A held word 1, or an older held read of its bank, is
       still open (README, Known issues). Holding the first beat until
       word 1 is in was tried and cost the one-bank collision up to three
       cycles.
     - ``test_read_review.py::test_strip_start_idle_port`` and
       ``test_strip_start_one_bank`` (no gap, 25 and 30 cycles),
       ``test_continuity.py::test_strip_start_nine_busy`` (34 runs, no gap)
   * - An older urgent read of a held word closes its bank to younger reads
       that are not held, so a younger urgent read waits for the drains up
       to the older read's word (up to ten cycles more than its own bound).
       With four such reads a 1 Gb/s MAC sees a gap at a frame start.
     - high
     - The wait counts in the urgent read bound (the drains of its bank up
       to its word). The words of a cell now alternate banks, so the final
       words of frames that end together split over both banks and fewer
       of them are held. The directed case shows no gap and meets target 4.
     - ``test_read_review.py::test_held_word_one_bank`` (32 cycles to the
       idle port, no gap)
   * - Every read of a lossless frame now keeps its bank while it waits. When
       eight or nine busy ports take lossless frames in one cycle with their
       head cells in one bank, that bank is kept for 24 to 36 cycles. Writes
       of the bank wait, which can make ingress ``tready`` fall at 1 Gb/s
       pacing and push the one-bank collision to 56 to 64 cycles.
     - medium
     - None yet. Candidates: a limit on consecutive kept cycles of one bank,
       or keeping a bank only for urgent reads. The directed case did not
       reproduce it (``tready`` never fell, 30 cycles to the idle port).
     - ``test_read_review.py::test_kept_bank_writes``
   * - A busy 1 Gb/s port took best-effort frame B, and nine full-rate ports
       read queued lossless frames at 1.125 words a cycle. B's word 0 is
       never urgent, so B does not start and a lossless frame behind it
       waits far past one maximum-size frame.
     - medium
     - Word 0 of every frame gets a due time from the 1 Gb/s line model,
       continued past the frame ahead and its gap, and turns urgent 18
       cycles before the MAC would take its first beat.
     - ``test_read_review.py::test_starved_best_effort_line`` and
       ``test_starved_best_effort_full`` (348 and 310 cycles against
       1,038)
   * - The lossless latency budget counts neither older urgent reads at the
       idle port's word 0 nor urgent word 1 reads of busy ports in the
       one-bank collision, which has no cycle to spare.
     - medium
     - The budget counts the older urgent reads, among them the due word 0
       reads of busy ports, and the final words split over both banks. The
       collisions measure up to 37 cycles, and the collision behind
       best-effort frames up to 38 over a sweep of the pick period.
     - ``test_targets.py::test_idle_port_pick_collision_one_bank``,
       ``test_latency_random.py::test_lossless_after_best_effort_sweep``
   * - Two reads in a row of one frame, both held and both behind older
       urgent reads, leave a gap when the older urgent reads and the held
       words ahead add up to 14 or more. The note left this open.
     - medium
     - None yet.
     - None (no stimulus reaching it was found)
   * - The specification's 1 Gb/s MAC can be read three ways (the line free
       for the whole cycle, from the take, or continuously).
     - low
     - The specification defines the MAC by cumulative line time, as the
       testbench's line-paced MAC does.
     - Every top-level test (continuity check)
   * - The continuity rule had no exception for a reset in mid-frame.
     - low
     - The frame cut by reset ends with the abort beat after reset, which
       the specification states.
     - ``test_mixed_rate.py::test_mixed_rate_reset``

Idle-port collisions and reset
------------------------------

Ten idle ports taking lossless frames together, the register port in the
first reset cycle and the shortest HSR frame were found against the
specification. Two changes made for the first of them, word 0 reads of idle
ports served ahead of every other read and the next cell asked for one beat
early, were then reviewed from the requirements and the plan alone, with the
cases below. The first change was taken out again because of its fault.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Test or run
   * - Ten untagged 65-byte GOOSE frames, one from every idle port to
       another, end in one cycle. At the full AXI rate the first cells are
       granted one a cycle after the class decision at the sixth beat, so the
       port granted last gets its cell after its last beat and its frame
       leaves up to 41 cycles after its last byte in.
     - high
     - The class is decided with the beat that completes the EtherType, a
       lossless frame asks for its first cell with its start request, a word
       goes straight into the write request register when none waits, and
       the descriptor is registered with the last word's ready. The words of
       a cell alternate banks, so with the ten first cells in one bank the
       final words still split over both.
     - ``test_idle_ports.py::test_ten_idle_ports`` (line, mac and full
       pacing, up to 39 cycles), ``test_ten_idle_ports_one_bank`` (up to
       37)
   * - Word 0 reads of idle ports served ahead of every waiting read (start
       reads). Nine start reads pass the word 1 read of a frame whose first
       beat is out on 1 Gb/s port 7, which strips its VLAN and HSR tags, and
       the MAC finds ``tvalid`` low before beat 5.
     - high
     - Start reads taken out. Urgent reads stay oldest first, and the budget
       counts the older urgent reads at the last port's word 0 read.
     - ``test_start_reads.py`` (showed the gap with start reads, passes
       without them)
   * - Start reads that enter together wait for each other in port order,
       so a paused frame released at an idle port delays the collision's
       last frame past 40 cycles.
     - medium
     - None needed once start reads were taken out.
     - None
   * - The read priority budget counts nine older urgent reads, but with
       start reads up to nine more could go ahead of an urgent read.
     - medium
     - None needed once start reads were taken out. The budget is as
       before.
     - ``test_start_reads.py``
   * - A pausing GOOSE frame fills one cell exactly and ends with a beat
       with ``tkeep`` 0. With the next cell asked for one beat early, the
       frame is charged two cells, its pair enters XOFF one cell early and
       the pause request and interrupt follow, where the specification
       charges one cell for every 128 bytes.
     - medium
     - The next cell is asked for when its first byte is in.
     - ``test_cell_boundary.py::test_frame_ends_at_cell_boundary``
   * - The latency budget's rows and its traces disagree: ten idle ports
       take 20 cycles from the take of the last descriptor to ``tvalid``
       where the rows give 16.
     - low
     - The budget has a column for ten idle ports and counts the older
       urgent reads at word 0 and the writes ahead of the first final word.
     - ``test_idle_ports.py``
   * - An APB write whose access phase meets the first cycle of a reset sees
       ``pready`` high, while the reset discards the write.
     - medium
     - ``o_pready`` is gated with ``i_rst_n``, and the top-level assertion
       of quiet handshakes in reset includes it.
     - ``test_reset.py::test_reset_in_apb_write``
   * - A 60-byte tagged edge frame whose tag is stripped on an interlink in
       HSR mode left with 62 bytes, 56 once a peer removes the HSR tag.
     - low
     - A frame that gets its HSR tag from the block is padded to 66 bytes.
     - ``test_edit.py::test_short_frames_at_the_redundancy_minimum``,
       ``test_short_multicast_to_edges_and_interlinks``
   * - The testbench's 1 Gb/s ingress MAC spread a frame's beats over its
       whole wire time, so the last beat of a 65-byte frame came 54 cycles
       after the first instead of about 42, which is optimistic for target 4.
     - low
     - A byte-paced 1 Gb/s mode hands each beat over once its bytes are in.
       The other tests keep the spread pacing.
     - ``test_idle_ports.py`` (``mac`` sets)
   * - A known failure accepted any failure of its test, so a lost frame or
       a gap inside a frame in those tests could not fail the suite.
     - medium
     - Each known failure names the kind of miss it accepts, and any other
       problem fails the test.
     - A planted frame loss in a copy of the testbench made all listed tests
       fail (verification note)

Lossless wait flag
------------------

The flag by which an ingress port shows a lossless frame in its slots
(``o_lossless_wait``), and the promotion that it drives in the merge, were
reviewed from the requirements, the microarchitecture note and the
specification, with no RTL read. The figures are the reviewer's, worked by
hand from the documents. L is the cycle of the last beat in.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Test or run
   * - HSR mode. After a load of 60-byte frames for interlink 9 at the full
       stream rate, ports 0 to 6 each have four frames parked and none in
       their slots, and the post queue is full. Each of them then receives
       a 300-byte GOOSE frame for edge port 7, which will pass its park
       once presented. About 20
       cycles into these frames, port 7 ends a 60-byte GOOSE frame X for
       interlink 8 and idle port 1, with nothing of its own port ahead. X
       parks at about L + 4. The seven park heads are flagged, promoted and
       older than X, so they take the next seven credits and X gets the
       eighth. At three credits in eight cycles that comes 19 to 22 cycles
       later, and X leaves port 1 at L + 39 to L + 42 by the budget's 20
       cycles alone (21 to 24 measured). With a peer frame on interlink 9
       every 15 cycles the posts get about 0.31 slots a cycle and X leaves
       at about L + 46. Before the change the heads were third-tier and X
       took the next credit, leaving by about L + 30. The seven GOOSE
       frames gain nothing from the promotion.
     - medium
     - The merge now picks in four tiers. A lossless frame that spends a
       credit goes ahead of every promoted frame, so X takes the next
       credit. The cost is that lossless frames for the ring from other
       ports can hold a promoted head back while they last, which the
       microarchitecture note states.
     - ``test_own_credit.py::test_goose_behind_promoted_heads``, once with
       the table serving posts alone and once with the peer frames on
       interlink 9. Expected: X leaves port 1 within 40 cycles of its last
       byte in (target 4), and every frame for the ring is delivered once
       with the numbers of each port in arrival order. With the fix X
       leaves 22 to 23 cycles after its last byte in both runs.
   * - HSR mode. Edge ports 0 to 7 each have a best-effort frame for
       interlink 9 at the park head waiting for a credit, with six
       best-effort frames for edge ports behind it (three parked, one
       presented and two in the slots) and a GOOSE frame last, past its
       EtherType, so every edge port is flagged. Interlink 8 sends a
       best-effort HSR frame B and then a GOOSE frame G for idle port 1 at
       the full stream rate, so B ends at L - 15. Once a head gets its
       credit, its port offers six promoted frames that need no credit,
       and the credits come back every few cycles, so the edge ports keep
       the first two tiers busy for about 60 picks. B is third-tier and is
       not picked meanwhile, and a promoted pick also takes its place while
       it waits for its lookup. The interlink presents G only after B's
       lookup, so G leaves port 1 about 60 cycles or more after its last
       byte in. G is an interlink frame within the load limit, so the
       specification's 40-cycle bound applies. Before the change the six
       frames were third-tier by age, and B, older than each new head,
       waited for at most one frame of each port.
     - medium
     - Three changes in the merge. The interlinks' flags promote their
       presented frame. After a promoted frame that spends no credit is
       picked ahead of the age order, frames like it compete by age until
       a frame is picked by age, so between two picks by age at most one of
       them goes ahead of an older frame. Only a pick that is lossless
       itself takes the place of a waiting lookup, and the displaced frame
       keeps its age. B then waits for the lossless picks, the promoted
       picks that spend a credit, at most one frame of each older port and
       at most one promoted frame before each of those (specification,
       Order and meetings). Since a promoted head no longer takes the place
       of a lookup, the known failures of
       ``test_goose_behind_parked_frames`` with peer frames rose by one
       cycle, to 43 and 57.
     - ``test_own_credit.py::test_interlink_goose_behind_promoted_ports``,
       with the start of B swept over the cycles in which the edge ports'
       frames are taken. Expected: G leaves port 1 within 40 cycles of its
       last byte in every run (specification, Latency), and B and G are
       each delivered once. With the fix G leaves 21 to 27 cycles after its
       last byte at all six offsets, and B 22 to 38 cycles after its own.
   * - The specification counts a lossless frame held in the ingress port
       from the cycle after the beat that completes its EtherType. For an
       untagged 60-byte frame at the full stream rate, with its first beat
       in F, its fourth beat in F + 3 and its last in F + 14, that is F + 4,
       ten cycles before the last beat. The note starts the promotion 8
       cycles before the last byte, which is F + 6. A model built from the
       specification promotes the park head two cycles earlier, so a credit
       that comes back in F + 4 or F + 5 goes to a different port.
     - low
     - The design promotes from the third cycle after the port accepts the
       beat that completes the EtherType (one cycle for the entry register
       and parser, one for the slot, one for the flag flop), which is F + 6
       in the example. The specification now states this, with the example
       of 8 cycles before the last beat, and so does the note.
     - Unit test of the ingress port with GOOSE frames at the full stream
       rate, untagged, with a VLAN tag and with VLAN and HSR tags. Expected:
       the first cycle of ``o_lossless_wait`` and of the promotion as the
       specification states. Not written yet.
   * - The flag is set only for a lossless frame with no drop cause, while
       the specification counts every lossless frame held in the port. A
       GOOSE frame with an empty destination mask behind port 0's park
       never sets the flag, and one that ends with the error flag clears it
       at ``tlast``, but by the specification both make port 0's park head
       a lossless pick from their EtherType on, so its credits are shared
       by age with the heads of other ports in the model and not in the
       design.
     - low
     - The specification's row now says that a lossless frame in the port
       stops counting from the third cycle after the port finds a start
       bit, the error flag, a framing fault, a length over ``MAX_LEN`` or an
       empty mask in it, that a frame with an empty mask never counts, and
       that causes found in the pipeline, the hold-off among them, do not
       stop it.
     - Unit test of the ingress port with a GOOSE frame for each cause in
       Errors. Expected: ``o_lossless_wait`` as the corrected rule states.
       Not written yet.
   * - The new row for a presented best-effort frame with a lossless frame
       behind it says that this lossless frame waits for no best-effort
       frame of another port. Ports 0 and 3 both present best-effort frames
       for edge port 5, port 3's one cycle older, while the merge takes a
       burst of lossless frames, and each has a GOOSE frame past its
       EtherType behind. Both frames are promoted and port 3's goes first
       by age, so port 0's GOOSE frame waits for a best-effort frame of
       another port.
     - low
     - The row is replaced by one for frames that compete in the same
       cycle, which gives the four tiers and what a frame that is not
       lossless waits for. Ports 0 and 3 are both promoted, so port 3's
       older frame goes first and port 0's GOOSE frame waits for it.
     - None of its own (wording)

Write promotion, read put-off and early word 1
----------------------------------------------

Three changes were reviewed from the requirements, the microarchitecture
note and the specification, with no RTL read: the ingress port writing the
words ahead of a lossless frame of its port as lossless, the word arbiter
putting off a lossless read that is not urgent for a backlog of lossless
writes or a full holding buffer, and the egress reader asking for word 1 in
the cycle after the ready of word 0. The figures are the reviewer's, worked
by hand from the documents, and none of the faults below is fixed yet. A
put-off read inside a frame, two put-off reads of one frame in a row, a
full holding buffer, reset in mid-frame and the starvation of best-effort
reads and writes came out without a fault. L is the cycle of the last beat
in, r0 the ready of word 0 and F the cycle of the first beat.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Test or run
   * - Ten ingress ports at the full stream rate send best-effort frames to
       seven busy 1 Gb/s ports and then untagged 65-byte GOOSE frames that
       all end in L, so the words still waiting ahead of them are lossless
       too. The busy ports have just taken SV frames, whose reads are
       lossless and not yet due. Interlink 9's frame V goes to idle port 7.
       Over 64 cycles the ports ask for about 1.4 words a cycle of writes
       and 0.35 of reads, inside the two of the specification. V's first
       cell comes last, at L + 2 as the note counts. Its word 0 lies in
       bank 0, round robin can put a lossless write of bank 0 from each of
       the nine other ports ahead of it, and while the oldest read is a
       bank 0 read that is not due, bank 0 takes a write only every other
       cycle. V's word 0 is then ready at about L + 22 and its last word at
       L + 28. The descriptor is taken at L + 29, V enters its queue at
       L + 36 against the 31 of the specification, and it leaves at L + 45
       against 40. The note's own sum of these terms is more than 40, and
       it leaves the bound unshown.
     - high
     - None yet, because neither change bounds it. Keeping a bank only for
       urgent reads while lossless writes wait still loses a bank cycle to
       each due word 0 read of a busy port, up to nine. Candidates are
       first-cell grants for lossless frames two a cycle (one per bank) or
       a first cell asked for with the start beat, so that word 0 is
       written before L. Until one closes the bound the case belongs in the
       known issues.
     - ``test_full_rate_writes`` with the GOOSE frames' first beats offset
       so that V's first cell is granted last, V's word 0 in the bank of
       the busy ports' first reads, and the phase of the best-effort frames
       swept. Expected: V enters its queue within 31 cycles and leaves
       port 7 within 40 cycles of its last byte in (specification,
       Latency). Written as
       ``test_continuity.py::test_full_rate_writes_last_grant``, with the
       other nine frames one or two beats longer in two of its three runs
       so that V starts last. It passes: V leaves 29 to 36 cycles after its
       last byte in the 82 rounds that reach the case and 40 at most over
       all 171 rounds, at most 1.87 words a cycle asked in any 64 cycles. Queue entry is not seen
       at the ports.
   * - An idle port with a 1 Gb/s MAC takes a lossless frame whose edit
       strips a VLAN and an HSR tag (three beats). Nine busy ports' word 0
       reads, raised before r0 + 1, turn urgent together just after a write
       was picked on the bank of the first of them, so the word 1 read
       raised in r0 + 1 is ready in r0 + 13, as the note's table gives. The
       word is in the FIFO in r0 + 17, which is F + 12 with F = r0 + 5. The
       MAC takes beat 4 in F + 11 (line free at F + 10.24), so in F + 12
       the output register has no beat 5 and ``tvalid`` is low for one
       cycle, although the MAC takes beat 5 on time in F + 13. The
       specification keeps ``tvalid`` high from the first beat to ``tlast``,
       and the note's own due level asks for the word in the FIFO when the
       MAC takes the beat before, which means ready by F + 7. The Frame
       start paragraph counts to beat 5 instead and finds no cycle to spare
       where one is missing. A busy port whose word 0 is ready at the last
       moment (13 cycles after it is due) has the same count, so its word 1
       is one cycle short as well. Strips of two beats or fewer keep one
       cycle or more.
     - medium
     - None yet. Offering the first beat no earlier than r0 + 6 when the
       plan shows three stripped beats closes it, at one cycle of latency
       for those frames only. The Frame start paragraph and its table
       should count to the take of beat 4.
     - ``test_continuity.py::test_strip_start_nine_busy`` with ``tvalid``
       checked in every cycle from the first beat to ``tlast``, not only at
       the MAC's takes, and the busy ports' takes swept so that their word
       0 reads turn urgent one cycle after the idle port's word 1 read is
       raised. Expected: ``tvalid`` high in every cycle of the frame
       (specification, Frame continuity). Written as
       ``test_continuity.py::test_strip_start_every_cycle``, beside
       ``test_strip_start_nine_busy``, with X's first beat swept from 28
       cycles before to 28 after the busy ports' first beats. It passes:
       ``tvalid`` never fell inside a frame in 342 rounds. The same check
       in every run of ``test_strip_start_nine_busy`` fails in
       ``both-best-mac-held``, where seven ports write 65-byte GOOSE frames
       around X's take: ``tvalid`` is low for one cycle at F + 12 (cycle
       132,509, first beat in 132,497), a cycle in which the MAC takes no
       beat, so the testbench's gap check alone passes.
   * - A stored frame of 60 to 64 bytes has two words, so word 1 is its
       last word, and the last word is read only when its release has room
       in the reader's eight-entry release FIFO. The reader now raises the
       read of word 1 in r0 + 1, before the plan gives the length, and the
       note does not say whether that read waits for release room. Case:
       egress port 5 has eight releases waiting while the free engine is
       behind on long frames of the other ports (about a hundred cycles in
       the note), because it has just flushed a queue of short frames with
       ``TX_EN`` clear or its MAC took short frames at the full AXI rate.
       ``TX_EN`` is set again, and port 5 takes a 60-byte GOOSE frame whose
       VLAN and HSR tags it strips, its MAC now at 1 Gb/s. If the read
       waits, word 1 comes only after a release leaves, which with the free
       engine behind can be tens of cycles, past the r0 + 13 of the budget,
       and ``tvalid`` falls before beat 5. If it does not wait, the release
       finds no room, which the note does not cover. A frame of 65 bytes or
       more has the same question if every early word 1 read takes a
       release slot.
     - medium
     - None yet. The note must state the rule. Raising word 1 early only
       while the release FIFO has room, and otherwise holding the first
       beat until word 1 is ready, keeps both the gate and continuity, and
       costs latency only while the FIFO is full.
     - A test that fills port 5's release FIFO as above, shown full by a
       probe of the reader, and then sends the 60-byte GOOSE frame, with
       the MAC at 1 Gb/s. Expected: ``tvalid`` high from the first beat to
       ``tlast`` (specification, Frame continuity), every frame sent or
       counted in ``TX_FLUSH`` once, and ``STATUS.FREE_CELLS`` back at
       2,048 once traffic stops. Written as
       ``test_continuity.py::test_early_word_release_wait``. The ports
       show no probe of the reader, so the test flushes eight frames and
       checks from ``STATUS`` that cells of sent frames are still
       unreturned when the GOOSE frame is queued. It passes: no gap, the
       GOOSE frame leaves its idle port 21 cycles after its last byte in at
       most and ``FREE_CELLS`` is back at 2,048. In 9 of its 50 rounds
       some of the eight frames were still not flushed 47 cycles after
       their last byte in, and were sent once ``TX_EN`` was set, which the
       specification does not rule on.
   * - Words ahead of a lossless frame are now written as lossless, so the
       last words of a best-effort frame can be held, but the note still
       says that only the last words of a lossless frame that has just been
       written can be held (Frame continuity inside a frame) and that a word
       is held only after a lossless burst (Frame start). The open case of a
       held word 1 at a frame start then also covers a 60-byte best-effort
       frame of port 0 followed by a GOOSE frame, whose word 1 waits behind
       nine GOOSE last words of bank 0, is raised and goes into bank 0's
       holding buffer, and is taken by an idle port that strips its tags
       while nine busy ports have urgent reads.
     - low
     - Reword both paragraphs and the known issue so that they include
       best-effort words written as lossless.
     - A ``test_continuity.py`` case with that frame and the every-cycle
       check of ``tvalid``. Expected: ``tvalid`` high from the first beat
       to ``tlast``. Not written yet.
   * - The bound paragraph of Full-rate writes ahead says a lossless frame
       of 64 bytes or more is classified at least 10 cycles before its last
       byte at the full stream rate. With a VLAN and an HSR tag the
       EtherType completes in the sixth beat, so a 64-byte frame is
       classified at L - 9 and the words ahead of it turn lossless at
       L - 8. Its first cell is asked for two cycles later than that of an
       untagged frame, so ten such frames get their first cells up to two
       cycles later than the L + 2 the paragraph uses.
     - low
     - State the figures for one and two tags, or the worst of them.
     - None of its own (wording)
   * - The buffer manager timing table, which the unit testbench holds the
       RTL to, says what the put-off costs a read but not what it gives the
       writes. With two or more lossless writes of a bank waiting, or its
       holding buffer full, and the read that would keep the bank not
       urgent, the bank takes a write or a drain in at least every second
       cycle. The burst argument of the note rests on this.
     - low
     - Add the row.
     - ``tb_buf`` (``lossless_read_put_off``) checking the cycles of that
       row. Expected: a write or drain of the bank in at least every second
       cycle while the condition holds.

Flushed releases
----------------

The path of its own for flushed releases was reviewed from the
requirements, the microarchitecture note and the specification, with no RTL
read: the two-entry flush FIFO of the egress port, the flushed-release port
of the buffer manager, the four-entry flush queue of the free engine, which
is walked only when the free queue is empty and holds at most two walks, and
the budget for sent releases. The figures are worked by hand from the
documents. A sent and a flushed
release of one multicast frame in adjacent cycles (the count pipeline takes
one a cycle and forwards the counts, so exactly one of them frees the frame,
into the queue of its own kind), ``TX_EN`` cleared while a frame taken
before is still leaving, reset in mid-flush, finishes with and without
destinations beside flushed releases, and the link reads that sent frames
of any length need (at most about 0.12 a cycle from ten ports, against one
in six cycles while both flushed walks step) came out without a fault. L is
the cycle of the last beat in, E the cycle in which a lossless frame enters
its queue and T the cycle in which long frames end together.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Test or run
   * - An idle port that has just flushed a frame waits for that frame's
       metadata before it takes the next one. Take the collision of the
       lossless latency budget, with GOOSE frame G for idle port 1 entering
       its queue last, at E = L + 21. Port 1 had ``TX_EN`` clear and
       flushes best-effort frame X in E - 1, and the write that sets
       ``TX_EN`` has its ``pready`` in E - 2, so G may be taken from E. The
       nine other ports are busy and took best-effort frames in E - 2, so
       their metadata reads wait ahead of X's in the round robin, as in the
       note's example with eight best-effort readers. By the note, X leaves
       the pending slot only once its metadata is in. X's read is raised in
       E, picked after the nine in E + 9 and ready in E + 10, with its data
       in E + 12. G is picked in E + 13 instead of E + 1, its metadata and
       word 0 are ready in E + 16, and its first beat is offered in
       E + 21 = L + 42. With no reader ahead of X the take still waits
       until E + 5. The specification counts X as passed once it is taken,
       so port 1 is idle, picks as soon as ``TX_EN`` is set, and has 40
       cycles, 9 of them after E. The latency budget has no row for this
       wait.
     - medium
     - The metadata read of a flushed frame turns lossless once ``TX_EN``
       is set again and stays best effort while it is clear
       (``kf_egr_read``), and the metadata request flops of the buffer
       manager let the class rise while a read waits. X's read then waits
       only for older lossless metadata reads, of which the collision has
       at most one (idle port 0), so G is picked by E + 8 and, since the
       busy ports' word 0 reads go meanwhile, its first beat goes in
       E + 18 = L + 39 by hand (Lossless latency budget in the
       microarchitecture note). With m older lossless metadata reads the
       first beat goes by E + 15 + m, past L + 40 for five or more, which
       needs idle ports whose pauses fall together. Leaving the pending
       slot at the take would remove the wait but needs a second metadata
       response path, and was not done.
     - Not written yet: a case built on ``test_idle_port_pick_collision``
       with port 1 flushing X as above, the ``TX_EN`` write swept over the
       cycles around E - 2, and the nine busy ports taking best-effort
       frames in E - 2. Expected: G's first beat within 40 cycles of its
       last byte in, X counted once in ``TX_FLUSH`` and never sent. The
       reader asserts that the class of a waiting metadata read never
       falls (``a_meta_lossless_held``), which the flush tests of
       ``test_flush.py`` run through.
   * - The 430-cycle cover of the release FIFO counts frames at 1 Gb/s
       only. Port 9 has ``TX_EN`` clear and both flushed walks hold
       1,536-byte frames when ports 1 to 8 end 1,518-byte frames together
       in T. Port 0's MAC takes at the full AXI rate from a backlog of
       60-byte frames, one frame every 21 cycles (15 beats, the take two
       beats before the end and the first beat eight cycles after the
       take). Every sent release needs room in the free queue, which by the
       note's figure has none until about T + 200, twice the hundred cycles
       without a flush. Port 0's eight entries are full at about T + 168,
       so the ninth frame, whose first beat goes out then, can read its last
       word (word 1) only at about T + 200. A 1 Gb/s line counted from that
       first beat takes beat 8 about 20 cycles after it, so beat 8 is
       offered about 20 cycles late. The specification holds a MAC faster
       than the line to that line (Frame continuity). Without a flush the
       note's hundred cycles stays below the 168.
     - medium
     - Both fixes were made. Walks of sent frames step ahead of flushed walks
       (``kf_buf_free_eng``), so a flush adds at most the flushed link read
       in progress to a sent backlog. The release FIFO has twelve entries
       (``kf_egr_release``). The doubling in the note did not hold, because
       the engine's one link read every three cycles, not the number of
       walks, sets the rate of long chains, one every 33 cycles. With
       ports 1 to 9 ending long frames together, port 0 at the full AXI
       rate reads the last words of about 13 frames in the 264 cycles of
       the first eight chains while the free queue takes six releases, so
       about seven wait, which left eight entries no margin. Twelve
       entries hold 252 cycles of 21-cycle frames (Budgets in the note).
     - ``tb_buf`` ``sent_backlog_beside_flushes`` (``make unit``) runs the
       case at the buffer manager, with port 0 releasing a one-cell frame
       every 21 cycles. At most six releases wait at once, for 122 cycles
       at most, checked against the twelve entries. Before the step order
       changed the same test gave six and 110 cycles. The top-level run
       with port 0's MAC at the full AXI rate and each beat checked against
       a 1 Gb/s line is not written yet.
   * - The budget gives 0.17 one-cell frees a cycle during a flush, because
       a flushing port sends nothing, but the free queue also takes every
       frame freed at its finish, and those follow the ingress load. In PRP
       mode, interlinks 8 and 9 receive the same 64-byte frames at 1 Gb/s,
       interlink 8 and edge ports 0 to 7 each send 64-byte frames at
       1 Gb/s to one of egress ports 0 to 8, and port 9 flushes a backlog.
       The nine ports' releases bring 0.167 frames a cycle and the copies
       discarded from interlink 9 0.019 more, 0.186 in all, as with ten
       sending ports. Against about 0.2 from two walks the margin is 7%,
       not 18%. The note also gives frames of one cell one per cycle for
       the engine, which with half of the turns would be 0.5 a cycle, so one
       of the two figures is wrong.
     - low
     - The note now counts finishes with no destination, so the load is
       the ingress rate of at most 0.19 frames a cycle whatever flushes. A
       walk of a one-cell frame takes five cycles from load to load, so
       four walks return up to 0.8 such frames a cycle, not one, and the
       two walks left beside flushes at least 0.29, with about two cycles
       for a flushed link read picked in between.
     - Not written yet: ``sent_release_beside_flushes`` of ``tb_buf`` with
       finishes of no destination at 0.019 a cycle beside the nine ports'
       releases. Expected: the free queue does not grow over a long run
       and every one-cell frame is credited within the test's limit.
