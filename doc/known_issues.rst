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
   * - line and branch coverage (``make coverage``)
     - See ``doc/coverage.rst`` for the figures measured. It is not part of
       ``.ci/run`` yet, because the Verilator builds of the testbenches take
       longer than the half-hour the CI aims at on a shared machine.
   * - place and route (``make pnr``) and full synthesis (``make synth``)
     - Run outside CI by design. See ``doc/implementation.rst`` for the
       stage reached and the figures.

Timing and layout
-----------------

- The 360 MHz clock is missed. Synthesis of the product configuration
  (``make synth``) gives a worst setup slack of -4,494 ps at 2,778 ps, and
  the reduced configuration -2,072 ps. The worst paths run through the
  queues' occupancy recounts, thread select's early limits, the pre-pick
  refill and the memory queue's select loop (``doc/implementation.rst``).
  They need pipelining in the RTL. This was the first attempt.
- The layout of the reduced configuration (``make pnr``) reached GDS with
  every net routed and no router DRC marker, but ``make pnr`` fails: setup
  slack is -1,484 ps at WC and -88 ps at BC, and hold slack is -645 ps at
  WC and -441 ps at BC. The hold misses came from port delays given on the
  real clock; the constraints now use a virtual clock aligned with the
  tree, which has not been laid out on the engine yet.
- Equivalence of the routed (and of the synthesized) netlist with the RTL
  is not proved: the checks gave no answer within their time, and no
  gate-level run of a netlist exists.
- The reduced build is about 770,000 cells, far past the 40,000 the
  requirements allow for a whole-block layout, and has not been split unit
  by unit.

Coverage runs
-------------

- Under Verilator, ``tb_corner_recoveries`` draws a different random stream
  for seed 1 than the simulator does and never builds its required corner
  (two recoveries with an exception in one cycle), so it fails there while
  it passes in ``make test``.

Formal
------

- The two register invariants are proved only as bounded proofs: six cycles
  at full group width, which ends just as the first commit or restore takes
  effect, and seven or eight cycles with two-slot groups. k-induction
  failed its step from unreachable states, and the strengthening
  invariants it needs are not written (``doc/formal.rst``).

Mutants
-------

- M07 and M24 are waived as equivalent (``dv/mutants/waivers.tsv``). They
  sit in ``kv_thread_select``, whose interface ports the equivalence run
  does not take, so their equivalence is argued and not proved.

Design weaknesses
-----------------

- Thread select: when two threads recover together, entries freed by one
  thread's kill are seen by the other only from R+3. If a queue was full of
  the first thread's wrong-path entries, the second thread can miss R+2.
  The paired recovery tests do not build that case.
- Thread select holds back two free registers per class for a recovering
  thread in the pool limit only, not in the pre-picked tag limit, because
  holding them there would cap every thread at four tags per class a
  cycle.
- Thread select balances ALU and branch micro-ops between queues A and B
  from the free counts at the start of the cycle and a running balance per
  thread; the second thread does not see the first thread's picks.
- The reorder buffer assumes a thread's queue holds at least six entries,
  so four-thread mode is not supported in the formal configuration (four
  entries a thread).
- Synthesis lint warns (SV-276) of reads that can pass the end of arrays
  whose size is not a power of two, in ``kv_ram_mp`` (register files of
  320 and 160 entries), ``kv_thread_select``, ``kv_dispatch``,
  ``kv_mem_sched``, ``kv_rob`` and ``kv_perf_counters``. The indexes
  cannot reach past the end in operation, but a netlist and the simulator
  would differ there.

Test gaps
---------

- The rename-rate target is measured on a stream with one branch in ten
  micro-ops (best possible 5.83). At one in five the best possible is
  5.41, and that stream has not been measured.
- The testbench checks the replay target from the issue ports. A micro-op
  cancelled in select or register read is never driven on a port, so the
  check at the ports cannot see a wrong cancel. The unit testbenches of the
  schedulers and the Murphi models check that a cancel returns only the
  missing load's chain.
- The counters' 32-bit wrap is not exercised.
- The tval of exceptions found by the front end is not compared, because
  the micro-op format has no field for it and the engine reports zero.
