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
   * - depth-7 bounded proof of the first register invariant with
       two-slot groups (``make formal-deep``)
     - Outside CI for its run time (29 minutes in its one run). It passed
       (see Formal).
   * - Murphi models (``make model``)
     - Outside CI by design.

Failing tests
-------------

- No test of ``dv/tests/unit.list`` or ``dv/tests/top.list`` failed in
  the simulator runs that ``doc/verification.rst`` records for the present
  RTL, and ``dv/tests/known_issues.list`` holds no test.
  ``make coverage`` passed on commit 522019c with every test, the two
  checkpoint owner tests among them.
- ``tb_tr10_double`` passes under every policy at seeds 1, 5, 11 and 23
  (its list line fixes four threads). Threads 2 and 3 take in every cycle
  when they offer, and then meet the kill with about five pre-picked tags,
  so they offer nothing in the eight cycles before each planned kill.
  Each round also starts later by the round number modulo four, because
  under round robin the rounds otherwise repeated without both threads
  being killed in one cycle.
- ``tb_tr9_regs_held`` and ``tb_tr9_ckpt_held`` build their case under
  ICOUNT with miss gating only because their scenarios limit thread 1 to
  one offered micro-op a cycle while thread 0 refills, from R+5 of each
  recovery. Without the limit, gating keeps thread 0 from filling the pool
  while the other thread offers in full, as gating intends.


Timing and layout
-----------------

- The full-size synthesis meets 360 MHz only since the library's slew
  limit of 320 ps is set on the design in ``syn/kv_engine.sdc``
  (``doc/implementation.rst``, Constraints). Without it, synthesis left
  wide nets on single small cells, and the same RTL missed by 36.7 ps.
  Its worst paths now run from ``fe_uop`` through thread select's fit,
  with +40.4 ps.
- The scheduler core's payload left the RAM wrapper (``kv_ram_mp``) when
  its write came to be taken from the allocation copies, and is now a flop
  array in ``kv_sched_core.sv`` with a read by index of the same shape as
  the wrapper's. The house style keeps arrays behind wrappers, and the
  wrapper has no write port that takes a one-hot select per slice of the
  data, so the array was not moved back.
- The flat synthesis moves the slack of units whose RTL did not change by
  100 to 200 ps from one RTL change to the next. On unchanged scheduler
  RTL, four runs of this session gave the scheduler cluster's worst path
  +34.1, -31.5, -198.4 and -114.8 ps, and the flush controller's old RTL
  gave -77.2, +107.1 and -44.8 ps. A met figure therefore holds for its
  commit only.
- The flush controller, the scheduler core's queue write and its
  allocation keep copies of their late selects apart with the
  ``dont_touch`` attribute on the copies and ``keep`` on the signals they
  are built from. A synthesis tool that ignores these attributes joins the
  copies into one net again, and the paths behind them lose most of their
  margin (the flush controller's unit synthesis gave +110 to +142 ps
  without them, against +243 ps with them). The copies get no buffers,
  so each drives about 15 to 20 loads from one gate.
- The regains made inside the rename cluster (the checkpoint store's
  ``regain``, the free lists' ``regain_option``) are registers of their
  units shifted into the limit rooms in the TS cycle. They are not folded
  into thread select's limit registers in R+1.
- The rename cluster of commit 8d436f3 (thread select with its limits as
  levels and two-part deductions, the free lists' pre-pick level) was run
  beside that of commit b8dd63e under the same random inputs, in both
  configurations, outside the make targets: 18 runs of 200,000 cycles,
  every output equal in every cycle. The flush controller of commit
  6811de6 was run beside that of b8dd63e in the same way (40 runs of
  500,000 cycles, every output equal) and its unit netlist proved equal
  to the old RTL by the equivalence checker. The scheduler core's new
  queue write (commit 883ec7b) was checked by the unit and top-level
  tests only, with no side-by-side run or proof against the old form.
- The second thread's slots are not placed in reverse order from the last
  position. Rename expects a group packed in program order, so the RN1 key
  mux after the fit stays one-hot over up to seven offers per slot.
- The pre-picked term of a recovering thread's R+2 limit is a lower bound
  of the refill. With an empty pre-pick queue a recovering thread alone
  gets at most four tags in R+2, and the exact amount shows in R+3.
- The unit layouts of ``make pnr`` (commit 1731dc6) meet with thin
  margins: setup at WC +2.4 ps in the scheduler cluster, +6.5 ps in
  register read and +7.6 ps in the flush controller, and hold at BC
  between +7.3 and +10.4 ps in every unit. The worst setup paths are
  registered outputs with an early share, or late inputs that end at a
  register, whose hold buffers fill most of their window. The layouts
  move with their netlists as the flat synthesis does, so a change to a
  unit can bring a miss back.
- Register read's layout peaks at 7,379 MB with two threads, against the
  cap of 8,192 MB of a layout (``LAYOUT_CAP_MB``), which stops the
  layout and fails ``make pnr``. Its detailed routing reached the cap
  with four threads in earlier layouts.
- Hold inside a unit is checked with 30 ps of clock uncertainty and setup
  with 100 ps (``doc/implementation.rst``, Constraints, Units), while the
  engine's SDC gives 100 ps to both. Hold at the unit ports keeps the full
  100 ps.
- The boundary check fails on the present RTL (``make pnr-boundary``, run
  by ``make pnr-budget`` on commit 1731dc6) with 12 port pairs, and ``make
  pnr-budget`` fails with it. ``make pnr`` reports this result without
  counting it, because each of these paths is timed whole in the rename
  cluster's layout, from its input delay to the output delay of
  ``fe_take``. Every pair is a path from a register of
  another unit through the rename cluster's fit to ``fe_take``:
  dispatch's five regains, the four queues' regains, the kill,
  ``cfg.active`` and ``cfg.drain``. The plan's TS cycle needs them there,
  because the recovering thread's limits of R+2 take the regain registers
  of R+1, a killed thread takes no position in its kill cycle, and
  ``fe_take`` answers the offer of its own cycle. The check counts the
  engine output as a second boundary, and only the path from ``fe_uop``
  and ``fe_count`` is exempt. These paths are not exempted here, because
  that would widen the exception list. No crossing keeps logic on both
  sides.
- ``make pnr-units-timing``, the unit timing before layout that the plan
  asks for, fails on commit 1731dc6 for the scheduler cluster only
  (-254.5 ps, from ``ds_in.slot`` through the FP queue's allocation to
  its payload register ``store_q``). Every other unit meets, the rename
  cluster with the least (+15.9 ps). The scheduler cluster's routed
  layout meets setup (+2.4 ps at WC), because the layout buffers the
  nets of the ``dont_touch`` copies in that path, which this synthesis
  leaves on single small gates (an inverter with 20 loads, about 180 ps).
  ``make pnr`` does not run this target.
- The reorder buffer holds a thread's commit in its restore cycle from a
  register of its own (``restore_q``), loaded by the rule with which the
  flush controller loads its kill, so that decision is made in two units.
  A change to one rule that is not made to the other breaks the hold.
  ``kv_engine_chk`` asserts in every top-level test that the register
  equals the kill (``a_restore_copy``) and that no thread commits in its
  restore cycle.
- The kill mask on the issue-port valids and the reset masks of the
  outputs, the APB response among them, are logic of ``kv_engine`` between
  the units. The issue mask compares the kill's reorder buffer id with that
  of each issued micro-op, so the engine's own logic holds nine age
  compares that no unit layout contains. This logic (881 cells in the
  reduced build) is proved equal to its RTL by ``make pnr``, but only
  the flat synthesis of both builds times it, as it does the wires
  between units.
- The memory queue's read budget and store turn take the pick, and the
  kill is masked last on the exempt issue valid, as in the integer and FP
  queues. An elaboration of the scheduler cluster and register read alone
  in the reduced build, weighed by the depth analysis of
  ``syn/boundary.py``, gives 18 two-input levels from the kill to
  ``sel_mem.uop`` valid, against 17 for the integer and FP queues and 49
  while the budget took the grant (20, 19 and 51 in the full-size build).
  The extra level is the budget's mask. A pick killed in its select cycle
  still uses its reads and its turn, so a live load on port 5 or a live
  store can lose that select. The unit bench meets this two or three
  times a run.
- The wires between units and hold between units are in no routed run,
  because the units are laid out apart with no common clock tree. Only the
  flat synthesis of both builds, with its wire estimate, and the wire
  allowance of the budget table cover them (design review row TR-8).
- ``make pnr-equivalence-units`` (the synthesized units of one synthesis)
  was not run on the present RTL. The routed units are proved instead.

Formal
------

- The two register invariants are not proved by induction. The harness
  carries strengthening invariants (``doc/formal.rst``) and the base case
  passes, but the step has given no answer (50 minutes for k-induction, 31
  for ABC's ``pdr``). ``make formal-induction`` fails for this reason.
- The completed proofs are bounded. Six-slot groups are checked through
  cycle 4 (depth 5), which ends before the first commit, restore or full
  flush that releases a register (cycle 5). Two-slot groups are checked
  through cycle 6 (depth 7) for the second invariant, which covers the
  state after one full flush on wrapped ids of either thread and the
  cycle of a restore on wrapped ids, but not the state the restore leaves.
  A commit's releases arrive from the commit register in cycle 6, so that
  task checks their cycle and a full flush meeting them, but not the state
  they leave. The first invariant is checked through cycle 5 (depth 6)
  in CI. ``make formal-deep`` takes it to cycle 6 (depth 7) and passed,
  but in 29 minutes, so it stays outside CI. A commit, a restore and a full flush of one thread in
  turn after its wrap ends in cycle 7, and the state after it needs depth
  9, which no task runs.
- Wraps are reached within the bounded depths only because the harness
  starts each thread's queue positions at a free value. This relies on the
  units ordering ids only within one thread and through ``rob_younger``
  (``doc/formal.rst``, Id relabelling). A unit that compares ids in another
  way would void the argument.
- The harness reads internal registers of the free lists, the map and the
  checkpoint store (``doc/formal.rst``). A unit rewrite that renames them
  must update the harness.
- The harness lets the first group after reset take registers, as the
  engine can, so register traffic starts a cycle earlier than it used to.
  Every bounded task is one cycle shorter than before for this reason
  (``doc/formal.rst``, First cycle after reset). At the old depth,
  ``names`` had no answer in cycle 5 after 6 min 49 s with Bitwuzla, and
  with Yices, ABC's ``bmc3`` or extra invariants in the task it had none
  even in cycle 4. ``names_narrow`` at depth 8 had no answer in cycle 7
  after 27 minutes. A
  trace whose first group takes no registers, the only kind the old
  harness allowed, is checked one cycle less far than before.
- Strengthening invariants other than ``a_committed_once``, ``a_inflight``
  and ``a_queue`` have no concurrent counterpart in simulation. Flush
  isolation is checked in simulation only.
- ``make formal`` on commit 3de78a1 took 31 min 4 s with two tasks at a
  time on the shared machine, at a load average of 86 to 116 (``doc/formal.rst``), past the
  half hour that CI aims at. The full CI run of commit 84ff60b took 3,039 s
  on a loaded machine, past the half hour.

Coverage
--------

- Cover bins that no test hits are listed with their reasons in
  ``dv/coverage/unhit_bins.list`` (``doc/coverage.rst``). Queue B filled
  up to the other threads' reserves was reached by no test on the RTL of
  the second attempt until ``tb_tr9_queue_share_b`` was added for it.
- The cover points read internal signals in four covergroups, so a renamed
  signal stops the coverage build.
- The place-and-route configuration has no top-level coverage run.
- Coverage runs drive the testbench inputs at the clock edge, without the
  input skew that ``tb_reset_ports`` asks for (``+INPUT_SKEW``), because
  the coverage simulator lost the delayed writes to inputs picked by a loop
  index and every test then failed at its first commit. The registered
  output check with the skew runs in ``make test`` only.

Mutants
-------

- No row is waived. M24, the waiver before, and M57 are proved
  equivalent by synthesis of the mutant copy and the equivalence checker
  (``dv/mutants/equivalent.tsv``).
- The table holds 33 rows, 15 on control lines and 18 on data lines. The
  draws that replaced rows could not give one control row alone, so the
  share of control rows has stayed under half (``dv/mutants/README.rst``).
- Survivors M07, M11 and M51 left the table with their jobs, and no line of
  the present RTL does them. M19 and M46 came back as M56 and M57
  (``dv/mutants/README.rst``). M56 left when its line was removed, and
  its fault was not put on the line that now forms the excess.
- The lines of M33 and M52 were rewritten with the stall pick and the
  reorder buffer's head events. Both rows were set by hand to the line that
  now does their job, with the same operator, so their old and new text
  changed.
- Rows M51 to M53 entered the history in the same commit as the results of
  their first run, and M56 and M57 had one trial run before their commit,
  so for these rows the history does not show the table committed ahead of
  the run.

Design weaknesses
-----------------

- The recovery check of ``tb_recovery_short`` cannot tell a cycle in
  which a thread that takes nothing holds a rename position, or one in
  which the thread is at its own limit, from one lost to the recovery.
  ``tb_sole_room_rr``, ``_icount`` and ``_gate`` find no position lost in
  this way on the present RTL, in 1,228 to 1,245 judged cycles at seeds 1
  and 11.
  A thread whose first offer does not fit its own limits takes no place
  (``doc/interface.rst``, Offer and take). The case of ``MODE=smt4``
  and ``SEED=4`` under ICOUNT, in which such a thread held the second
  position, runs in the suite as ``tb_recovery_short_icount``.
- The rename position check of ``tb_sole_room_rr``, ``_icount`` and
  ``_gate`` judges thread 0 only at two micro-ops a cycle. At four a cycle
  about 24 of its micro-ops are between take and issue, above the 16
  unissued queue entries that the check allows, and almost no cycle is
  judged. A full queue's room is not judged in the cycle of its first
  commit report and the cycle after it either, because the specification
  gives no cycle in which an entry freed by a commit can be taken again.
  Without that rule the check reports four missed takes at seed 11 under
  round robin and six under ICOUNT, each in one of those two cycles, and
  the thread is taken from the cycle after them.
- The kill on thread select's RN1 slots and on its checkpoint
  reservations is applied twice, in thread select and again in rename or
  the checkpoint store. Planted copies with one of the two masks removed
  still passed the rename cluster's bench, which fails only when both are
  removed, so a fault in one mask alone is hidden.
- The rename cluster's bench reads the map vectors, the CAM names and the
  free tag and checkpoint counts inside the cluster by hierarchical
  reference, so a renamed register stops its build.
- An early version of the rename cluster bench's gated cap case never
  built its case in 400 cycles. The other threads were stalled on FP tags
  with nothing committing, and the gated thread got no slots. The bench
  was changed to build the case another way, and whether the engine can
  stall like this under miss gating was not looked into further.
- Miss gating takes effect one cycle after a miss is reported, because
  thread select flops the thread order.
- After a mode switch the per-thread reserves follow the new mode one
  cycle later.
- Thread select steers ALU and branch micro-ops between queues A and B
  from flopped state only. They alternate by slot from a per-thread phase
  register, and all go to the emptier queue when the free counts of the
  previous cycle differ by a whole group or more. The queue counts that
  steering sees are a cycle old, so a burst from two threads can still
  fill one queue first.
- An integer queue entry killed in its own select cycle can still
  broadcast its tag in that cycle, because the kill compare is kept out of
  the wakeup-select loop. Every consumer of the tag is younger in the same thread and leaves
  with the same kill, and the tag reaches a new owner's queue several
  cycles later. Issue, entry release, counts, delay lines and the divider
  use the select less the kill, so nothing else of the killed micro-op
  lasts past the cycle (``kill_reuse`` in the integer queue testbench).
- The free lists show released registers in their free count one cycle
  late, which only hides free registers.
- The register pools keep nothing back for a recovering thread beyond the
  reserves of the other active threads. A recovery that frees a register
  of a class lets its thread take a micro-op of that class in R+2, also
  when another thread recovered one cycle earlier (``tb_limit_pool_smt2``
  builds that case in every round), unless another thread is owed a
  reserve that the pool count does not cover. A thread whose recovery
  frees no register of a class, for example after a wrong path of
  micro-ops without destinations, and which holds at least its reserve
  while the other threads have used up the pool, cannot take a micro-op
  that needs that class in R+2 and waits for a release. Keeping two registers back
  from every thread outside a restore cycle would cover that case, but
  then no thread could hold the whole pool less the other threads'
  reserves. Which tests, if any, build it was not checked.
- The queue and checkpoint pool values of thread select take each reserve
  from the counts of their own cycle, which adds a compare, a maximum and
  a three-way sum of small values to the cycle that forms the limit
  options. The register pool values add the OR of the in-flight regains
  to their sum instead. In both syntheses of commit e003867 no path into
  the limit registers was among the ten worst.
- Each reorder buffer payload bank has one read port per thread, addressed
  by the thread's window row alone, so that the read does not wait for the
  commit pick. The plan asks for one read port per committing thread (two),
  so the product build has four read ports per bank where two would do.
- The reorder buffer keeps the flags of its six window entries in
  registers beside the entry flags, and finds the completions of a cycle
  for head + 0 to 11 by comparing ids, so each writeback id is compared
  with twelve ids per thread. A full-flush or mispredict kill must name an
  entry from the one before the head to the tail, because the window valid
  bits do not cover a kill point further back. The reorder buffer checker
  asserts that the window flags equal the entry flags and that the valid
  bits end exactly at the tail.
- Dispatch keeps a copy of each checkpoint's allocation state, which
  roughly doubles its size (one-unit synthesis, 5,861 cells before and
  13,089 after). The store's copy had no other reader and was removed.
- The map restore has logic on both sides of the port between the store
  and the map. Both units sit in the rename cluster, so the path lies
  inside one layout, but it runs through two modules. In the restore
  cycle the store compares the
  map's owner registers with the kill, reads the snapshot array or forms
  the next committed vector, and the map applies the result through its
  restore mux below the RN2 set and clear. Registering the restore mask
  and value in the store in R+1 and applying them in the map in R+2 would
  leave logic on one side and still restore the map before the RN1 lookup
  of R+3. It was not made, because for one cycle the map would hold the
  killed thread's wrong-path state while the free lists have already
  recovered. Take thread 0, whose branch resolves mispredicted in R, and a
  wrong-path micro-op that renamed x5 from P12 to P40. The recovery frees
  P40 in R+1, so in R+2 P40 is free and still valid in the map, and P12 is
  invalid and superseded by a killed micro-op, so it is in none of the
  three states. A trial copy failed ``a_int_free_not_valid``,
  ``a_free_mapped`` and ``a_classified`` in ``tb_ckpt_full_restore`` in
  the cycle after each restore. The invariants hold if they are stated on
  the map with its pending restore applied, which needs an exported valid
  vector that no unit reads, and the map must then skip entries that RN2
  set in R+1 for another thread.
- The branch index of a checkpoint reservation (``alloc_rob``) is added in
  RN1 from thread select's flopped base and take, and the store writes it
  into its table at the reservation's id, so that port has logic on both
  sides inside the rename cluster. Flopping the index in thread select
  would write it a cycle after the entry is marked used, and the kill
  compare would then need a rule of its own for that cycle.
- The free lists count their take from thread select's flopped grants,
  while rename hands out tags by its own decode of the slots. The two
  agree only while thread select's integer and FP needs of a micro-op
  (``uop_needs``) match rename's test for a destination register. The
  engine checker compares the counts every cycle (``a_int_take_count``,
  ``a_fp_take_count``).
- Thread select's slot mux by the flopped source of each slot is a chain
  of about eight two-input levels in the RTL, wider than the boundary
  check's allowance of two. The payload bits that rename decodes in RN1
  (micro-op class, exception flag, valid) and the slot's load and store
  counts, which rename adds to the bases, therefore still cross from
  thread select to rename with logic on both sides, inside the rename
  cluster. Sending the flopped
  per-position payload and prefix rows and aligning them in rename would
  leave thread select only flops on that port.
- Thread select takes nothing in the second cycle in which a new mode is
  in force, one cycle more than the switch needs, because dispatch shows
  the new partitions a cycle after the switch (``doc/interface.rst``, Mode
  drain).
- The room checker of thread select (``kv_thread_select_room_chk``,
  bound in the engine) asserts that every grant fits the room of its
  resource. It builds each room from the units' registered counts and its
  own record of grants not yet shown, takes the regains as the units
  report them, and leaves reserves and held tags out. A register pool
  regains dispatch's in-flight regain, as thread select's pool limit does.
  It does not compare the counts with the units' entries. It is not bound
  in the thread select unit bench, whose counts break the cross-cycle
  relations it uses.
- The free lists' pre-pick regain is a lower bound. The queue's room after
  the refill of R+1 is taken as if every bank had refilled, so with an
  empty queue one recovering thread is granted at most
  ``PREPICK_DEPTH - FREE_BANKS`` (four) tags of a class against the refill
  in R+2, two threads two each and more threads one each. The exact count
  shows in ``prepick_count`` at R+3. The free list unit bench expects the
  bound.
- The second thread's lookup keys are not placed in reverse order from the
  last slot. Rename expects the slots packed in program order, so the key
  mux after the fit is a one-hot choice among up to seven offers per slot
  rather than a two-way one.
- Thread select keeps each thread's own limits as a level for each own
  grant and its pool limits as one level of the early value, which the
  deduction parts and the regain shift in the TS cycle. Each deduction is
  kept in two parts, one loaded by the first position's take and one by
  the second's. The fits of both positions are formed for every ordered
  pair of threads (twelve at four threads) beside the thread choice. The
  share of these registers and of the fit logic in the area has not been
  measured.
- The pair fits equal a fit after the position muxes only while each
  position holds at most one thread, which holds while the thread order
  is a strict total order. The thread select checker asserts that the
  order is irreflexive, total and transitive and that each position holds
  at most one thread (``a_order_strict``, ``a_order_transitive``,
  ``a_first_single``, ``a_second_single``). A copy with a cyclic order of
  three threads failed ``a_order_transitive`` in ``tb_smt4_rr_random``,
  which passes that copy with the strictness check alone, so the top-level
  checks see such an order only through the checker. In two-thread builds
  transitivity cannot fail.
- With two regains whose OR is 7 (6 and 1, say) and a pool value below
  -6, the pool room of one micro-op is set whatever the value, because
  the limit is clamped at -6 before the regain is added. The restructured
  limits keep this case bit for bit. Whether it can grant a queue entry or
  register beyond the pool was not checked.
- A recovering thread in the first position takes at most five micro-ops
  in R+2 when the second position's first micro-op fits, so that thread is
  not held off by the recovery.
- ``kv_cfg_if.idle`` leaves a register of the reorder buffer, so STATUS.idle
  and the drain see the engine empty one cycle later than before. A drain
  still checks idle first one cycle after the last group of its TS cycle
  can show, so a drain that finds the engine idle at once keeps its cycle.
- A woken queue source replaces its kept shadow mask, so its mask
  register waits for the OR of the tag hits. ORing the new mask into the
  kept one instead was tried. The checker that guarded it (every kept bit
  also in the wakeup's mask) failed in ``tb_ckpt_full_restore`` under four
  threads with ICOUNT, a source being woken twice, so the change was taken
  back.
- The age matrix orders two entries written in one cycle by index. This
  relies on allocation handing free entries to the dispatch slots in index
  order, which the core checker asserts (``a_taken_alloc``).
- The queues no longer drop incoming wakeups that carry a cancelled slot.
  Every producer drops them, and a checker asserts this on every channel.
- The memory queue takes its kill after the pick, as the other queues do,
  so a killed load or store can take its port's pick in the kill cycle and
  the next ready micro-op on that port waits a cycle.
- The reorder buffer's commit window registers are not reloaded at a
  repartition. The queues are held empty from the repartition cycle until
  the window ids are built from the new partition decode, two cycles
  later. This relies on dispatch writing nothing in those cycles, which
  holds because thread select takes nothing before the cycle after the
  repartition. The reorder buffer's checker asserts it, and asserts that
  the window equals the head in every other cycle.
- ``irq`` is sampled into a register of the reorder buffer, and the flush
  controller still reads it unregistered. An interrupt is therefore taken
  only when the request is high in two cycles in a row, and a request that
  falls in the second cycle costs its thread that cycle's commit.
- The flush controller picks the older of two mispredicts of one thread
  before filtering them by the kill of the cycle. This relies on a killed
  resolution being younger than every surviving one of its thread, which
  the flush checker asserts in simulation only.
- The interrupt offer of the next head compares the ids of the cycle's
  exception completions with the ids of head + 0 to 6. This relies on
  completions reaching live entries only, which the reorder buffer's
  checker asserts for every completion.
- The reorder buffer's payload banks assume that a thread's queue holds a
  multiple of eight entries and starts on a multiple of eight, so
  four-thread mode is not supported in the formal configuration (four
  entries a thread). Elaboration stops if a configuration has a smaller
  partition.
- The full-flush recovery point reaches the flush controller as a new head
  field of ``kv_commit_if`` (``head_rob``), beside the other head events.
- Thread select's limit registers reset to constants that functions of
  ``kv_thread_select_limits`` form from the reset mode and caps, beside the
  arithmetic that forms the same limits in operation. A change to one that
  is not made to the other leaves wrong limits in the first cycle after a
  reset. The one-cycle reset cases of the thread select bench and of
  ``tb_reset_one_cycle`` take a full group in that cycle, but they do not
  compare every limit.
- The select checker trusts the shadow mask on the select interface, takes
  bank conflicts from the load status by thread and reorder buffer id, and
  fails a test if a load's status never arrives.
- The checkpoint owner check of the sharing scenarios passes a run in
  which it compared no pair of branches, and it skips an issued branch
  whose take it has no record of. Failing on such a branch could also
  fail on a branch that issues again after its resolution.

Test gaps
---------

- The rename-rate target is recorded on a stream with one branch in ten
  micro-ops (best possible 5.83). ``perf_rename_rate_br5`` runs the stream
  with one in five (best possible 5.41) and gave 5.407 on commit 9963560
  (``doc/results.rst``), just above the 5.4 target.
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
- A load selected in its kill cycle never reaches a port, so
  ``tb_kill_load_reuse`` counts the killed loads that the issue timing of
  their producers puts at select in the kill cycle. The rule holds only
  when the load port is free, and a load with no producer in flight is not
  counted. In a run of that row with ``+MEASURE_SELECT`` added
  (``make test MODE=smt4 POLICY=icount SEED=11``, testbench of 1e8094c,
  RTL of 511b3fe), 616 of the 1,335 loads that the rule put at select in a
  cycle, and that were not killed first, issued two cycles later. The count
  is therefore an upper bound on the loads really selected in the kill
  cycle.
- The id mirror that checks every issue and the select rule above assume
  that a thread's reorder buffer ids count up through its own queue. After
  a mode change in mid-traffic the specification does not say where they
  start, so a thread's issues go unchecked until its next commit, and
  ``tb_mode_switch`` runs without the id checks.
- The recovery checks (``+CHECK_RECOVERY``) expect every thread of a
  double recovery to take micro-ops two cycles after the resolutions. The
  specification does not say whether a thread that is out of load ids is
  excused. Trial runs of the load-chain image without the register cap
  (seed 11, RTL of 511b3fe), whose threads ran out of load ids, showed
  recovered threads that took nothing in that cycle while the other thread
  of the pair took six. ``tb_kill_load_reuse`` does not turn these checks
  on.
- Many entries of the top-level list fix their own mode, and some their
  policy, so a run of the lists in one pair runs only 34 of the 94
  top-level tests in that pair's mode and policy
  (``doc/verification.rst``, Results). The pool tests run in one-thread
  mode in every pair.
- ``tb_mem_queue_full`` and ``tb_mem_queue_share`` judge the memory
  queue from the ports, by the loads and stores taken and not yet issued
  while none of the thread's is taken or issued. That they sit in the
  queue rests on the testbench's assumption of DS three cycles after the
  take. Only the cover point reads the queue's own count.
- The interface specification does not say whether miss gating acts on
  the only thread of one-thread mode. In ``tb_smt1_gate_random`` at seeds
  1 and 11 STALL_GATED stayed zero, and ``tb_mem_queue_full`` filled the
  memory queue behind a held miss under gating, so the engine does not
  gate a lone thread. No test requires either behaviour.
- Issue timing is checked at the ports in one-thread mode only, on chains
  in which one micro-op is ready at a time. A dependent that loses its port
  to another micro-op is not checked, because the interface specification
  gives its cycle only when the port is free. The scenario ends in fences
  so that the words fetched past its exit call do not take the ports.
- The LSU model of the top-level testbench still orders loads and stores
  with ``rob_younger`` from ``kv_pkg``, and the recovery scenarios count an
  overtaking restore with it. Only the kill decisions of the testbenches
  have a rule of their own.
- The interface specification gives no minimum reset length and says only
  that the engine can accept micro-ops with destinations in the first
  cycle after reset. ``tb_reset_one_cycle`` requires all six offered
  micro-ops to be taken there, because one thread in an empty engine meets
  none of the limits of Offer and take.
- The paired loads of ``tb_replay_pair_miss`` and ``tb_replay_pair_bank``
  take their base from x31, which holds the data area, because the
  testbench's memory has nothing at the small addresses that a base of x0
  would reach. The base is ready before each group is offered, as x0
  would be.
- The counter wrap test loads its start values with ``force`` and
  ``release``. When the low half of the cycle count is loaded with
  0xFFFFFFFF, the next CYCLES_HI read shows two carries, so the test loads
  0xFFFFFFFE and lets the low half wrap by counting. Whether the second
  carry comes only from the force is not known, because the testbench does
  not read the counter logic.
- The mode drain trusts the idle flag from the fifth cycle after the MODE
  write completes. That count is a constant of ``kv_ctrl_apb`` that
  matches the four stages from thread select to the reorder buffer's idle
  flop, and nothing derives it from the rename path, so a stage added
  there must raise it. The ``ctrl_apb`` unit test checks the case of a
  group taken in the write's own cycle while the reorder buffer is empty
  against its own model of that depth. ``tb_mode_switch`` still passes
  with the count lowered to three, because its MODE writes fall in
  mid-traffic.
- A read set up in a reset of one cycle, while the registers still hold
  written values, is checked only by the last two sequences of the
  ``ctrl_apb_reset`` unit test. The first completes the read after the
  reset with a drain waiting, and the second drops it. The top-level testbench holds
  every reset for three cycles, so its reads across reset are decoded
  after the registers have taken their reset values.
- Every top-level test reads ID across its power-up reset and fails when
  ``pready`` is not high in the first access cycle, and the transfers
  across reset of ``tb_reset_ports`` and ``tb_reset_traffic`` are checked
  the same way, because ``doc/interface.rst`` (Register map) completes
  every transfer in its first access cycle. A register block with a wait
  state fails all of them, while ``tb_tr16_apb_reset`` and the APB master
  used by the other transfers wait for ``pready``.
- The interface specification gives ``prdata`` no value in reset or
  outside a transfer's completion cycle. ``tb_apb_reset_ports`` therefore
  only counts reset cycles with ``prdata`` other than zero, and a lost
  reset mask on ``prdata`` fails no test. A lost mask on ``pready`` or
  ``pslverr`` fails it in the first cycle of a reset that falls on a
  transfer's completion cycle.
- The interface specification gives neither the earliest cycle in which a
  completed micro-op can commit nor which threads commit in a cycle when
  more than two have a ready head. The commit-kill tests count a micro-op
  as ready at the head from two cycles after its completion, and they
  check that another thread's commits in a kill cycle are its oldest
  micro-ops, in order and complete, but not how many it commits. A commit
  stage that let a killed thread take one of the two commit places would
  lose commit bandwidth in the kill cycle and fail no test.
- The killed micro-ops that ``tb_kill_issue_port`` counts as due on a port
  in their kill cycle are due by the issue timing of their producers, which
  holds only when the port is free, so the counts are upper bounds on the
  micro-ops that the kill mask on the issue valids really dropped.
- The commit-kill tests were not shown to fail on a copy of the engine
  with a fault inside it, because their writer did not read the RTL. One
  fault at the ports was run instead (``doc/verification.rst``).
- The only fetch fault the testbench raises is an access fault (cause 1)
  on a correct-path fetch outside memory. Page faults and misaligned
  fetches are not produced.
