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
       unit equivalence (``make pnr-equivalence-units``), gate-level runs
       (``make gls``)
     - Run outside CI by design. ``doc/implementation.rst`` has the
       figures and the stage reached.
   * - induction proof of the register invariants
       (``make formal-induction``)
     - Outside CI because its step has not closed (see Formal).
   * - depth-8 bounded proof of the first register invariant with
       two-slot groups (``make formal-deep``)
     - Outside CI for its run time. It has not passed (see Formal).
   * - Murphi models (``make model``)
     - Outside CI by design.

Failing tests
-------------


Timing and layout
-----------------

- The 360 MHz clock is still missed, after the second attempt. Full-size
  synthesis (``make synth``) of commit 84ff60b gives a worst setup slack
  of -499.5 ps at 2,778 ps (-630.3 ps for commit 2f37947, -4,494.1 ps
  before the restructuring), worst from the reorder buffer's commit window
  to the ``st_release`` outputs and from the front-end micro-ops through
  thread select into the checkpoint store (-490.8 ps). The wakeup-select
  loops miss by 79.1 to 129.5 ps there. The reduced build of the present RTL
  (``make pnr-synth``, commit 6d048af) misses by 217.8 ps, against
  -336.5 ps for commit c3e5c03. Its misses are the reorder buffer's commit
  window to the ``st_release`` outputs (up to -217.8 ps), the queue free
  counts through thread select's steering balance into the checkpoint
  store and thread select's deductions (-34 to -100 ps), thread select's
  ``source_q`` into the FP free list (-99.1 ps), and the wakeup-select
  loops through each entry's kill compare (-2.7 ps integer, -20.9 ps FP,
  and up to -52.3 ps into a queue's mask). The CAM lookups (+1,522.2 ps
  and +1,585.1 ps) and writeback to operand (+711.0 ps) meet the clock
  (``doc/implementation.rst``).
- In unit synthesis (each unit alone with registered inputs and outputs,
  run with the project's synthesis script), two units still miss
  2,778 ps. The reorder buffer with registered outputs and a banked
  payload has about 280,000 cells and missed by 14.5 ps in one run and by
  199.8 ps in the next, into its commit report registers through the
  commit take and slot assembly (``doc/implementation.rst``). Its present
  slot assembly has not been synthesized.
  Thread select misses by 187.7 ps (56 levels) from queue B's free count
  through the steering balance, the prefix counts and the fit to the RN1
  keys, with the grant outputs at -133.7 ps and the checkpoint reservation
  at -156.8 ps. Its figures moved by up to 226 ps between runs of nearly
  equal logic, so one run does not rank two versions of it.
- The synthesis figures above predate two changes to thread select, which
  have not been synthesized since: ALU and branch micro-ops are steered
  from flopped state instead of a serial balance over the six slots, and
  reorder buffer, load and store ids and the checkpoint's allocation state
  are formed in RN1 instead of TS.
- The layout of the reduced build (``make pnr``) fails, after its second
  attempt. The layout of commit c3e5c03 had, after global routing, a worst
  setup slack of -608.5 ps at WC (3,230 violations) and 66,533 hold
  violations (worst -359.5 ps), after hold repair stopped at its limit of
  201,072 buffers. The hold misses are at the inputs, because the virtual
  clock of the ports has one latency while the clock tree reaches the
  registers 597 to 704 ps after the port. Detailed routing was stopped
  after 2,162 s with 565,642 violations open, to free memory for CI on the
  same machine, so neither routing nor the BC corner has a figure for this
  layout, and ``make pnr-check`` was not run (``doc/implementation.rst``).
- The reduced build is about 810,000 to 860,000 cells, far past the 40,000
  at which the requirements allow a whole-block layout, and it has not
  been laid out unit by unit.
- The routed netlist is not proved equal to the RTL. The flat checks of
  the old RTL (``make pnr-equivalence``) gave no answer within their time,
  and none was run on the present RTL. The synthesized netlist of the
  reduced build passed ``make gls`` (``tb_xstart`` and ``tb_qsort``).
- The unit proofs of ``make pnr-equivalence-units`` cover synthesis, not
  the layout, because ``make pnr`` lays out a flat netlist of its own
  synthesis run.
- ``make pnr-equivalence-units`` has run only with ``UNITS_SYNTH=apart``,
  where each unit is synthesized in its own run of the engine. Every unit
  and glue check was proved there, and again on the joined netlist. The
  default mode, one synthesis run of the reduced build with every unit
  kept, has not been run, for lack of memory beside a layout on the same
  machine. The joined netlist has not been timed or laid out as a whole.
  The unit proofs ran on the RTL of commit c3e5c03, before the last timing
  changes to the free lists, the reorder buffer, the flush controller,
  thread select and the counters, and were not repeated on the present
  RTL.

Formal
------

- The two register invariants are not proved by induction. The harness
  carries strengthening invariants (``doc/formal.rst``) and the base case
  passes, but the k-induction step gave no answer within 50 minutes, and a
  last attempt with ABC's ``pdr`` on the whole set proved nothing in 31
  minutes and was stopped. ``make formal-induction`` fails for this reason.
- The completed proofs are bounded. Six-slot groups are checked through
  cycle 5 (depth 6), which ends before the first commit, restore or full
  flush that releases a register (cycle 6). Two-slot groups are checked
  through cycle 7 (depth 8) for the second invariant, which covers the
  state after one such restore or full flush on wrapped ids of either
  thread. A commit's releases arrive from the commit register in cycle 7,
  so that task checks their cycle and a full flush meeting them, but not
  the state they leave. The first invariant is checked through cycle 6
  (depth 7) only. ``make formal-deep`` takes it to depth 8 but has not passed. Its
  one run had no answer in cycle 7 after 25 minutes and was stopped. A
  commit, a restore and a full flush of one thread in turn after its wrap
  ends in cycle 8, and the state after it needs depth 10, which no task
  runs. In a trial run, cycle 8 of ``names_narrow`` had not finished after
  5.8 minutes.
- Wraps are reached within the bounded depths only because the harness
  starts each thread's queue positions at a free value. This relies on the
  units ordering ids only within one thread and through ``rob_younger``
  (``doc/formal.rst``, Id relabelling). A unit that compares ids in another
  way would void the argument.
- The harness reads internal registers of the free lists, the map and the
  checkpoint store (``doc/formal.rst``). A unit rewrite that renames them
  must update the harness.
- Strengthening invariants other than ``a_committed_once``, ``a_inflight``
  and ``a_queue`` have no concurrent counterpart in simulation. Flush
  isolation is checked in simulation only.
- ``make formal`` took 19 minutes 10 seconds with two tasks at a time on
  the shared machine (``doc/formal.rst``), which is most of the half hour
  that CI aims at. In the full CI run of commit 84ff60b (``.ci/run``, with
  an empty HOME) the whole run took 3,039 s, past the half hour, while a
  layout, a full-size synthesis and the performance runs shared the
  machine. Its ``reach`` task alone took 29 minutes 51 seconds there.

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
- The reorder buffer's commit window registers are not reloaded at a
  repartition, and the window is held invalid in the cycle after it. This
  relies on every thread being empty in that cycle. The reorder buffer's
  checker asserts it, and asserts that the window equals the head in every
  other cycle.
- The flush controller picks the older of two mispredicts of one thread
  before filtering them by the kill of the cycle. This relies on a killed
  resolution being younger than every surviving one of its thread, which
  the flush checker asserts in simulation only.
- The reorder buffer's check for an exception pending at a head reads a
  per-entry bit by the head's index and wrap bit, without the thread id.
  This relies on the active threads' partitions being disjoint and on
  completions reaching live entries only, which the reorder buffer's
  checker asserts for every completion.
- The reorder buffer's payload banks assume that a thread's queue holds a
  multiple of eight entries and starts on a multiple of eight, so
  four-thread mode is not supported in the formal configuration (four
  entries a thread). Elaboration stops if a configuration has a smaller
  partition.
- The full-flush recovery point reaches the flush controller as a new head
  field of ``kv_commit_if`` (``head_rob``), beside the other head events.
- The select checker trusts the shadow mask on the select interface, takes
  bank conflicts from the load status by thread and reorder buffer id, and
  fails a test if a load's status never arrives.

Test gaps
---------

- The rename-rate target is measured on a stream with one branch in ten
  micro-ops (best possible 5.83). At one in five the best possible is
  5.41, and that stream has not been measured.
- In the RTL a trap comes one cycle after ``cm`` reports the older
  micro-ops of its thread, never in the same cycle, so no store is released
  in the cycle of a full-flush kill of its thread.
- ``tb_flush_commit`` and ``tb_flush_after_commit`` build a trap in the
  cycle after the commit report of the older micro-ops, and
  ``dispatch_tr2`` builds the commits and the fault in one cycle at the
  unit.
- The triple corner of ``tb_corner_recoveries`` needs an injected fault at
  a thread's head two cycles before a forced double recovery of two other
  threads, and the testbench cannot see select, so it injects first and
  counts the doubles that follow. A wrong-path load in the issue output
  stage in the kill cycle is not seen at the ports either.
  ``tb_kill_issue_stage`` counts kills that meet a load issued in the cycle
  before, and the LSU model fails any killed load that reaches a port.
- The mode and policy sweep is incomplete (``doc/verification.rst``, Mode
  and policy sweep, which lists what was not run). Before it, the whole
  top-level list had run at seed 11 under four threads with ICOUNT and
  under two threads with ICOUNT and gating, and the tests that follow the
  settings under one thread with round robin. At seed 11 the other six
  pairs ran 9 or 10 of the 19 tests that follow both settings, and the
  long program tests did not run in them. At seeds 2 and 3 only the unit
  tests, the four directed fault and ECALL tests in every pair, and most
  tests that fix the mode under each policy ran. The tests that fix both
  settings did not run at seeds 2 and 3. No failure was found but the
  listed ``tb_reset_ports``.
- Issue timing is checked at the ports in one-thread mode only, on chains
  in which one micro-op is ready at a time. A dependent that loses its port
  to another micro-op is not checked, because the interface specification
  gives its cycle only when the port is free. The scenario ends in fences
  so that the words fetched past its exit call do not take the ports.
- The LSU model of the top-level testbench still orders loads and stores
  with ``rob_younger`` from ``kv_pkg``, and the recovery scenarios count an
  overtaking restore with it. Only the kill decisions of the testbenches
  have a rule of their own.
- The counter wrap test loads its start values with ``force`` and
  ``release``. When the low half of the cycle count is loaded with
  0xFFFFFFFF, the next CYCLES_HI read shows two carries, so the test loads
  0xFFFFFFFE and lets the low half wrap by counting. Whether the second
  carry comes only from the force is not known, because the testbench does
  not read the counter logic.
- The only fetch fault the testbench raises is an access fault (cause 1)
  on a correct-path fetch outside memory. Page faults and misaligned
  fetches are not produced.
