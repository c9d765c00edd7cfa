Synthesis and timing
====================

We synthesize the full-size block, ten ports and every table at its real size,
with the stock OpenROAD flow for IHP SG13G2 and time the netlist at 80 MHz at
the slow and fast corners. The flow reads the RTL through the slang frontend,
maps every large array to the PDK's SRAM macros and flattens the design before
mapping it to standard cells. Layout is a separate step (``make pnr``) and is
not covered here.

Running it
----------

``make synth`` runs ``syn/synth.sh`` and then ``syn/report.py``. The script
needs ``FLOW_HOME`` (the flow directory) and ``PDK_ROOT``, with ``yosys`` and
``openroad`` on the path. It runs the flow from a clean state up to synthesis in
``build/synth`` and then a timing step on the synthesized netlist, which writes
its reports to ``build/synth/reports/ihp-sg13g2/kf_tm/base``. A full run takes
about 50 minutes, most of it in the ABC mapping of the flat design.

.. list-table::
   :header-rows: 1

   * - Report
     - Contents
   * - ``synth_stat.txt``
     - cell count and area per cell type, written by Yosys
   * - ``slack_<corner>.txt``
     - worst setup and hold slack of the corner
   * - ``setup_<corner>.rpt``
     - the 200 worst setup endpoints, one path each
   * - ``violators_<corner>.rpt``
     - every endpoint with negative setup slack
   * - ``hold_<corner>.rpt``
     - the 50 worst hold endpoints
   * - ``reset_<corner>.rpt``
     - the worst paths from ``i_rst_n``

``report.py`` prints the cell count, the macro count, the area, the worst setup
slack per corner and the worst hold slack, and then the failing endpoints
grouped by the register they end in. It exits with 1 when a report is missing
or holds a line it cannot read, and with 2 when setup or hold slack is
negative anywhere, so ``make synth`` fails until timing is met.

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
     - 3.75 ns (30 % of the period) and 0.3 ns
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
the row mux and the capture flop.

Results
-------

The figures below come from one ``make synth`` run (``syn/synth.sh`` then
``syn/report.py``) on the full design as listed in ``rtl/kf_tm.f``. Synthesis
took 46 minutes and the timing step under one minute.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - standard cells and macros
     - 728,490
   * - of which buffers and delay cells
     - 395,305
   * - flops
     - 69,990
   * - SRAM macros
     - 70
   * - area
     - 24.46 mm\ :sup:`2` (macros 15.02 mm\ :sup:`2`)
   * - worst setup slack, slow corner
     - -34.009 ns
   * - worst setup slack, fast corner
     - -7.767 ns
   * - worst hold slack
     - -0.993 ns (slow corner)
   * - failing setup endpoints, slow corner
     - 45,789 in 98 registers
   * - failing setup endpoints, fast corner
     - 6,355 in 24 registers
   * - worst reset path, slow corner (left out of the figures above)
     - -96.084 ns

Timing is not met. The slow corner is the one that counts, and its figures
are pessimistic before layout for two reasons. ABC buffers wide fan-outs as
long chains of small buffers (the 395,305 buffers), and nets it left alone
carry hundreds of loads on one small gate, which the slow Liberty turns into
several nanoseconds (a FIFO read pointer driving 265 mux inputs costs 10.9 ns).
The flow removes these buffers at floorplan and buffers again during
placement. The fast corner has neither problem to the same degree, so an
endpoint that fails there has too much logic for one cycle whatever layout
does.

The 50 worst hold endpoints at both corners are data, address and enable
inputs of the SRAM macros, driven straight from flops. The worst macro pin asks for
1.0 ns of hold at the slow corner, and there is no clock tree yet. The
layout flow repairs hold with delay cells (``HOLD_SLACK_MARGIN`` is 0.2 ns in
``syn/config.mk``), so these are not RTL faults.

Changes since this run
----------------------

The figures above and the rows below come from one run of the full design.
The four worst groups were then reworked in the RTL, each checked by a
unit-level synthesis (Yosys mapping to the slow Liberty and OpenSTA at
12.5 ns, without placement) and by the full regression. The full-size
``make synth`` has not been run again since, so these are estimates.

.. list-table::
   :header-rows: 1

   * - Group
     - Change
     - Unit estimate, worst slack before and after (slow corner)
   * - ``kf_ddt`` compare and verdict
     - Compare and verdict in separate cycles, forwarding only from registers,
       ``DDT_LKP_LAT`` from 4 to 5, hashes computed before the operation
       select
     - -9.15 ns to +4.51 ns with gain buffering; without buffering the unit
       still fails at -33.4 ns on one high fan-out net
   * - ``kf_buf_arb`` write path
     - Each bank's write candidate chosen beside the read pick, ingress
       write requests from an output register, word data in its own FIFO
     - -16.05 ns to +4.39 ns, with a new -2.99 ns path on an unbuffered
       258-load read pointer
   * - ``kf_regs`` decode
     - Write decode, strobes and refusal checks registered in the first
       access cycle
     - -20.93 ns to -7.15 ns without buffering, +3.50 ns with buffering
   * - ``kf_eof_merge`` pick
     - Round-robin order kept as a registered matrix, lossless and
       best-effort picks side by side
     - -28.87 ns to +1.06 ns

Failing paths
-------------

Each row is one group of failing endpoints, named by the register the paths
end in, with its worst slack at both corners. The start and the logic are
given where we traced the worst path back through the netlist. Rows with a
figure in both columns fail at both corners, so they need RTL changes. Register names are as Yosys writes them, which for an output
driven straight from a register is the output port.

.. list-table::
   :header-rows: 1

   * - Ends in
     - Slow (ns)
     - Fast (ns)
     - Start and logic
   * - ``u_ddt.o_res_dest``, ``o_res_dup``, ``o_res_own``,
       ``p4_verdict_r``, ``p4_rows_r`` (``kf_ddt``)
     - -34.009
     - -7.767
     - From ``p5_verdict_r`` and ``stash_slot``. The compare stage forwards
       ``p6_rows_nxt``, the row being built from the commit in the same cycle
       (a 32-to-1 stash entry mux or a 16-to-1 way mux, merged with
       ``i_cmt_kept``), and then compares 16 ways and the stash against the
       key, with the expiry subtract, and picks the first hit. Forwarding
       from a register and splitting the compare from the verdict would take
       it apart.
   * - ``u_ddt.u_stash.o_entries``, ``u_ddt.p6_rows_r``
       (``kf_ddt``, ``kf_ddt_stash``)
     - -27.690
     - -4.694
     - From ``stash_slot``. The same commit-stage entry update, written into
       the stash and the row register.
   * - ``u_ddt.ram_addr_r``, ``u_ddt.p1_r``, ``u_ddt.ram_en_r``
       (``kf_ddt``)
     - -20.953
     - -1.753
     - From the configuration registers (``u_regs.g_port[*].u_port.o_cfg``
       and the global ones) through the operation select and the four
       hashes into the RAM address flop. ``ram_en_r`` starts at
       ``init_active_r`` and is met at the fast corner.
   * - ``u_buf_mgr.u_arb.wdata_r``, ``bank_addr_r``, ``bank_we_r``,
       ``bank_en_r``, ``u_wr_rr.above_r``, ``write_turn_r`` (``kf_buf_arb``)
     - -19.235
     - -1.128
     - From the read pointer of an ingress word FIFO
       (``g_ing[*].u_ing_port.u_pack.u_word_fifo.rd_ptr_r``, a flop copy of it
       with fan-out 265). The FIFO read mux feeds the arbiter's write request,
       and in one cycle the arbiter picks the read (lossless, then round
       robin), muxes the read request to find its bank, filters the writes to
       the other bank, picks the write the same way and muxes 256 bits of
       write data. Registering the requests and choosing both write
       candidates before the read grant is known would shorten it.
   * - ``g_ing[*].u_ing_port.u_pack.u_word_fifo.o_count``, ``rd_ptr_r``
       (``kf_fifo`` in ``kf_ing_pack``)
     - -18.607
     - -0.897
     - The FIFO pop comes from the arbiter grant above, so the same chain
       ends here.
   * - ``u_regs.g_port[*].u_port.o_cfg``, ``u_regs.o_pslverr``,
       ``u_regs.o_prdata`` (``kf_regs``, ``kf_regs_port``)
     - -12.755
     - -0.789
     - From ``i_paddr``. The APB address decode and write strobe to the
       per-port configuration registers, after 3.75 ns of input delay.
   * - ``g_egr[*].u_egr_port.u_read`` (``link_state_r``, ``act_cell_idx_r``,
       ``o_link_rd_cell``, ``act_word_r``, ``u_tag_fifo``) (``kf_egr_read``)
     - -16.996
     - -0.265
     - From an ingress word FIFO read pointer, as for ``wdata_r``, through
       the arbiter's read pick and read response.
   * - ``u_buf_mgr.u_arb.rsp_ram_r``, ``bank_ram_r``, ``u_rd_rr.above_r``
       (``kf_buf_arb``)
     - -15.240
     - met
     - The read pick of the same arbiter.
   * - ``u_eof_pipe.stage_nxt``, ``u_eof_pipe.u_merge`` (``kf_eof_pipe``,
       ``kf_eof_merge``)
     - -13.144
     - met
     - From the configuration registers (``u_regs`` ``o_cfg``).
   * - ``u_queue_mgr.g_port[*].u_port`` (``head_r``, ``count_r``,
       ``tail_r``) (``kf_que_port``)
     - -8.495
     - met
     - From ``u_eof_pipe.o_enq`` (the enqueue request of the frame
       pipeline).
   * - ``g_egr[*].u_egr_port.u_axi`` (``skid_beat_r``, ``o_tdata``,
       ``o_tkeep``, ``o_tlast``) and ``u_edit`` (``kf_egr_axi``,
       ``kf_egr_edit``)
     - -7.694
     - met
     - From the read pointer of the egress plan FIFO
       (``g_egr[*].u_egr_port.u_plan_fifo.rd_ptr_r``).
   * - ``g_ing[*].u_ing_port`` (``o_desc``, ``u_parse`` slots and counts,
       ``u_pack.store_r``) (``kf_ing_port``, ``kf_ing_parse``,
       ``kf_ing_pack``)
     - -6.939
     - met
     - ``o_desc`` from the ingress word FIFO read pointer. The parser
       registers were not traced.
   * - ``u_admit`` (``u_pfc.pair_used_r``, ``total_used_r``,
       ``queue_used_r``, ``head_used_r``) (``kf_admit``, ``kf_admit_pfc``)
     - -5.208
     - met
     - Not traced.
   * - ``u_stats.port_count_r``, ``g_egr[*].u_sched.deficit_r``
       (``kf_stats``, ``kf_sched``)
     - -2.335
     - met
     - Not traced.

``violators_slow.rpt`` lists all 45,789 failing endpoints, and the rows above
cover their registers down to -2 ns. The rows marked as met at the fast
corner may close once layout has buffered the netlist, and they should be
checked again after ``make pnr`` before any RTL is changed for them.

Not run
-------

Layout and timing with extracted parasitics are part of ``make pnr`` and were
not run here. The gate-level checks of the synthesized netlist (``make gate``)
are described in the gate note.
