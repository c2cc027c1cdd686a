Coverage
========

We measure line and branch coverage of the RTL, and the cover points of
the test plan (``doc/verification.rst``), with Verilator 5.052, because the
simulator that runs ``make test`` counts no coverage. The testbench, the
bound checkers in ``rtl/chk/`` and the test lists are the ones the
simulator runs. ``make coverage`` is part of ``make ci`` and fails when
lines or branches fall below 90%, or when a cover bin is unhit and not
listed with its reason.

Flow
----

``scripts/coverage.py`` builds one Verilator image for each pair of top
module and define set among the selected tests, runs the tests on those
images in parallel, merges the runs and reports. The default selection of
``make coverage`` is every test of ``dv/tests/top.list`` (``^tb_``), so it
builds a single image, the top-level testbench in the product
configuration:

.. code-block:: sh

   verilator --binary --timing --assert --coverage-line --coverage-user \
     --x-assign fast --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
     --top-module tb -Mdir build/cov/obj/tb --build-jobs N -CFLAGS -O1 \
     dv/coverage/verilator.vlt -F rtl/kv_engine.f -F rtl/chk/kv_chk.f -F dv/tb/tb.f \
     dv/tb/tb_cover.sv

``N`` is ``COVERAGE_BUILD_JOBS``, which defaults to the number of cores.
The C++ of the image is compiled at ``-O1``. Unit testbenches, when
selected, are compiled at ``-O0``, because Verilator puts the initial
process of ``tb_rob`` and ``tb_int_sched`` into one coroutine of 32 MB and
70 MB of C++, and an earlier ``-O1`` build of ``tb_rob`` was stopped after
31 minutes.

``dv/tb/tb_cover.sv`` holds the cover points and binds them into ``tb``.
Most of them sample the engine's ports and the interfaces in ``kv_engine``.
The two select bins of the load cancel read the integer queue cores inside
the scheduler cluster (``tb.dut.u_sched_cluster.u_int_sched_a.u_core`` and
the same under ``u_int_sched_b``), because select is not seen at a port.
``dv/coverage/verilator.vlt`` turns line and branch coverage off in
``dv/`` and ``rtl/chk/``. Covergroups are counted wherever they are, so the
cover points still count. Each test runs in
``build/cov/<test>/`` with ``+verilator+seed+<seed>`` and the plusargs of
its list, followed by ``+MODE`` and ``+POLICY`` from the command line,
which apply only where the list entry sets neither. A list entry marked
``@random_init`` adds ``+verilator+rand+reset+2``. Note that this
randomizes every variable without an initializer in the whole model,
testbench included, where the simulator randomizes the engine only.

Verilator 5.052 reads a select of a packed value (an element, bit, part or
member) without its mask when the select stands in arithmetic inside the
subscript of a queue or dynamic array, so ``q[n - take[t]]`` takes the
higher elements of ``take`` with it. The simulator reads it correctly. The
testbench therefore forms such an index in a variable before the
subscript.

A run counts only if it exits with 0 and prints ``TEST PASSED``. Counts are
summed per source point over every passing run, every instance and every
configuration, so a point is covered when any of them reached it. The
merged database is written to ``build/cov/merged.dat`` for
``verilator_coverage --annotate``, the table to ``build/cov/report.txt``,
every uncovered point with its source line to ``build/cov/missed.txt``, and
every cover bin with its count to ``build/cov/cover_report.txt``.

.. list-table::
   :header-rows: 1

   * - figure
     - what is counted
   * - lines
     - every source line of a statement block, branch arm or case item that
       Verilator marks, covered when any point on it was reached
   * - branches
     - both arms of every ``if`` (an ``if`` without ``else`` included), both
       arms of every ``?:``, and every case item, ``default`` included
   * - cover bins
     - every bin and cross bin of the covergroups in ``tb_cover``

Verilator gives continuous assignments and instances no points, so
interfaces, packages and the files that only connect units (``kv_dispatch``,
``kv_int_sched``, ``kv_fp_sched``) have none.

The target fails when:

- a build fails, or a test fails that is not in
  ``dv/tests/known_issues.list``
- an exclusion no longer matches its source text
- lines or branches are below 90%
- a top-level test ran and no cover point data was merged
- a cover bin is unhit and not in ``dv/coverage/unhit_bins.list``, a listed
  bin is hit, or a listed bin does not exist

``make coverage COVERAGE_ONLY=.`` builds and runs every unit testbench as
well, in both configurations, and was not run for the figures below. The
script's ``--report-only`` merges and reports the runs already in
``build/cov`` without building, and does not look at test results.

Exclusions
----------

``dv/coverage/exclusions.list`` holds one excluded point a line, as ``file
kind "text" reason``. The kind is the Verilator point (``if``, ``else``,
``case``, ``cond_then``, ``cond_else``, ``block``). The point is found by
its text, not its line number, because the RTL moves under other changes.
Entries with the same file and text take that text's lines in file order,
and the number of lines holding the text must equal the number of entries,
or the flow fails. Only code that the design can never reach is excluded,
and code that no test has reached yet stays in the figures.

.. list-table::
   :header-rows: 1

   * - point
     - reason
   * - ``kv_free_list.sv``, the three ``if (r * FREE_BANKS + b < NUM_REGS)``
       of the bank pick, the pick decode and the regain's freed-bank scan,
       ``else``
     - Every configuration has a register count that is a multiple of the
       eight banks, so the guard for a short last row is never false.
   * - ``kv_ctrl_apb.sv``, ``default: drain_state_next = DRAIN_IDLE;``,
       ``case``
     - Reset sets the idle drain state and every transition goes to one of
       the three named states, so the fourth encoding is never entered.

The drain state exclusion sits on the default of the next-state logic,
which is where the register block decodes the drain state. The regain scan
of the free list carries the same short-row guard as the bank pick and the
pick decode.

Unhit cover bins
----------------

``dv/coverage/unhit_bins.list`` names every bin that no passing test hits,
with the reason. A bin is listed only after a run showed it unhit, and a
listed bin that a later run hits must leave the list. The list stands for
holes in the tests, not for unreachable states, and each entry says which
test would reach it or why none does.

Results
-------

Measured by ``make coverage`` in a clean clone of commit a637f6b with an
empty HOME, after the rest of ``.ci/run`` had passed on the same RTL
(``doc/verification.rst``, Results), with seed 1 and ``+MODE=smt1
+POLICY=rr`` where a list entry sets neither. Every top-level test passed
and 103 runs were merged. The target failed only because the checkpoint
stall bin of thread 2 was hit and still listed as unhit. Commit 522019c
took it off the list, and ``make coverage`` passed on it in the same
clone with the same figures.

.. list-table::
   :header-rows: 1

   * - runs merged
     - lines
     - branches
     - cover bins
   * - top level, 103 runs
     - 3,572/3,664, 97.5%
     - 746/775, 96.3%
     - 133/137 hit, 4 listed as unhit
   * - goal
     - 90%
     - 90%
     - every bin hit or listed

Per file, with the four exclusions applied, as measured on commit 0c4331c
(files without statements are left out):

.. list-table::
   :header-rows: 1

   * - file
     - lines
     - branches
   * - ``rtl/kv_age_matrix.sv``
     - 12/12, 100.0%
     - 4/4, 100.0%
   * - ``rtl/kv_age_pick.sv``
     - 3/3, 100.0%
     - 0/0, 100.0%
   * - ``rtl/kv_checkpoint_store.sv``
     - 229/229, 100.0%
     - 57/58, 98.3%
   * - ``rtl/kv_commit_stage.sv``
     - 17/17, 100.0%
     - 2/2, 100.0%
   * - ``rtl/kv_ctrl_apb.sv``
     - 83/85, 97.6%
     - 39/40, 97.5%
   * - ``rtl/kv_dispatch_alloc.sv``
     - 219/221, 99.1%
     - 16/18, 88.9%
   * - ``rtl/kv_engine.sv``
     - 18/18, 100.0%
     - 2/2, 100.0%
   * - ``rtl/kv_flush_ctrl.sv``
     - 84/84, 100.0%
     - 12/12, 100.0%
   * - ``rtl/kv_free_list.sv``
     - 190/190, 100.0%
     - 43/45, 95.6%
   * - ``rtl/kv_map_cam.sv``
     - 41/41, 100.0%
     - 10/10, 100.0%
   * - ``rtl/kv_mem_sched.sv``
     - 33/33, 100.0%
     - 10/10, 100.0%
   * - ``rtl/kv_perf_counters.sv``
     - 185/185, 100.0%
     - 64/65, 98.5%
   * - ``rtl/kv_prf.sv``
     - 5/5, 100.0%
     - 0/0, 100.0%
   * - ``rtl/kv_ram_mp.sv``
     - 10/10, 100.0%
     - 2/2, 100.0%
   * - ``rtl/kv_regread.sv``
     - 169/169, 100.0%
     - 34/34, 100.0%
   * - ``rtl/kv_rename.sv``
     - 195/195, 100.0%
     - 30/30, 100.0%
   * - ``rtl/kv_replay_ctrl.sv``
     - 72/72, 100.0%
     - 20/20, 100.0%
   * - ``rtl/kv_rob.sv``
     - 46/46, 100.0%
     - 8/8, 100.0%
   * - ``rtl/kv_rob_fault.sv``
     - 78/78, 100.0%
     - 20/20, 100.0%
   * - ``rtl/kv_rob_flags.sv``
     - 121/121, 100.0%
     - 38/38, 100.0%
   * - ``rtl/kv_rob_part.sv``
     - 7/7, 100.0%
     - 2/2, 100.0%
   * - ``rtl/kv_rob_payload.sv``
     - 41/41, 100.0%
     - 2/2, 100.0%
   * - ``rtl/kv_rob_report.sv``
     - 125/125, 100.0%
     - 18/18, 100.0%
   * - ``rtl/kv_rob_take.sv``
     - 90/90, 100.0%
     - 4/4, 100.0%
   * - ``rtl/kv_rob_window.sv``
     - 104/104, 100.0%
     - 12/12, 100.0%
   * - ``rtl/kv_sched_alloc.sv``
     - 35/35, 100.0%
     - 4/4, 100.0%
   * - ``rtl/kv_sched_cluster.sv``
     - 26/26, 100.0%
     - 4/4, 100.0%
   * - ``rtl/kv_sched_core.sv``
     - 269/269, 100.0%
     - 57/57, 100.0%
   * - ``rtl/kv_sched_count.sv``
     - 59/59, 100.0%
     - 6/6, 100.0%
   * - ``rtl/kv_sched_port.sv``
     - 72/72, 100.0%
     - 14/14, 100.0%
   * - ``rtl/kv_sched_write.sv``
     - 167/171, 97.7%
     - 45/48, 93.8%
   * - ``rtl/kv_thread_select_fit.sv``
     - 182/182, 100.0%
     - 47/48, 97.9%
   * - ``rtl/kv_thread_select_limits.sv``
     - 207/208, 99.5%
     - 41/42, 97.6%
   * - ``rtl/kv_thread_select_rn1.sv``
     - 201/201, 100.0%
     - 33/33, 100.0%
   * - ``rtl/kv_thread_select_stall.sv``
     - 52/59, 88.1%
     - 9/16, 56.2%

Time
~~~~

The run above took 1,066 s to build the image alone, beside a synthesis
and a boundary check. ``make coverage`` in a clean clone of commit 81cbef9,
with the five bins off the list, gave the same figures, passed, and took
447 s in all.

Gaps
----

The missed points are listed with their source lines in
``build/cov/missed.txt``. They fall into these groups:

- twelve ``if`` arms that return early from a function (the stall cause
  order in ``kv_thread_select_stall``, the reserve share in
  ``kv_thread_select_limits``, the regain clamp in ``kv_dispatch_alloc``,
  the source readiness and the port balance clamp in ``kv_sched_write``),
  which Verilator 5.052 does not count even when the arm is taken;
- the saturation arm of the cap outputs in ``kv_ctrl_apb``, reached only
  by a cap wider than the engine holds;
- the clamp in ``kv_thread_select_fit`` of an offer above six, which the
  front end never makes;
- the arm of the counter read in ``kv_perf_counters`` that takes a stall
  counter's stepped value in the wait state;
- the reset fill arms of the checkpoint offers and of the free list's
  pre-pick queue for slots past the reset count;
- a guard for a short last group in the free list's recovery count, which
  no configuration has;
- the clear arm of an FP source's shadow in the write port's ready table.

These points stay in the figures, because they are reachable or because
the exclusion list does not cover them.
