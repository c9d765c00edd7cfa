Verification
============

The block is checked at the top level against one Python transaction-level
model, written from the interface specification without reading the RTL. The
three hardest units, the buffer manager, the duplicate discard table and
admission, also have testbenches of their own. The statistics unit has a
small one, because the cycle in which a counter read or clear meets an event
cannot be set from the top level. The duplicate discard protocol
was model-checked in Murphi before its RTL was written, and SymbiYosys proves
the ownership, exactly-once and bounded-wait properties at reduced sizes.

How a top-level test runs
-------------------------

A pytest test builds frames with scapy and writes a stimulus file: APB
accesses, frames queued on the ingress MAC models, pacing, egress ``tready``
patterns, pause states, waits and resets. The SystemVerilog testbench
(``dv/top/tb_top.sv``) interprets it against ``kf_tm_top``. Each ingress MAC
model paces its frames at 1 Gb/s or at one beat per cycle, each egress monitor
records frames and checks the AXI4-Stream rules, and a cycle watchdog ends a
run that makes no progress. At 1 Gb/s a frame holds the wire for its bytes plus
24 bytes of preamble, FCS and gap, and the ``line`` pacing spreads its beats
evenly over that time, while the ``mac`` pacing hands each beat over once its
last byte has arrived and the ``tlast`` beat once the FCS has arrived, as a
real MAC does. The testbench writes a log of ingress completions,
egress frames, APB results, pause and interrupt changes, and the APB handshake
in every reset cycle.

For the pause loop the MAC models can act as link partners. An ingress MAC
then keeps one transmit queue per wire priority, sees ``o_pause_req`` after
the response delay of the specification, starts no frame of a priority it sees
paused and sends frames of other priorities past the held ones. The delay of
4,295 byte times is 2,748.8 cycles, and the partners take 2,749, the slowest
that keeps to it. An egress MAC
can take beats at 1 Gb/s with the gap, preamble and FCS of every frame, and
its partner can pause and release priorities on ``i_pause_state`` on a random
schedule of its own. Pause commands given in one cycle all take effect, the
last one of a port holding, and they land with the schedule's own changes at
the next rising edge, because the testbench drives ``i_pause_state`` whole on
the falling edge.

A 1 Gb/s MAC cannot wait for data once a frame is on the wire. In every test
the testbench therefore fails the run when such a MAC has ``tready`` high and
``tvalid`` is low after a frame's first beat and before its ``tlast`` beat,
and it reports the port, the cycle, the beat and the length of the gap.
Waiting for a first beat is not a gap. A frame is watched only while its MAC
stays at 1 Gb/s pacing from the first beat on, and a reset ends the watch,
since the abort beat after it closes the frame. A pause rise or a ``TX_EN``
write does not end it, because a started frame finishes.

The specification asks for more than that: ``tvalid`` stays high in every
cycle of the frame, also where the MAC asks for no beat. The testbench logs
every such cycle of a watched frame as well (``txlow`` lines), without
failing the run, and the tests that follow the design review's continuity
cases (``test_continuity.py``, ``test_strip_start_nine_busy``,
``test_strip_start_every_cycle``, ``test_full_rate_writes_last_grant`` and
``test_early_word_release_wait``) fail on any of them. A cycle with
``tvalid`` low in which the MAC takes nothing costs the wire nothing, but
it is outside the rule, and a MAC that runs slightly faster would find the
beat missing.

The runner (``dv/top/kftm_sim.py``) replays the log on the model
(``dv/model/kf_model.py``) in the order the frames completed, and the test
compares every egress frame, every register read and every counter with the
model. Egress captures are also written as pcap files and decoded by tshark,
which checks the 802.1Q tags, HSR tags, PRP trailers, sequence numbers and
GOOSE framing independently of the model. For an HSR tag we also take
tshark's own check of the LSDU size against the length of the frame, padding
included. Every simulation starts from random flop and memory contents
(``--x-initial unique``) and runs with the RTL's assertions on.

Where the order of frames is free by the specification, the comparison takes
per egress port the exact set of frames, and the exact order within each
(source port, class) stream. Where buffer limits decide which frames survive,
the tests check the rules the specification gives, such as no lossless frame
lost, pause asserted and released, and counters that add up.

A test that shows a target missed stays in the suite. It is listed in
``dv/tests/known_failures.txt``, one line per test with the node id, the kind
of miss and the reason, separated by tabs. There are three kinds. A
``latency`` miss is a lossless frame later than target 4 allows, a ``stall``
miss is an ingress port that drops ``o_rx_tready`` or runs below line rate at
1 Gb/s pacing, and a ``continuity`` miss is ``tvalid`` low inside a frame at
a 1 Gb/s MAC in a cycle in which the MAC takes no beat, which only the
tests that check every cycle report. A MAC that finds no beat when it takes
one is a gap, never a known failure. The check that finds a miss gives the problem its kind, and the bench
raises a ``TargetMiss`` of that kind only when every problem of the run is a
miss of that one kind. Any other problem raises a plain assertion error, and a
simulator crash, an RTL assertion or a watchdog time-out raises ``SimError``
from the runner. ``conftest.py`` marks a listed test as a strict expected
failure that accepts only the ``TargetMiss`` of its line's kind. A listed test
that also loses, doubles or reorders a frame, reads a wrong counter, leaves a
gap at a 1 Gb/s MAC or misses a target of the other kind therefore fails the
suite, as does a pass, until the list and the README's known issues are
brought up to date. A line that does not have the three fields, or names an
unknown kind, stops the collection.

We checked the limit on a copy of the tree in which one line of
``kftm_sim.py`` drops the 21st egress frame of the log, when seven tests were
listed. All seven failed there, each reporting the missing frame, while on the
tree itself they failed with their named miss alone.

Test plan
---------

.. list-table::
   :header-rows: 1

   * - File
     - Covers
   * - ``test_path.py``
     - unicast at every size 60 to 1,524 bytes at line rate and full rate,
       forward masks, per-port settings sampled at the first beat, idle-port
       lossless latency with ``line`` and with ``mac`` ingress pacing
   * - ``test_multicast.py``
     - multicast sweeps, broadcasts, GOOSE to all ports, one destination
       paused, a copy flushed on a disabled port
   * - ``test_errors.py``
     - every row of the ingress error table, reason precedence, ``RX_EN``,
       errored copies skipping the table
   * - ``test_classify.py``
     - trust, default priority, GOOSE, SV and PTP EtherType registers,
       priority-to-class table and lossless mask
   * - ``test_edit.py``
     - VLAN keep, tag, strip and remark, HSR and PRP insertion and stripping,
       padding to 60 bytes and to 66 with an inserted HSR tag, short multicast
       to edge ports and both interlinks, pass-through of tagged frames,
       10-byte growth, sequence numbers
   * - ``test_sched.py``
     - strict priority, DWRR shares for several quanta, pause per queue
       through ``PFC_MAP``, a started frame finishing, flush
   * - ``test_apb.py``
     - reset values, byte strobes, unmapped and unaligned addresses, refused
       writes, W1C
   * - ``test_reset.py``
     - reset at several ingress beat positions and during egress frames, APB
       read and write in the first cycle after reset, a register write and a
       counter write held through a reset that falls in the cycle of their
       ``pready``, with ``pready`` low in every reset cycle, reset during the
       table clear, accounting back to its reset state
   * - ``test_backpressure.py``, ``test_random.py``
     - random egress ``tready`` with unicast and multicast, full-rate ingress,
       random mixed traffic on fixed seeds
   * - ``test_targets.py``
     - targets 1, 2 and 4, each printing its measured figure. The collision
       of ten lossless frames runs with their first cells split over both
       banks and with all ten in one bank. For the second, single-cell frames
       sent before the rounds set each port's bank by the alternation rule,
       and the test works out every first cell's bank from the cells each
       port has taken. Both run with ``line`` and with ``mac`` ingress
       pacing, and so do the idle-port, worst-case and busy-port latency
       tests and the lossless arrival swept over a busy port's pick, whose
       lossless frames otherwise come at ``line`` pacing or at the full AXI
       rate. A lossless frame to a busy port must also leave ahead of any
       frame that its port took in a pick window opening more than 31 cycles
       after the lossless frame's last byte in, which is how the tests see the
       specification's eligibility bound at the ports
   * - ``test_pfc.py``
     - target 2 with the pause loop closed: sustained 9-to-1 oversubscription
       with pausing partners and an egress port that starts no paused frame
       it had not picked before the pause, a partner too late for the
       headroom, a lossless multicast with one destination paused, headroom
       sizing at its limits with the densest arrival from the cell that enters
       XOFF and partners that count their delay from the rise of the request,
       that rise within 40 cycles of the cell, a partner sending on a priority
       the map does not name
   * - ``test_review.py``, ``test_corner.py``
     - the design review cases and the corner cases of the requirements
   * - ``test_apb_traffic.py``
     - counter and status reads while every port carries traffic, each one
       checked never to go back and never to count a frame not yet begun,
       and exactly against the model once idle; writes and reads back to
       back and with idle cycles, writes refused or kept by the write just
       before, counters read, cleared and read in consecutive transfers
   * - ``test_cfg_traffic.py``
     - ``PAUSE_EN`` cleared and set while pairs are in XOFF, ``XOFF`` and
       ``XON`` moved across a pair's count, quanta and ``PFC_MAP`` rewritten
       while queues are backlogged, random writes of pool sizes, ``ALPHA``,
       thresholds, pause enables and quanta under overload with no lossless
       frame lost and counters that add up
   * - ``test_soak.py``
     - ten seeds of 400 us with all ports at line rate: mixed sizes, classes,
       errors, multicast and PRP pairs from both interlinks, every frame and
       counter against the model, sequence numbers checked apart because the
       pipeline may number close frames in another order. The node sequence
       numbers of frames from different ports are checked per ingress port and
       per interlink queue, since the specification leaves their order free
   * - ``test_pick.py``
     - target 4 on a busy port at 1 Gb/s and at full AXI rate with the
       arrival swept over the end of the frame in progress, the lossless
       frame's MAC at the full rate and at ``mac`` pacing, two lossless
       classes before the pick, the pick meeting a pause rise, a port
       disable and a reset, a lossless class released against the opening
       of the 8-byte window, ``TX_EN`` set around the cycle of a take
   * - ``test_latency_random.py``
     - target 4 on random rounds on fixed seeds, the first seed of every
       scenario also with ``mac`` ingress pacing: lossless frames of every
       size ending together toward idle and busy ports, their last cells in
       one bank or spread, multicast GOOSE, both copies of redundant frames,
       best-effort load before and after them, pause on best-effort
       priorities, PRP and HSR, ``RED_CTRL`` and other registers written while
       frames are in flight. Each copy is measured from its last byte in to
       its first byte out and counted idle when no other frame of its port
       overlaps that span. Directed rounds add best-effort frames ahead of the
       one-bank collision with two copies among the ten, run it and the
       collision itself with ``line`` and ``mac`` ingress pacing and the pick
       window check of ``test_targets.py``, and add a lossless frame
       on a busy port while eight idle full-rate ports read long lossless
       frames
   * - ``test_idle_ports.py``
     - target 4 with every port idle: ten 65-byte GOOSE frames, one from each
       port and one to each port by a random derangement, first and last
       beats in one cycle, at 1 Gb/s both ways with line and with byte
       (``mac``) ingress pacing and at the full AXI rate both ways, 200
       rounds each with random gaps and the buffer read empty before every
       round. Each pacing runs with the ten first cells split over both
       banks and, with single-cell frames sent ahead of every round, all in
       bank 0 or all in bank 1. The ports do not show a cell's bank, so the
       test works it out from the allocation rule (port p starts on bank
       p mod 2, and its cells alternate) and checks every round against it.
       The same rounds run with 129- and 257-byte frames, whose last beat
       holds the one byte of a new cell, at ``mac`` ingress pacing and at
       the full AXI rate, split and in one bank, with every egress MAC
       taking a beat every cycle. The free engine returns a chain one cell
       every three cycles, so those rounds wait that long for the last
       round's cells before the buffer is read
   * - ``test_open_cell.py``
     - target 4 with the collisions of ``test_targets.py`` (split and one
       bank, sources 0, 5 and 9) and the twin collision of
       ``test_latency_random.py`` repeated with 129- and 257-byte GOOSE
       frames, whose last byte opens a new cell, at ``mac`` ingress pacing
       and at the full AXI rate. The busy ports get a longer backlog, so they
       still send when the longer frames are in, and the eligibility check at
       the busy ports applies as there. These runs and the open-cell rounds
       of ``test_idle_ports.py`` count the load of every 64-cycle window as
       ``test_continuity.py`` does and fail above two words a cycle
   * - ``test_load_span.py``
     - target 4 at the edge of the specification's load: seven ports at the
       full AXI rate both ways with GOOSE frames to the other three, and
       full-rate bursts on all ten ports with GOOSE frames inside, at the end
       of and behind them. The test counts the words the ports ask for in
       every 64-cycle window from the beats logged at the ports and fails
       when a window holds more than 128
   * - ``test_start_reads.py``
     - frame continuity at an idle 1 Gb/s port that strips the VLAN and HSR
       tags of a GOOSE frame from an interlink, while nine lossless frames
       for the other idle ports arrive one a cycle around it or are released
       from pause in one cycle, swept over the timing, so that their word 0
       reads meet its word 1 read. Both run with the ingress MACs at the
       full AXI rate and at ``mac`` pacing, with the timing moved so that
       the last beats meet the same cycles
   * - ``test_continuity.py``
     - frame continuity with every egress MAC at 1 Gb/s where the read
       priority budget is tightest. A frame whose edit strips 4, 6 or 10
       bytes goes to idle port 0 at every offset of the pick period of nine
       busy ports that start in one cycle with their next first cells in one
       bank, with best-effort or lossless backlogs, ``line`` and ``mac``
       ingress pacing, and lossless writes at the full stream rate around its
       take, either 64-byte frames from nine ports or 65-byte frames from
       seven ports whose first cells share a bank, so that two of every
       frame's three words load one holding buffer. Ten single-cell GOOSE frames end in one cycle with their first
       cells in one bank, one to port 0 and nine to the busy ports. All ten
       ingress ports write whole-word frames at the full stream rate right up
       to ten GOOSE frames that end in one cycle. One port sends long frames
       while the nine others start GOOSE frames one after another, and ten
       idle ports take ten GOOSE frames with the stripped one ending -4 to 15
       cycles after the others. Besides the testbench's gap check, every
       frame is walked against its line time, checked against the model and,
       when lossless, against target 4, and the load of every 64-cycle window
       is counted from the logged beats and must stay within two words a
       cycle. Three runs follow the cases of the last design review: a
       GOOSE frame of interlink 9 whose first cell comes last behind
       full-rate writes while seven busy ports take SV frames, the stripped
       frame to port 0 with ``tvalid`` checked in every cycle of every
       frame, and a 60-byte stripped GOOSE frame taken right after its
       port flushed eight frames while the free engine is behind. Each
       finds from the logged beats and counters that it reached its case.
       The held case at ``mac`` pacing also runs in four sweeps on fixed
       seeds, with X of 64 and 65 bytes in turn, the busy ports' backlog in
       random best-effort classes and the writers starting 0 to 50 cycles
       after X
   * - ``test_flush.py``
     - egress ports that flush their queues with ``TX_EN`` clear. Ports 1
       to 8 hold ten 1,518-byte frames each behind pause and flush them
       together while interlink 9 sends forty 60-, 64- or 100-byte frames to
       port 0 at the full AXI rate, with every egress MAC at 1 Gb/s and
       ``tvalid`` checked in every cycle of every frame. Ports 0 to 8 flush
       eight long frames each together, and 40 to 315 cycles later port 0
       has its best-effort priorities paused again and ``TX_EN`` set, and
       takes a GOOSE frame that ends 0 to 3 cycles after the write, which
       must leave the idle port within 40 cycles. Random rounds on three
       seeds do the same under multicast bursts from four ports at the full
       AXI rate, with two to five edge ports paused and disabled while the
       bursts run, flushing together and one of them sending again 20 to
       320 cycles later. The specification gives no time for a flush, so a
       frame still queued when its port sends again may be sent or flushed.
       Each such frame must leave at most once, in order and never while
       ``TX_EN`` was clear at its arrival, and the port's transmit counters
       must add up to what left. Every other frame and counter is checked
       against the model. All cases set every guaranteed pool to 230 cells
       and the shared pool to 200, so nothing is dropped
   * - ``test_cell_boundary.py``
     - a pausing GOOSE frame that fills one cell exactly and ends with a
       ``tkeep`` 0 beat or is cut by a start bit, with its pair one cell
       below ``XOFF`` and the other ports idle or asking for cells in the
       same cycle: no pause, the drop counted, every cell back after the
       drain
   * - ``test_quantum.py``
     - every quantum at ``QUANTUM_MIN`` with ten ports at line rate both
       ways, maximum and minimum frames over the six best-effort classes
       and the egress MACs started late, so the round robin turns over
       backlogged queues, with the egress ports taking in step or apart and
       the egress rate measured per port; one best-effort class of 1,533- and
       1,536-byte frames on ten ports picking in step, with the first beat of
       every frame checked against the cycle in which the 1 Gb/s MAC asks for
       it; writes that leave a field below ``QUANTUM_MIN`` refused, with whole
       words and byte strobes
   * - ``test_mixed_rate.py``
     - egress MACs at 1 Gb/s and at the full AXI rate on different ports, on
       fixed seeds, one run also with ``mac`` ingress pacing. Each round ends
       up to ten lossless frames in one cycle,
       on idle full-rate ports (nine of them against one busy 1 Gb/s port in
       two runs), on multicast groups and on busy 1 Gb/s ports in mid-frame,
       with best-effort load and multicast on every port, pause on
       best-effort priorities that falls and rises while a 1 Gb/s port is in
       mid-frame, VLAN edits, PRP and HSR. Besides the testbench's gap check,
       the test walks every 1 Gb/s line as the MAC does and fails a frame
       that ends later than its line time. Target 4 is measured as in
       ``test_latency_random.py``. One more run resets the block while three
       1 Gb/s ports are in mid-frame and seven full-rate ports read lossless
       frames, and checks a round before and after the reset
   * - ``test_read_review.py``
     - corners of the egress read priority with every egress MAC at 1 Gb/s
       and directed, fixed stimulus. An HSR-tagged GOOSE frame with a VLAN
       tag, both stripped toward an idle edge port, ends at every offset of
       the pick period of eight busy ports, alone or with nine more lossless
       frames whose first cells share its bank. Ten single-cell GOOSE frames end
       in one cycle with their first cells in the bank of the busy ports'
       two-cell frames. Eight busy ports take GOOSE frames in one cycle with
       their first cells in one bank while every ingress port writes
       best-effort frames at 1 Gb/s, with ingress ``tready`` checked. A busy
       port, at 1 Gb/s or at the full AXI rate from its second frame on,
       takes a best-effort frame while nine full-rate ports read lossless
       frames, and a GOOSE frame follows it. Checks are the gap check,
       target 4 and, at the full rate, the frame's line time. The tests with
       idle ports run with ``line`` and with ``mac`` ingress pacing
   * - ``test_mode.py``
     - ``RED_CTRL.MODE`` written in each cycle of the passage of edge frames
       and redundant copies, for all six changes, with and without the
       hold-off, and every tag, trailer, sequence number, discarded copy,
       own frame and counter checked against the mode of the frame's first
       beat
   * - ``test_own_load.py``
     - own-frame posts under load. All ten ports run at line rate both ways
       with no egress port oversubscribed, carrying frames for the ring and
       their returns on the other interlink, peer pairs from the same cycle
       to near the forget time, lone copies and edge-to-edge traffic, on
       three seeds in HSR, in PRP and with six mode changes, while a short
       tick expires entries. The same load runs with the table filled to
       3,072 live entries. Further cases are short frames at the full stream
       rate, a GOOSE frame behind frames that wait for a post credit (at 12
       rounds also with ``line`` and ``mac`` pacing), every
       way a frame that could post can end (errors, ``RX_EN``,
       ``FWD_MASK``, admission, hold-off, full interlink queues) followed by
       more posts than credits, reset while posts wait, and
       ``RED_CTRL.MODE`` written while frames wait for credits
   * - ``test_own_credit.py``
     - lossless edge frames that wait for own post credits in HSR mode, all
       eight edge ports sending 60-byte frames to the interlinks at the full
       stream rate. Three GOOSE frames from three ports to the ring and to
       idle ports end in one cycle, each behind two frames of its port for
       the ring, with and without peer frames on both interlinks. A GOOSE
       frame to an idle port sits behind a full park while the other ports
       send best-effort or GOOSE frames to the ring. Each case sweeps its
       offset in the round. A GOOSE frame from port 7 to interlink 8 and an
       idle port ends while ports 0 to 6, after a load for interlink 9, each
       have frames waiting for credits and a 300-byte GOOSE frame coming in,
       with the table serving posts alone and with a peer frame on
       interlink 9 every 15 cycles. An HSR GOOSE frame from interlink 8 to
       an idle port follows a best-effort HSR frame while every edge port
       has six best-effort frames and a GOOSE frame behind a park head that
       waits for a credit, with the start of the best-effort frame swept
       over six offsets. A read of ``NODE_SEQ`` at the last beat of the
       interlink or lossless frame shows which frames still waited for a
       credit then, and each run fails when its case is not reached
   * - ``test_pause_map.py``
     - two lossless classes on one wire priority handing XOFF over, by a
       headroom cell and by crossing ``XOFF``, at distances of -60 to +54
       cycles, with the request checked never to fall while either pair is
       in XOFF
   * - ``test_pause_together.py``
     - several pause commands in one cycle, to three egress ports and twice to
       one of them, now and a set number of cycles later, with multicast
       frames of paused and free classes queued on all three
   * - ``test_pause_overrun.py``
     - edge sources that ignore pause past ``HEAD_PAIR`` and an interlink past
       its class's guaranteed pool, with the shared pool full, beside a partner
       that honours pause with the densest pattern of its window. Against held
       and paused readers the kept and dropped frames, the headroom filled to
       the cap exactly and one cell past it, counters and pause changes match
       the model. Against slow readers, where the model has no timing, every
       loss is counted, the honouring partner loses nothing, and the block
       drains and carries on
   * - ``test_ingress_hold.py``
     - ``PORT_CTRL`` writes landing while a first beat waits in the ingress
       hold register, with ``RX_EN`` set or clear before the write, under
       write contention from all ten ports at the full AXI rate in bursts
       short enough that no frame is dropped
   * - ``tb_buf``
     - allocation, chains, multicast release in adjacent cycles, free engine,
       lossless reads first and oldest first in every read arbiter, one read
       for several ports, bank alternation, two write lanes and the bound on
       best-effort reads put off by writes, reset in mid-traffic
   * - ``tb_ddt``
     - both copies in the same and adjacent cycles, skew up to the forget
       time, sequence wrap, sweep meeting a lookup, expiry at F ticks and
       F + 1 ticks, dropped copy, circulating HSR copies, own frames, stash
       overflow, 75% occupancy with random, lockstep and similar-MAC sources,
       reset in mid-traffic
   * - ``tb_adm``
     - pool order and caps at exact limits, start threshold at the boundary
       for every ``ALPHA``, end decisions (lossless, no shared cell, per
       destination, two in adjacent cycles), free and dequeue credits meeting
       start, end and pool decisions from two cycles before to two after,
       the shared pool full when lossless frames arrive from a pausing edge
       port and from a ring port, XOFF by count and by headroom, XON exit,
       ``PFC_MAP``, writes of sizes, ``ALPHA``, ``HEAD_PAIR``, ``XOFF`` and
       ``XON`` between operations, random traffic with and without
       configuration writes, reset in mid-traffic
   * - ``tb_stats``
     - a counter read meeting an event counted in its cycle and in the cycle
       before, a clear meeting an event counted in the cycle it lands and in
       the cycle before, random events on every input with reads and clears
       of mapped and unmapped addresses, reset

Some tests place an APB write against a cycle that the log shows. In
``test_mode.py`` a lead frame goes ahead of every probe, so the probes start
in one known cycle, and each round moves the ``RED_CTRL`` write by one cycle,
from four cycles before the first probe beat to 40 cycles after the last. The
bench samples the model's mode for every frame in the cycle of its first beat,
and the test fails unless the write reached every offset of that range. In
``test_pick.py`` the testbench changes the pause state of a class a set number
of cycles after its command, so we know the cycle in which a disabled port can
take that class's frame, and ``TX_EN`` is set from three cycles before that
cycle to three after.

The first-beat deadline in ``test_quantum.py`` is worked out from the log
alone. The test walks each egress line as the 1 Gb/s MAC does, one byte time
being 0.64 cycles, with 4 bytes of FCS and 20 byte times of preamble and gap
after each frame. That gives the cycle in which the MAC asks for each next
first beat, and a frame taken later is late. The walk must also land every
frame's last beat in the cycle the log shows, so a line that drifts from the
testbench's own fails the test. The test also needs its worst case to happen.
The ports must take in step, and at least ten picks must need two passes of
the round robin while the MAC asks 20 cycles after the pick window opens.

The admission testbench drives ``kf_admit`` as the ingress ports, frame
pipeline, egress ports and buffer manager would, following the admission
timing of the microarchitecture note. Its model keeps the pool, queue and
pair counts from the specification's rules and checks every start answer,
end keep mask, granted pool and pause request. Where the timing leaves the
order free (an event in the decision's own cycle, a configuration change in
the last two cycles, a charge and a credit of one pair close together), the
model tries each order and accepts any answer one of them gives. The
directed tests are built so that their answers are fixed, and they check
that. After each test the counters are shown to be back at zero through the
ports: every queue passes a threshold of half a cell, every pool fills from
empty to its exact size, and no pair pauses with ``XOFF`` at 0.

The duplicate discard table writes only the way an operation changes, so the
cases that a whole-row write used to cover have tests of their own. In
``tb_ddt`` they are:

* an insert into an expired way that the sweep is clearing, with keys looked
  up again 256 ticks later, when an entry the sweep missed would alias as live
* two operations on different ways of one row, in adjacent slots or up to
  four apart, for every pair of insert, hit with a partial commit mask and
  PRP removal
* reset with an operation in each pipeline stage, the stash full and evicting
  appends in flight
* both copies of 30 keys that share one row, with the row and part of the
  stash already filled
* a full stash whose older half expires while appends arrive, from 3 slots
  after to 12 slots before the expiring tick
* lookups of PRP and HSR mode on the same keys, with ``i_lkp_mode`` driven to
  the other mode between lookups.

At the top level, ``test_ddt.py`` sends both copies of 90 keys that share
their candidate sets, in the same cycle or up to three cycles apart, while
their entries expire. It also resets the block inside a pair of copies on
both interlinks, after which every key is new again, ``STASH_USED`` fills to
the level that the insert policy gives and no overflow is counted.
In ``test_own.py`` all eight edge ports send frames to both interlinks in HSR
mode, ending in one cycle round after round at full stream rate and at line
rate while both interlinks bring in frames of other nodes, and every frame
that left on an interlink then comes back on the other one, where each copy
of an edge frame must be removed as an own frame.

Coverage and cover points
-------------------------

``make coverage`` runs the top-level tests again on a build with Verilator's
line and branch coverage and merges the data of every run. The target is 90%
of the RTL's lines and branches, with any excluded line listed in
``dv/coverage_exclusions.txt`` together with its reason (there are none
today). The test plan's cover points are cover properties in
``dv/top/tb_cover.sv``, bound into the top level, and every one of them must
be reached:

* the shortest and the longest frame of the default maximum length
* every drop reason, and no drop
* every pool a cell is charged to, and a refused cell
* a pair entering XOFF, and pause released
* a table miss, a duplicate with no destination left, a duplicate that still
  serves a port, an own frame, a stash entry, and two lookups two cycles
  apart (a stash overflow needs keys that collide in all four sub-tables, so
  it is reached in ``tb_ddt`` instead)
* the abort beat, a flushed frame, a broadcast enqueue, each VLAN mode on a
  sending port, frames sent in PRP and in HSR mode
* a reset while a frame is arriving

Mutants
-------

``dv/mutants/mutants.tsv`` lists 30 deliberate one-line test bugs, drawn once
with ``shuf`` from the RTL lines of all units, half in control logic, each with
the test that must catch it. ``scripts/mutants.py run`` applies each to a copy
of the tree and runs its test. A build error or a wall-clock time-out is not a
kill. The mutants of the buffer manager, the duplicate discard table and
admission run against their unit testbenches, except the waived m25, and the
others against one top-level test file each. The copies are built with ``-O0``,
which compiles several times faster. ``make mutants`` runs all 30 in CI. When a change to the
RTL removes a drawn line, its row leaves the table and a new draw adds a
replacement of the same kind. A survivor gets a new test, or a proof of
equivalence by eqy (its config sits beside the table), or, for at most two
rows, a waiver with its reason in the table's note column.

Gate-level checks
-----------------

``make gate`` runs the synthesized netlist from X in Icarus through reset and
the table clear, and runs three top-level tests on it in Verilator. The gate
note describes both, what they show and their figures. It runs with
``make pnr``, outside CI.

Formal and Murphi
-----------------

The proofs are described in the formal note and the Murphi models in the
duplicate discard design note. ``make formal`` runs in CI. ``make model`` runs
outside it.
