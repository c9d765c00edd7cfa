# Kaifeng-TM

Kaifeng-TM is a ten-port, 1 Gb/s per port shared-buffer traffic manager for a
substation-automation Ethernet switch, written in SystemVerilog for one 80 MHz
clock on IHP SG13G2. Eight edge ports and two redundancy interlinks share a
256 KiB cell buffer. Each egress port has eight queues. GOOSE and Sampled
Values are lossless classes backed by 802.1Qbb pause, and a 4,096-entry
duplicate discard table handles HSR and PRP.

```
            ingress x10                                          egress x10
 AXI4-S  +-------------+  sof/cell   +-----------+   alloc   +-------------+  AXI4-S
 ------->| kf_ing_port |------------>| kf_admit  |---------->|             |------->
         |  parse      |  words      +-----------+   PFC     | kf_egr_port |
         |  classify   |------+            ^  o_pause_req    |  read       |
         |  pack       |      v            |                 |  edit       |
         +-------------+  +---------------------------+      +-------------+
               |          |        kf_buf_mgr         |<---------| words, links,
               | desc     | banks, free lists, links, |          | metadata,
               v          | metadata, ref counts,     |          | release
         +-------------+  | free engine               |          |
         | kf_eof_pipe |->+---------------------------+   +-------------+
         | merge, seq, |--------- enqueue ------------->  | kf_queue_mgr|
         | hold-off    |<--> kf_ddt (table, stash)       | kf_sched x10|
         +-------------+                                 +-------------+
   APB4 <-> kf_regs, kf_stats (configuration, counters, interrupt)
```

## Features

- AXI4-Stream ingress and egress per port, 32 bits at the core clock, with a
  start bit and an error bit on ingress and an abort bit on egress.
- Parser for 802.1Q, HSR tag and PRP trailer, programmable GOOSE, SV and PTP
  EtherTypes, trust and default priority per port, priority-to-class table.
- 2,048 cells of 128 bytes in two single-port banks, with the words of
  each cell alternating banks, a word read and a word write or two word
  writes per cycle, urgent and then lossless reads oldest first, frames
  stored once for every destination.
- Egress word reads turn urgent on a 1 Gb/s line schedule, word 0 of every
  frame included, so a frame that a port has taken is not held off by the
  reads of other ports, and a frame that has started at a 1 Gb/s MAC gets its words whatever the
  other ports read.
- Admission with guaranteed pools per class, a shared pool with dynamic
  per-queue thresholds and a headroom pool. PFC per (port, class) pair with
  XOFF and XON, a per-port class-to-priority map, interlinks that never pause.
- Duplicate discard for PRP and HSR: four hashed sub-tables of 256 four-way
  sets and a 32-entry stash, exactly one delivery for copies in the same or
  adjacent cycles, aging, own-frame removal, hold-off after reset. Every
  operation writes only the entry it changes, through the SRAM bit mask.
- Every frame is handled wholly in the redundancy mode of its first beat,
  so a `RED_CTRL.MODE` write never splits a frame.
- Strict priority for lossless classes and deficit round robin with byte
  quanta of at least 1,024 below them, pause per queue, flush of a disabled
  port. A port
  takes its next frame only in the last 8 bytes of the frame it sends, so a
  lossless frame waits behind at most one frame.
- Egress editing: 802.1Q keep, tag, strip and PCP remark, HSR tag and PRP
  trailer insertion with the node sequence number, stripping toward the edge,
  padding to 60 bytes, or to 66 with an inserted HSR tag.
- APB4 registers with a C header (`sw/kf_tm_regs.h`), per-port and per-class
  counters, one interrupt.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL, one folder per unit, file list `rtl/kf_tm.f` |
| `dv/top/` | top-level testbench with MAC models and its Python runner |
| `dv/model/` | Python transaction-level reference model |
| `dv/tests/` | pytest top-level tests and the register header check |
| `dv/unit/` | unit testbenches of the buffer manager, the duplicate discard table, admission and the statistics counters |
| `dv/murphi/` | Murphi models of the duplicate discard protocol and pipeline |
| `dv/formal/` | SymbiYosys harnesses at reduced sizes |
| `dv/mutants/` | table of deliberate test bugs used to check the tests |
| `doc/` | specification (`interface.rst`), microarchitecture, design notes, review table |
| `syn/` | OpenROAD flow configuration, SDC and report reader |
| `sw/` | register header |

## Running

The test command is `make test`. The tests marked `long` run for a minute
or more each and can be left out with `make test PYTEST_ARGS='-m "not long"'`.
The top-level tests run in parallel workers (pytest-xdist), half as many
as `JOBS`, which defaults to the number of cores. CI runs `bash .ci/run`,
which installs tshark and Python's venv module from the distribution, puts
scapy, pytest and pytest-xdist into a virtual environment under `build/venv`
(`make venv`, which the Python targets make on their own) and then runs
`make lint elab test mutants formal coverage`. On eight cores with an empty
HOME on a clean clone, beside two layout runs, a synthesis run and a
gate-level run, the whole of it took 47 minutes.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang `-Wextra` on the top level, Verible format of every RTL file |
| `make elab` | Yosys reads the design and checks for latches, loops, undriven and multiply driven nets |
| `make test` | unit testbenches, register header check, all top-level pytest tests |
| `make formal` | every SymbiYosys proof |
| `make coverage` | the top-level tests on a coverage build, line and branch figures against 90% |
| `make mutants` | all 30 mutants, each against its test |
| `make model` | the Murphi models (outside CI) |
| `make synth` | full-size synthesis and timing on IHP SG13G2 (outside CI) |
| `make pnr` | layout of every unit on IHP SG13G2 (three past 40,000 cells at a reduced size), routed and timed at both corners, then `make gate` (outside CI) |
| `make gate` | gate-level checks of the `make synth` netlist: reset from X in Icarus, top-level tests in Verilator (outside CI) |

Tools: Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys, rumur,
the OpenROAD flow with the IHP SG13G2 kit, the distribution's Python 3.13
with scapy, pytest and pytest-xdist in a virtual environment,
and tshark.

## Measured results

Figures from the last runs of the named targets on this tree. The target
column is the requirement.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Line rate, ten ports, every size 64 to 1,522 bytes with FCS, all ports started in one cycle | no loss | 29,180 frames, 0 lost, no ingress stall, 1.0000 Gb/s per port, with the 8-byte pick window | `make test` (`test_line_rate_sweep`) |
| One egress oversubscribed 9-to-1 by best effort, lossless bursts up to the budget | no lossless drop | 0 of 76 lossless frames lost (66-cell bursts from three pausing edge ports against `HEAD_PAIR` 68, 30 cells from a ring port against its guaranteed pool of 32), with `SHARED_SIZE` at 704 and at 120, pause asserted and released | `make test` (`test_oversubscribed_lossless_bursts`) |
| Target 2 with the pause loop closed: nine sources 9-to-1 onto one egress port at line rate, GOOSE and SV from four pausing edge ports, 32-cell bursts per class from the interlinks, PFC partners reacting after 2,749 cycles, an egress partner pausing priorities 0, 5 and 6 | no lossless drop | 21,892 frames, 0 of 6,592 lossless frames lost, pause asserted and released on all eight pairs (34 to 37 times per class 5 pair, 112 to 120 per class 6 pair), at most 48 cells per pair arriving in one pause episode against `HEAD_PAIR` 68. In 355 egress pause spans, 21 frames of a paused class started after the pause rose, each taken before the rise with no other frame ahead of it | `make test` (`test_sustained_oversubscription`) |
| The same load with partners reacting after 8,247 cycles, three response delays | lossless drops, counted | 44 class 5 frames dropped, each counted in `DROP_CLASS` and `DROP_ADMIT` | `make test` (`test_late_partner_drops_lossless`) |
| Lossless multicast to three ports under the same load, one destination paused for 60,000 cycles | no lossless drop | 774 copies, 0 lost, the 3 frames held for the paused port sent after the release, no copy started there that was not picked before the pause | `make test` (`test_multicast_one_partner_pauses`) |
| Headroom per pair, sixteen pairs at once, with partners that stop 2,749 cycles after the request rises and send the densest pattern of the 4,358 byte times counted from the cell that enters XOFF (28 frames of 129 bytes, then a maximum-size frame) | no lossless drop at `HEAD_PAIR` 68 and `HEAD_SIZE` 1,088, request within 40 cycles of that cell | 68 cells per pair arrive after XOFF: no drop at 68 (1,088 cells held), 16 frames dropped at 67. Maximum-size frames only: 36 cells, no drop. The request rises 12 to 21 cycles after the first beat of the cell that enters XOFF | `make test` (`test_headroom_limit`) |
| Line rate with every quantum at `QUANTUM_MIN` (1,024 bytes), ten ports, 64- and 1,518-byte frames over six best-effort classes, egress ports taking in step or freely, and 1,533-byte frames of one class | no loss | 1.0000 Gb/s on every egress port in all four runs, no ingress stall; 390 frames per run checked against a 1 Gb/s MAC's first-beat deadline, none late, 100 to 160 of them after a take that needed two round-robin passes | `make test` (`test_quantum.py`) |
| Duplicate discard with the table 75% occupied | no duplicate, no false discard | 3,072 live entries, 3,000 second copies: 0 duplicates, 0 false discards, 0 stash overflows | `make test` (`tb_ddt`, `test_occupancy`) |
| Lossless frame to an idle port, last byte in to first byte out | 40 cycles | 21 to 25 cycles; 22 in the plan's worst case (redundant GOOSE to nine ports meeting nine best-effort frame ends). The same with byte-paced (`mac`) ingress | `make test` (`test_idle_port_latency`, `test_worst_case_latency`) |
| GOOSE frame to idle port 7 behind frames of its port that wait for own post credits: seven edge ports send 9, 12 or 30 rounds of 60-byte frames to the interlinks at the full stream rate in HSR mode | 40 cycles | 21 cycles to port 7 alone, 22, 22 and 25 to port 7 and the ring after 9, 12 and 30 rounds | `make test` (`test_lossless_behind_post_wait`) |
| Lossless frame to idle port 7 from an edge port whose frames wait for own post credits, seven other edge ports sending 12 rounds to the interlinks at the full stream rate: behind a parked best-effort frame of its class (class 4 made lossless in between), or an SV frame behind a parked GOOSE frame for the ring while GOOSE frames of the other seven ports wait for credits too | 40 cycles | in order behind the parked frame of its class, 8 cycles after that frame left port 7; SV frame 37 cycles | `make test` (`test_lossless_meets_parked_frame`) |
| Three GOOSE frames from edge ports 0, 1 and 2 to the ring and to idle ports 5, 6 and 7, ending in one cycle, each behind two frames of its port for the ring that wait for own post credits, after eight edge ports sent 10, 14 or 20 rounds of 60-byte frames to the interlinks at the full stream rate in HSR mode, at eight offsets in the round | 40 cycles | at most 30, 29 and 38 cycles after 10, 14 and 20 rounds. Not met with both interlinks bringing peer frames at the full stream rate: up to 43 cycles after 6 rounds and 57 after 10 rounds, some GOOSE frames then behind three frames | `make test` (`test_goose_behind_parked_frames`) |
| GOOSE frame to idle port 7 behind a full park, all eight edge ports sending 60-byte frames to the interlinks at the full stream rate in HSR mode, at four offsets, while ports 1 to 7 send 0, 2, 6 or 12 rounds of GOOSE frames to the ring | 40 cycles | 21 cycles with and without the GOOSE load of the other ports | `make test` (`test_goose_behind_full_park`) |
| GOOSE frame X from port 7 to interlink 8 and idle port 1, nothing of its port ahead, ending while ports 0 to 6 each have frames for interlink 9 waiting for own post credits (after 20, 24, 28 or 32 rounds of 60-byte frames at the full stream rate in HSR mode) and a 300-byte GOOSE frame to port 7 coming in | 40 cycles | 22 to 23 cycles with the table serving posts alone and with a peer frame on interlink 9 every 15 cycles. At a read of `NODE_SEQ` 3 cycles after X's last beat every sender still had frames without a number | `make test` (`test_goose_behind_promoted_heads`) |
| HSR GOOSE frame G from interlink 8 to idle port 1 right behind a best-effort HSR frame B, while all eight edge ports each have a frame for interlink 9 waiting for a credit at the park head, six best-effort frames and a GOOSE frame behind it (after 17 rounds of 60-byte frames), B starting at six offsets | 40 cycles | 21 to 27 cycles at all six offsets, B 22 to 38 cycles after its own last byte | `make test` (`test_interlink_goose_behind_promoted_ports`) |
| Lossless frame to a busy port | one maximum-size frame | 376 cycles, 381 with byte-paced (`mac`) ingress, limit 426 | `make test` (`test_busy_port_latency`) |
| Lossless frame to an idle port, ten 65-byte lossless frames ending in one cycle while eight busy ports pick their next frames together | 40 cycles | first cells split over both banks: 33 to 36 cycles to idle port 1 over the nine sources, 32 to 34 to port 0. All ten first cells in one bank: 32 to 36 cycles to idle port 1, 34 to 35 to port 0, over both banks and the nine sources. With byte-paced ingress (`mac`), split: 28 to 37 cycles to port 1, 28 to 37 to port 0. In one bank: 32 to 36 cycles to port 1, 32 to 36 to port 0. In all 54 sets every frame to a busy port is taken by the first pick window that opens more than 31 cycles after its last byte in | `make test` (`test_idle_port_pick_collision`, `test_idle_port_pick_collision_one_bank`) |
| Lossless frame to an idle port, every port idle: ten 65-byte GOOSE frames, one from each port to another, first and last beats in one cycle, random destinations, 200 rounds per set, with the ten first cells split over both banks, all in bank 0 or all in bank 1 | 40 cycles | At 1 Gb/s ingress and egress, with the ingress beats spread over the wire time or handed over once their bytes are in: 23 to 37 cycles split, 21 to 35 in bank 0 and in bank 1. At the full AXI rate both ways: 25 to 39 cycles split, 23 to 37 in bank 0 and in bank 1 | `make test` (`test_ten_idle_ports`, `test_ten_idle_ports_one_bank`) |
| Ten single-cell GOOSE frames ending in one cycle, to idle ports 0 and 1 and to eight busy ports, every first cell in the bank where the busy ports start their next frames | 40 cycles to an idle port, one maximum-size frame (1,038 cycles) to a busy port | 32 cycles to the idle ports, 139 to the busy ports, no gap at a 1 Gb/s MAC, with `line` and with byte-paced (`mac`) ingress | `make test` (`test_read_review.py::test_held_word_one_bank`) |
| Lossless frames on random rounds: up to ten ending in one cycle, all in one bank or spread, 60 to 1,522 bytes, multicast GOOSE, copies of redundant frames, best-effort load on every port, pause on best-effort priorities, off, PRP, HSR and both in turn, register writes in flight; 12 runs of 20 rounds, and the 6 runs of the first seed again with byte-paced (`mac`) ingress | 40 cycles to an idle port, one maximum-size frame (1,038 cycles) to a busy port | 30 to 35 cycles to idle ports, 725 to 928 to busy ports, at most 18 cycles after the frame ahead. With `mac`: 29 to 34 cycles to idle ports, 768 to 931 to busy ports, at most 18 cycles after the frame ahead | `make test` (`test_lossless_latency_random`) |
| Lossless frames to idle ports during and right after full-rate bursts on all ten ports, in and out: 65-byte GOOSE frames inside, at the end of or behind each port's burst of 64- to 256-byte frames, 80 rounds a run, the load counted from the beats logged at the ports | 40 cycles while the ports ask for at most two words a cycle over any 64 cycles | Short bursts (3 runs, worst 64-cycle window 1.17 to 1.20 words a cycle): 23 to 29 cycles. Longer bursts (6 runs, worst window 1.90 to 1.96 words a cycle): 23 to 29 cycles | `make test` (`test_load_span.py::test_full_rate_bursts`) |
| Lossless frames to idle ports under full-rate streams: seven ports send best-effort frames to each other at the full rate both ways, and 65-byte GOOSE frames go to the three idle ports, from those ports or from inside a busy port's stream, 80 rounds a run, the load counted as above | 40 cycles while the ports ask for at most two words a cycle over any 64 cycles | 4 runs, worst window 1.998 words a cycle: 23 to 27 cycles, from idle and from busy sources alike | `make test` (`test_load_span.py::test_full_rate_background`) |
| Ten 65-byte lossless frames ending in one cycle in one bank, two of them copies of one redundant GOOSE frame | 40 cycles | 33 cycles without frames ahead, in PRP and in HSR, with `line` and with byte-paced (`mac`) ingress. With a best-effort frame ahead on every port: 30 to 31 cycles after reset and 38 over a sweep of the pick period with `line` pacing, 28 and 38 with `mac`. In every set, frames to busy ports are taken by the first pick window more than 31 cycles after their last byte in | `make test` (`test_idle_port_pick_collision_twin`, `test_lossless_after_best_effort`, `test_lossless_after_best_effort_sweep`) |
| Lossless frame to a busy 1 Gb/s port while eight idle full-rate ports read 1,518-byte lossless frames | one maximum-size frame: 1,038 cycles | 841 cycles | `make test` (`test_busy_port_lossless_reads`) |
| Lossless frame to a busy port behind a best-effort frame that the port took in its pick window while nine full-rate ports read queued lossless frames, at a 1 Gb/s MAC and at a full-rate MAC | one maximum-size frame: 1,038 cycles | 348 cycles at 1 Gb/s, 310 at the full rate | `make test` (`test_starved_best_effort_line`, `test_starved_best_effort_full`) |
| No gap inside a frame at a 1 Gb/s MAC (`tready` high, `tvalid` low) | none | none in the 581 top-level tests, each of which checks every 1 Gb/s egress MAC, among them `test_start_reads.py`, which aims nine word 0 reads of idle ports at the word 1 read of a frame on the wire | `make test` |
| No gap inside a frame at a 1 Gb/s MAC while the reads of the other ports turn urgent, every egress MAC at 1 Gb/s, load counted from the beats logged at the ports | none | none in 204,413 frames over the 34 runs of `test_continuity.py`, at most 1.92 words a cycle asked in any 64 cycles. Idle port 0 strips 4, 6 or 10 bytes of a frame that ends at every offset of the pick period of nine busy ports in step, with `line` and `mac` ingress pacing, alone or with lossless writes at the full stream rate from other ports around its take, among them the two runs that showed a gap before the early word 1 read (a 64- or 65-byte frame stripped of both tags while seven ports wrote 65-byte GOOSE frames whose first cells share a bank) | `make test` (`test_continuity.py`) |
| Lossless frames to idle 1 Gb/s ports right behind full-rate writes: ten 64- to 128-byte GOOSE frames end in one cycle behind whole-word best-effort or SV frames on all ten ingress ports, two or three idle egress ports a round, 40 rounds per run, first cells in one bank or split | 40 cycles while the ports ask for at most two words a cycle over any 64 cycles | 36 cycles at most with best-effort frames ahead and all first cells in one bank, 35 with them split, 35 and 39 with SV frames ahead in one bank and split, at most 1.80 words a cycle asked in any 64 cycles, no gap at a 1 Gb/s MAC | `make test` (`test_continuity.py::test_full_rate_writes`) |
| Lossless frame V of interlink 9 to idle port 7 granted its first cell last: ten untagged GOOSE frames end in one cycle behind full-rate writes on all ten ingress ports, seven busy 1 Gb/s ports taking SV frames just before, V's word 0 in the bank of their first reads, 57 rounds over their pick period, V started with the others or one or two cycles after them | 40 cycles while the ports ask for at most two words a cycle over any 64 cycles | 29 to 36 cycles in the 82 rounds that reach the case, 40 at most over all 171, at most 1.87 words a cycle asked in any 64 cycles, no gap | `make test` (`test_continuity.py::test_full_rate_writes_last_grant`) |
| No cycle with `tvalid` low inside a frame at a 1 Gb/s MAC, counted in every cycle and not only at the MAC's takes, for a frame to idle port 0 whose edit strips a VLAN and an HSR tag while nine busy ports take, 114 rounds per run over their pick period, best-effort and lossless backlogs, `line` and `mac` ingress pacing | none | not met. None in the 342 rounds of `test_strip_start_every_cycle`, at most 0.68 words a cycle asked in any 64 cycles. The same check in the 18 runs of `test_strip_start_nine_busy` finds one cycle low in `both-best-mac-held`, 12 cycles after the first beat, in which the MAC took no beat (Known issues) | `make test` (`test_continuity.py::test_strip_start_every_cycle`, `test_strip_start_nine_busy`) |
| 60-byte GOOSE frame stripped of both tags at idle 1 Gb/s port 5 right after it flushed eight frames with `TX_EN` clear while seven full-rate ports ended 1,518-byte frames, 50 rounds | no gap, every frame sent or flushed once, `FREE_CELLS` 2,048 after | no gap in every-cycle checks, 21 cycles at most to the idle port, 7 to 67 cells of sent frames still unreturned when the GOOSE frame was queued, `FREE_CELLS` 2,048 | `make test` (`test_continuity.py::test_early_word_release_wait`) |
| A 1 Gb/s port sending while eight ports flush: ports 1 to 8 flush ten 1,518-byte frames each together while port 0 sends forty 60-, 64- or 100-byte frames from interlink 9, every egress MAC at 1 Gb/s, `tvalid` checked in every cycle | no gap | none in the three runs, at most 1.06 words a cycle asked in any 64 cycles | `make test` (`test_flush.py::test_send_beside_flush`) |
| Lossless frame to an idle port whose `TX_EN` is set again while its flush may still run: a 64-byte GOOSE frame ending 0 to 3 cycles after the write, 40 to 315 cycles after nine ports began flushing 72 frames of 1,518 bytes, and in random rounds 20 to 320 cycles after two to five ports flushed their copies of multicast bursts | 40 cycles | 21 cycles in all 12 rounds, 22 at most in the 72 random rounds | `make test` (`test_flush.py::test_enable_after_flush`, `test_enable_random`) |
| Lossless frames whose last byte opens a new cell: ten 129- or 257-byte GOOSE frames ending in one cycle, to ten idle ports, or with eight busy ports picking together, byte-paced and at the full AXI rate, first cells split or in one bank | 40 cycles | not met at the full AXI rate in the collision runs: up to 44 cycles with 129-byte frames in one bank, 41 to 42 with 257-byte frames, 41 in one twin run. The ten-idle-port runs and every byte-paced run meet it (Known issues) | `make test` (`test_idle_ports.py::test_ten_idle_ports_open_cell*`, `test_open_cell.py`) |
| Lossless frame to a busy port that becomes eligible around the port's next pick, swept over the end of the frame in progress | one maximum-size frame: 1,038 cycles at 1 Gb/s, 424 at full AXI rate | 1,019 to 1,024 cycles at 1 Gb/s, 406 to 407 at full AXI rate. With the lossless frame's MAC at byte (`mac`) pacing: 1,021 to 1,024 and 406 to 407 | `make test` (`test_busy_port_pick_ahead`, `test_pick.py`) |
| RTL line and branch coverage, top-level tests | 90% | 99.4% of lines, 99.3% of branches, 34 of 34 cover points of the test plan reached | `make coverage` |
| Proofs at reduced sizes | pass | 12 of 12 tasks: scheduler wait bound and free list unbounded, buffer cells and counts bounded at depth 13 to 19, duplicate discard exactly-once bounded at depth 20 | `make formal` |
| Murphi models of the duplicate discard | no error | 642,072 and 9,837,841 states, no error | `make model` |
| Layout of every unit on IHP SG13G2, routed, both corners, after extraction | every net routed, no router DRC violation, no negative setup or hold slack | not met. With the current SDC `kf_regs`, `kf_stats`, `kf_queue_mgr`, `kf_sched`, `kf_admit` (five ports) and `kf_ddt` (eight stash entries) pass on their final RTL, 0 DRC and 0 unrouted nets, worst setup +0.308 ns slow, worst hold +0.100 ns slow and +0.036 ns fast, worst input hold +0.100 ns slow and +0.136 ns fast. Both ingress and both egress ports passed on the RTL before the lossless write promotion and the early word 1 read, and `kf_eof_pipe` missed hold at the fast corner by less than 1 ps on one endpoint on the RTL before the lossless wait flag. `kf_buf_mgr` (five ports) has not got through global route in two runs (`doc/layout.rst`) | `make pnr` |
| All 30 mutants | killed, or proved equivalent, at most two waived | 27 killed, 1 proved equivalent with eqy (m03), 2 waived (m25, m35). m13 left the table with its line, and m37 was drawn in its place | `make mutants` |
| Synthesized netlist from X in Icarus, idle inputs | every control output known after reset | known from the first cycle after reset through the table clear and 500 cycles past it | `make gate` |
| Top-level tests on the synthesized netlist | one test passes | 3 of 3 passed (`test_unicast_full_rate`, `test_forward_mask`, `test_copies_same_cycle[prp]`), on the synthesis netlist and on the netlist after the floorplan step, both of the `make synth` run at commit f3fd77a | `make gate` |
| Full-size synthesis on IHP SG13G2, timed after the floorplan step | 80 MHz | at commit f3fd77a: 597,183 instances (631,848 in the synthesis netlist), 70 SRAM macros, 24.94 mm² (macros 15.02 mm²); worst setup slack +3.053 ns slow, +6.509 ns fast, from a cell buffer macro into its capture flop; hold -0.942 ns at SRAM inputs before the clock tree | `make synth` |

## Known issues

A failing test of a known issue is listed in `dv/tests/known_failures.txt`
with the kind of miss it may show (`latency` for target 4, `stall` for an
ingress port below line rate, `continuity` for `tvalid` low inside a frame
in a cycle in which a 1 Gb/s MAC takes no beat). It must fail with that miss alone, so any
other problem it finds, or a pass, fails `make test`
(`doc/verification.rst`).

- `make pnr` has not passed. With the SDC as it is now (minimum input
  delay 0.12 ns) `kf_regs`, `kf_stats`, `kf_queue_mgr`, `kf_sched`,
  `kf_admit` (five ports) and `kf_ddt` (eight stash entries) pass on their
  final RTL, with 0 DRC violations and 0 unrouted nets, worst setup
  +0.308 ns slow (`kf_sched`) and worst hold +0.100 ns slow (`kf_stats`)
  and +0.036 ns fast (`kf_queue_mgr`). The others have no passing layout
  of their final RTL:
  - Both ingress ports and both egress ports passed on the RTL before the
    lossless wait flag, the lossless write promotion and the early word 1
    read, and were not laid out again. The egress ports have since changed
    again (flushed releases).
  - `kf_eof_pipe` on its final RTL (b7edc12, die of 1,250 um) routes with 0
    DRC violations and 0 unrouted nets and meets hold (+0.120 ns slow,
    +0.017 ns fast), but misses setup at the slow corner by 0.507 ns on 53
    endpoints, from input `i_desc` into the park entries of the merge. It
    now has 46,591 cells, past the 40,000 of one flow run.
  - `kf_buf_mgr` at five ports has not got through global route in three
    runs. The third, from b7edc12 with a placement density of 0.40 (its
    macro placement kept at 0.65), still overflowed, with 10,469 to 19,827
    overflowing gcells listed in its congestion reports after 5 to 25 extra
    iterations, and had not ended when this tree was committed. A run to
    global route alone on a die of 5,000 um instead of 4,200 um, with 10
    extra iterations, ended with 229 overflows, the first figure near
    routable. None of these is on the RTL with the flushed releases
    (`doc/layout.rst`, Buffer manager).

  `kf_admit`, `kf_ddt` and `kf_buf_mgr` are laid out at a reduced size
  (five ports, eight stash entries, five ports), as the requirements allow
  past 40,000 cells (`doc/layout.rst`).
- The port clock takes the fast corner's mean insertion delay, so input setup
  at the slow corner stays optimistic by the difference of the two means
  after extraction (0.25 ns in `kf_sched`, 0.33 ns in `kf_eof_pipe`,
  0.41 ns in `kf_admit`, 0.45 ns in `kf_stats`, 0.68 ns in
  `kf_queue_mgr`). Paths between units are checked only as port
  budgets, and the top level is not laid
  out.
- Hold is negative (-0.942 ns at the slow corner) at the inputs of the SRAM
  macros in the full-size synthesis, before there is a clock tree.
  `make synth` reports it and leaves it to the layout flow's hold repair.
- A byte-paced ingress MAC (`mac` pacing) hands each beat over once its bytes
  are in, which leaves the design fewer cycles before the last beat than the
  default `line` pacing, which spreads a frame's beats over its whole wire
  time. Every target 4 test that sends a lossless frame to an idle port, or
  sweeps one over a busy port's pick, runs with `mac` ingress pacing beside
  its own pacing (`line` or the full AXI rate), except those named here. The
  random rounds of `test_latency_random.py` run `mac` on their first seed
  only, `test_mixed_rate.py` on one run and `test_lossless_behind_post_wait`
  at 12 rounds only. The load of `test_load_span.py` and the parked frames of
  `test_lossless_meets_parked_frame` need the full AXI rate, so they have no
  `mac` variant, and neither has `test_mixed_rate_reset`.
  `test_busy_port_lossless_reads`, `test_starved_best_effort_line` and
  `test_starved_best_effort_full` run without one too. They check a busy port
  only against one maximum-size frame, with their worst waits 197 cycles or
  more under it, and a different pacing moves a last beat by a few cycles.
- The eligibility bound of the specification (a lossless frame in its
  queue at most 31 cycles after its last byte in) is not observed at the
  ports directly. The collision tests of `test_targets.py` and the directed
  rounds of `test_latency_random.py` see it at busy 1 Gb/s ports: a
  lossless frame must leave ahead of any frame that its port took in a
  pick window opening more than 31 cycles after its last byte in. The
  window is bounded from the egress beats of the frame in progress, so a
  late entry shows only where a busy port opens a window after the 31
  cycles and before the entry. The other tests check the bound only
  through the 40-cycle bound at idle ports.
- The frame continuity rule of the specification is not covered at a frame
  start when the read of word 1 waits for a holding buffer. The reader asks
  for word 1 in the cycle after the ready of word 0, before the metadata is
  in, and on an idle port the read is urgent from then on. Behind nine older
  urgent reads it is ready exactly when a 1 Gb/s MAC needs it for a frame
  whose edit strips 10 bytes (Read priority budget in the microarchitecture
  note). When word 1, or an older read of its bank, also waits for the
  drains of a holding buffer, the bound is 9 cycles longer than the margin
  with 10 bytes stripped and 1 cycle longer with none stripped, and this
  case has not been aimed at by a test. Two held reads in a row of one
  frame, each behind nine urgent reads, are not ruled out either.
  `test_continuity.py::test_strip_start_nine_busy` found a gap before beat 5
  in its `both-best-mac-held` and `both-best-line-held65` runs (cycles 27,433
  and 13,725) while word 1 was still asked for only once the frame was
  active. In neither was a word held: word 1 was simply raised a cycle after
  the word 0 reads of nine busy ports and came ninth. All 34 runs of the
  test now find no gap.
- Target 4 is met in `test_continuity.py::test_full_rate_writes` with one
  cycle to spare (39 cycles with SV frames ahead and split first cells), but
  the microarchitecture note does not show the bound by hand for lossless
  frames that end together right behind full-rate writes on every port. The
  words ahead of a lossless frame in its port are written as lossless, and a
  lossless read that is not urgent gives every other cycle of its bank to a
  backlog of lossless writes, but added up in the worst order the writes of
  ten such frames, while busy ports refill their word FIFOs from lossless
  frames, take more than the 40 cycles allow (Full-rate writes ahead in the
  microarchitecture note).
- The design review of the lossless write promotion, the lossless read
  put-off and the early word 1 read (`doc/design_review.rst`, last section)
  found by hand that:
  - target 4 can be missed behind full-rate writes within the load of the
    specification. An SV frame to an idle port, ending with nine other
    lossless frames right behind best-effort writes on all ten ports while
    seven busy ports read SV frames, has its last word written about
    L + 28, is in its queue about L + 36 and leaves about L + 45;
  - a frame whose edit strips three beats, with word 1 behind nine older
    urgent reads, reaches its FIFO one cycle after a 1 Gb/s MAC takes
    beat 4, a gap inside the frame;
  - the note does not say whether the early word 1 read of a 60- to
    64-byte frame, which is also its last word, waits for room in the
    release FIFO, and either answer can leave a gap or lose a release
    behind twelve waiting releases.
  None of these is fixed. Tests aimed at each
  (`test_continuity.py::test_full_rate_writes_last_grant`,
  `test_strip_start_every_cycle` and `test_early_word_release_wait`) pass,
  but the first leaves its idle port exactly at the 40 cycles in some
  rounds and the bound is still not shown by hand. The second fault is
  seen in `test_continuity.py::test_strip_start_nine_busy[both-best-mac-held]`
  once `tvalid` is checked in every cycle of a frame: at idle port 0,
  whose edit strips both tags, `tvalid` is low for one cycle 12 cycles
  after the first beat (cycle 132,509), while seven ports write 65-byte
  GOOSE frames around the take. The MAC takes no beat in that cycle, so
  the testbench's gap check, which counts only cycles in which the MAC
  asks for a beat, does not report it. The test is listed as a known
  failure of kind `continuity`. No gap that a MAC sees has been found.
- A frame whose last byte opens a new cell asks for that cell only with
  that byte, and the cells of ten such frames are granted one a cycle, so
  the last frame's final word is written about 14 cycles after its last
  beat. Ten 129- or 257-byte GOOSE frames ending together at the full AXI
  rate, with eight busy ports picking in the same cycles, leave the idle
  ports up to 44 cycles after their last byte in, against the 40 of target
  4 (`test_open_cell.py`, 11 runs listed as known failures of kind
  `latency`). The open-cell runs of the collision tests use three of the
  nine sources to keep the suite's run time. Asking for the cell ahead of
  need was tried and its design review found a lossless drop within the
  burst budget, so it is not in this tree.
- The design review of the flushed releases (`doc/design_review.rst`,
  Flushed releases) gave three faults, all fixed in the RTL and the note.
  The bound of the first, a port re-enabled while the metadata read of a
  frame it flushed waits, is derived by hand and not measured. The second,
  a full-rate MAC beside long flushes, is checked only at the buffer
  manager (`tb_buf`, `sent_backlog_beside_flushes`), which does not drive
  the ports' link reads. Their top-level tests are not written.
- The testbench applies a `PORT_CTRL` write that lands while an ingress
  frame of the same port is arriving only after that frame, `TX_EN`
  included, so the random flush rounds never set `TX_EN` on a port that is
  sending.
- The load of the `test_load_span.py` tests is counted from the beats logged
  at the ports, and an egress frame with a gap inside counts at its worst, so
  the true load is at most the figure given.
- The model has no timing. It sends a frame to a running reader in the step
  that stores it, so it never holds the cells of frames still arriving or
  being read, and it cannot say which frames find the pools full while
  readers run. Sources that ignore pause are therefore checked against the
  model only with held or paused readers
  (`test_pause_overrun.py::test_sources_ignore_pause`), where the design
  keeps and drops exactly the frames the model does. With slow readers
  (`test_sources_ignore_pause_slow_readers`) the test checks only that every
  loss is counted in `DROP_ADMIT` and `DROP_CLASS`, that the partner that
  honours pause loses nothing and that the block drains. A run outside the
  suite with nine sources at the full stream rate into nine 1 Gb/s readers
  lost two lossless frames from each interlink where the model lost none.
  The specification drops a frame when no pool has room for its next cell,
  and the log shows at least 648 to 732 cells of whole frames waiting at
  those drops, against 768 in the shared pool and the two lossless
  guaranteed pools, which are all that an interlink's lossless frames can
  use. This was not decided exactly.
- With a MAC that takes a beat every cycle, the pick window leaves a gap of
  about 5 to 7 cycles between frames. Line rate holds.
- The waived mutants m25 and m35 add a loop pass past the end of a vector.
  m25 is equivalent at the ports but not inside its module. m35 reads a bit
  past the grant vector, which reads as zero in simulation and is undefined
  in synthesis.
- The coverage figure comes from the top-level tests only; the unit
  testbenches are not instrumented.
- The Murphi pipeline model is cut to one sub-table of one two-way set, a
  two-entry stash and five keys to finish in five minutes. A run from a full
  table with three lookups did not finish and was cut to two
  (`doc/ddt.rst`).
- The duplicate discard proof is bounded at depth 20 and assumes the stash
  never overflows. The buffer manager proofs are bounded (depth 13 to 19 at
  4 and 8 cells); unbounded attempts did not close in ten minutes. Their
  harness ties off word reads and writes, so the two write lanes, the
  lossless holding buffers and the oldest-first order are checked only by
  assertions and `tb_buf` in simulation.
- The word read arbiter cannot favour ports whose egress FIFO is empty, as
  the plan asked, because the buffer manager does not see the FIFOs. Reads
  are lossless first, oldest first among them, then round robin.
- `test_reset_accounting` allows the drop count before reset to differ from
  the model by one frame per source port, because threshold decisions count
  the cells of frames still arriving on other ports, which the model cannot
  see. The fill after reset must match the fill after power-on exactly.
- `test_headroom_limit[worst-67]` shows its drop only because the pause
  request rises at least about 6 cycles after the first beat of the cell that
  enters XOFF. A design that met the 40-cycle bound with an earlier rise
  would fail that case without breaking the specification.
- The egress pause check of the pause-loop tests counts the bytes of frames
  sent after the rise, not the stored words of the frames picked before it,
  which is looser than the rule when frames are edited on the way out.
- `kf_eof_pipe` still drives its lookup valid from the table's ready, and
  its end-of-frame request and commit outputs from the table's result and the
  admission answer of the same cycle, as the table and admission timing
  require. These paths are checked only against their port budgets.
- With its beat register, the ingress port drops `o_tready` for two cycles
  when a beat meets a one-cycle parser stall. No beat is lost, and at line
  rate `o_tready` stays high.
- The macro mapping of the RAM wrappers is checked only by `make gate`, which
  runs three top-level tests on the synthesized netlist with the PDK's
  functional SRAM models. There is no unit test of the wrappers with macros.
- The ten next-frame RAMs take 20 two-port macros (about 3.1 mm²), and the
  per-pair PFC counters about 35,000 cells, because any class can be made
  lossless.
- An edge frame that could post an own entry (HSR mode, bound for an
  interlink) waits in the frame pipeline while the table's eight post
  credits are all in use. At line rate this never happens in the tests.
  With eight edge ports sending twelve rounds of 60-byte frames to the
  interlinks at the full stream rate, the waiting frames fit in the parks
  and no ingress port stalls (`test_own.py::test_own_post_burst[full]`). A
  longer burst fills the parks, and then the ingress ports can stall.
- Target 4 can be missed by a lossless frame that waits for own post
  credits, for itself or for frames of its port ahead of it. It takes one
  credit for each frame ahead that posts, credits come at most three in
  eight cycles (fewer while the interlinks bring lookups), lossless frames
  for the ring take them first, and the promoted frames of several ports
  share the rest by age. An ingress port flags a
  lossless frame in its slots from its EtherType on, so its port's oldest
  waiting frame is promoted before the lossless frame ends. With seven edge
  ports sending thirty rounds of 60-byte frames to the interlinks at the
  full stream rate in HSR mode, the GOOSE frame that follows leaves idle
  port 7 21 cycles after its last byte, 25 when it also goes to the ring
  (`test_own_load.py::test_lossless_behind_post_wait`). An SV frame behind
  one parked GOOSE frame that shares the credits with seven ports takes
  37 cycles (`test_lossless_meets_parked_frame[lossless]`). Several
  lossless frames of different ports that each wait behind frames for the
  ring have no bound (microarchitecture note, Own post waits), and the
  table cannot take posts at the full stream rate of seven edge ports
  whatever the credit count. A lossless frame that arrives while its port's
  park and ingress slots are full, so that the port stalls, promotes
  nothing until it has a slot. A steady stream of lossless frames for the
  ring from other ports holds a promoted park head back while it lasts.
- Three GOOSE frames from edge ports 0, 1 and 2 to the ring and to idle
  ports 5, 6 and 7, ending in one cycle, each behind two frames of its port
  for the ring that still wait for credits, leave 29 to 38 cycles after
  their last byte when the table serves posts alone. When both interlinks
  also bring peer frames at the full stream rate, whose lookups go ahead of
  the posts, they miss target 4: up to 43 cycles after six load rounds and
  57 after ten, which leave some of them behind three frames
  (`test_own_credit.py::test_goose_behind_parked_frames[peers-*]`). The
  last of them needs nine to twelve credits, so no order of the credits
  among the ports meets 40 cycles. The fix needs a different point of the
  pipeline at which frames post. Behind a full park with the other ports
  sending GOOSE frames to the ring, the frame leaves 21 cycles after its
  last byte (`test_goose_behind_full_park`).
- The parks add about 4,300 flops to `kf_eof_pipe`, and an eligibility
  term and a four-way select ahead of its merge select. The unit has been
  synthesized with them only inside the full-size design (`make synth`),
  which meets setup, and has not been laid out with them.
- The word arbiter of the buffer manager had 77,715 cells in an earlier
  full-size synthesis netlist, before its urgent read tier, 38,237 of them
  single buffers, beside 5,792 flops. The floorplan step removed 133,250
  instances from the whole design then, but the
  buffer manager laid out alone (88,029 cells after the flow's synthesis
  step) is past the 40,000 cells that the flow takes in one run here. Where
  synthesis puts those buffers was not examined.
- The stash of the duplicate discard table, 32 entries in flops, is now more
  than half of the unit's cells (22,968 of 43,272 after the flow's synthesis
  step).
