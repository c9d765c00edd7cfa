Gate-level checks
=================

The netlist that ``make synth`` writes (``1_2_yosys.v``, the Yosys netlist of
the flow's synthesis step) is checked in two ways before layout. It must leave
reset with every control output known when it starts from X, and it must pass
top-level tests of the RTL testbench, with the reference model's expected
values. ``make gate`` runs both, outside CI. It is meant to run with ``make pnr``.

Running it
----------

``make gate`` runs ``dv/gate/run.sh`` on
``build/synth/results/ihp-sg13g2/kf_tm/base/1_2_yosys.v``. ``GATE_NETLIST``
names another netlist, ``JOBS`` sets the compile jobs and ``GATE_OPT`` the C++
optimization of the testbench build (``-O0`` by default). The script needs
``PDK_ROOT``, Icarus Verilog, Yosys, Verilator and the Python of the top-level
tests. It fails when the netlist, a tool or a PDK file is missing, and it
exits with 1 when either check fails. Its work files go to ``build/gate``.

Reset from X
------------

``dv/gate/tb_gate_reset.sv`` runs the netlist in Icarus with the PDK's cell
models (``sg13g2_stdcell.v`` and its UDPs, with ``-gno-specify``) and the PDK's
SRAM models. Every flop and every memory word powers up as X, and nothing is
initialized. The testbench holds ``i_rst_n`` low for 16 cycles and releases
it. All inputs stay idle (no ``tvalid``, no APB transfer, ``tready`` high,
no pause state).

From the first cycle after reset the testbench samples these outputs in the
middle of every cycle: ``o_rx_tready``, ``o_tx_tvalid``, ``o_tx_tlast``,
``o_tx_tuser``, ``o_pause_req``, ``o_pready``, ``o_pslverr`` and ``o_irq``. It
also checks ``o_tx_tdata`` and ``o_tx_tkeep`` in every cycle where
``o_tx_tvalid`` is high, which covers the abort beat each port sends after
reset. It runs until ``o_rx_tready`` is high on every port, which marks the end
of the table clear sweep, and 500 cycles more. Any bit that is ever X or Z is
printed with its name and the first cycle it was seen, and the run exits with
1. It also fails when ``o_rx_tready`` has not risen on every port 4,000 cycles
after reset.

The SRAM models are compiled with ``FUNCTIONAL`` defined. Their timing view
drives the memory only through the delayed signals of its specify block, which
``-gno-specify`` leaves undriven.

What the check shows and what it does not
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A pass shows that, as Icarus evaluates X, every flop that reaches a control
output within the run is reset or is loaded from reset state before it is
used, and that no such path reads an SRAM word before it is written. It also shows that
the control outputs are known from the first cycle after reset. We checked that
it can fail: a copy of the netlist with ``o_irq`` ORed with a flop that is never
reset fails with ``o_irq`` named.

Icarus does not model a real power-up, so a pass does not prove every power-up
state safe. Three effects work in different directions:

* The gate models are pessimistic. X on both legs of reconvergent logic stays
  X where a chip would resolve it, so the check can fail on a netlist that is
  correct in silicon. It has not done so on this design.
* The SRAM models are optimistic. They test their enables with ``if`` and
  treat an X enable as low, so an X write or read enable goes unseen, and a
  write to an X address changes nothing. The UDP flops give X for X on the
  data input, as they should. They are optimistic only for X on the clock or
  on ``RESET_B``, and neither occurs here (the reset is synchronous, and every
  one of the 77,181 flops has ``RESET_B`` tied high).
* A chip powers up with each flop at 0 or 1. A known output in Icarus implies a
  known output for every such state only where the simulation is not
  optimistic.

The run covers idle inputs only. Reset in mid-frame on ingress and egress and
a two-cycle reset during the table clear are tested on the RTL
(``test_reset.py``), not here. The simulation has no delays, so it says
nothing about the timing of the reset, which is left to timing analysis. ``o_prdata`` and ``o_tx_tdata`` outside
``tvalid`` are not checked.

Top-level tests on the netlist
------------------------------

For Verilator, Yosys reads the cell Liberty file (``read_liberty
-ignore_miss_func``), replaces every cell with its Liberty function and writes
the netlist again. So the tests run on the same cell functions that synthesis
and timing use, while the reset check runs on the PDK's Verilog models.
Verilator 5.052 also lints the Verilog models without error on a small
netlist, but we have not simulated the design with them. The script stops if a
kit cell is left or a net is undriven after that step, so a cell without a
function cannot turn into a silent open. Units that the synthesis netlist keeps as
modules (it marks them ``keep_hierarchy``) stay modules. The SRAM macros stay black
boxes at this step and take the PDK's functional models in Verilator, so the
tests also check the RAM wrappers' mapping onto the macros (pin use, tiling,
row select and read data hold), as far as they use each RAM.

The testbench is ``dv/top/tb_top.sv`` with the netlist in place of the RTL. The
cover points and the bound SVA of the RTL build are left out, because they
refer to RTL modules. The build uses ``--x-assign unique --x-initial unique``,
and every run starts from random flop and memory contents as in RTL. The
existing runner runs the tests with ``KFTM_BUILD`` pointed at the gate build
and ``KFTM_PREBUILT=1``, which makes it use that binary as it is and never
rebuild it from the RTL. The tests and their expected values are unchanged.

.. list-table::
   :header-rows: 1

   * - Test
     - What it covers
   * - ``test_path.py::test_unicast_full_rate``
     - unicast on all ten ports at once at one beat per cycle, 60 frames from
       60 to 1,524 bytes, tagged and untagged, every bank and the multi-cell
       links, counters read back
   * - ``test_path.py::test_forward_mask``
     - multicast to four ports from one stored copy (reference
       counts), ``FWD_MASK`` and the own-port rule
   * - ``test_ddt.py::test_copies_same_cycle[prp]``
     - PRP copies arriving on both interlinks in one cycle, duplicate discard
       table lookups and inserts, trailer handling

Results
-------

The figures come from ``make gate JOBS=2`` on the netlist of the full-size
``make synth`` run given in the synthesis note (commit f3fd77a), with the
units kept as separate modules, on a machine shared with two layout runs
and a CI run.

.. list-table::
   :header-rows: 1

   * - Step
     - Result
     - Wall time
     - Peak memory
   * - Icarus compile
     - compiled
     - 62 s
     - 7.1 GB
   * - Reset from X
     - pass, control outputs known from the first reset cycle on,
       ``o_rx_tready`` high on every port from cycle 258 after reset, 758
       cycles checked
     - 129 s
     - 2.5 GB
   * - Yosys cell expansion
     - no kit cell left, no undriven net
     - 226 s
     - 6.9 GB
   * - Verilator
     - C++ written
     - 663 s
     - 9.1 GB
   * - C++ compile, ``-O0``, 2 jobs
     - built
     - 128 s
     - 0.7 GB per compiler
   * - ``test_unicast_full_rate``
     - pass, ended at cycle 4,156
     - 19 s for the three tests
     - under 0.1 GB
   * - ``test_forward_mask``
     - pass, ended at cycle 3,362
     -
     -
   * - ``test_copies_same_cycle[prp]``
     - pass, ended at cycle 5,261
     -
     -

The whole target took about 21 minutes.

Both checks were also run, on the netlist of an earlier ``make synth`` run,
on a copy with two faults added at the top level: ``o_irq`` ORed with a flop
that is never reset, and bit 4 of port 2's ``o_tx_tdata`` inverted. The reset check failed naming ``o_irq``, and
both path tests failed with the frames to port 2 reported missing and their
altered copies unexpected, on no other port.

Floorplan netlist
-----------------

The floorplan step of the flow repairs timing by removing buffers, sizing and
swapping cells, and it adds tie cells, so its netlist differs from the
synthesis netlist. We wrote it from ``2_1_floorplan.odb`` of the same run with
OpenROAD's ``write_verilog`` (597,183 instances, 70 SRAM macros, one flat
module) and ran ``make gate`` on it:

.. code-block:: shell

   cat > write.tcl <<'EOF'
   read_db build/synth/results/ihp-sg13g2/kf_tm/base/2_1_floorplan.odb
   write_verilog build/gate/2_1_floorplan.v
   EOF
   openroad -exit -no_splash write.tcl
   make gate GATE_NETLIST=build/gate/2_1_floorplan.v

.. list-table::
   :header-rows: 1

   * - Step
     - Result
     - Wall time
     - Peak memory
   * - Icarus compile and reset from X
     - pass, same figures as the synthesis netlist
     - 37 s and 83 s
     - 5.7 GB and 2.1 GB
   * - Yosys cell expansion
     - no kit cell left, no undriven net
     - 177 s
     - 6.9 GB
   * - Verilator and C++ compile
     - built
     - 407 s and 152 s
     - 6.8 GB and 0.6 GB per compiler
   * - the three tests
     - 3 of 3 pass, ending at the same cycles as on the synthesis netlist
     - 49 s for the three
     - under 0.1 GB

``make gate`` has no target for this netlist of its own, because
``make synth`` does not write it.

Not run
-------

* The routed netlist, which does not exist yet.
* Any test other than the three above on a netlist, and any run with SDF
  timing.
* Reset under traffic from X, and a reset shorter than 16 cycles from X.
