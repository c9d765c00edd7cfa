Duplicate discard table
=======================

The duplicate discard table (``kf_ddt``) remembers every redundant frame seen
on the interlinks for the forget time, keyed by source MAC and sequence
number, and tells the frame pipeline which destinations a copy may still
serve. It holds 4,096 entries in four sub-tables of 256 four-way sets, one
single-port RAM per sub-table, plus a 32-entry stash in flops. Lookups, own
posts and the aging sweep are all operations of one read-modify-write
pipeline that issues every second cycle, so each RAM alternates a read and a
write. An operation reads whole sets but writes back only the entries it
changed, through the RAM write mask. Changes still in flight are forwarded
into the compare and the verdict, which is what makes two copies in the same
or adjacent cycles behave as if they had come one after the other.

Ports
-----

``NUM_PORTS`` is 10. The frame pipeline drives the lookup, commit and own
post ports, and the register block supplies the configuration and takes the
statistics.

==================  =====  ===========  ==============================================
port                dir    width        meaning
==================  =====  ===========  ==============================================
``i_cfg_tick``      in     24           cycles per tick (``DDT_TICK``), 0 counts as 1
``i_cfg_forget``    in     8            forget time F in ticks (``DDT_FORGET``)
``o_tick``          out    1            pulses when the tick count advances
``o_init_done``     out    1            init sweep finished
``i_lkp_valid``     in     1            lookup request, only while ``o_lkp_ready``
                                        is high
``o_lkp_ready``     out    1            a lookup can be accepted in this cycle
``i_lkp_sa``        in     48           source MAC of the copy
``i_lkp_seq``       in     16           sequence number of the copy
``i_lkp_link``      in     1            interlink the copy came in on (0 A, 1 B)
``i_lkp_dest``      in     NUM_PORTS    destinations asked for
``i_lkp_mode``      in     2            redundancy mode of the copy's frame,
                                        sampled with the lookup and used for the
                                        PRP removal rule of that operation
``o_res_valid``     out    1            result of the lookup accepted
                                        ``DDT_LKP_LAT`` cycles earlier
``o_res_dest``      out    NUM_PORTS    destinations the copy may still serve
``o_res_dup``       out    1            the copy matched a live entry
``o_res_own``       out    1            the copy matched a live own entry
``i_cmt_valid``     in     1            commit, the cycle after ``o_res_valid``
``i_cmt_kept``      in     NUM_PORTS    destinations admission kept
``i_own_valid``     in     1            own-frame post
``o_own_ready``     out    1            own post queue has room
``i_own_sa``        in     48           source MAC of the own frame
``i_own_seq``       in     16           sequence number of the own frame
``o_own_credit``    out    1            one own post popped from the queue
``o_evt_overflow``  out    1            live stash entry evicted
``o_stash_used``    out    6            stash fill level
==================  =====  ===========  ==============================================

Table geometry
--------------

A key (SA, seq) has one candidate set in each sub-table. A RAM row holds the
four ways of one set, so one read returns a whole set. A write carries the
same entry in all four ways of the row and a write mask that selects the ways
to change, so it changes one entry, or the expired ways of a sweep, and
leaves the rest of the row as the RAM holds it.

=================  ==========================  =========================
item               full size                   formal harness
=================  ==========================  =========================
sub-tables         4 (``DDT_SUBTABLES``)       4
sets per table     256 (``SETS``)              2
ways per set       4 (``DDT_WAYS``)            4
stash entries      32 (``STASH``)              2
RAM                4 x ``kf_ram_1p`` 256x344   4 x ``kf_ram_1p`` 2x344
=================  ==========================  =========================

Hash functions
--------------

The 64-bit key is ``{SA[47:0], seq[15:0]}``. Sub-table *t* uses the low
``log2(SETS)`` bits of a CRC-16 of the key, computed with initial value 0,
no reflection and no final XOR, key bit 63 first. Equivalently, the index is
the remainder of key(x) * x^16 divided by the polynomial below.

=========  ==========  ============================
sub-table  polynomial  common name
=========  ==========  ============================
0          0x1021      CRC-16/CCITT
1          0x8005      CRC-16/IBM
2          0x3D65      CRC-16/DNP
3          0x8BB7      CRC-16/T10-DIF
=========  ==========  ============================

For example, SA 0A:1B:2C:00:00:00 with seq 0xFFFF gives four unrelated set
indices, and its neighbour with seq 0x0000 gives four others. Because each
hash is linear, keys that differ in a pattern that one polynomial maps to
zero are still spread by the other three. The testbench builds keys that
collide in all four sub-tables by solving the combined 32-bit map over GF(2).

Entry format
------------

An entry is 86 bits, packed from the top in this order.

=========  ==========  =====================================================
field      bits        meaning
=========  ==========  =====================================================
valid      1           entry in use
own        1           entry posted for this node's own frame
arrived    2           interlinks the frame came in on (bit 0 A, bit 1 B)
sent       NUM_PORTS   destinations the frame has been enqueued to
stamp      8           tick count when the entry was inserted
sa         48          source MAC
seq        16          sequence number
=========  ==========  =====================================================

An entry whose age has passed the forget time is expired but keeps its valid
bit until the sweep clears it.

Ticks and aging
---------------

A tick counter advances every ``i_cfg_tick`` cycles (0 counts as 1) and
``o_tick`` pulses in the cycle the 8-bit tick count takes its new value. Each
operation samples the tick count in the cycle it is issued and uses that value
both for the age compare and as the stamp of an entry it inserts. An entry is
live while ``(tick - stamp) mod 256 <= F``, and an expired entry is treated
as empty by lookups, inserts and the stash. F is ``i_cfg_forget`` as
registered on entry, so a change reaches the compares one cycle later.

So a second copy accepted less than F x ``i_cfg_tick`` cycles after the first
copy is always discarded, and one accepted (F + 1) x ``i_cfg_tick`` cycles or
more later is always delivered. Between the two the outcome depends on where
the first copy fell inside its tick.

A hit never restamps. An HSR entry that keeps being hit by circulating copies
still expires F ticks after its frame was first seen, so the next frame that
reuses the sequence number is not mistaken for a duplicate.

The stamp is only eight bits, so the sweep must clear an expired entry before
its age wraps back into the live range. The sweep visits every row at least
once in 8 x ``SETS`` cycles (2,048 cycles at full size), so the configuration
must satisfy ``i_cfg_tick x (255 - F) >= 8 x SETS`` with F at most 253. At
80 MHz a 1 ms tick allows any F. The same rule keeps an operation inside at
most one tick, because it implies a tick of at least nine cycles.

Operation pipeline
------------------

An operation is accepted in cycle c and writes back in cycle c + 8. Slots are
the even cycles after the init sweep, which keeps the reads (c + 1) and the
writes (c + 8) of all operations on opposite cycles.

=======  =======  ============================================================
cycle    stage    action
=======  =======  ============================================================
c        issue    slot arbitration, CRC hashes, tick and lookup mode sampled,
                  RAM address flopped
c + 1    p1       four RAM reads, one row per sub-table
c + 2    p2       RAM data captured in flops with no logic in front
c + 3    p3       changes in p7 and p9 laid over the ways they cover, key
                  and age compare of the 16 ways and the stash, hit entry
                  selected
c + 4    p4       change of the operation in p6 applied, first hit, result,
                  insert choice, ways the sweep clears, base entry
c + 5    p5       ``o_res_valid``, ``o_res_dest``, ``o_res_dup``,
                  ``o_res_own``, new entry or cleared ways formed into the
                  change register without the commit mask, stash updated at
                  the end of the cycle
c + 6    p6       ``i_cmt_valid`` and ``i_cmt_kept`` arrive, kept bits merged
                  into the change or the stash entry
c + 7    p7       change held, because c + 7 is a read cycle, RAM port
                  flopped
c + 8    p8       masked RAM write from flops
c + 9    p9       change kept one more cycle for forwarding
=======  =======  ============================================================

``DDT_LKP_LAT`` is 5, and the frame pipeline delays its descriptors by the
same constant. The compare and the verdict take a cycle each, and every
forwarded change comes from a register, so no path runs from one operation's
update through the next operation's compare.

Whole rows exist only between the RAM outputs and the compare. From the
verdict on, an operation carries one entry, and its change register holds
one change.

===========  ======================  ==========================================
field        width                   contents
===========  ======================  ==========================================
``valid``    1                       the change writes the RAM
``row``      ``log2(SETS)``          set index, the same in every sub-table
                                     the change covers
``ways``     4 x 4                   ways to write, per sub-table
``entry``    86                      the entry written into every way in
                                     ``ways``
===========  ======================  ==========================================

A lookup or own post that ends in a set covers exactly one way, the one it
hit or filled, and its entry is the entry after the operation. A sweep covers
the ways it found expired in each of the four rows, and its entry is all
zeros. An operation that ends in the stash covers no way and writes nothing,
but its change still carries its entry, because the next operation with the
same key takes that entry in its verdict.
The change moves unchanged from p6 to p9, except that the commit mask is ORed
into the sent bits of its entry in p6.

The RAM of sub-table *t* is written in p8 when ``ways[t]`` is not zero. Its
data input is the p8 entry repeated in all four ways, and its write mask is
``ways[t]`` with each bit repeated over the 86 bits of its way. Both come
straight from the p8 flops. The init sweep uses the same port with an
all-zero entry and an all-ones mask.

The stages are split over the modules below, and ``kf_ddt`` wires them
together. The types that do not depend on the table size and the liveness
check are in ``kf_ddt_pkg``. The entry layout depends on ``NUM_PORTS``, so
it is declared once in ``kf_ddt`` and handed to ``kf_ddt_match`` as a type
parameter.

=================  ========================================================
module             contents
=================  ========================================================
``kf_ddt``         RAMs, operation registers of every stage, RAM data
                   capture (p2), update (p5), commit (p6), change registers
                   and RAM write (p6 to p9), result outputs
``kf_ddt_issue``   tick counter, init sweep, own post FIFO, slot
                   arbitration, both key hashes, operation select
``kf_ddt_hash``    the four CRC set indices of one key
``kf_ddt_match``   compare (p3) and verdict (p4) with their registers
``kf_ddt_stash``   stash entries and fill level
=================  ========================================================

Slots and arbitration
---------------------

``o_lkp_ready`` is a flop that is high in slot cycles, except in a slot the
sweep has claimed. A lookup has the first claim on a slot, then the oldest
own post, then the sweep, which takes every slot left over. The sweep must
also get at least one slot in four, so after three slots without a sweep the
next slot is the sweep's and ``o_lkp_ready`` stays low in it. A lookup
therefore waits at most three cycles for a slot, and lookups can use up to
three slots in four (30 M operations a second against the 4.5 M needed).

Own posts go into a FIFO of ``DDT_OWN_DEPTH`` (8) entries, popped in slots no
lookup wants. ``o_own_ready`` is low while the FIFO is full and during the init
sweep, and ``i_own_valid`` with its key is held until the cycle of
``o_own_ready``. The sender must never present a post while the FIFO is full,
which we check with an assertion, so the queue runs on credits. The frame
pipeline starts with ``DDT_OWN_DEPTH`` credits after reset and spends one for
every frame that may post. Every pop returns one as a one-cycle pulse on
``o_own_credit``, driven from a flop in the cycle after the pop. A post
therefore always finds room and is taken in the cycle it is presented.

Forwarding
----------

When operation X compares in cycle c + 3, three older operations may have
written, or be about to write, entries of rows that X read in c + 1.

* The operation three slots older is in p9. It wrote in c + 2.
* The operation two slots older is in p7. Its commit mask is already merged
  and it writes in c + 4.
* The operation one slot older is in p5, where it is still forming its
  change. Its commit mask arrives in c + 4.

The first two are forwarded into the compare from their change registers.
For every sub-table *t* and way *w*, when a change covers way *w* of
sub-table *t* and its row equals X's set index in *t*, the change's entry
replaces the entry X read. Where both cover a way, the p7 change wins,
because it was issued later. The two forwarded entries are compared against
X's key and tick once each, and their results are picked per way, which
gives the same outcome without a multiplexer over whole rows. The operation
four slots older wrote in c, before X read. The stash X compares against
already holds every change of those operations.

The compare produces, per way, whether the entry is valid, whether it is
live at X's tick and whether it matches X's key, plus the same for every
stash entry. It also selects the entry of the matching way, which is the
only entry of the rows that goes on to the verdict. A key has at most one
live entry, so the select is an AND-OR over the 16 ways.

The operation one slot older (call it Y) is applied in the verdict, in
c + 4, while Y sits in p6. Y changed one entry or cleared some expired ways,
so the verdict corrects the compare's bits instead of comparing again. It
takes three steps in this order, whatever X's key.

1. Where Y's change covers ways of X's rows, those ways lose their key match
   and take the validity and liveness at X's tick of the entry Y wrote
   there. That entry is live when it is valid and its age at X's tick is at
   most F. An entry that Y removed therefore counts as free, and so does an
   entry that Y hit in the last tick of its forget time when a tick falls
   between Y and X. A sweep's cleared ways are never live. These bits decide
   X's insert choice and, for a sweep, the ways it clears.
2. When Y removed a stash entry, dropped the stash head on a full append or
   popped an expired head, X's stash hit on that slot is cleared, and X's
   hits on the slots above it move down by one. The top slot then has no
   hit.
3. If X has Y's key, all of X's hits are replaced by the entry Y left, in
   Y's place (a way or a stash slot). It is a hit when it is live at X's
   tick, which step 1 has already worked out. Its sent mask is Y's plus Y's
   commit mask, and that entry, with the commit mask ORed in, is X's base
   entry. If X has another key, Y's entry is no hit for X.

For example, in PRP mode key K sits in way 3 of set 9 of sub-table 0, every
other candidate way of K is live and the stash is full. Copy B of K is
accepted in c and removes K. A further lookup X of K accepted in c + 2
compares on the RAM data and finds way 3 live and matching. Step 1 makes
way 3 free, and step 3 finds no hit because Y removed the entry, so X
inserts into way 3 and no stash entry is dropped.

X's base entry is the entry it will update. It is Y's entry when X has Y's
key, the stash entry at the corrected slot (read in p4, after Y's stash
update) for a stash hit, and the entry selected in the compare for a hit in
a way. A miss builds a new entry and needs no base.

These rules rest on three facts. A key has at most one live entry, which an
assertion checks. An expired entry stays expired until the sweep clears it,
which the configuration rule under ticks and aging guarantees. The liveness
of a way changes only by a write that covers it. Forwarding per way covers
both cases the design has to handle: two copies of one frame see each
other's entry, and two different keys whose inserts pick the same set see
each other's way, so neither picks the way the other filled.

The commit mask only adds sent bits. It never decides a hit, a place or a
removal, so the path from ``i_cmt_kept`` is a few gates into
``o_res_dest``, the base entry and the change registers.

Write-back
----------

Changes reach the RAM in issue order, one every second cycle at most, and
each write changes only the ways its change covers. When two operations
write the same way, the younger one writes later, and it saw the older one's
entry through forwarding, so its entry already contains the older change.
When they write different ways of one row, neither write touches the other's
way and the order does not matter. So no write ever carries a copy of an
entry that another operation owns, and a late commit mask cannot be lost.

Cases that meet in one row
--------------------------

The examples give the cycle each operation is accepted. The RAM writes of
operations accepted in c and c + 2 fall in c + 8 and c + 10.

**An insert into a way that a sweep is clearing.** The order of the two
decides which one must see the other.

* Sweep S in c, insert X in c + 2, same row of sub-table 1, way 2 expired.
  S clears way 2 (its change covers way 2 with an empty entry). X compares in
  c + 5 on the RAM data, where way 2 holds the expired entry, and applies S's
  change in c + 6, which leaves way 2 not live. X picks way 2. S writes zeros
  to way 2 in c + 8 and X writes its new entry there in c + 10. Way 2 holds
  X's entry. Because an expired way already counts as free, the sweep never
  changes where an insert goes.
* Insert X in c, sweep S in c + 2. X picks way 2, which holds an expired
  entry. S compares in c + 5 on the RAM data, where way 2 still holds that
  expired entry, but in c + 6 it applies X's change, which covers way 2 with
  an entry that is live at S's tick. S leaves way 2 out of its change. X
  writes way 2 in c + 8, and S writes its other expired ways, if any, in
  c + 10. Had S cleared way 2, the second copy of X's frame would find
  nothing and be delivered. With S in c + 4 or c + 6 the same happens through
  the p7 or p9 change, and from c + 8 on S reads X's entry from the RAM.

**Two operations one slot apart writing different ways of one row.** Y in
c inserts key K1 into way 0 of set 5 in sub-table 1, and X in c + 2 inserts
key K2, whose candidate set in sub-table 1 is also set 5. In c + 6 X applies
Y's change, so way 0 counts as live in X's insert choice, and X picks way 1
of that set (or a set with fewer live ways). Y writes way 0 in c + 8 and X
writes way 1 in c + 10, each with its own mask. Both entries are kept. A hit
that changes the arrived bits of way 0 and an insert into way 1 behave the
same way.

**A commit after a later operation changed another way of the row.** Y in c
hits K1 in way 0 and gets its commit mask k in c + 6. X in c + 2 inserts K2
into way 1 of the same row, with its verdict in the same cycle c + 6. Y's
change takes k in c + 6 and writes way 0 with the merged sent bits in c + 8.
X writes only way 1 in c + 10, so it can neither drop k nor be undone by Y.
If X has key K1, its verdict in c + 6 takes Y's entry with k ORed in, and its
own write of way 0 in c + 10 contains k. An operation in c + 4 sees Y's
merged entry in its p7 change.

**Both copies in the same and adjacent cycles.** The frame pipeline
presents copies one per slot, so copies that reach it in the same cycle are
accepted in c and c + 2. Copy A in c misses and inserts into way 3 of set 9
in sub-table 0 with arrived = A, result D (all destinations asked for), and
admission keeps k in c + 6. Copy B in c + 2 compares in c + 5 without A's
entry, and in c + 6 applies A's change. B has A's key, so it hits way 3,
and its sent mask is k from ``i_cmt_kept`` in that same cycle. B's result
in c + 7 is a duplicate with ``o_res_dest`` = B's destinations minus k. B's
entry has arrived = both. When B was accepted in PRP mode it is removed
(valid cleared), in HSR mode it stays. A writes way 3 in c + 8 and B writes way 3 in c + 10, so way
3 ends as B left it. B in c + 4 finds A's merged entry in the p7 change, B
in c + 6 in the p9 change, and B from c + 8 on in the RAM. When A went to
the stash, B finds the entry in A's stash slot instead, in the same cycles.

**A full append dropping the slot that the next lookup hit.** Slot 0 holds
K (live, arrived A) and slot 1 holds K1. Y, a miss on K2 with every
candidate set full, is accepted in c and drops slot 0 in c + 5, where K1
moves down to slot 0. Copy B of K, accepted in c + 2, compares in c + 5
before Y's update and hits slot 0. Its verdict in c + 6 clears that hit,
so the copy is a miss and is delivered, as it would be had Y been applied
first. Had the slot index been kept, the copy would have taken K1's entry,
been discarded falsely and marked K1 as arrived on both links. A PRP
removal of slot 0 by Y with a hit of X on slot 1 moves X's hit to slot 0.

**A stash overflow meeting a sweep.** The stash changes in p5 only, and one
operation issues per slot, so two stash changes never fall in one cycle.

* Sweep S in c, full append X in c + 2. S pops an expired head in c + 5. X
  sees the lower fill level in its own p5 (c + 7), so it appends behind the
  youngest entry and drops nothing. X's stash hits were moved down by one in
  its verdict.
* Full append X in c, sweep S in c + 2. X drops the head in c + 5, with
  ``o_evt_overflow`` if the head was live. S checks the new head in c + 7
  and pops it if it has expired.

The sweep's cleared ways never turn a stash append into a way insert, because
an expired way already counts as free for the insert choice.

**Reset in mid-pipeline.** Reset clears every valid bit of the pipeline and
the RAM port registers, so the changes in p6 to p9 are dropped, and a
lookup whose result has not appeared gets none. A write in the cycle reset
is first sampled may still reach the RAM. The RAMs therefore hold any mix of
old entries and partly written operations, and the init sweep then writes a
zero row, with an all-ones mask, to every row before ``o_lkp_ready`` or
``o_own_ready`` rises. The stash fill level is reset to zero. A commit seen
during reset or the init sweep is ignored.

Lookup outcome
--------------

A copy from link L asking for destinations D gets one of three results.

=====================  =========  =========  =============  ==========================
match                  o_res_own  o_res_dup  o_res_dest     commit
=====================  =========  =========  =============  ==========================
live own entry         1          0          0              arrived \|= L
live entry             0          1          D & ~sent      sent \|= kept, arrived \|= L
no live entry          0          0          D              insert, sent = kept,
                                                            arrived = L
=====================  =========  =========  =============  ==========================

When the lookup was accepted in PRP mode (``i_lkp_mode``), an entry whose
arrived mask becomes both links is removed in the same write, unless it is an
own entry. The mode of the lookup decides this, whatever mode the entry was
inserted in. HSR entries and own entries are never
removed early. The commit mask is ANDed with the result mask, so a kept bit
outside ``o_res_dest`` is ignored.

A miss inserts even when admission kept nothing, with sent = 0. The other copy
then still finds all destinations open.

Insert policy and stash
-----------------------

A miss goes to the candidate set with the fewest live ways, the lowest
sub-table on a tie, into its lowest way that is not live. When all four
candidate sets are full the entry goes to the stash.

The stash is packed oldest first and ``o_stash_used`` is its fill level. An
append goes behind the youngest entry. A removal moves the entries above it
down by one. When the stash is full, an append drops the entry at the head.
If that entry is live, ``o_evt_overflow`` pulses for one cycle, and if it has
already expired, the drop is silent. Because entries enter in tick order and
hits never restamp, expired stash entries always sit at the head, and a sweep
operation removes the head when it has expired. ``o_stash_used`` can
therefore include a few expired entries until the sweep reaches them.

Only the slots below the fill level hold entries. A slot at or above it
takes no part in the compare, the head check of a pop, the overflow check
or a commit, and its flops are never cleared. A removal leaves a copy of
the old top entry one slot above the new fill level, and reset clears only
the fill level. So nothing from before a reset can hit afterwards, although
the tick count restarts at 0 and an old entry's stamp may look live again.

The stash changes in two steps. The update stage (p5) appends, removes or
rewrites the entry, and the commit stage (p6) ORs the commit mask into the
sent bits of the entry it left. Steps of different operations never fall in
one cycle.

Sweep
-----

A sweep operation reads the same row in all four sub-tables and clears every
way that is valid but not live at the sweep's tick. Its change covers exactly
those ways, and a sub-table whose row has none is not written. It also pops
the stash head when that has expired. Because the sweep runs in the same
pipeline, it sees every write in flight through forwarding and never clears
a way that an older operation has just filled. A lookup that follows a sweep
of its row sees the cleared ways the same way.

Own entries
-----------

An own post inserts an entry with own = 1, sent = all ones and arrived = 0,
using the same insert policy as a miss. A post that finds a live entry for its
key sets own on it and leaves the rest. A copy that matches a live own entry
is removed entirely, and the own entry stays until it expires.

Reset and init
--------------

Reset clears all control state: the tick counter, slot state, pipeline valid
bits, stash fill level and own FIFO. The RAM rows and the stash entries are
not reset. After reset the unit writes zero rows, with an all-ones write mask, to all ``SETS`` rows
of the four RAMs, one row per cycle, and ``o_init_done``, ``o_lkp_ready`` and ``o_own_ready`` stay low until
then. ``o_init_done`` and ``o_lkp_ready`` rise in the same cycle, so a lookup
can be accepted in the first cycle after init.

Decisions
---------

These rules were open in the plan and were fixed while the models were built.

* The tick of an operation is sampled when it is accepted, and that value is
  used for its compare and its stamp. In the message model a second copy
  accepted inside the forget time but compared after two more ticks found the
  entry expired and reached the edge again.
* At most one tick may fall inside an operation. In the message model a
  commit held back over the whole stamp space wrote a stamp that aliased, and
  the next frame with that key was discarded. The configuration rule under
  ticks and aging guarantees it.
* A hit does not restamp. With a restamp, a circulating HSR copy kept its
  entry alive and a later frame reusing the sequence number met a live entry.
* HSR entries are not removed when both links have delivered. The message
  model reproduces the duplicate of the early removal with one extra lap.
* A miss with nothing kept still inserts, with sent = 0.
* An own post does not restamp an existing entry.
* Expired entries count as free ways and free stash slots. Evicting an
  expired stash head does not count as an overflow.
* The sweep claims one slot in four at least, and the forget time and tick
  must satisfy the rule given under ticks and aging.
* A write changes only the ways its operation hit, filled or cleared. The
  sweep decides which ways to clear from the rows after forwarding, because a
  sweep working from the RAM data alone zeroes an entry inserted one slot
  earlier.
* The PRP removal rule follows the mode the lookup was accepted in, so a
  change of ``RED_CTRL.MODE`` never applies to a frame already in flight.

Verification
------------

The Murphi models are run by ``dv/murphi/run.sh`` with a five-minute limit
per model.

=================  =========================================================
model              scope
=================  =========================================================
``ddt_msgs.m``     Lookup, result and commit messages between the frame
                   pipeline and the table. One remote source and this node,
                   PRP and HSR, a two-value sequence space that wraps, a
                   forget time of one tick in a four-value stamp space, lost
                   copies, one extra ring lap, admission keeping any subset,
                   own posts handled or dropped. Checks no false discard, no
                   duplicate to the edge inside the forget time, ring
                   forwarding at most once per interlink, own frames removed,
                   no unexpected message, no deadlock.
``ddt_pipe.m``     The pipeline of this note cycle by cycle, with the slot
                   rules, the forced sweep, one-entry changes forwarded per
                   way from p7 and p9 into the compare, the compare's bits
                   corrected in the verdict by the change in p6 in the three
                   steps above, masked RAM writes, the sweep's cleared ways,
                   the stash and its two-step update, an own post and PRP
                   removal. Every result is checked against a reference that
                   applies operations in order. It also checks that no key
                   has two live entries, that the stash stays packed and
                   oldest first, that an overflow evicts the oldest entry,
                   and that no RAM reads and writes in one cycle.
=================  =========================================================

=================  ============================================  ==================
model              size run                                      result
=================  ============================================  ==================
``ddt_msgs.m``     one frame in flight, 2 sequence numbers per   642,072 states,
                   source, F = 1 tick, 4 stamps                  no error
``ddt_pipe.m``     1 sub-table of one two-way set, 2 stash       9,837,841 states,
                   entries, 5 keys, 3 ticks, F = 1 tick,         no error
                   4 stamps, from an empty table 3 lookups and
                   1 own post, from a full table 2 lookups
=================  ============================================  ==================

Both models were also run with a rule broken on purpose, and each failure was
reported. In the pipe model, a sweep that leaves the change in p6 out of its
verdict clears an entry inserted one slot earlier and gives a missed live
entry, and a compare that leaves out the p7 change gives an own frame that
is not removed. A verdict that keeps a stash hit on the slot the older
operation dropped takes the base entry of another key, one that skips the
way correction when the keys are equal leaves two live entries for one
key, and one that counts the older operation's entry as live because it is
valid gives a false discard. Removing HSR entries once both links have
delivered, as in
PRP, gives a duplicate at the edge in the message model.

What the models leave out:

* The message model keeps one frame in flight at a time and abstracts the
  table to one entry per key, so capacity and placement are left to the pipe
  model. After a frame's last copy only the entry's stamp is kept, which is
  all a later frame with the same key can meet. The sweep rate is modelled as
  a guard that holds the tick back until an expired entry is cleared, which
  stands for the configuration rule.
* The pipe model reduces the sent mask to the edge ports and uses one
  sub-table with one two-way set, a two-entry stash and a one-entry post
  queue. A run starts from an empty table with three lookups, one post and
  three ticks, or from a table whose two ways and two stash slots hold live
  entries of four keys, with two lookups of any of the five keys, no post
  and three ticks. That is enough for a full append or a PRP removal to
  shift the stash under a hit one slot younger, and for a removal followed
  by a lookup of the same key. A run of three lookups and the post from
  the full table was stopped at 15 million states, still growing, and cut.
  All keys share the one row, so two ways of one row are written by operations
  one slot apart, but the insert choice between sub-tables and the set
  index compare of the forwarding are not exercised. The mode is fixed for
  a run, so a mode change between two lookups is not modelled. The compare
  lays the p7 and p9 changes over the rows before it compares, where the
  RTL compares the two forwarded entries once and picks the results per
  way. The model clears a stash slot when it leaves the fill level, so old
  entries above the fill level are covered by the unit testbench only.

The unit testbench (``dv/unit/ddt/tb_ddt.sv``) drives the full-size table
against a reference model written from the rules above, with its own
long-division copy of the hashes so that stash use and overflows are
predicted exactly. Tick counts in the testbench are not wrapped, so the
reference cannot alias a stamp. It covers both copies in the same and
adjacent slots, skews in whole ticks up to F, F ticks minus one cycle and
F + 1 ticks, no restamp, sequence wrap, copy A dropped, circulating HSR
copies, own frames, stash fill and overflow, 75% occupancy with random keys,
six lockstep sources with neighbouring MACs, lookups racing the sweep,
random traffic in both modes, and reset in mid-traffic with a lookup in the
first cycle after init. With every candidate set and the stash full it
also drives the cases of the verdict's three steps one slot apart: a PRP
removal and a further lookup of the same key, a full append dropping the
stash slot that the next lookup hit, and a removal from stash slot 0 with
a hit on slot 1. It checks old entries left above the fill level after
removals, reset with a full stash and lookups in flight while the tick
count stays 0, sweeps of an empty stash after reset, and an HSR hit in the
last tick of the forget time followed by an insert into the same sets in
the first slot of the next tick. Each of these fails when the rule it
covers is broken in the RTL. It also runs the exactly-once checker of the
formal harness as concurrent assertions.

The formal harness (``dv/formal/ddt``) is a bounded proof at two sets per
sub-table and a two-entry stash, with one tick per cycle and F from 1 to 4.
Two copies of one frame arrive on opposite interlinks at any skew inside the
forget time, among any other traffic and own posts with other keys.
Admission keeps all of the second copy and all or nothing of the first, and
other copies get any subset. The RAM contents and the stash entries start
arbitrary, so the init sweep and the reset of the fill level are part of
the proof. The proof assumes that the stash never overflows.
The RTL's own concurrent assertions are left out of the proof
(``SYNTHESIS`` is defined) because the prover reads only single-expression
properties.

The proof passes with ``abc bmc3`` to a depth of 20 cycles, which takes
under a minute. The first lookup slot after reset is cycle 4 and a copy's
commit is counted seven cycles after it is accepted, so the depth covers
every skew allowed by F = 4 with the first copy in either of the first two
slots. The same harness fails at cycle 14 when the verdict leaves out the
commit mask of the operation one slot older.

With one tick per cycle the second copy always comes within two slots of
the first, so the proof does not reach a sweep that clears an entry inserted
one slot before it. It still passes when the sweep's verdict ignores the
change in p6. The unit testbench fails on that fault (a second copy delivered
after the sweep cleared the first copy's entry), and so does the pipe model.
