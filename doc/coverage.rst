Coverage
========

We measure line and branch coverage of the RTL with Verilator 5.052,
because the simulator that runs ``make test`` counts neither. ``make
coverage`` builds the testbenches of ``dv/tests/unit.list`` and
``dv/tests/top.list`` under Verilator, runs each test with the plusargs of
its list, merges the runs that passed and reports each file of ``rtl/``
against the goal of 90% of lines and 90% of branches. The testbenches, the
bound checkers in ``rtl/chk/`` and the test lists are the ones the
simulator runs.

Flow
----

``scripts/coverage.py`` builds each pair of top module and define set once,
into ``build/cov/obj/<top>[_<define>]/``, with two builds at a time:

.. code-block:: sh

   verilator --binary --timing --assert --coverage-line \
     --x-assign fast --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
     --top-module TOP -Mdir build/cov/obj/NAME --build-jobs 4 -CFLAGS -O1 \
     dv/coverage/verilator.vlt [+define+KV_CFG_...] \
     -F rtl/kv_engine.f -F rtl/chk/kv_chk.f -F dv/.../files.f

Unit testbenches are compiled with ``-O0`` instead, for the reason given
under What ran. ``dv/coverage/verilator.vlt`` turns coverage off in ``dv/`` and
``rtl/chk/``, so only the RTL carries coverage points. Each test runs in
``build/cov/<test>/``, two levels below ``build/`` as the lists' program
paths expect, with ``+verilator+seed+<seed>`` and the list's plusargs. A
list entry marked ``@random_init`` adds ``+verilator+rand+reset+2``. Note
that this randomizes every variable without an initializer in the whole
model, testbench included, where the simulator randomizes the engine only.

A run counts only if it exits with 0 and prints ``TEST PASSED``. Counts are
summed per source point over every passing run, every instance and every
configuration, so a point is covered when any of them reached it. The
merged database is written to ``build/cov/merged.dat`` for
``verilator_coverage --annotate``, the table to ``build/cov/report.txt`` and
every uncovered point with its source line to ``build/cov/missed.txt``.

``make coverage`` runs the default subset described under What ran, and
``make coverage COVERAGE_ONLY=.`` runs every test of both lists.
``--report-only`` merges and reports the runs already in ``build/cov``
without building. The target fails when a build fails, a test fails that
is not in ``dv/tests/known_issues.list``, an exclusion no longer matches its source
line, or either total is below 90%.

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

Verilator gives continuous assignments and instances no points, so
interfaces, packages and the files that only connect units (``kv_engine``,
``kv_int_sched``, ``kv_fp_sched``) have none.

Exclusions
----------

``dv/coverage/exclusions.list`` holds one excluded point a line, as
``file:line kind "text" reason``. The kind is the Verilator point (``if``,
``else``, ``case``, ``cond_then``, ``cond_else``, ``block``) and the text
must still be on that line, or the flow fails. Only code that the design
can never reach is excluded, and code that no test has reached yet stays in
the figures.

.. list-table::
   :header-rows: 1

   * - point
     - reason
   * - ``kv_free_list.sv`` 112 and 177, ``else``
     - Every configuration has a register count that is a multiple of the
       eight banks, so the guard for a short last row is never false.
   * - ``kv_rob.sv`` 527, ``else``
     - Commit stops after the second store of the cycle over both threads,
       so a third store never reaches the release slots.
   * - ``kv_ctrl_apb.sv`` 217, ``default``
     - Reset sets the idle drain state and every transition goes to one of
       the three named states, so the fourth encoding is never entered.

Results
-------

The figures below come from the pieces of ``make coverage`` run one at a
time on 8 shared cores, seed 1, ``+MODE=smt1 +POLICY=rr`` where a list entry
sets neither. The tree moved from commit 6e03180 to c1a3d21, with
uncommitted RTL changes, while they were taken.
Two things qualify them. The top-level runs need the testbench fix given
under What did not run, and were taken with that one line added to a copy
of ``dv/tb/tb.sv`` outside the repository. ``kv_sched_core.sv`` and
``kv_dispatch.sv`` changed between the top-level build and the unit builds,
so their merged rows combine two versions of each file. A single ``make
coverage`` run builds from one tree and does not have that problem.

.. list-table::
   :header-rows: 1

   * - runs merged
     - lines
     - branches
   * - top level, 33 tests
     - 2464/2486, 99.1%
     - 571/581, 98.3%
   * - units, 40 tests
     - 2457/2472, 99.4%
     - 571/580, 98.4%
   * - both, 73 tests
     - 2611/2625, 99.5%
     - 635/645, 98.4%
   * - goal
     - 90%
     - 90%

Merged figures per file, with the four exclusions applied:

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
     - 107/111
     - 52/54
   * - ``kv_dispatch.sv``
     - 168/172
     - 65/67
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
     - 223/223
     - 55/55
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
     - 315/315
     - 73/73
   * - ``kv_sched_core.sv``
     - 388/390
     - 84/87
   * - ``kv_sched_port.sv``
     - 67/67
     - 14/14
   * - ``kv_thread_select.sv``
     - 223/223
     - 66/67
   * - ``kv_thread_select_limits.sv``
     - 136/136
     - 34/34

What ran
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - build
     - C++ flags
     - build time
     - tests and run time
   * - ``tb`` (top level)
     - ``-O1``
     - 311 to 486 s
     - 33 of 34 passed, 237 s on 4 jobs, longest 146 s (``tb_intmix_miss``)
   * - ``tb_free_list``, ``tb_checkpoint_store``, ``tb_ctrl_apb``,
       ``tb_flush_ctrl``, ``tb_mem_sched``, ``tb_rename``, ``tb_regread``
     - ``-O1``
     - 46 to 250 s each
     - all passed, none over 35 s
   * - ``tb_thread_select``, ``tb_dispatch``
     - ``-O0``
     - 106 and 166 s
     - both passed, 49 and 20 s
   * - ``tb_rob``
     - ``-O0``
     - 276 s
     - all passed, none over 8 s
   * - ``tb_int_sched``
     - ``-O0``
     - 652 s
     - 7 passed, 150 to 170 s each for the random ones
   * - eleven ``_cfg`` builds (free list, checkpoint store, APB, flush,
       memory scheduler, rename twice, reorder buffer, register read,
       thread select and dispatch)
     - ``-O0``
     - under 10 min for all, two at a time
     - all 13 passed

Under ``-O1`` the unit builds of ``tb_rob`` and ``tb_int_sched`` did not
finish (``tb_rob`` was stopped after 31 minutes). Verilator puts the whole
initial process of these testbenches into one coroutine, which cannot be
split, and the files holding it are 32 MB and 70 MB of C++. The unit builds
therefore use ``-O0``, which costs little because the unit tests are short.

Added up, the full flow takes about 40 minutes on this machine, so it is
over the half hour that CI aims at. The default of ``make coverage`` leaves
out the ``_cfg`` builds and the integer and FP scheduler testbenches, whose
schedulers the top level already covers (``COVERAGE_ONLY=.`` runs
everything). That subset builds the top level and ten units and should take
about 20 minutes, from the build and run times above.

What did not run
~~~~~~~~~~~~~~~~

- Every top-level test fails under Verilator as the tree stands, at the
  first ``STATUS`` poll of ``configure``: ``a_enable_with_select`` fires in
  ``smt1`` and the read returns 0 in ``smt2`` and ``smt4``. Verilator
  5.052 commits the ``psel`` assignments of one time step in the wrong
  order when ``apb_access`` is called in a loop, so the end of one access
  (``psel <= 1'b0``) overrides the setup of the next (``psel <= 1'b1``).
  A ten-line reproduction outside the project shows the same. Starting
  ``apb_access`` with ``@(negedge clk);`` keeps every transfer in the same
  cycles and removes the collision.
- ``tb_corner_recoveries`` fails under Verilator (no two recoveries with
  an exception seen). Verilator draws a different random stream for the
  same seed and the run did not reach the required corner, which the
  simulator's run does reach once.
- ``tb_fp_sched`` (both configurations) and ``tb_int_sched`` with
  ``KV_CFG_PNR`` were added to the list during the measurement and were not
  built.
- No cover points of the test plan are written yet.

Gaps
----

Ten branches are missed in the merged run. Eight of them are the ``if``
arm of a function whose body is a ``return`` (``kv_sched_core.sv`` 442 is
counted twice, once for each version of the file), and Verilator 5.052 never
counts such an arm: a small function called with the condition true five
times recorded 0 for it and 5 for the ``else``. These arms stay in the
figures, because they are reachable, and a function written with one
return at its end would make them countable.

.. list-table::
   :header-rows: 1

   * - point
     - state
   * - ``kv_dispatch.sv`` 162 and 164, ``kv_regread.sv`` 214,
       ``kv_sched_core.sv`` 442, ``kv_dispatch_alloc.sv`` 51
     - early ``return`` arms, whose conditions (an absent source, an older
       writer in the group, no wrap between two pointers) are ordinary
       traffic
   * - ``kv_ctrl_apb.sv`` 226 and 233, saturating caps
     - early ``return`` arms, and also constant false in the product build. A cap write wider than its consumer in the place-and-route build
       reaches them
   * - ``kv_sched_core.sv`` 52, ``UC_FP`` case item
     - reached by the FP scheduler only, and the line moved between the two
       builds of the file
   * - ``kv_thread_select.sv`` 127, offer clamp
     - a front end count above six, outside the interface, which no test drives
