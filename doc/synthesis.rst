Synthesis and timing
====================

We synthesize the full-size block, ten ports and every table at its real size,
with the stock OpenROAD flow for IHP SG13G2 and time the netlist at 80 MHz at
the slow and fast corners. The flow reads the RTL through the slang frontend
and maps every large array to the PDK's SRAM macros. Synthesis is
hierarchical: each unit instance is mapped to standard cells on its own and
the design is flattened afterwards, which avoids the long buffer chains that
mapping the flat design left behind. Layout is a separate step (``make pnr``)
and is not covered here.

Running it
----------

``make synth`` runs ``syn/synth.sh`` and then ``syn/report.py``. The script
needs ``FLOW_HOME`` (the flow directory) and ``PDK_ROOT``, with ``yosys`` and
``openroad`` on the path. In ``build/synth`` it runs the flow from a clean
state through synthesis and the first floorplan step, and then a timing step
on both netlists, which writes its reports to
``build/synth/reports/ihp-sg13g2/kf_tm/base``. A full run takes 30 to 60
minutes and peaked at 2.5 GB in an earlier run.

The synthesized netlist is not what the chip will get. The floorplan step
removes the buffers that synthesis inserted and sizes up and swaps cells where
setup fails (``repair_timing`` with the sequence ``unbuffer,sizeup,swap``), and
it ties constant inputs to tie cells. We judge full-size timing on the netlist
after that step (``2_1_floorplan``) and keep the raw synthesis netlist
(``1_synth``) as a reference.

.. list-table::
   :header-rows: 1

   * - Report, per netlist and corner
     - Contents
   * - ``<netlist>_design.txt``
     - instance count, macro count, area
   * - ``<netlist>_slack_<corner>.txt``
     - worst setup and hold slack
   * - ``<netlist>_setup_<corner>.rpt``
     - the 200 worst setup endpoints, one path each
   * - ``<netlist>_violators_<corner>.rpt``
     - every endpoint with negative setup slack
   * - ``<netlist>_hold_<corner>.rpt``
     - the 50 worst hold endpoints
   * - ``<netlist>_reset_<corner>.rpt``
     - the worst paths from ``i_rst_n``

``report.py`` prints the instance count, the macro count, the area and the
worst setup and hold slack per corner for both netlists, and then the failing
setup endpoints grouped by register. It exits with 1 when a report is missing
or holds a line it cannot read, and with 2 when the floorplan netlist has
negative setup slack at either corner. Hold is printed but does not fail the
run, because before the clock tree is built and hold is repaired the figure
says little (see below). ``make pnr`` judges hold.

The variable ``KF_FILE_LIST`` selects another file list than ``rtl/kf_tm.f``,
which is useful to try a changed unit in a copy without touching the shipped
list.

Constraints
-----------

``syn/constraint.sdc`` holds one clock and the port budgets. Every port other
than the clock gets a separate minimum and maximum delay. We assume a flop
behind every port on the MAC and APB side, on the same clock.

.. list-table::
   :header-rows: 1

   * - Item
     - Value
   * - ``core_clk`` on ``i_clk``
     - 12.5 ns (80 MHz)
   * - clock uncertainty
     - 0.25 ns, for the clock tree that does not exist yet
   * - input delay, maximum and minimum
     - 3.75 ns (30 % of the period) and 0.12 ns, the fastest clock to
       output of ``sg13g2_dfrbp_1`` at the fast corner
   * - output delay, maximum and minimum
     - 3.75 ns and -0.2 ns
   * - input drive
     - ``sg13g2_buf_4``
   * - output load
     - 20 fF

The SDC has no timing exception. The timing step alone takes the paths from
``i_rst_n`` out of the figures, after writing them to ``reset_<corner>.rpt``.
Before placement the reset has no buffer tree and drives tens of thousands of
gates from one pin, so its delay says nothing about the RTL. The layout flow
buffers the reset and times it with everything else.

RAM mapping
-----------

Every RAM sits behind ``kf_ram_1p`` or ``kf_ram_1r1w``. Simulation, lint and
``make elab`` use the behavioral array in the wrapper. The synthesis flow
defines ``KF_MACROS``, and then every array of more than 4,096 bits is built
from SG13G2 SRAM macros, while smaller ones stay in flops.

The single-port wrapper picks the shallowest macro depth of 256, 512, 1,024 or
2,048 words that holds the array, tiles it 64 bits wide and splits deeper
arrays by address into rows. The last tile is the narrowest macro that holds
the remaining bits. The two-port wrapper does the same with 32-bit tiles and at
most 1,024 words, the deepest two-port macro in the PDK. Port A of a two-port
macro only writes and port B only reads. Write masks are tied to all ones, the
BIST ports are tied off and the ``DLY`` pins are tied high, as the macro
datasheet requires.

A macro keeps its read data until its next read, so the wrappers keep the
contract of the behavioral model (read data the cycle after the read, held
until the next read) by holding the row of the last read. For arrays split by
address this row select is a flop followed by a mux behind the macro outputs.
The cell buffer banks set ``OUTPUT_REG`` on ``kf_ram_1p``, which captures
every macro output in a flop of its own and puts the row select after these
flops, so their read data comes two cycles after the read on both builds.
A read of the address written in the same cycle is undefined on the two-port
macros, as it is in the contract.

.. list-table::
   :header-rows: 1

   * - Array
     - Instance
     - Words x bits
     - Macros per instance
   * - cell buffer bank (x2)
     - ``u_buf_mgr.u_arb.g_bank[*].u_ram``
     - 4,096 x 256
     - 8 x ``1P_2048x64``
   * - duplicate discard sub-table (x4)
     - ``u_ddt.g_ram[*].u_ram``
     - 256 x 344
     - 5 x ``1P_256x64``, 1 x ``1P_256x32``
   * - queue next pointers (x10)
     - ``u_queue_mgr.g_port[*].u_port.u_next_ram``
     - 2,048 x 11
     - 2 x ``2P_1024x16``
   * - frame metadata (x2)
     - ``u_buf_mgr.u_meta.g_bank[*].u_ram``
     - 1,024 x 38
     - 1 x ``2P_1024x32``, 1 x ``2P_1024x16``
   * - reference counts (x2)
     - ``u_buf_mgr.u_refcnt.g_bank[*].u_ram``
     - 1,024 x 28
     - 1 x ``2P_1024x32``
   * - cell links (x2)
     - ``u_buf_mgr.u_link.g_bank[*].u_ram``
     - 1,024 x 11
     - 1 x ``2P_1024x16``
   * - free lists (x2)
     - ``u_buf_mgr.g_free[*].u_free.u_ram``
     - 1,024 x 10
     - 1 x ``2P_1024x16``

That is 70 macros in all. The macro names in the table drop the common
``RM_IHPSG13_`` prefix and the ``_c2_bm_bist`` suffix. The slow-corner Liberty
gives 9.0 ns from clock to data for ``1P_2048x64``, which leaves about 3 ns for
the wire to the capture flop.

Results
-------

The figures below come from one ``make synth`` run on the full design as
listed in ``rtl/kf_tm.f``, at commit f3fd77a, whose RTL is that of this
tree.

.. list-table::
   :header-rows: 1

   * - Figure
     - Synthesis netlist
     - After floorplan
   * - instances (cells and macros)
     - 631,848
     - 597,183
   * - SRAM macros
     - 70
     - 70
   * - area
     - 28.26 mm\ :sup:`2`
     - 24.94 mm\ :sup:`2`
   * - of which macros
     - 15.02 mm\ :sup:`2`
     - 15.02 mm\ :sup:`2`
   * - worst setup slack, slow corner
     - +3.053 ns
     - +3.053 ns
   * - worst setup slack, fast corner
     - +6.507 ns
     - +6.509 ns
   * - worst hold slack
     - -0.942 ns (slow)
     - -0.942 ns (slow)
   * - worst reset path, slow corner (left out of the figures above)
     - +2.915 ns
     - +2.977 ns

Setup is met at both corners on both netlists. The worst path at the slow
corner runs from a ``1P_2048x64`` macro of a cell buffer bank into its
capture flop (``g_out_reg.row_rdata_r``), the 9 ns clock to data of the
macro plus the wire. No path of the word arbiter comes closer. The run took
about 40 minutes beside two layout runs and a CI run.

The worst hold endpoints at both corners are address, data and enable pins
of the SRAM macros of the cell buffer banks, driven straight from flops with
an ideal clock. The macro asks for about 1 ns of hold at the slow corner. The
layout flow repairs hold with delay cells after the clock tree is built
(``HOLD_SLACK_MARGIN`` is 0.2 ns in ``syn/config.mk``).

Not run
-------

Layout and timing with extracted parasitics are part of ``make pnr``. The
gate-level checks of the synthesized netlist (``make gate``) are described in
the gate note.
