Layout
======

The full block has about 590,000 cells and 70 SRAM macros after synthesis
(``make synth``), far past the 40,000 cells that the stock OpenROAD flow takes in one run here.
So we lay it out unit by unit, every distinct unit once, and two units past
40,000 cells at a reduced size (see `Reduced sizes`_).
The ten ingress ports, egress ports and schedulers differ only in their
``PORT`` parameter, so one of each is laid out. The egress port on an
interlink is the exception. It inserts the HSR tag or PRP trailer, which an
edge port never does, so it runs as a unit of its own (``kf_egr_port_ring``,
port 8). The ingress port runs as port 0, an edge port, which contains the
pause logic that an interlink port drops, and as port 8
(``kf_ing_port_ring``) without it.

.. list-table::
   :header-rows: 1

   * - Unit
     - Module
     - Sources
     - Macros
   * - ``kf_ing_port``
     - ingress port 0
     - ``rtl/ing/ing.f``
     - none
   * - ``kf_ing_port_ring``
     - ingress port 8
     - ``rtl/ing/ing.f``
     - none
   * - ``kf_egr_port``
     - egress port 0
     - ``rtl/egr/egr.f``
     - none
   * - ``kf_egr_port_ring``
     - egress port 8
     - ``rtl/egr/egr.f``
     - none
   * - ``kf_sched``
     - scheduler of one egress port
     - ``rtl/que/que.f``
     - none
   * - ``kf_buf_mgr``
     - buffer manager
     - ``rtl/buf/buf.f``
     - 26
   * - ``kf_ddt``
     - duplicate discard table
     - ``rtl/ddt/ddt.f``
     - 24
   * - ``kf_admit``
     - admission
     - ``rtl/adm/adm.f``
     - none
   * - ``kf_eof_pipe``
     - frame pipeline
     - ``rtl/pipe/pipe.f``
     - none
   * - ``kf_queue_mgr``
     - queue manager
     - ``rtl/que/que.f``
     - 20
   * - ``kf_regs``
     - registers
     - ``rtl/regs/regs.f``
     - none
   * - ``kf_stats``
     - statistics
     - ``rtl/regs/regs.f``
     - none

Every unit also reads the files of ``rtl/common`` as listed in
``rtl/kf_tm.f``. The file lists are read when the flow runs, so a file added
to a unit's list is picked up without a change to the flow.

Running it
----------

``make pnr`` runs ``syn/pnr.sh``, then ``syn/pnr_report.py`` and then the
gate-level checks (``make gate``). For each
unit the script starts the flow from a clean state in
``build/pnr/<unit>``, runs it to a routed design, runs the flow's final
report step (parasitic extraction with the platform's RCX rules) and then
``syn/pnr_timing.tcl`` on the extracted design. The merged GDS is not built,
because timing and routing do not need it. Some variables change what runs:

.. list-table::
   :header-rows: 1

   * - Variable
     - Default
     - Use
   * - ``KF_UNITS``
     - every unit above
     - the units to lay out
   * - ``KF_PNR_JOBS``
     - 3
     - units laid out side by side
   * - ``KF_PNR_CORES``
     - 2
     - threads per OpenROAD run
   * - ``KF_PNR_DIR``
     - ``build/pnr``
     - the build folder

One unit alone is laid out with ``make pnr KF_UNITS=kf_sched``, and the
summary of runs made elsewhere is printed with
``KF_PNR_DIR=<folder> python3 syn/pnr_report.py``. The reports of a unit are
in ``<folder>/<unit>/reports/ihp-sg13g2/<unit>/base``:

.. list-table::
   :header-rows: 1

   * - Report
     - Contents
   * - ``pnr_design.txt``
     - cells and macros (fill and decap cells left out), their area, the die
       area, signal nets without a routed wire, and whether every supply pin
       reaches the grid
   * - ``pnr_slack_<corner>.txt``
     - worst setup and hold slack of the corner
   * - ``pnr_setup_<corner>.rpt``, ``pnr_hold_<corner>.rpt``
     - the 50 worst endpoints, one path each
   * - ``pnr_input_hold_<corner>.rpt``
     - the worst hold path from an input port
   * - ``pnr_violators_<corner>.rpt``
     - every endpoint with negative setup slack
   * - ``pnr_time.txt``
     - wall time and exit status of the unit's run
   * - ``pnr_clock_latency_extracted.txt``
     - register clock pins, their mean insertion delay at each corner after
       extraction, and the port clock latency taken from it

The router's DRC count comes from the flow's metrics of the detailed route
step (``logs/.../5_2_route.json``). ``pnr_report.py`` prints one row per unit
and then the failing endpoints of each failing unit, grouped by register. It
exits with 1 when a report is missing, holds a line it cannot read, or the
unit's flow failed, and with 2 when any unit has negative slack at either
corner, a DRC violation, an unrouted net or an unconnected supply pin.

Flow configuration
------------------

``syn/config.mk`` serves both ``make synth`` and ``make pnr``. ``KF_UNIT``
selects the unit; left empty, the config describes the whole top level as
before. The settings that matter for layout are these:

.. list-table::
   :header-rows: 1

   * - Setting
     - Value
     - Reason
   * - ``KF_DIE_SIDE_<unit>``
     - 660 to 4,200 um
     - square die per unit, core 20 um inside it for the platform's power
       ring. The macros and their halos size the three macro units. The
       others are sized for a cell area of about 45 % of the core or for
       their pins two tracks apart, whichever is larger, since most have
       thousands of configuration bits as inputs
   * - ``PDN_TCL``
     - ``syn/pdn.tcl``
     - the platform grid plus Metal5 stripes over every macro, joined to the
       macros' ``VDD!``, ``VDDARRAY!`` and ``VSS!`` Metal4 pins and to the
       TopMetal1 stripes above. ``VDDARRAY!`` is tied to ``VDD``
   * - ``MACRO_PLACE_HALO``
     - 40 um (platform default)
     - channels for the Metal2 macro pins, all on one edge
   * - macro placement
     - automatic
     - the flow's hierarchical macro placer
   * - ``MAKE_TRACKS``
     - ``syn/tracks.tcl``
     - routing tracks at the pitches of the technology LEF. With the
       platform's tracks, whose Metal1 and Metal2 pitches do not divide the
       row height and the site width, almost every placed cell needed pin
       access of its own (1,007 patterns for the 2,460 cells of
       ``kf_sched``, against 71 with these tracks), which would have taken
       the router hours on the larger units
   * - ``PRE_CTS_TCL``, ``PRE_GLOBAL_ROUTE_TCL``
     - ``syn/repair.tcl``
     - timing repair may add buffers up to 50 % of the instances instead of
       20 %, for the hold repair of unit inputs, and every repair measures the
       port clock latency on its own parasitics (see below)
   * - ``HOLD_SLACK_MARGIN``
     - 0.2 ns
     - hold repair target, for the hold that the macro inputs need
   * - ``CORNERS``
     - ``slow fast``
     - both corners timed throughout

Constraints
-----------

Layout uses ``syn/constraint.sdc``: ``core_clk`` at 12.5 ns, a separate
minimum and maximum delay on every port other than the clock, and 0.25 ns of
clock uncertainty, which we keep after clock tree synthesis as a margin. The
port budgets give 3.75 ns of the period to the logic outside each port and
assume a flop behind it. At the block boundary this is what the MACs and the
APB master provide. At a unit boundary it is only a budget that the
neighbouring unit must keep as well. A unit that meets timing here shows that
its own logic fits in what is left of the period. A path through two units
whose sum exceeds the period, or a combinational path from one unit's input
to its output that meets the budget here but leaves none for its neighbours,
is not checked by ``make pnr``.

The port delays are given against ``port_clk``, a virtual clock with the
period of ``core_clk``. At the top level the flops on the other side of a
unit's ports hang off the same clock tree as the unit's own, so timing the
ports against an ideal edge while the unit's flops see the built tree was
pessimistic for input hold and output setup and optimistic for input setup.
After clock tree synthesis ``syn/repair.tcl`` sets the source latency of
``port_clk`` to the mean insertion delay of the unit's own register clock
pins at the fast corner. It measures it again in every timing repair, on the
parasitics that the step has just estimated, and ``syn/pnr_timing.tcl``
measures it once more on the extracted design before it reports. Each figure
is written beside the reports, with the slow corner's mean, as
``pnr_clock_latency_<parasitics>.txt`` (``placement``, ``global_route`` and
``extracted``), and the SDC that a step writes carries its figure to the
next step. We measure it on the same parasitics as the timing that uses it
because ``port_clk`` is ideal. An error in the estimated tree cancels on
paths between the unit's flops but lands in full on every port check, and
the estimates before routing make the tree slower than extraction does (see
`Port clock latency after extraction`_). Before
the clock tree the same figure is the ideal latency of ``core_clk`` and of
``port_clk``, where it cancels, so timing up to placement is what it was. The
SDC leaves it at zero unless ``KF_CLOCK_LATENCY`` is set, and ``make synth``
does not set it.

We take the fast corner's figure because it is the smaller one. A figure
from the slow corner would time input hold at the fast corner against a
launch later than a neighbouring flop would give. The price is that input
setup at the slow corner stays optimistic by the difference of the two
means, which the table below gives for each unit. The shift was checked by
hand on ``kf_sched`` after clock tree synthesis: the path from
``i_pause_state[1]`` to ``deficit_r[60]`` at the slow corner launches at
0.23 ns (the port clock's latency) plus 3.75 ns of input delay and is
captured at 12.5 ns plus 0.47 ns of built tree, and the output hold check of
``o_deq_valid`` at the fast corner requires 0.23 + 0.25 + 0.20 ns.

There is no timing exception. ``i_rst_n`` is timed like any other input;
the false path in ``syn/synth.sh`` applies only to the synthesis timing
step, before the reset has a buffer tree.

Layout of the final RTL
-----------------------

The units were laid out two side by side with four threads each, on a
machine shared with simulation, each from a clone of the repository. The
figures are those of ``syn/pnr_report.py`` after parasitic extraction, with
the port clock latency measured on the extracted design (see `Port clock
latency after extraction`_).

.. list-table::
   :header-rows: 1

   * - Unit
     - Size
     - Cells after layout
     - Die (mm\ :sup:`2`)
     - Setup slow / fast (ns)
     - Hold slow / fast (ns)
     - Router DRC, unrouted nets
     - Port clock latency (ns)
     - State
   * - ``kf_sched``
     - full
     - 3,327
     - 0.44
     - +0.308 / +2.982
     - +0.320 / +0.149
     - 0, 0
     - 0.205
     - passes
   * - ``kf_eof_pipe``
     - full
     - 46,591
     - 1.56
     - -0.507 / +2.817
     - +0.120 / +0.017
     - 0, 0
     - 0.452
     - fails setup at the slow corner on 53 endpoints, from ``i_desc`` into
       the park entries of the merge, on its final RTL (b7edc12, 181
       minutes)
   * - ``kf_stats``
     - full
     - 45,809
     - 1.35
     - +0.977 / +5.249
     - +0.100 / +0.103
     - 0, 0
     - 0.407
     - passes
   * - ``kf_queue_mgr``
     - full
     - 28,114
     - 7.84
     - +2.654 / +5.819
     - +0.205 / +0.036
     - 0, 0
     - 0.671
     - passes
   * - ``kf_admit``
     - 5 ports
     - 37,451
     - 1.44
     - +0.751 / +5.300
     - +0.209 / +0.108
     - 0, 0
     - 0.360
     - passes
   * - ``kf_buf_mgr``
     - full
     - not reached
     - 17.64
     - -8.07 after clock tree synthesis
     - not reached
     - global route failed, 135,867 overflows
     - 2.211 (placement)
     - fails, on the RTL before the arbiter change and the interleaved
       banks, not laid out since
   * - ``kf_ddt``
     - 8 stash entries
     - 38,630
     - 7.29
     - +0.372 / +6.131
     - +0.209 / +0.038
     - 0, 0
     - 0.673
     - passes
   * - ``kf_regs``
     - full
     - 29,408
     - 0.74
     - +2.254 / +3.744
     - +0.133 / +0.141
     - 0, 0
     - 0.369
     - passes
   * - ``kf_egr_port_ring``
     - full
     - 14,588
     - 0.58
     - +0.449 / +3.011
     - +0.397 / +0.173
     - 0, 0
     - 0.351
     - passes on the RTL before the early word 1 read
   * - ``kf_ing_port``
     - full
     - 21,997
     - 0.67
     - +0.722 / +3.671
     - +0.314 / +0.141
     - 0, 0
     - 0.343
     - passes on the RTL before the lossless wait flag
   * - ``kf_ing_port_ring``
     - full
     - 21,706
     - 0.67
     - +0.691 / +3.660
     - +0.260 / +0.161
     - 0, 0
     - 0.322
     - passes on the RTL before the lossless wait flag
   * - ``kf_egr_port``
     - full
     - 14,455
     - 0.58
     - +0.708 / +3.111
     - +0.182 / +0.132
     - 0, 0
     - 0.319
     - passes on the RTL before the early word 1 read

``kf_regs``, ``kf_stats``, ``kf_queue_mgr`` and ``kf_sched`` were laid
out with the SDC as it is now, its minimum input delay of 0.12 ns included,
from a clone at commit 1a94489, whose RTL of these units is that of this
tree. Their worst input hold slacks are +0.133 and +0.141 ns for
``kf_regs``, +0.100 and +0.136 ns for ``kf_stats``, +0.205 and +0.293 ns
for ``kf_queue_mgr`` and +0.320 and +0.149 ns for ``kf_sched`` (slow and
fast). ``kf_queue_mgr`` routed in 68 minutes and ``kf_sched`` in 25.
``kf_regs`` routed in
53 minutes with the Metal2 cut of ``syn/config.mk``
(``KF_METAL2_ADJUSTMENT`` 0.5 in ``syn/fastroute.tcl``) and a placement
density of 0.55, and ``kf_stats`` in 88 minutes. Without the cut, an
earlier ``kf_regs`` run had 35,818 violations after a first detailed route
iteration of 2 hours 8 minutes, 19,017 of them Metal2 shorts, because the
global router, which cuts every layer by only 5 %, had put most of the short
flop-to-pin wiring of the unit on Metal2 (51.8 % used against 12.3 % on
Metal4). ``kf_ddt`` now gets the same cut.

``kf_ing_port``, ``kf_ing_port_ring``, ``kf_egr_port`` and ``kf_admit``
were laid out from a clone at commit b194d5a, whose RTL of the ingress ports
was that of this tree before words ahead of a lossless frame were written as
lossless, and whose egress port reader had no due time for word 0 reads
yet. The ports passed in 20 to 26 minutes, with worst input hold
slacks of +0.141 ns (``kf_ing_port``, fast) and above.

The egress port with the due time of word 0 reads (``kf_egr_port`` and
``kf_egr_port_ring``) and the buffer manager with the words of a cell
interleaved over the banks were started from a clone at commit 38ef59c,
whose RTL is that of this tree. ``kf_egr_port`` and ``kf_egr_port_ring``
pass in 25 minutes each, with input hold slacks of +0.182 and +0.132 ns and
of +0.397 and +0.222 ns. The five-port buffer manager was in its first steps
when the runs had to end, so it has no figure on its final RTL.

``kf_admit`` routed with no violation in 78 minutes and failed setup at the
slow corner by 0.022 ns on two bits of ``u_pfc/o_pause_req``. The path ran
from the charge's class flop through the select of the charged pair's count
out of all the pairs, its compare against ``xoff``, the XOFF update and the
wire priority map, and the hold repair had put two delay cells (1.57 ns) on
its last gates, because the registered ``PFC_MAP`` bits join it there with a
path of three gates. Each pair now compares its own count, and the charge
only selects the equal case (see the admission section of the
microarchitecture note). A Yosys ``equiv_make``, ``equiv_simple`` and
``equiv_induct`` run proved the changed ``kf_admit_pfc`` equal to the old one
at five and at ten ports. The changed unit was laid out from a clone at
commit c87dc63, whose RTL of admission is that of this tree, and passes in
173 minutes beside the duplicate discard table run, with input hold slacks
of +0.209 and +0.157 ns.

``kf_eof_pipe`` with its own-post parks was laid out from a clone at commit
8c0fc80 with a die of 1,250 um. Its first run on the 1,050 um die failed in
clock tree synthesis, when detailed placement could not legalize four cells
after the hold repair had added 2,516 buffers (27 % of the cell area) to a
core already at 55 % utilization. On the larger die it routed with no
violation in 92 minutes and missed hold at the fast corner on one endpoint,
``stage_nxt[608]``, which takes ``stage_nxt[473]`` over a bare wire: the
data arrives at 0.668 ns and is required at 0.668 ns, with 0.030 ns of clock
skew and the 0.25 ns of uncertainty. The hold repair after global route had
left at least its 0.2 ns margin on every endpoint (0.201 ns worst, after
1,638 hold buffers at clock tree synthesis), so extraction took more than
0.2 ns from this one, as it did from the outputs before the port clock
latency was measured on extracted parasitics. Its setup slack at the slow
corner, +0.082 ns, is the smallest of the units.

A run with the hold margin of ``kf_eof_pipe`` raised from 0.2 to 0.3 ns,
from a clone at commit 2213960, failed in clock tree synthesis like the run
on the smaller die: the hold repair inserted 2,796 buffers for 6,064
endpoints and detailed placement could not legalize them (DPL-0036). The
margin stays at 0.2 ns, and the miss of less than 1 ps stands.

A ``kf_ddt`` run with 120 um channels and the Metal2 cut, from the same
clone, came down to 6 Metal2 spacing violations after the 34th detailed
route iteration and stayed there through the 52nd. With the cells spread to
a placement density of 0.55, as in ``kf_regs``, the unit was laid out again
from a clone at commit 796544c, whose RTL of the table is that of this
tree. It routed with no violation in 114 minutes (41,259 cells) and misses
timing in two places:

* Setup at the slow corner, -0.846 ns on six bits of
  ``u_match/p4_hit_entry_r``. The path started at ``i_cfg_forget``, which
  feeds the aging compare of every way, stash entry and pipeline entry, and
  ran through 21 cells after the 3.75 ns input delay.
* Hold at the fast corner, -0.029 ns at a data pin of a table macro
  (``g_ram[2]``, fed from the shared write data flops of ``g_ram[0]``).

The table now registers the forget time on entry (``forget_r`` in
``kf_ddt``), so a ``DDT_FORGET`` write reaches the compares one cycle
later, as the interface specification states. Laid out again from a clone
at commit 9c9dfbc, whose RTL of the table is that of this tree, with the
same configuration, the unit routed with no violation in 113 minutes
(38,630 cells) and passes: setup +0.372 ns slow and +6.131 ns fast, hold
+0.209 ns and +0.038 ns, input hold +0.209 ns and +0.272 ns. Every macro
pin keeps its hold margin in this run. The earlier miss at ``g_ram[2]`` was
not traced further.

The layouts of this tree run from a clone whose SDC does not change during
the run, because the flow's make rules make every step depend on the SDC,
and a change restarts the flow from synthesis.

Reduced sizes
~~~~~~~~~~~~~

The requirements let a unit past 40,000 cells be laid out at a reduced size.
Three units are, set in ``syn/config.mk`` through the flow's
``VERILOG_TOP_PARAMS``:

.. list-table::
   :header-rows: 1

   * - Unit
     - Parameters
     - Cells after synthesis, full size
     - At the reduced size
     - Why
   * - ``kf_admit``
     - ``NUM_PORTS`` 5
     - 54,175
     - 31,596
     - two full-size runs did not finish: the first was stopped in global
       route, the second was still in detailed route after more than four
       hours, at 2 violations after 19 iterations
   * - ``kf_ddt``
     - ``STASH`` 8
     - 43,272
     - 22,763
     - two full-size runs, of the RTL that wrote whole rows, were stopped in
       global route, the second after more than two hours there
   * - ``kf_buf_mgr``
     - ``NUM_PORTS`` 5
     - 88,029
     - 34,054
     - one full-size run failed global route after 4.3 hours, and the unit
       has since grown past twice the 40,000 cells

At five ports admission keeps every per-port and per-queue structure, five
of each, and five edge ports with their pause pairs, and its configuration
input stays at full width. The duplicate discard table keeps its sets, ways,
sub-tables and 24 macros, and its compare and verdict at full size. Only the
stash in flops shrinks from 32 entries to 8. The buffer manager keeps its 26 macros, its
2,048 cells with their link, metadata and reference count tables, and its
free lists. Its per-port request flops, picks and age order shrink to five
ports. The five-port buffer manager has not been laid out yet (see above).

At five ports the global route of ``kf_admit`` had no overflow on any layer
(12.0% of the routing resources used), and its detailed route went from
19,909 violations after the first iteration to none, in 85 of the run's
119 minutes.

Duplicate discard table
~~~~~~~~~~~~~~~~~~~~~~~

At eight stash entries ``kf_ddt`` has 22,763 cells after synthesis and met
setup after clock tree synthesis, but its global route ended with congestion
(GRT-0116), 32 minutes into the run: 1,799 overflows, 1,265 of them on Metal2, 359
on Metal4, 155 on Metal3 and 20 on Metal5, with usage at 19 % overall. Of
the 1,769 regions in the congestion report, 1,737 are one track through a
tile with no capacity at all, and all of them lie between x = 60 and 900 um
and y = 300 and 1,200 um. The macro placer put the 24 macros (784 by 119 um,
every pin on one long edge) in two stacked columns along the left and right
die edges, 80 um apart, which is two halos of 40 um. The congested tiles are
in and beside the channels of the lower left column, where the pins of the
macros above and below and the wrapper logic placed there must leave the
channel towards the table logic in the middle of the die.

We therefore set the vertical macro halo of ``kf_ddt`` to 60 um
(``MACRO_PLACE_HALO`` 40 60 in ``syn/config.mk``), which makes the channels
120 um high with the same two columns. Run with the flow's ``grt`` target to
global route, in 16 minutes, the unit then had no overflow on any layer
(17.0 % of the routing resources used), and the timing repair after global
route left setup at +0.140 ns and met the hold margin. Detailed route then
kept six Metal2 spacing violations until the cells were spread (above).

Buffer manager
~~~~~~~~~~~~~~

The layout of ``kf_buf_mgr`` on the RTL with the lossless holding buffers
failed setup by 10.06 ns after detailed placement, on 215 endpoints, and by
8.07 ns after the repair of clock tree synthesis. The path ran in one cycle
from the read request flops through the held-word compares, the read pick,
the kept bank and the write round robin into the spill round robin and
``u_arb.spill_addr_r``. The same path failed the full-size synthesis by
2.13 ns after the floorplan step, the only failing paths of the whole
design there. Its global route went through two rounds of 30 extra
iterations against overflow, which started around the bank macros' data
pins, and failed after 4.3 hours of the run with 135,867 overflows (Metal2
and Metal3 at 54 % and 48 % usage).

The arbiter has since been restructured (see the buffer manager in the
microarchitecture note): its held flags come from flops, its spill pick and
write round robins run beside the lanes, and the kept bank is worked out
beside the read pick. The flow, run on the changed unit to the floorplan
and to detailed placement with the same configuration, gives:

.. list-table::
   :header-rows: 1

   * - Step
     - Before the change
     - After
   * - Floorplan, worst slack, slow
     - -1.23 ns (``hold_addr_r`` to ``spill_addr_r``, 82 cells)
     - +2.15 ns
   * - Detailed placement, worst slack, slow
     - -10.06 ns, 215 endpoints
     - -1.21 ns, 27 endpoints
   * - Detailed placement, worst arbiter control path
     - about 22 ns of arrival at ``spill_addr_r``
     - +1.87 ns (``rd_held_r`` to ``rd_held_r``, 31 cells)
   * - Cells after synthesis
     - 55,975
     - 88,029

After the change 17 of the 27 failing endpoints at placement are the
capture flops ``cap_r`` behind the bank macros' outputs (-1.21 ns, three
cells after 9.0 ns of macro clock to data), 8 are the holding buffer data
flops behind the write data select (-0.07 ns) and 2 are reset paths into
``u_alloc``, which the clock tree and its reset buffering change. The
changed unit has not been laid out, and at 88,029 cells it is past the size
that the flow takes in one run here.

The capture flops have since moved into the RAM wrapper, where every output
bit of the eight macros of a bank drives a flop of its own and the row
select follows them (see buffer manager timing in the microarchitecture
note). The read response keeps its cycle. This version has not been taken
through the flow, so there is no placement figure for it.

The put-off of lossless reads for a backlog of lossless writes adds one
term to each of the two keep candidates, worked out before the read grant
selects between them, so it adds no level after the grant. It has not been
synthesized or laid out either.

The five-port unit with the interleaved banks, before the lossless read
put-off of the arbiter, was laid out twice in this form. The first run,
from a clone at commit 94467be, placed the sixteen bank macros in two
blocks of two columns by four rows with 80 um channels between the rows,
the logic between and above the blocks. After clock tree synthesis its
worst setup slack was +0.04 ns at the slow corner, with 9,070 hold buffers
for 7,581 input endpoints. Global route then overflowed. Its congestion
report after five extra iterations listed 5,000 horizontal and 5,000
vertical overflowing gcells (the report's limit) with 38,669 overflows
among them, many with no horizontal capacity at all, around the macros and
in the logic between them, and 31,435 after fifteen. After thirty extra
iterations it started a second round of thirty, whose reports listed 34,178
to 26,482 overflows after five to twenty of them, nearly three hours into the
run.

A vertical macro halo of 100 um (``MACRO_PLACE_HALO`` 40 100 in
``syn/config.mk``) gives 200 um channels free of cells between the rows.
The second run, from a clone at commit ed25c64 with the same RTL of the
unit, had -0.04 ns of setup after clock tree synthesis, and its congestion
reports after five to twenty-five extra iterations listed 48,479, 25,769,
39,563, 67,820 and 20,542 overflows, now mostly in the logic beside and
above the macro blocks, so the wider channels did not help. Neither run had
ended when this note was written.

A third run, from a clone at commit b7edc12 (before the flushed releases),
lowered the placement density to 0.40. Macro placement fails at that density
(MPL-0040), so ``RTLMP_ARGS`` keeps it at 0.65 for the macro placer alone.
Global placement still reported 53.6 % of its tiles over their routing
capacity, because the halos leave only about 2.35 mm2 of white space, and
global route again went into its extra iterations, with 11,462, 10,469,
11,010, 12,221 and 19,827 overflowing gcells in the reports after 5 to 25 of
them. It had not ended when this note was written. A run to global route
alone (``make grt``) on a die of 5,000 um instead of 4,200 um, with the same
densities and 10 extra iterations, left 37.6 % of the tiles over capacity in
global placement and ended global route with 229 overflows (55 on Metal4),
the first figure near routable. The larger die is the next step, and no
configuration change was committed for it.

Port clock latency after extraction
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The outputs of ``kf_stats`` and ``kf_eof_pipe`` that failed hold with the
latency of clock tree synthesis were not left short by the hold repair after
global route. It met its 0.2 ns margin at every endpoint, these outputs among
them, and the outputs have
more than 0.9 ns of setup slack at the slow corner, so setup held nothing
back. The slack was lost between the global route estimate and extraction.
At ``o_own_sa[44]`` of ``kf_eof_pipe`` it falls from +0.205 ns to
-0.128 ns. Of the 0.333 ns, 0.233 ns is the launching flop's clock, which
arrives at 0.527 ns with global route parasitics and at 0.294 ns after
extraction, and 0.100 ns is the data path, mostly the wire to the pin
(0.166 pF estimated, 0.118 pF extracted). The whole clock tree moves from
global route to extraction, by 0.18 to 0.37 ns per flop in ``kf_eof_pipe``
and by 0.32 to 0.41 ns in ``kf_stats``:

.. list-table::
   :header-rows: 1

   * - Unit
     - Mean fast insertion delay, placement (ns)
     - Global route (ns)
     - Extracted (ns)
   * - ``kf_eof_pipe``
     - 0.577
     - 0.534
     - 0.302
   * - ``kf_stats``
     - 0.743
     - 0.767
     - 0.408
   * - ``kf_sched``
     - 0.243
     - 0.255
     - 0.218

Between flops the move cancels, but ``port_clk`` kept the placement figure,
so every port check took the full difference. Output hold lost it and input
hold gained it. In the routed ``kf_eof_pipe`` the worst input to register
hold path showed +0.539 ns, where its own tree gives +0.264 ns. The latency
is now measured on the parasitics of each step (see `Constraints`_). Against
the single figure this tightens input hold and output setup and loosens
output hold and input setup, by the difference between the placement and
the extracted figure. The routed databases of the three units, timed again
with the changed ``syn/pnr_timing.tcl`` and ``syn/pnr_report.py``, give:

.. list-table::
   :header-rows: 1

   * - Unit
     - Port clock latency (ns)
     - Setup slow / fast (ns)
     - Hold slow / fast (ns)
     - Worst output hold, fast (ns)
     - Worst input to register hold, fast (ns)
   * - ``kf_eof_pipe``
     - 0.302
     - +0.513 / +3.294
     - +0.256 / +0.137
     - +0.147
     - +0.264
   * - ``kf_stats``
     - 0.408
     - +0.942 / +5.237
     - +0.105 / +0.111
     - +0.134
     - +0.260
   * - ``kf_sched``
     - 0.218
     - +0.349 / +2.998
     - +0.278 / +0.189
     - +0.236
     - +0.243

These are the routed databases of the runs above, not new layouts.
With the latency measured on each step's parasitics, the worst outputs lose
about 0.1 ns between global route and extraction, inside the 0.2 ns margin.
The larger dies of ``kf_buf_mgr``, ``kf_ddt`` and ``kf_queue_mgr`` have
longer trees and are likely to move further, which no run has measured.

Two repairs that leave the latency alone were tried on copies of the
``kf_eof_pipe`` databases and not taken. On the global route database, a
hold margin raised to 0.55 ns everywhere added 20.6 % to the cell area and
left +0.005 ns of setup at the slow corner. A margin raised by 0.35 ns on
outputs alone added 399 delay cells (4.1 %) and cut slow setup from
+0.436 ns to +0.192 ns, on the combinational path from ``i_eod_keep`` to
``o_fin_entry``. On the routed database before metal fill, a hold repair on
extracted parasitics stopped at -0.108 ns (RSZ-0064) after adding 5.4 % to
the area, and its cells would have needed another detailed route. That
extraction also gave a mean insertion delay of 0.201 ns against 0.302 ns
with the fill, so a repair before fill does not see the tree that is signed
off.

Earlier rounds
--------------

With the port clock, four units were taken through clock tree synthesis and
``kf_ddt`` through a full run, each alone with four threads. The table gives
the port clock latency that ``syn/repair.tcl`` set (the fast corner's mean
insertion delay), the slow corner's mean beside it, and the worst setup slack
of the flow's report after clock tree synthesis (``4_cts_final.rpt``, slow
corner, placement parasitics). The RTL of ``kf_admit`` and ``kf_stats``
changed after these runs, on their worst paths, and ``kf_sched`` changed with
the pick window, so only ``kf_eof_pipe`` and ``kf_ddt`` were run on the RTL
of that time.

.. list-table::
   :header-rows: 1

   * - Unit
     - Register clock pins
     - Port clock latency (ns)
     - Slow corner mean (ns)
     - Setup slack after clock tree synthesis, slow (ns)
     - Worst path, and what changed since
   * - ``kf_sched``
     - 152
     - 0.225
     - 0.469
     - +0.49
     - between the pause state input and ``o_deq_class``. The round robin
       now makes a whole turn a cycle, not laid out
   * - ``kf_eof_pipe``
     - 1,284
     - 0.560
     - 0.918
     - +1.20
     - ``i_desc_valid`` to ``o_lkp_sa``
   * - ``kf_admit``
     - 3,537
     - 0.693
     - 1.126
     - +0.05
     - ``i_eod_desc`` into ``queue_used_r``, three hold delay cells on it.
       The descriptor is now registered and forwarded, not laid out
   * - ``kf_stats``
     - 4,732
     - 0.737
     - 1.196
     - +0.05
     - ``i_addr`` through the counter read multiplexer into the read flop.
       The read is now picked in two steps, not laid out

The run of ``kf_ddt`` on the RTL that wrote whole rows spent 28 minutes on
pin access and then more than two hours in global route, in repeated
congestion iterations, and was stopped there, so it gives no figure.

Before this round, every unit was laid out again with ``syn/pnr.sh``,
``KF_UNITS`` set to groups of units, two to four side by side with one or
two threads each, on a machine shared with simulation. Only the edge egress
port (``kf_egr_port``) finished the flow, in 3.6 hours, and
``syn/pnr_report.py`` passes it: 12,624 cells after layout, 0.58 mm\ :sup:`2`,
every net routed, no router DRC violation, the supply grid connected, and no
negative slack at either corner after parasitic extraction. The scheduler (``kf_sched``) was routed with no DRC
violation, but its run was stopped during the final report step. That step
and ``syn/pnr_timing.tcl`` were then run again with the flow's own targets
on the routed database, which gave the figures in the table, and
``syn/pnr_report.py`` still fails the unit because the recorded run ended
with status 143. For the other units the table gives the furthest figure
each run had produced: the flow's own report after clock tree synthesis
(``4_cts_final.rpt``, placement parasitics) and, where the run got that far,
the timing repair after global route (global route parasitics). Neither is a
sign-off figure. The cell counts are those of the flow's synthesis step.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells after synthesis
     - Die (mm\ :sup:`2`)
     - Setup slack after clock tree synthesis, slow (ns)
     - After global route
     - State
   * - ``kf_ddt``
     - 65,680
     - 7.29
     - +0.01
     - not reached
     - stopped in global route
   * - ``kf_admit``
     - 52,310
     - 1.44
     - +0.01
     - not reached
     - stopped in global route
   * - ``kf_stats``
     - 40,438
     - 1.35
     - +0.03
     - not reached
     - stopped in global route
   * - ``kf_regs``
     - 18,178
     - 0.74
     - +0.01
     - -0.13, -0.11 after repair, hold met
     - detailed route
   * - ``kf_queue_mgr``
     - 16,172
     - 7.84
     - +0.07
     - +0.22, hold met
     - detailed route
   * - ``kf_buf_mgr``
     - 14,023
     - 17.64
     - -0.97
     - not reached
     - global route
   * - ``kf_ing_port``
     - 14,374
     - 0.67
     - +0.75
     - +0.15 after repair, hold met (earlier RTL: +0.01)
     - global route
   * - ``kf_egr_port``
     - 7,124
     - 0.58
     - +2.92
     - +2.77, hold met
     - finished: routed with no DRC violation and no unrouted net, setup +2.859 ns slow and +3.996 ns fast, hold +0.708 ns slow and +0.052 ns fast after extraction
   * - ``kf_egr_port_ring``
     - 7,203
     - 0.58
     - +2.97
     - +2.82
     - detailed route
   * - ``kf_eof_pipe``
     - 4,606
     - 1.10
     - +0.02
     - -0.02, hold met
     - global route
   * - ``kf_sched``
     - 1,972
     - 0.44
     - +1.67
     - +1.29
     - routed with no DRC violation and no unrouted net, setup +1.667 ns slow and +3.501 ns fast, hold +0.514 ns slow and +0.204 ns fast after extraction (see below)

The hold repair after global route met its 0.2 ns margin in every unit that
got there. Setup did not survive global route in two of the units with the
thinnest margins: ``kf_regs`` fails by 0.13 ns (0.11 ns after the flow's
repair) and ``kf_eof_pipe`` by 0.02 ns. Three runs were stopped in global
route to free the machine for the final checks. The earlier run of the ingress port, before its stream inputs
were registered, failed setup by 0.44 ns after global route, from
``i_tdata`` through the parser into ``u_parse.o_sof_req``, and the repair
brought it to +0.01 ns.

The buffer manager is the one unit that fails after clock tree synthesis.
Its worst path runs from the read capture flops (``u_arb.cap_r``) through
the bank select to the output ``o_rd_data``. The launching flops see 3.45 ns
of clock tree on the 4.2 mm die, and the wire to the output pins takes most
of the rest, so the output budget of 3.75 ns is missed by 0.97 ns. Driving
``o_rd_data`` from a flop placed at the pins, one cycle later, is the likely
fix, and it is not made. The first form of its request flops had given
-0.08 ns in the same report.

The duplicate discard table was then changed to carry one entry, not whole
rows, from its verdict to the RAM write, which changes one entry through the
RAM write mask (see the duplicate discard design note). The cell count
before the change is that of the synthesis step of the layout run above.
After the change the synthesis step was run alone, with the command below
from the repository root.

.. code-block:: sh

   make -C $FLOW_HOME DESIGN_CONFIG=$PWD/syn/config.mk KF_UNIT=kf_ddt \
     WORK_HOME=$PWD/build/flow_ddt NUM_CORES=2 synth

.. list-table::
   :header-rows: 1

   * - ``kf_ddt``
     - Cells after synthesis
     - Of which in the compare and verdict (``kf_ddt_match``)
     - Of which in the stash (``kf_ddt_stash``)
   * - Row writes (the layout run above)
     - 65,680
     - not recorded
     - not recorded
   * - One-entry writes
     - 43,272
     - 14,551
     - 22,968

The cell counts come from the flow's ``synth_stat.txt`` and include the 24
SRAM macros. The unit has not been laid out since the change, so whether it
now passes global route is not known. The 32-entry stash in flops is now
more than half of the logic.

Timing changes to the RTL
-------------------------

The first layouts of every unit, stopped in global or detailed route, showed
these failures after clock tree synthesis, all on paths from a unit input
into deep logic or straight to an output:

.. list-table::
   :header-rows: 1

   * - Unit
     - Worst setup slack, slow (ns)
     - Path
     - Change
   * - ``kf_buf_mgr``
     - -10.3 (568 endpoints)
     - bank bit of a write request through the read and write picks into
       ``u_arb.bank_addr_r`` and out to ``o_wr_ready``, and the free engine's
       busy flag through two round robins to ``o_link_rd_ready``
     - request flops on every request port, every ready from a flop, then
       the write grant flopped before the banks, the finish into a flop and
       the free list pop moved to the end of its pointer logic
   * - ``kf_stats``
     - -1.2
     - ``i_addr`` to ``o_rdata``, a combinational counter read
     - registered events, clear and read, and a second APB wait state in
       the statistics window
   * - ``kf_eof_pipe``
     - -0.40
     - ``i_cfg`` through the descriptor merge to ``o_lkp_sa``
     - lookup request from the take register, descriptor ready from a flop
   * - ``kf_admit``
     - -0.12 (after global route)
     - ``i_cfg`` through the PFC logic
     - settings registered on entry
   * - ``kf_ing_port``
     - -0.44 before repair (after global route)
     - ``i_tdata`` through the parser
     - stream inputs, settings and ``i_init_done`` registered on entry
   * - ``kf_queue_mgr``
     - +0.02
     - ``i_deq_class`` into the queue counters
     - class decoded once, counter results prepared per class

Between the two buffer manager changes the unit was run through clock tree
synthesis on its own and failed setup by 0.40 ns at the slow corner in 28
endpoints (the write data select into ``u_arb.wdata_r``, ``i_fin_valid``
into the count RAM read enable, ``i_alloc`` into the free list pointers),
which the second change addresses. Hold at ``u_arb.wdata_r`` was -2.47 ns
before repair, from ``i_wr_req`` data bits, with 2.3 ns of clock tree delay
on a 4.2 mm die.

Two first attempts changed the configuration. ``kf_stats`` failed in clock
tree synthesis, because hold repair reached the resizer's limit of 20 % new
buffers with 4,523 endpoints failing, most of them counter flops fed from
inputs, so ``syn/repair.tcl`` now allows 50 %. ``kf_sched`` had its 2,636
port bits one track apart on a 420 um die and still had 922 Metal2 and
Metal3 spacing violations and shorts after three detailed route iterations,
so pins are now two tracks apart and the dies of the units with thousands of
port bits were enlarged. The second run of ``kf_sched`` routed with no DRC
violation after five iterations, but did not reach the final report.

Most of the remaining margin at unit inputs is taken by hold delay cells.
The inputs have a minimum delay of 0.12 ns, the fastest clock to output of
``sg13g2_dfrbp_1`` at the fast corner, after the port clock latency, and the
slow corner's hold checks use the same figure because an SDC delay cannot
differ by corner. ``syn/pnr_timing.tcl`` writes the worst input hold path of
each corner to ``pnr_input_hold_<corner>.rpt``, and ``syn/pnr_report.py``
prints its slack beside the unit's worst hold slack.

Not run
-------

``kf_regs``, ``kf_stats``, ``kf_queue_mgr``, ``kf_sched``, ``kf_admit``
(at five ports) and ``kf_ddt`` (at eight stash entries) pass on their final
RTL with the current SDC. The ingress ports, the egress ports and
``kf_eof_pipe`` were laid out on the RTL before the lossless wait flag, the
early word 1 read and the lossless write promotion, and have no layout of
the final RTL. Neither has ``kf_buf_mgr`` (see `Buffer manager`_).
``kf_eof_pipe`` has the larger hold margin after global route in
``syn/config.mk``, which no run has used yet. ``make pnr`` does not lay out
the top level, and nothing checks the paths between units. The layout is
checked by the router's DRC and a power grid connectivity check only.
Neither the GDS merge nor KLayout DRC, LVS or IR drop analysis is run.
