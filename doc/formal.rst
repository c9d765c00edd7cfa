Kaifeng-TM formal verification
==============================

We prove the properties that simulation misses most easily on the two units
where they live: exclusive ownership of buffer cells, reference counts that
reach zero exactly once, and a bound on how long a waiting lossless queue goes
unserved. The proofs run SymbiYosys on the RTL as shipped, read through Yosys
``read_slang``, at reduced sizes set by the module parameters. Every proof has
a harness in ``dv/formal/<unit>/`` that drives the unit from free inputs, with
assumptions that keep those inputs to the handshakes of the units around it.
The harness keeps its own model of the state that matters and asserts that the
unit agrees with it.

``dv/formal/run.sh`` runs every task of every ``.sby`` file under
``dv/formal`` from the repository root, so every ``.sby`` file names its
sources from there. The tasks of one file run in parallel, with their work
directories in ``build/formal/``. The script prints one line per task with its
verdict and depth, and ends with ``N passed, M failed``. A FAIL, an ERROR, a
file past its time limit (``FORMAL_TIMEOUT``, 3,600 s by default) or a task
without a status counts as failed.

Proofs take immediate assertions or a clocked ``assert property`` of one
expression only, so the harnesses are written that way. The same properties
are written again as concurrent SVA in bind files, so that Verilator checks
them in every simulation whose file list includes them:

.. list-table::
   :header-rows: 1

   * - Bind file
     - Checker
     - Bound into
   * - ``dv/formal/sched/sched_sva.sv``
     - ``kf_sched_sva``
     - every ``kf_sched``
   * - ``dv/formal/buf/buf_sva.sv``
     - ``kf_buf_sva``
     - ``kf_buf_mgr``

The checkers follow the harnesses with two differences. The scheduler checker
has no latency limit to start from, so it measures the report latency of each
pick and checks the bound of ``a_wait_pick``. The buffer manager checker runs
at full size and cannot tag frames, so it matches each credit to a freed frame
with all its cells back and the same account value.

Each of these harnesses starts in reset and may assert reset again at any
later cycle, so reset under traffic is part of every proof. Registers without
a reset start from any value. Some checks and helper assertions read internal
signals by hierarchical name (``u_dut.free_valid`` and the like). Renaming
such a signal makes the proof stop with an error, which ``run.sh`` reports as
a failure.

Egress scheduler
----------------

``fv_sched`` runs ``kf_sched`` of port 0 with the port queues ``kf_que_port``
it is wired to in the top level (16 cells, eight classes). Enqueues, the pause
state, the configuration and the egress port are free inputs. The
configuration may change in any cycle.

The egress port is modelled by one number, its report latency L: the number
of cycles from a pick to the length report of that frame. The solver picks L
once per trace, from 1 to 31, so a proof holds for every L in that range. The
queues need 3 cycles after a dequeue to refill their head (``REFILL``), during
which they accept no other dequeue.

Assumptions:

* an enqueued head cell is below 16 and is not queued on the port already;
* the egress port reports each picked frame exactly once, with the picked
  class, from 1 to L cycles after the pick, and reports nothing else.

.. list-table::
   :header-rows: 1

   * - Property
     - Statement
   * - ``a_strict_order``
     - A pick made while a lossless queue is eligible (not empty, not paused)
       takes the highest eligible lossless class.
   * - ``a_lossless_at_once``
     - With a lossless queue eligible, the egress port ready, the queues ready
       and no report outstanding, the scheduler picks in that cycle.
   * - ``a_wait_bound``
     - A waiting lossless queue goes at most max(L, 3) cycles with the egress
       port ready without being served.
   * - ``a_wait_pick``
     - The same with L replaced by the report latency of the last pick alone.
   * - ``a_pick_legal``
     - A pick needs the queues and the egress port ready, a non-empty and
       unpaused queue, and no report outstanding.

A wait starts when a lossless queue becomes eligible and ends with a pick or
when no lossless queue is eligible any more. Only cycles in which the egress
port is ready count, so the wall-clock bound is max(L, 3) plus the cycles in
which the egress port is not ready. For example, a lossless frame that arrives
just after a best-effort pick whose metadata read takes 12 cycles is picked
after at most 12 ready cycles. Both bounds are tight: the cover task reaches
a wait of exactly max(L, 3) with L above 7. From the design of the egress
reader we expect L in the top level to run from about 6 cycles (metadata read
granted at once) to about 15 (behind the other nine ports in the metadata read
round robin). This has not been measured.

The properties are proved unbounded by ``abc pdr``. The helper assertions
(``h_*``) relate the harness to the scheduler and queue state, and are proved
with the rest.

Buffer manager
--------------

``fv_buf`` runs ``kf_buf_mgr`` with 2 ports and 4 or 8 cells. The harness
keeps the state of every cell and every frame:

.. list-table::
   :header-rows: 1

   * - Cell state
     - Entered when
   * - free
     - reset, or the free engine pushes the cell back
   * - build
     - the cell is handed to a port in a cell answer
   * - closed
     - the port ends the frame
   * - stored
     - the frame pipeline finishes the frame
   * - pending
     - the frame's count reaches zero (the free pulse)

A frame is tracked in a slot of its own from its first cell to its credit,
not by its head cell, because the head cell goes back to the free list and
can start a new frame before the old frame is credited. The finish tags the
frame's account with its slot so that the credit can be matched.

Assumptions, one per neighbour:

* admission grants one cell per port until the answer is back, never while
  ``o_free_cells`` is 0, a later cell of a frame names the last cell the port
  got, and a frame has at most ``MAX_FRAME_CELLS`` cells;
* an ingress port ends a frame that holds cells, with no answer pending;
* the frame pipeline finishes the head cell of a closed frame, with one
  release owed per destination, and only ``PIPE_LAT`` cycles after
  ``o_fin_ready`` was high (the window counts as high before reset ended,
  which lets the first finish come early and saves depth);
* an egress port releases each frame it owes once, on the release or the
  flushed release port, holds a release and a link read until taken, and
  reads links only in frames it still owes.

Word writes, word reads and metadata are tied off, because they never move a
cell. The free pulse and the cell pushes are read inside ``kf_buf_mgr``
(``free_valid``, ``fe_push``).

.. list-table::
   :header-rows: 1

   * - Property
     - Group
     - Statement
   * - ``a_alloc_answer``, ``a_alloc_ok``
     - cells
     - Every grant is answered to its port one cycle later, ok when a pool
       was charged.
   * - ``a_alloc_free``
     - cells
     - Every cell handed out is free, and was not pushed back in the cycle it
       was taken.
   * - ``a_push_pending``
     - cells
     - Only a cell of a frame whose count reached zero goes back, once.
   * - ``a_free_count``
     - cells
     - ``o_free_cells`` equals the number of free cells, less a grant in
       flight.
   * - ``a_credit_once``
     - cells
     - Every credit is for a freed frame whose cells are all back, and comes
       once.
   * - ``a_free_when_zero``, ``a_zero_apart``
     - counts
     - The free pulse comes exactly 4 cycles after the finish with no
       destination (one of them in the finish flop), or 2 cycles after the
       ready of the last owed release, sent or flushed (which was picked from
       its request flop in the cycle before the ready), and at no other time.
   * - ``a_free_frame``, ``a_free_entry``
     - counts
     - The pulse names that frame's head cell and carries its cell count and
       account.

Together, the cell group says that every cell is in exactly one state at a
time: never handed out twice, never returned twice, never lost. The count
group says that each frame is freed exactly once, after exactly ``count``
releases. Each group runs as a task of its own (harness parameter
``CHECKS``), which reaches a greater depth in the same time than both
together.

Two smaller harnesses take the parts that hold the counts and the free cells
on their own. ``fv_buf_refcnt`` runs ``kf_buf_refcnt`` alone (8 cells) with the
same count properties, and checks that a frame goes to the flush queue
exactly when a flushed release freed it. It lets a frame be finished again
right after its free pulse and both free engine queues drain at any rate,
which the whole manager never does. ``fv_buf_free`` runs the free list of one bank, ``kf_buf_free``,
alone (8 cells). Allocation pops only while the list offers a cell and the
free engine pushes only cells in use. It proves that a pop returns a free
cell, that ``o_count`` is the number of free cells, and that a bank with a
free cell always offers one, so allocation never finds both banks empty while
a cell is free. Its helper assertions name every place a free cell can sit
(the never-used range, the prefetch store, the RAM queue and the three stages
of its read) and say that each free cell sits in exactly one of them. With
them the proof is inductive and unbounded.

Results
-------

The buffer manager runs use ``smtbmc`` with Bitwuzla, which reaches a greater
depth than Yices in the same time on these harnesses. The depth counts cycles from
the first cycle of reset. The cover tasks show how deep the interesting cases
lie: with 4 or 8 cells the first credit comes in cycle 14 and the first cell
used a second time in cycle 15, so the runs of the cell group cover whole
frame lives with reuse. A frame freed by a flushed release reaches the free
engine in cycle 10 and is credited in cycle 15.

.. list-table::
   :header-rows: 1

   * - Task
     - Unit and size
     - Result
   * - ``sched_prove``
     - ``kf_sched`` with ``kf_que_port`` of 16 cells
     - proved, unbounded (``abc pdr``)
   * - ``sched_cover``
     - same
     - every cover reached by cycle 13
   * - ``buf_cells4``
     - ``kf_buf_mgr``, 4 cells, cell group
     - no failure to depth 19
   * - ``buf_counts4``
     - same, count group
     - no failure to depth 17
   * - ``buf_cells8``
     - ``kf_buf_mgr``, 8 cells, cell group
     - no failure to depth 18
   * - ``buf_counts8``
     - same, count group
     - no failure to depth 15
   * - ``buf_cover4``, ``buf_cover8``
     - ``kf_buf_mgr``, 4 and 8 cells
     - every cover reached by cycle 15
   * - ``buf_refcnt``
     - ``kf_buf_refcnt``, 8 cells
     - no failure to depth 13
   * - ``buf_freelist``
     - ``kf_buf_free``, 8 cells per bank
     - proved, unbounded (k-induction, depth 3)
   * - ``buf_freecover``
     - same
     - the RAM queue used and a pop served from it by cycle 13

What is not proved
------------------

* The buffer manager proofs are bounded, except the free list. The depths
  above do not reach long runs such as a free engine walking four frames at
  once. Runs of ``abc pdr`` at 4 and 8 cells gave no result in about ten
  minutes, and k-induction of the count pipeline alone fails without helper
  invariants. An unbounded proof of the counts
  needs helper invariants that tie the count RAM, its forwarding history and
  the free engine queue to the harness state, as ``fv_buf_free`` does for the
  free list.
* At 16 cells and more the buffer manager is out of reach of these depths,
  because reuse starts only after every cell of a bank has been used once.
* The free engine queues have fixed depths of 16 and 4 (local parameters of
  ``kf_buf_mgr``) and cell numbers are ``CELL_W`` = 11 bits wide at every size,
  so the reduced runs carry more state than they need.
* Word data, metadata and the bank arbiter are not covered here. The unit
  testbench checks them.
* The scheduler proof takes the egress port as a latency bound. That the
  egress port meets target 4 (a lossless frame leaves an idle port within
  40 cycles) is left to the top-level tests.
* The duplicate discard property (exactly one of two copies passes) has its
  own harness in ``dv/formal/ddt``, which ``run.sh`` runs with the others and
  which is described with that unit.
