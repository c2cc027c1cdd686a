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
``dv/coverage/verilator.vlt`` turns line and branch coverage off in
``dv/`` and ``rtl/chk/``. Covergroups are counted wherever they are, so the
cover points still count. Each test runs in
``build/cov/<test>/`` with ``+verilator+seed+<seed>`` and the plusargs of
its list, followed by ``+MODE`` and ``+POLICY`` from the command line,
which apply only where the list entry sets neither. A list entry marked
``@random_init`` adds ``+verilator+rand+reset+2``. Note that this
randomizes every variable without an initializer in the whole model,
testbench included, where the simulator randomizes the engine only.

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
interfaces, packages and the files that only connect units (``kv_engine``,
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
   * - ``kv_free_list.sv``, both ``if (r * FREE_BANKS + b < NUM_REGS)``,
       ``else``
     - Every configuration has a register count that is a multiple of the
       eight banks, so the guard for a short last row is never false.
   * - ``kv_rob.sv``, ``if (releases < NUM_STORE_RELEASE)``, ``else``
     - Commit stops after the second store of the cycle over both threads,
       so a third store never reaches the release slots.
   * - ``kv_ctrl_apb.sv``, ``default: drain_state <= DRAIN_IDLE;``,
       ``case``
     - Reset sets the idle drain state and every transition goes to one of
       the three named states, so the fourth encoding is never entered.

Unhit cover bins
----------------

``dv/coverage/unhit_bins.list`` names every bin that no passing test hits,
with the reason. A bin is listed only after a run showed it unhit, and a
listed bin that a later run hits must leave the list. The list stands for
holes in the tests, not for unreachable states, and each entry says which
test would reach it or why none does.

Results
-------

Measured with ``make coverage BUILD=/tmp/kv_vcov JOBS=3
COVERAGE_BUILD_JOBS=3`` at commit b245073, whose RTL is that of 50efda6,
with seed 1 and ``+MODE=smt1 +POLICY=rr`` where a list entry sets neither.
The target failed, because ``tb_corner_recoveries`` failed. The figures
below are from the 33 passing runs. An earlier run at 0db4a2d, which
differed only in how ``tb_cover`` was added to the build, gave the same
figures and the same count in every bin.

.. list-table::
   :header-rows: 1

   * - runs merged
     - lines
     - branches
     - cover bins
   * - top level, 33 of 34 tests
     - 2452/2474, 99.1%
     - 570/580, 98.3%
     - 108/137 hit, 29 listed as unhit
   * - goal
     - 90%
     - 90%
     - every bin hit or listed

The same target run on this branch merged with main at 34265cd, whose
``kv_engine.sv`` masks the engine's outputs in reset, gave 2470/2492 lines
(99.1%), 572/582 branches (98.3%) and the same 108 bins hit. The new block
of ``kv_engine.sv`` holds 18 lines and 2 branches, all covered, and no
other file changed its figures. Only ``tb_corner_recoveries`` failed there
too.

Per file, at b245073 with the four exclusions applied:

.. list-table::
   :header-rows: 1

   * - file
     - lines
     - branches
   * - ``kv_age_matrix.sv``
     - 17/17
     - 6/6
   * - ``kv_age_pick.sv``
     - 3/3
     - 0/0
   * - ``kv_checkpoint_store.sv``
     - 147/147
     - 30/30
   * - ``kv_ctrl_apb.sv``
     - 109/113
     - 52/54
   * - ``kv_dispatch.sv``
     - 149/153
     - 44/46
   * - ``kv_dispatch_alloc.sv``
     - 120/122
     - 9/10
   * - ``kv_flush_ctrl.sv``
     - 76/76
     - 10/10
   * - ``kv_free_list.sv``
     - 86/86
     - 18/18
   * - ``kv_map_cam.sv``
     - 41/41
     - 10/10
   * - ``kv_mem_sched.sv``
     - 220/223
     - 54/55
   * - ``kv_mem_sched_age.sv``
     - 22/22
     - 6/6
   * - ``kv_perf_counters.sv``
     - 67/67
     - 30/30
   * - ``kv_prf.sv``
     - 5/5
     - 0/0
   * - ``kv_ram_mp.sv``
     - 7/7
     - 2/2
   * - ``kv_regread.sv``
     - 153/155
     - 25/26
   * - ``kv_rename.sv``
     - 168/168
     - 26/26
   * - ``kv_replay_ctrl.sv``
     - 72/72
     - 20/20
   * - ``kv_rob.sv``
     - 312/315
     - 72/73
   * - ``kv_sched_core.sv``
     - 254/256
     - 42/43
   * - ``kv_sched_port.sv``
     - 67/67
     - 14/14
   * - ``kv_thread_select.sv``
     - 221/223
     - 66/67
   * - ``kv_thread_select_limits.sv``
     - 136/136
     - 34/34

Cover points, bins hit of bins defined:

.. list-table::
   :header-rows: 1

   * - covergroup
     - hit
     - unhit bins
   * - ``mode_policy_cg``
     - 14/15
     - one thread under ICOUNT with gating
   * - ``stall_cg``
     - 49/59
     - FP registers and checkpoints, for every thread
   * - ``recovery_cg``
     - 12/19
     - three or more threads at once, exceptions and interrupts with
       another thread's redirect
   * - ``combo_cg``
     - 4/9
     - both exception corners with mispredicts, exception and interrupt
       over their own thread's mispredict, mispredict with interrupt
   * - ``cancel_cg``
     - 3/3
     -
   * - ``queue_full_cg``
     - 11/14
     - the memory queue, alone and in both crosses
   * - ``miss_hold_cg``
     - 5/6
     - FP registers nearly all held
   * - ``mode_switch_cg``
     - 4/6
     - two to one and one to two threads in mid-traffic
   * - ``apb_error_cg``
     - 6/6
     -

The count of every bin is in ``build/cov/cover_report.txt`` and the reason
for every unhit bin in ``dv/coverage/unhit_bins.list``. Among the corners
of the requirements, the dependent's dependent at a load cancel (257 cancels
with one in flight, 327 ready selects blocked by a cancel), the overtaken
restore (59), the integer registers nearly all held through a miss (189
cycles) and the switch from four threads to one (once) were hit. Two
mispredicts with an exception in a third thread were not, because the one
test that builds that corner fails under Verilator.

Time
~~~~

The run above took 905 s: 606 s to build the image with three compile
jobs (34 s of it to verilate) and 299 s for the 34 tests on three jobs.
The longest tests were ``tb_intmix_miss`` (143 s), ``tb_smt4_programs``
(135 s) and ``tb_smt2_programs`` (121 s). The machine's load average was
about 70 on 8 cores during the run, so these times are inflated (the
earlier run took 1,133 s). The whole flow used 820 s of CPU time, and a
rerun of ``tb_intmix_miss`` and ``tb_smt4_programs`` alone used 58 s and
55 s of CPU each. On 8 idle cores we therefore estimate about two
minutes for the build and under two for the tests, or 4 to 6 minutes for
the target, which brings ``.ci/run`` from about 15 to about 21 minutes.
This estimate has not been measured on an idle machine.

Gaps
----

Ten branches are missed. Seven of them are the ``if`` arm of a function
whose body is a ``return``, and Verilator 5.052 does not count such an arm.
A small function whose condition was true on all five of its calls
recorded 0 for the arm, while its ``return`` after the ``if`` was counted 5
times. These arms stay in the figures, because they are reachable.

.. list-table::
   :header-rows: 1

   * - point
     - state
   * - ``kv_dispatch.sv`` ``if (!src_valid)`` and the older writer test
       below it, ``kv_regread.sv`` ``if (!source.valid)``,
       ``kv_sched_core.sv`` ``entry_src_mask``, ``kv_dispatch_alloc.sv``
       ``pointer_free``
     - early ``return`` arms, whose conditions (an absent source, an older
       writer in the group, no wrap between two pointers) are ordinary
       traffic
   * - ``kv_ctrl_apb.sv`` ``cap_reg_out`` and ``cap_ckpt_out``
     - early ``return`` arms, and also constant false in the product build.
       A cap write wider than its consumer in the place-and-route build
       reaches them, which only ``ctrl_apb_pnr_cfg`` runs
   * - ``kv_mem_sched.sv``, a source shadow cancelled in the cycle its
       entry is written
     - not reached at the top level
   * - ``kv_rob.sv``, a fault event for the head in flight (``head_pending``)
     - not reached at the top level
   * - ``kv_thread_select.sv``, offer clamp
     - a front end count above six, outside the interface, which no test
       drives
   * - ``kv_thread_select.sv``, ``STALL_FP_REG`` and ``STALL_CKPT``
     - not reached at the top level, the same hole as the unhit stall bins

The place-and-route configuration has no top-level test, so it gets no
top-level image, and the unit testbenches that build it are left out of the
default run to keep CI short. ``tb_corner_recoveries`` fails under Verilator
with 23 cycles of two or more mispredict recoveries, none with an exception
in another thread. The simulator draws another random stream from the same
seed, and there the test passes with 26 such cycles, one of them with an
exception. Its coverage is not merged and ``make coverage`` fails until it
passes under Verilator.
