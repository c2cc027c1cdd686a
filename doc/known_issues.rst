Known issues
============

This list holds every test that fails, target that is missed, check that
does not run in CI, and weakness found by a test, a probe or by reasoning.
Each has a line and a reason. Tests named in ``dv/tests/known_issues.list``
are run by ``make test`` and reported there without failing it.

Checks not in CI
----------------

.. list-table::
   :header-rows: 1

   * - check
     - state
   * - full synthesis (``make synth``), place and route (``make pnr``),
       gate-level runs (``make gls``)
     - Run outside CI by design. ``doc/implementation.rst`` has the
       figures and the stage reached.
   * - induction proof of the register invariants
       (``make formal-induction``)
     - Outside CI because its step has not closed (see Formal).
   * - Murphi models (``make model``)
     - Outside CI by design.

Failing tests
-------------

- ``tb_reset_ports`` fails because nothing of an offer is taken in the
  first cycle after reset. The pre-pick queues of the free lists start
  empty and fill in that cycle, so a micro-op with a destination register
  cannot be granted until the second cycle. The interface specification
  (Clock and reset) makes that cycle a normal one. Loading the queues with
  constant tags at reset would fix it, and was tried, but the bounded
  proofs of the register invariants then ran past their hour. The other
  half of the test, valids and ``fe_take`` low in the first reset cycle,
  now passes because every valid leaving the engine is masked by
  ``rst_n``.

Timing and layout
-----------------

- The 360 MHz clock is still missed, after the second attempt. Full-size
  synthesis (``make synth``) of the restructured RTL gives a worst setup
  slack of -630.3 ps at 2,778 ps (-4,494.1 ps before). The misses left are
  the commit release of old tags into the free lists' release counts
  (-630.3 ps), paths from the queue free counts into thread select's
  limits, the checkpoint allocation state, the stall counters and
  dispatch's grant deduction (-147 to -561 ps), the wakeup-select loops
  through the kill compare of each entry (-232.7 ps integer, -189.6 ps FP,
  -171.8 ps memory), the reorder buffer's exception record (-347.5 ps) and
  the flush controller's free checkpoint id (-164.5 ps). The CAM lookups
  (+1,337.3 ps and +1,282.5 ps) and writeback to operand (+750.5 ps) meet
  the clock (``doc/implementation.rst``). Thread select's stall causes,
  grant deductions and recovery pool limits were restructured after that
  run (``doc/microarchitecture.rst``, Resources and counters), and
  ``make synth`` has not been run on the new RTL.
- In unit synthesis (each unit alone with registered inputs and outputs,
  run with the project's synthesis script), two units still miss
  2,778 ps: the reorder buffer by 166.7 ps (store id read from the payload
  after the commit take, 51 levels) and thread select. After the
  restructuring of its limits, thread select's stall output is taken from
  flops (+1,804.2 ps), but its worst path runs from queue B's free count
  through the steering balance, the prefix counts and the fit to the RN1
  keys and misses by 187.7 ps (56 levels), with the grant outputs at
  -133.7 ps and the checkpoint reservation at -156.8 ps. The path from
  that free count to the RN1 keys missed by 15.0 ps in a run that differed
  only in logic off that path, and ``fe_take`` moved by 226 ps between
  those two runs, so thread select has no margin and one run does not rank
  two versions of it. A repeated run of the same RTL gave the same figures.
- Thread select steers ALU and branch micro-ops from the queue free counts
  of the cycle through a serial balance over the six slots, and that
  balance is now the deepest start of its cycle. Flopping the balance was
  tried and changed no limit, but it moved where the branches of
  ``tb_queue_full_recovery`` were steered, and the test then saw no double
  recovery, so it was not kept. A five-bit balance in place of the
  14-bit one keeps the steering and was tried in unit synthesis only,
  where the path still missed by 94.0 ps (60 levels). Queue A and B prefix
  counts found for every start balance and selected by it would take the
  balance off the path, and have not been tried.
- The layout of the reduced configuration (``make pnr``) was not run again
  after the restructuring. The last layout, of the old RTL, failed on
  setup and hold slack (``doc/implementation.rst``).
- The reduced build is about 770,000 cells, far past the 40,000 at which
  the requirements allow a whole-block layout, and it has not been split
  unit by unit.
- Equivalence of a synthesized or routed netlist with the RTL is not
  proved. The checks of the old RTL gave no answer within their time, and
  none was run on the restructured RTL. The synthesized netlist of the
  reduced build passed ``make gls`` (``tb_xstart`` and ``tb_qsort``).

Formal
------

- The two register invariants are not proved by induction. The harness
  carries strengthening invariants (``doc/formal.rst``) and the base case
  passes, but the step gave no answer within 50 minutes on the shared
  machine.
- The completed proofs are bounded: six cycles at full group width, which
  ends as the first commit or restore takes effect, and seven or eight
  cycles with two-slot groups. No bounded task reaches a wrap of a thread's
  reorder buffer queue followed by a commit, a restore and a full flush,
  which needs about 13 cycles.
- The harness reads internal registers of the free lists, the map and the
  checkpoint store (``doc/formal.rst``). A unit rewrite that renames them
  must update the harness.
- Strengthening invariants other than ``a_committed_once``, ``a_inflight``
  and ``a_queue`` have no concurrent counterpart in simulation. Flush
  isolation is checked in simulation only.

Coverage
--------

- Cover bins that no test hits are listed with their reasons in
  ``dv/coverage/unhit_bins.list`` (``doc/coverage.rst``).
- The cover points read internal signals in four covergroups, so a renamed
  signal stops the coverage build.
- The place-and-route configuration has no top-level coverage run.

Mutants
-------

- M07 and M24 are waived as equivalent (``dv/mutants/waivers.tsv``). They
  sit in ``kv_thread_select``, whose interface ports the equivalence run
  does not take, so their equivalence is argued and not proved.

Design weaknesses
-----------------

- Miss gating takes effect one cycle after a miss is reported, because
  thread select flops the thread order.
- After a mode switch the per-thread reserves follow the new mode one
  cycle later.
- Thread select balances ALU and branch micro-ops between queues A and B
  from the free counts at the start of the cycle and a running balance per
  thread. The second thread does not see the first thread's picks.
- A recovering thread's own reorder buffer, id and register limits rely on
  dispatch showing the restored counts in the restore cycle.
- The free lists show released registers in their free count one cycle
  late, which only hides free registers.
- The queues no longer drop incoming wakeups that carry a cancelled slot.
  Every producer drops them, and a checker asserts this on every channel.
- The memory queue stores the PC and front-end tag in its payload, which it
  never reads. Synthesis removes them.
- ``kv_sched_core`` holds about 620 lines of logic, a little past the
  600 at which a file is split.
- The reorder buffer's commit window registers are not reloaded at a
  repartition. This relies on the engine being drained, and no assertion
  checks that the window equals the head.
- The reorder buffer assumes a thread's queue holds at least six entries,
  so four-thread mode is not supported in the formal configuration (four
  entries a thread).
- The select checker trusts the shadow mask on the select interface, takes
  bank conflicts from the load status by thread and reorder buffer id, and
  fails a test if a load's status never arrives.

Test gaps
---------

- The rename-rate target is measured on a stream with one branch in ten
  micro-ops (best possible 5.83). At one in five the best possible is
  5.41, and that stream has not been measured.
- In the RTL a trap comes two cycles after the older micro-ops of its
  thread commit, never in their cycle. ``tb_flush_commit`` builds the
  nearest case at the top level, and ``dispatch_tr2`` builds the commits
  and the fault in one cycle at the unit.
- The triple corner of ``tb_corner_recoveries`` happens only in the rounds
  in which the engine puts the two branches on ports 0 and 2, which the
  testbench cannot force (5 of 12 rounds in every run seen).
- The mode and policy sweep of the top-level list was run in full for SMT4
  with ICOUNT and for SMT2 with ICOUNT and gating, both at seed 11, and for
  one thread under round robin at seed 11 on the tests that differ there.
  Every test passed but the listed ``tb_reset_ports``. The other mode and
  policy pairs, and seeds 2 and 3 beyond the new tests, were not run.
- Issue timing is checked at the ports for ALU and load dependents only.
- The counters' 32-bit wrap is not exercised.
- The tval of exceptions found by the front end is not compared, because
  the micro-op format has no field for it and the engine reports zero.
