Layout
======

The full block has about 420,000 cells and 70 SRAM macros after synthesis
(``make synth``), far past the 40,000 cells that the stock OpenROAD flow takes in one run here.
So we lay it out unit by unit, at full size, and every distinct unit once.
The ten ingress ports, egress ports and schedulers differ only in their
``PORT`` parameter, so one of each is laid out. The egress port on an
interlink is the exception. It inserts the HSR tag or PRP trailer, which an
edge port never does, so it runs as a unit of its own (``kf_egr_port_ring``,
port 8). The ingress port runs as port 0, an edge port, which contains the
pause logic that an interlink port drops.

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
   * - ``pnr_violators_<corner>.rpt``
     - every endpoint with negative setup slack
   * - ``pnr_time.txt``
     - wall time and exit status of the unit's run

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
       20 %, for the hold repair of unit inputs (see below)
   * - ``HOLD_SLACK_MARGIN``
     - 0.2 ns
     - hold repair target, for the hold that the macro inputs need
   * - ``CORNERS``
     - ``slow fast``
     - both corners timed throughout

Constraints
-----------

Layout uses ``syn/constraint.sdc`` unchanged: ``core_clk`` at 12.5 ns, a
separate minimum and maximum delay on every port other than the clock, and
0.25 ns of clock uncertainty, which we keep after clock tree synthesis as a
margin. The port budgets give 3.75 ns of the period to the logic outside
each port and assume a flop behind it. At the block boundary this is what
the MACs and the APB master provide. At a unit boundary it is only a budget
that the neighbouring unit must keep as well. A unit that meets timing here
shows that its own logic fits in what is left of the period. A path through
two units whose sum exceeds the period, or a combinational path from one
unit's input to its output that meets the budget here but leaves none for
its neighbours, is not checked by ``make pnr``.

There is no timing exception. ``i_rst_n`` is timed like any other input;
the false path in ``syn/synth.sh`` applies only to the synthesis timing
step, before the reset has a buffer tree.

Results
-------

The first layout of every unit was started with ``syn/pnr.sh`` (the script
behind ``make pnr``), five units side by side with one thread each, on a
machine shared with other work. None had reached the end of the flow when
this was written, so the table below holds the figures that the runs had
produced by then, and no unit has a routed result yet. The cell counts are
those of the flow's synthesis step, and the slack is the flow's own report
after clock tree synthesis (``4_cts_final.rpt``, placement parasitics),
which is not a sign-off figure.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells after synthesis
     - Macros
     - Die (mm\ :sup:`2`)
     - Worst setup slack after clock tree synthesis (ns)
     - State
   * - ``kf_ddt``
     - 72,908
     - 24
     - 7.29
     - 0.01
     - global route
   * - ``kf_admit``
     - 49,638
     - 0
     - 1.44
     - 0.03
     - detailed route
   * - ``kf_stats``
     - 40,169
     - 0
     - 1.35
     - not reached
     - second attempt, synthesis
   * - ``kf_buf_mgr``
     - 18,902
     - 26
     - 17.64
     - -7.86
     - global route, congestion iterations
   * - ``kf_queue_mgr``
     - 17,845
     - 20
     - 7.84
     - 0.03
     - detailed route
   * - ``kf_regs``
     - 17,865
     - 0
     - 0.74
     - not reached
     - waiting
   * - ``kf_ing_port``
     - 11,771
     - 0
     - 0.67
     - not reached
     - waiting
   * - ``kf_egr_port``, ``kf_egr_port_ring``
     - 7,124 (port 0)
     - 0
     - 0.58
     - not reached
     - waiting
   * - ``kf_eof_pipe``
     - 4,127
     - 0
     - 1.10
     - not reached
     - waiting
   * - ``kf_sched``
     - 1,972
     - 0
     - 0.44
     - 0.67 (first attempt)
     - second attempt waiting

Two first attempts were stopped and changed the configuration:

- ``kf_stats`` failed in clock tree synthesis. Hold repair reached the
  resizer's limit of 20 % new buffers with 4,523 endpoints failing by up to
  0.79 ns, most of them counter flops fed from inputs. The unit's inputs
  have a minimum delay of 0.3 ns against an ideal clock edge, while its
  flops see the clock tree's insertion delay. ``syn/repair.tcl`` now allows
  50 %.
- ``kf_sched`` had its 2,636 port bits one track apart on a 420 um die and
  still had 922 Metal2 and Metal3 spacing violations and shorts after three
  detailed route iterations. Pins are now two tracks apart and the dies of
  the units with thousands of port bits were enlarged.

The buffer manager fails setup by up to 10.3 ns at the slow corner and
1.6 ns at the fast corner, in 568 endpoints, when its database after clock
tree synthesis (``4_cts.odb``) is timed per corner with placement
parasitics. The flow's own report gives -7.86 ns for the same stage. The
worst paths start at the bank bit of a write request (``i_wr_req[*].cell_id``
bit 0) and pass through the read round robin (``u_arb.u_rd_rr``) and then
the write pick into ``u_arb.bank_addr_r``, or straight out to
``o_wr_ready``. ``o_link_rd_ready`` is reached from ``u_free_eng.busy_r``
through the free engine's step round robin and the link table's read round
robin. These paths need changes in the RTL. Its hold fails by up to 2.4 ns
from ``i_wr_req`` data bits to ``u_arb.wdata_r``, with 2.3 ns of clock tree
insertion delay on a 4.2 mm die.

The buffer manager was then changed so that every request port (word writes
and reads, metadata and link reads, releases) goes into request flops and
every ready comes from a flop. Run alone through clock tree synthesis with
two threads, and timed the same way, it fails setup by 0.40 ns at the slow
corner in 28 endpoints and meets it at the fast corner with +2.59 ns. The
flow's own report gives -0.08 ns. Hold is -2.47 ns slow and -1.96 ns fast at
that stage, from ``i_wr_req`` data bits to ``u_arb.wdata_r`` as before, and
is left to the hold repair of the later steps. The run stopped after clock
tree synthesis, so there is no routed figure. The remaining setup paths are:

.. list-table::
   :header-rows: 1

   * - Path
     - Worst slack, slow corner (ns)
     - Endpoints
   * - Write pick from the request flops (``u_wr_req``) through the one-hot
       select of the ten ports' data into ``u_arb.wdata_r``
     - -0.40
     - 22
   * - ``i_fin_valid`` through the release gating of ``u_refcnt`` into
       ``u_refcnt.rd_en_r``, most of it hold delay cells
     - -0.25
     - 1
   * - ``i_alloc`` through the pop of a free list into its RAM queue
       pointers
     - -0.05
     - 5

The RTL has since been changed for all three paths, and the unit has not
been laid out again, so the table is the state before the change. The write
grant and the bank request now wait one more cycle in flops, and the data is
selected from the port in that cycle, while the port still holds it. Word
reads answer one cycle later as a result. ``i_fin_valid`` goes into a flop
before it gates the releases, and the free list works out its refill read for
both outcomes of the pop, which only selects one. The hold path from the
``i_wr_req`` data bits into ``u_arb.wdata_r`` is unchanged by this, because
the data still passes only a select of a few gates from the port to that
flop. Its hold slack is set by the clock tree insertion delay against the
minimum input delay, and is left to the hold repair as before.

``kf_admit`` had -0.12 ns of setup slack after global route, from the
configuration input ``i_cfg`` through the PFC logic (``u_pfc``) into
``u_pfc.o_pause_req``. Hold repair had put delay cells on the same path, so
the minimum input delay costs setup here as well.

``kf_stats`` failed setup from ``i_addr`` to ``o_rdata`` by 1.2 ns after
clock tree synthesis, because its counter read was combinational between
two port budgets. The read is now registered in ``kf_stats`` and the
statistics window takes a second APB wait state. Both register units were
then run alone, one after the other, with the flow's ``cts`` target and
the unit's own ``KF_UNIT`` and ``WORK_HOME``. The table gives the flow's
report after clock tree synthesis (``4_cts_final.rpt``), with placement
parasitics.

.. list-table::
   :header-rows: 1

   * - Unit
     - Worst setup slack, slow corner (ns)
     - Worst hold slack, fast corner (ns)
     - Hold repair
     - Worst setup path
   * - ``kf_stats``
     - +0.03 (-2.30 after detailed placement)
     - +0.20
     - 450 buffers for 4,726 endpoints
     - ``i_addr[2]`` through the address decode and the read multiplexer
       into ``rdata_r``
   * - ``kf_regs``
     - +0.01 (+0.24 after detailed placement)
     - +0.20
     - 2,982 buffers for 2,680 endpoints
     - ``i_paddr[11]`` through the address decode and the read data
       multiplexer into ``rdata_r`` (``o_prdata``)

In both units the worst path runs from an address input, so its capture
flop gains the clock tree's insertion delay (about 1.1 ns in ``kf_stats``)
against the ideal input edge. In ``kf_regs`` the hold repair has put 1.3 ns
of delay cells on that path next to ``rdata_r``. Neither unit has been
routed, so these slacks are not sign-off figures.

Second run of the small units
-----------------------------

The first runs above were stopped at 14:46, each still in global or detailed
route. The six small units were then started again with ``syn/pnr.sh``
(``KF_UNITS`` set to them, four side by side with two threads each) on a
quiet machine. The table gives the state 40 minutes later, with the flow's
own report after clock tree synthesis (``4_cts_final.rpt``), which is again
not a sign-off figure. ``kf_regs`` and ``kf_egr_port_ring`` had not started.

.. list-table::
   :header-rows: 1

   * - Unit
     - Worst setup slack after clock tree synthesis (ns)
     - Worst hold slack (ns)
     - State
   * - ``kf_sched``
     - +1.67
     - +0.20
     - detailed route, 492 violations left in the second iteration
   * - ``kf_egr_port``
     - +2.92
     - +0.20
     - detailed route, first iteration
   * - ``kf_ing_port``
     - +0.05
     - not reported
     - detailed route, first iteration
   * - ``kf_eof_pipe``
     - -0.40
     - -0.25
     - global route

``kf_eof_pipe`` fails on a path from the configuration input ``i_cfg``
through the descriptor merge (``u_merge``) straight to the lookup output
``o_lkp_sa``. Between two port budgets of 3.75 ns this leaves 5 ns, so the
path must be registered in the unit or its budget checked at the top level.

Registered lookup request
-------------------------

The frame pipeline now drives the lookup request from its take register and
the descriptor ready from a flop, and ``kf_admit`` registers the settings it
reads. ``kf_eof_pipe`` was laid out again on its own with the flow's ``cts``
target (two threads). After clock tree synthesis (``4_cts_final.rpt``) it
meets setup at the slow corner by 0.02 ns, with no negative hold slack. The
worst path runs from ``i_desc_valid`` through the merge into the take
register. Hold repair put five delay cells on it (3.1 ns), because the
inputs arrive 0.3 ns after the edge while the capturing flops see up to
0.9 ns of clock tree, so this margin may not survive routing. Registering
the descriptors on entry would take those cells off the merge.

The unit keeps a few short paths from an input straight to an output. The
lookup valid is gated by ``i_lkp_ready``, because the table accepts a lookup
only in a cycle it is ready. The end decision request carries the table
result of its own cycle, and the queue, metadata, finish, commit and
own-frame outputs use the admission answer of their cycle, because the table
expects the commit in the cycle after its result. Each of them has at least
the worst slack above.

Not run
-------

No unit finished its layout in either run, so there is no routed figure,
DRC count or unrouted net count yet, and ``syn/pnr_report.py`` has not read
a complete set of reports. ``make pnr`` does not
lay out the top level, and nothing checks the paths between units. The
interlink ingress port (port 8) is not laid out. The layout is checked by the router's DRC and a power grid
connectivity check only. Neither the GDS merge nor KLayout DRC, LVS or IR
drop analysis is run.
