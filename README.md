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
- 2,048 cells of 128 bytes in two single-port banks, one word write and one
  word read per cycle, frames stored once for every destination.
- Admission with guaranteed pools per class, a shared pool with dynamic
  per-queue thresholds and a headroom pool. PFC per (port, class) pair with
  XOFF and XON, a per-port class-to-priority map, interlinks that never pause.
- Duplicate discard for PRP and HSR: four hashed sub-tables of 256 four-way
  sets and a 32-entry stash, exactly one delivery for copies in the same or
  adjacent cycles, aging, own-frame removal, hold-off after reset.
- Strict priority for lossless classes and deficit round robin with byte
  quanta below them, pause per queue, flush of a disabled port.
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
| `dv/unit/` | unit testbenches of the buffer manager and the duplicate discard table |
| `dv/murphi/` | Murphi models of the duplicate discard protocol and pipeline |
| `dv/formal/` | SymbiYosys harnesses at reduced sizes |
| `dv/mutants/` | table of deliberate test bugs used to check the tests |
| `doc/` | specification (`interface.rst`), microarchitecture, design notes, review table |
| `syn/` | OpenROAD flow configuration, SDC and report reader |
| `sw/` | register header |

## Running

The test command is `make test`. CI runs `bash .ci/run`, which installs
tshark, scapy and pytest and then runs `make lint elab test mutants-unit
formal coverage`, about 25 minutes on eight cores.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang `-Wextra` on the top level |
| `make elab` | Yosys reads the design and checks for latches, loops, undriven and multiply driven nets |
| `make test` | unit testbenches, register header check, all top-level pytest tests |
| `make formal` | every SymbiYosys proof |
| `make mutants-unit` | the mutants of the units that have their own testbench |
| `make coverage` | the top-level tests on a coverage build, line and branch figures against 90% |
| `make mutants` | all 30 mutants, each against its test (outside CI) |
| `make model` | the Murphi models (outside CI) |
| `make synth` | full-size synthesis and timing on IHP SG13G2 (outside CI) |
| `make pnr` | layout of every unit at full size on IHP SG13G2, routed and timed at both corners (outside CI) |

Tools: Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys, rumur,
the OpenROAD flow with the IHP SG13G2 kit, Python 3.11 with scapy and pytest,
and tshark.

## Measured results

Figures from the last runs of the named targets on this tree. The target
column is the requirement.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Line rate, ten ports, every size 64 to 1,522 bytes with FCS, all ports started in one cycle | no loss | 29,180 frames, 0 lost, no ingress stall, 1.0000 Gb/s per port | `make test` (`test_line_rate_sweep`) |
| One egress oversubscribed 9-to-1 by best effort, lossless bursts up to the budget | no lossless drop | 0 of 55 lossless frames lost (45-cell bursts from three edge ports into headroom, 30 cells from a ring port), pause asserted and released | `make test` (`test_oversubscribed_lossless_bursts`) |
| Duplicate discard with the table 75% occupied | no duplicate, no false discard | 3,072 live entries, 3,000 second copies: 0 duplicates, 0 false discards, 0 stash overflows | `make test` (`tb_ddt`, `test_occupancy`) |
| Lossless frame to an idle port, last byte in to first byte out | 40 cycles | 22 to 26 cycles; 22 to 23 in the plan's worst case (redundant GOOSE to nine ports meeting nine best-effort frame ends) | `make test` (`test_idle_port_latency`, `test_worst_case_latency`) |
| Lossless frame to a busy port | one maximum-size frame | 388 cycles, limit 426 | `make test` (`test_busy_port_latency`) |
| RTL line and branch coverage, top-level tests | 90% | 98.7% of lines, 98.5% of branches, every cover point of the test plan reached | `make coverage` |
| Proofs at reduced sizes | pass | 12 of 12 tasks: scheduler wait bound unbounded, buffer cells and counts bounded at depth 15 to 19, duplicate discard exactly-once bounded at depth 20 | `make formal` |
| Murphi models of the duplicate discard | no error | 642,072 and 10,541,431 states, no error | `make model` |
| Mutants of the units with their own testbench | all killed | 3 of 3 killed | `make mutants-unit` |
| All 30 mutants | killed, or proved equivalent, at most two waived | 26 killed, 1 proved equivalent with eqy, 2 waived, 1 survivor (m27) | `make mutants` |
| Full-size synthesis on IHP SG13G2, before the timing rework | 80 MHz | 728,490 cells, 70 SRAM macros, 24.46 mm²; worst setup slack -34.0 ns slow, -7.8 ns fast | `make synth` |

## Known issues

- Timing is not met at 80 MHz. The one full-size `make synth` run gave a
  worst setup slack of -34.0 ns at the slow corner and -7.8 ns at the fast
  corner, and -0.99 ns of hold at macro inputs before layout. The four worst
  groups (duplicate discard compare, bank arbiter write path, APB decode,
  descriptor merge) have since been pipelined and meet 12.5 ns in unit-level
  estimates with buffering, but the full-size synthesis has not been run
  again (`doc/synthesis.rst`).
- `kf_ddt.sv` has about 880 lines, past the 600-line split guideline; its
  compare and verdict stages should move into a module of their own.
- `make pnr` (layout, and the gate-level test from X) does not exist yet.
- Mutant m27 survives. It corrupts the dynamic threshold for the one cycle
  after a shared-pool credit, which no top-level test can time; it needs a
  unit test of admission. So `make mutants` still fails and only the
  mutants of the units with their own testbench run in CI. The waived m04
  and m25 are equivalent at the ports but not inside their modules.
- The coverage figure comes from the top-level tests only; the unit
  testbenches are not instrumented.
- The Murphi pipeline model had to be cut to two sub-tables of one one-way
  set, a one-entry stash, four keys and three lookups to finish in five
  minutes, so stash order rests on the unit testbench.
- The duplicate discard proof is bounded at depth 20 and assumes the stash
  never overflows. The buffer manager proofs are bounded (depth 15 to 19 at
  4 and 8 cells); unbounded attempts did not close in ten minutes.
- The word read arbiter cannot favour ports whose egress FIFO is empty, as
  the plan asked, because the buffer manager does not see the FIFOs. Reads
  are lossless first, then round robin.
- A redundant frame can wait up to 3 cycles for a table slot, which the
  plan's 28-cycle budget leaves out. The measured worst case is 23 cycles.
- The testbench MAC models do not react to pause requests, so the
  oversubscription test sends lossless bursts sized within the budget and
  checks the pause requests, rather than a partner that stops.
- `test_reset_accounting` allows the drop count before reset to differ from
  the model by one frame per source port, because threshold decisions count
  the cells of frames still arriving on other ports, which the model cannot
  see. The fill after reset must match the fill after power-on exactly.
- The macro mapping of the RAM wrappers was checked against the PDK's
  functional macro models only in a testbench that is not in the repository.
- The ten next-frame RAMs take 20 two-port macros (about 3.1 mm²), and the
  per-pair PFC counters about 35,000 cells, because any class can be made
  lossless.
