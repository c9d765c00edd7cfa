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
- 2,048 cells of 128 bytes in two single-port banks, a word read and a
  word write or two word writes per cycle, lossless reads oldest first,
  frames stored once for every destination.
- Admission with guaranteed pools per class, a shared pool with dynamic
  per-queue thresholds and a headroom pool. PFC per (port, class) pair with
  XOFF and XON, a per-port class-to-priority map, interlinks that never pause.
- Duplicate discard for PRP and HSR: four hashed sub-tables of 256 four-way
  sets and a 32-entry stash, exactly one delivery for copies in the same or
  adjacent cycles, aging, own-frame removal, hold-off after reset.
- Strict priority for lossless classes and deficit round robin with byte
  quanta below them, pause per queue, flush of a disabled port. A port
  takes its next frame only in the last 8 bytes of the frame it sends, so a
  lossless frame waits behind at most one frame.
- Egress editing: 802.1Q keep, tag, strip and PCP remark, HSR tag and PRP
  trailer insertion with the node sequence number, stripping toward the edge,
  padding.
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
which installs tshark, scapy, pytest and pytest-xdist and then runs
`make lint elab test mutants formal coverage`, which took 41 minutes on
eight cores that were also running layouts.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang `-Wextra` on the top level |
| `make elab` | Yosys reads the design and checks for latches, loops, undriven and multiply driven nets |
| `make test` | unit testbenches, register header check, all top-level pytest tests |
| `make formal` | every SymbiYosys proof |
| `make coverage` | the top-level tests on a coverage build, line and branch figures against 90% |
| `make mutants` | all 30 mutants, each against its test |
| `make model` | the Murphi models (outside CI) |
| `make synth` | full-size synthesis and timing on IHP SG13G2 (outside CI) |
| `make pnr` | layout of every unit at full size on IHP SG13G2, routed and timed at both corners, then `make gate` (outside CI) |
| `make gate` | gate-level checks of the `make synth` netlist: reset from X in Icarus, top-level tests in Verilator (outside CI) |

Tools: Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys, rumur,
the OpenROAD flow with the IHP SG13G2 kit, Python 3.11 with scapy and pytest,
and tshark.

## Measured results

Figures from the last runs of the named targets on this tree. The target
column is the requirement.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Line rate, ten ports, every size 64 to 1,522 bytes with FCS, all ports started in one cycle | no loss | 29,180 frames, 0 lost, no ingress stall, 1.0000 Gb/s per port | `make test` (`test_line_rate_sweep`) |
| One egress oversubscribed 9-to-1 by best effort, lossless bursts up to the budget | no lossless drop | 0 of 76 lossless frames lost (66-cell bursts from three pausing edge ports against `HEAD_PAIR` 68, 30 cells from a ring port against its guaranteed pool of 32), with `SHARED_SIZE` at 704 and at 120, pause asserted and released | `make test` (`test_oversubscribed_lossless_bursts`) |
| Target 2 with the pause loop closed: nine sources 9-to-1 onto one egress port at line rate, GOOSE and SV from four pausing edge ports, 32-cell bursts per class from the interlinks, PFC partners reacting after 2,736 cycles, an egress partner pausing priorities 0, 5 and 6 | no lossless drop | 21,892 frames, 0 of 6,592 lossless frames lost, pause asserted and released on all eight pairs (34 to 37 times per class 5 pair, 116 to 134 per class 6 pair), at most 49 cells per pair arriving in one pause episode against `HEAD_PAIR` 68. In 356 egress pause spans, 77 frames of a paused class started after the pause rose, each with at most 121 bytes of frames ahead of it, so all had been picked before the rise (FIFO 128 bytes) | `make test` (`test_sustained_oversubscription`) |
| The same load with partners reacting after 8,208 cycles, three response delays | lossless drops, counted | 89 class 5 frames dropped, each counted in `DROP_CLASS` and `DROP_ADMIT` | `make test` (`test_late_partner_drops_lossless`) |
| Lossless multicast to three ports under the same load, one destination paused for 60,000 cycles | no lossless drop | 774 copies, 0 lost, the 14 frames held for the paused port sent after the release, no copy started there that was not picked before the pause | `make test` (`test_multicast_one_partner_pauses`) |
| Headroom per pair, sixteen pairs at once, with partners that stop 2,736 cycles after the request rises and send the densest pattern of the 4,338 byte times counted from the cell that enters XOFF (28 frames of 129 bytes, then a maximum-size frame) | no lossless drop at `HEAD_PAIR` 68 and `HEAD_SIZE` 1,088, request within 40 cycles of that cell | 68 cells per pair arrive after XOFF: no drop at 68 (1,088 cells held), 16 frames dropped at 67. Maximum-size frames only: 36 cells, no drop. The request rises 20 to 29 cycles after the first beat of the cell that enters XOFF | `make test` (`test_headroom_limit`) |
| Duplicate discard with the table 75% occupied | no duplicate, no false discard | 3,072 live entries, 3,000 second copies: 0 duplicates, 0 false discards, 0 stash overflows | `make test` (`tb_ddt`, `test_occupancy`) |
| Lossless frame to an idle port, last byte in to first byte out | 40 cycles | 29 to 33 cycles; 30 in the plan's worst case (redundant GOOSE to nine ports meeting nine best-effort frame ends) | `make test` (`test_idle_port_latency`, `test_worst_case_latency`) |
| Lossless frame to a busy port | one maximum-size frame | 395 cycles, limit 426 | `make test` (`test_busy_port_latency`) |
| Lossless frame to an idle port, ten 65-byte lossless frames ending in one cycle while eight busy ports pick their next frames together | 40 cycles | missed: 49 to 52 cycles over the nine sources (known issue) | `make test` (`test_idle_port_pick_collision`, expected failure) |
| Lossless frame to a busy port that has just picked its next best-effort frame, line-rate MAC | one maximum-size frame (1,038 cycles) | missed: up to 1,088 cycles, behind two frames (known issue) | `make test` (`test_busy_port_pick_ahead`, expected failure) |
| RTL line and branch coverage, top-level tests | 90% | 98.6% of lines, 98.8% of branches, 34 of 34 cover points of the test plan reached | `make coverage` |
| Proofs at reduced sizes | pass | 12 of 12 tasks: scheduler wait bound and free list unbounded, buffer cells and counts bounded at depth 13 to 19, duplicate discard exactly-once bounded at depth 20 | `make formal` |
| Murphi models of the duplicate discard | no error | 642,072 and 10,541,431 states, no error | `make model` |
| Layout of every unit at full size on IHP SG13G2, routed, both corners | every net routed, no router DRC violation, no negative setup or hold slack | not met: only the edge egress port finished (`kf_egr_port`: routed, 0 DRC violations, setup +2.859 ns slow and +3.996 ns fast, hold +0.708 and +0.052 ns). The scheduler routed with 0 DRC violations and positive slack at both corners, but its run was stopped in the final report step and that step was run again by hand. On the current RTL, after clock tree synthesis (flow report, slow corner): the buffer manager -0.97 ns (`u_arb.cap_r` to `o_rd_data`), every other unit +0.01 to +2.97 ns; after global route, where reached, `kf_regs` -0.13 ns and `kf_eof_pipe` -0.02 ns, the others +0.15 to +2.82 ns, hold met in all (`doc/layout.rst`) | `make pnr` |
| All 30 mutants | killed, or proved equivalent, at most two waived | 28 killed, 1 proved equivalent with eqy (m03, proof repeated on the current parser), 1 waived (m25). m04 left the table when its line was rewritten, and m33 was drawn in its place | `make mutants` |
| Synthesized netlist from X in Icarus, idle inputs | every control output known after reset | known from the first cycle after reset through the table clear and 500 cycles past it | `make gate` |
| Top-level tests on the synthesized netlist | one test passes | 3 of 3 passed (`test_unicast_full_rate`, `test_forward_mask`, `test_copies_same_cycle[prp]`), also on the floorplan netlist | `make gate` |
| Full-size synthesis on IHP SG13G2, timed after the floorplan step | 80 MHz | 511,252 instances (422,016 after synthesis, the rest tie cells), 70 SRAM macros, 23.60 mm² (macros 15.02 mm²); worst setup slack +2.204 ns slow, +5.868 ns fast; hold -0.993 ns at SRAM inputs before the clock tree; run before three small RTL changes listed in `doc/synthesis.rst` | `make synth` |

## Known issues

- Target 4 is missed in two cases, and their tests fail as expected
  failures listed in `dv/tests/known_failures.txt` (a pass fails the suite).
  Ten 65-byte lossless frames ending in one cycle, one for an idle port, while
  eight busy ports pick their next frames together, leave the idle port up to
  52 cycles after their last byte in, against 40
  (`test_idle_port_pick_collision`). A lossless frame for a busy port that
  arrives just after the port has picked its next best-effort frame waits
  behind two frames, up to 1,088 cycles against 1,038 at line rate
  (`test_busy_port_pick_ahead`). The design review table gives the fixes,
  which are not made.
- `make pnr` has not passed, after three rounds of unit layouts. Only the
  edge egress port has finished the flow (and passes), because a unit takes
  hours here next to other work (3.6 hours for its 7,124 cells), so the
  other units have no routed timing, DRC count or unrouted net count. The best figures are in `doc/layout.rst`. After clock
  tree synthesis on the current RTL the buffer manager fails setup by
  0.97 ns at the slow corner, from its read capture flops through the bank
  select to `o_rd_data` across a 4.2 mm die, and every other unit meets
  setup, five of them by only 0.01 to 0.07 ns (`kf_admit`, `kf_stats`,
  `kf_regs`, `kf_eof_pipe`, `kf_queue_mgr`). After global route `kf_regs`
  fails by 0.13 ns (APB address through the read multiplexer) and
  `kf_eof_pipe` by 0.02 ns.
- The unit inputs have a minimum input delay of 0.3 ns against an ideal
  clock, while the unit's flops see 0.6 to 3.5 ns of clock tree delay, so
  hold repair puts up to 3 ns of delay cells on paths from inputs, which
  takes most of the setup margin of the five units above. Outputs driven
  from flops pay the same clock tree delay against their 3.75 ns budget.
  Paths between units are checked only as port budgets, and the interlink
  ingress port and the top level are not laid out.
- Hold is negative (-0.993 ns at the slow corner) at the inputs of the SRAM
  macros in the full-size synthesis, before there is a clock tree. `make
  synth` reports it and leaves it to the layout flow's hold repair, which
  `make pnr` judges unit by unit.
- The waived mutant m25 is equivalent at the ports but not inside its
  module.
- The coverage figure comes from the top-level tests only; the unit
  testbenches are not instrumented.
- The Murphi pipeline model had to be cut to two sub-tables of one one-way
  set, a one-entry stash, four keys and three lookups to finish in five
  minutes, so stash order rests on the unit testbench.
- The duplicate discard proof is bounded at depth 20 and assumes the stash
  never overflows. The buffer manager proofs are bounded (depth 13 to 19 at
  4 and 8 cells); unbounded attempts did not close in ten minutes.
- The word read arbiter cannot favour ports whose egress FIFO is empty, as
  the plan asked, because the buffer manager does not see the FIFOs. Reads
  are lossless first, then round robin.
- A redundant frame can wait up to 3 cycles for a table slot in the frame
  pipeline's take register, which holds every later pick, and the plan's
  28-cycle budget leaves this out.
- `test_reset_accounting` allows the drop count before reset to differ from
  the model by one frame per source port, because threshold decisions count
  the cells of frames still arriving on other ports, which the model cannot
  see. The fill after reset must match the fill after power-on exactly.
- `test_headroom_limit[worst-67]` shows its drop only because the pause
  request rises at least about 6 cycles after the first beat of the cell that
  enters XOFF (20 to 29 today). A design that met the 40-cycle bound with an
  earlier rise would fail that case without breaking the specification.
- The egress pause check of the pause-loop tests counts the bytes of frames
  sent after the rise, not the stored words of the frames picked before it,
  which is looser than the rule when frames are edited on the way out.
- The entry layout of the duplicate discard table is declared in both
  `kf_ddt` and `kf_ddt_match`, because it depends on `NUM_PORTS`. Lint and an
  assertion catch a width mismatch, but not a change of field order in only
  one of them.
- The full-size synthesis and the gate-level checks ran on the RTL before
  the timing changes of the buffer manager, statistics, registers, admission,
  frame pipeline, ingress port and queue counters (`doc/synthesis.rst`,
  `doc/gate.rst`).
- Some unit ports are still combinational from other unit inputs and are
  checked only against their port budgets: `kf_regs` passes the APB address
  to `kf_stats`, and `kf_eof_pipe` drives its lookup valid, end-of-frame
  request and commit outputs from the table's ready and result and from the
  admission answer of the same cycle, as the table and admission timing
  require.
- With its beat register, the ingress port drops `o_tready` for two cycles
  when a beat meets a one-cycle parser stall. No beat is lost, and at line
  rate `o_tready` stays high. A `PORT_CTRL` write that lands while a frame's
  first beat waits in the hold register applies to that frame, which no
  test checks.
- The macro mapping of the RAM wrappers is checked only by `make gate`, which
  runs three top-level tests on the synthesized netlist with the PDK's
  functional SRAM models. There is no unit test of the wrappers with macros.
- The ten next-frame RAMs take 20 two-port macros (about 3.1 mm²), and the
  per-pair PFC counters about 35,000 cells, because any class can be made
  lossless.
