Formal proofs
=============

We check the two register invariants of the rename path with SymbiYosys on
the formal configuration (``KV_CFG_FORMAL``): two threads, eight
architectural registers per class, 24 integer and 24 FP physical registers,
four checkpoints and a 16-entry reorder buffer. The proof design is
``formal/kv_formal_rename.sv``. It instantiates ``kv_rename``, both
``kv_free_list`` instances, ``kv_checkpoint_store`` and the commit register
``kv_commit_stage``, connected as in ``kv_engine``, and drives everything
else from free inputs.

Harness
-------

Thread select, the reorder buffer and the flush controller are replaced by
an in-order model. Per thread it keeps four positions in the reorder
buffer queue (eight entries in two-thread mode): the oldest micro-op whose
commit has not yet left the commit register (the released position), the
oldest uncommitted micro-op, the first one not yet through DS, and the next
id to hand out. The released position is the uncommitted one of the cycle
before. The model's commits drive the commit register, and the units see
them a cycle later, as in the engine.
Each micro-op that leaves DS is recorded with its destination class,
architectural register, new tag and old tag. Each checkpoint is recorded
with its thread and the position of its branch.

At reset the three positions of a thread are set equal to a value that the
solver picks (``start_position``), instead of zero. The ids of the first
groups can therefore cross the wrap of the queue, and a bounded run sees
commits, restores and flushes on wrapped ids within a few cycles of reset.
The section on id relabelling below explains why this loses no trace.

The free inputs pick, every cycle, a thread select group, the commits and
the recoveries. Assumptions keep them to what the engine can do:

- A group holds up to six slots of at most two different threads, packed
  from slot 0, with ids taken in order from the thread's next id and no
  more slots than the thread's queue has room for. The flops that stand in
  for thread select hold the first reorder buffer id of each thread and
  the index of each slot in its thread's part, from which rename forms the
  id, and the tags of each thread's part, which the free lists take unless
  a kill of the thread drops them.
- A group takes no more tags of a class than ``prepick_count`` less the
  grant still in RN1.
- A thread's part of the group may end at a branch that reserves a
  checkpoint from ``free_id`` below ``offer_count``, skipping the ids
  granted in the previous cycle, only when ``free_count`` covers it. The
  reservation reaches the store from flops one cycle later, as thread
  select sends it. The allocation state goes to dispatch, which is not in
  the harness, so the harness has no input for it. A slot without
  registers (``UC_NONE``) takes no checkpoint.
- A thread in its restore cycle gets no slots and commits nothing.
- Commits take the oldest micro-ops that have passed DS, at most six a
  cycle, and never a branch whose checkpoint stays held after the cycle's
  resolutions.
- A mispredict restores a live checkpoint of its own thread whose branch has
  left DS, and kills everything younger. A full flush kills every
  uncommitted micro-op of the thread.
- A correct resolution frees a live checkpoint whose branch has left DS, at
  most two a cycle and never the same one twice.

The first group after reset is bound by the same limits and nothing more.
The pre-pick queues are loaded during reset and thread select's early
limits hold their reset values, so the engine can take registers in the
first cycle after reset, and the harness lets that group take them too.

Source operands are left invalid, and the program counter, immediate and
queue fields and the load and store bases are tied to zero, because none
of them reaches the map, the free lists or the checkpoints.

Register classes
----------------

Every cycle after reset, the harness sorts the physical registers of each
class by their registered state:

.. list-table::
   :header-rows: 1

   * - class
     - definition
   * - free
     - set in the free list's free vector (``avail_q``) or among the first
       ``prepick_count`` pre-picked tags
   * - mapped
     - valid in the map, or taken by RN1 in the previous cycle and written
       into the map at the end of this one
   * - awaiting release
     - the old tag of an unreleased micro-op that has reached DS, or the new
       tag of such a micro-op that a younger one of its thread, class and
       architectural register has superseded

A micro-op is unreleased from DS until its commit leaves the commit
register, so the tags of a micro-op in that register are still awaiting
release. Micro-ops on ``kv_ds_if`` count as unreleased, because the map
already holds their write. A register taken in RN1 is counted as mapped for the
one cycle before its map write lands, including when RN2 drops it, since
recovery frees it at the end of that cycle.

Properties
----------

Each property is an immediate assertion, checked for both classes:

.. list-table::
   :header-rows: 1

   * - assertion
     - checks
   * - ``a_free_mapped``
     - no register is both free and mapped
   * - ``a_free_awaiting``
     - no register is both free and awaiting release
   * - ``a_mapped_awaiting``
     - no register is both mapped and awaiting release
   * - ``a_classified``
     - every register is in at least one class
   * - ``a_awaiting_once``
     - no two unreleased micro-ops hold the same old tag
   * - ``a_name_mapped``
     - every thread and architectural register has a valid map entry
   * - ``a_name_once``
     - no thread and architectural register has two valid map entries

The first five together are the first invariant, and the last two the
second. Two more assertions check that a recovery acts after the commit
that leaves the commit register in its own cycle:

.. list-table::
   :header-rows: 1

   * - assertion
     - checks
   * - ``a_release_apart``
     - no tag of a micro-op in the commit register, new or old, is freed by
       the recovery of the same cycle
   * - ``a_release_kept``
     - no register of the committed vector is free

They are checked in the ``names`` tasks. The harness also checks that DS
delivers each thread's ids in order (``a_ds_order``) and that RN1 never takes more tags than are pre-picked
(``a_int_pop_in_queue``, ``a_fp_pop_in_queue``).

Strengthening invariants
------------------------

Induction starts from any state in which every assertion holds, so the
harness also asserts how each register of the units follows from the
model. They are checked in the same runs as the properties above.

.. list-table::
   :header-rows: 1

   * - assertion
     - checks
   * - ``a_held``
     - every unreleased micro-op from DS on has a new tag in range, owned in
       the map by its thread and name, in flight in the free list with its
       thread and reorder buffer id, and an old tag equal to the new tag of
       the previous writer of its name, else the committed register
   * - ``a_map_exact``
     - the map's valid bits are the newest unreleased writer of each name,
       else its committed register
   * - ``a_committed_once``
     - the committed vector holds exactly one register per name
   * - ``a_inflight``
     - the free list's in-flight bits are the new tags of DS and the
       reorder buffer. The RN2 tags are not in flight
   * - ``a_owner_reg``
     - the owner register of each free list holds exactly the new tags of
       the RN2 slots that write its class, in slot order, with their thread
       and reorder buffer id
   * - ``a_queue``
     - the first ``prepick_count`` pre-picked tags are distinct, in range
       and outside the free vector, and the count is at most
       ``PREPICK_DEPTH``
   * - ``a_rn2``
     - every RN2 slot has the next id of its thread and an allocation bit
       equal to its destination's valid bit, its new tag is in range, not
       valid in the map, not repeated in the group and in flight with its
       thread and id, and its old tag (after the bypass) is the previous
       writer of its name in the group, else the map
   * - ``a_renaming``
     - the tags counted as taken in RN1 are exactly the RN2 destinations
   * - ``a_rn1``
     - every RN1 slot has the next id of its thread, and the grant held by
       the harness counts the RN1 destinations
   * - ``a_stages``
     - each thread's DS, RN2 and RN1 slots fill exactly the ids between the
       DS position and the next id, and at most one queue is in flight
   * - ``a_ckpt_slots``
     - a slot carries a checkpoint exactly when it is the branch of a live
       checkpoint, and it is the last slot of its thread in its stage
   * - ``a_ckpt_model``
     - live checkpoints lie in flight, one per branch
   * - ``a_ckpt_store``
     - the store's used bits, threads and ids match the live checkpoints,
       and ``free_count`` equals the free checkpoints of the model plus the
       reservations arriving in the cycle. ``offer_count`` is at most the
       smaller of ``CKPT_OFFERS`` and ``free_count``, the offered ids are
       distinct and not held by the store, and each arriving reservation
       names an offered id that the store does not hold
   * - ``a_snap_pending``
     - the snapshot copy in flight names the checkpoints of the DS slots
   * - ``a_snapshot``
     - the snapshot of every live checkpoint whose branch has left DS is the
       map of its thread as it stood just after the branch

The harness reads the registers below inside the units. A rewrite of a unit
that renames or re-encodes one of them must update the harness.

- ``kv_free_list``: ``avail_q``, ``inflight_q``, ``owner_q``, ``rob_q``,
  the owner register (``held_count_q``, ``held_tag_q``, and ``held_tid``
  and ``held_rob``, which come from rename's flops), the take count
  ``take_count`` and the recovery release vector ``recover``
- ``kv_map_cam``: ``entry_name``
- ``kv_rename``: ``rn1_rob``, ``rn2_slot``, ``rn2_alloc``, ``rn2_new_tag``,
  ``rn2_out``
- ``kv_checkpoint_store``: ``used_q``, ``ckpt_tid_q``, ``ckpt_rob_q``,
  ``snap_valid_q``, ``snap_id_q``, ``snap_tid_q``, ``int_committed_q``,
  ``fp_committed_q`` and the snapshot array ``u_snap_ram.mem``.

The free count, the free checkpoint ids and the pre-pick queue are read at
the interfaces, so a unit that keeps its counts from flopped events instead
of recounts needs no change to the harness as long as the interface values
stay the same.

Id relabelling
--------------

A reorder buffer id of a thread is its queue position (three bits in the
formal configuration) with the wrap bit above it, so a thread's ids run
through 16 labels. The units under proof see these ids only as data from
the harness:

- the free lists store the id of each taken tag (``rob_q``) and compare it
  with the kill id of the same thread through ``is_killed``;
- the checkpoint store does the same with the id of each branch
  (``ckpt_rob_q``), and reads it only for a used entry;
- rename forms the id of each slot by advancing the thread's base within
  its queue, which commutes with the relabelling, carries the ids to the
  free lists and to DS, and kills its slots by thread alone.

The only order test is ``rob_younger``. For two ids of one thread whose
positions are a and b, it is true exactly when a - b, taken modulo 16, lies
between 1 and 7. At most eight ids of a thread are in flight, so every pair
that the units compare is closer than eight, and no compare meets the case
a - b = 8. Adding the same constant to every position of one thread, modulo
16, therefore changes no result in the units. The harness compares ids with
``rob_of`` of its own positions and uses positions only through their
differences and their low bits as an array index, so its assumptions and
assertions do not change either.

It follows that a run from a reset at start positions p0 and p1 is the run
from a reset at zero, with every id of thread t relabelled by adding p_t.
The two runs take the same inputs, and one fails an assertion in a cycle
exactly when the other does. With ``start_position`` left free, a bounded
task of depth d checks every trace of d cycles from reset under all 256
pairs of relabellings. A thread that has wrapped any number of times holds
its ids at one of the 16 placements, so the wrap itself is checked at every
placement within the first groups. What the relabelling does not add is
length: a history longer than the depth is still outside the bounded proof.

Results
-------

The latest runs are on two commits, e8cd7b0 and c2fd59c, each of which
holds one of the last two changes to the proof design and not the other.
The first has the free lists count their take from thread select's grants
and take the owner and id of each taken tag from rename's flops. The
second keeps the checkpoint allocation state in dispatch, so the store and
the harness no longer carry it. No formal run was made on the merged
commit b80f553.

The register invariants are not proved by induction. ``make formal``, which
CI runs, holds the bounded tasks, each restricted to its own assertions so
that the strengthening invariants do not slow it down, and two cover tasks.
``make formal-induction`` runs the ``prove`` task (k-induction at depth 1
with every assertion above) apart from CI. Its base case passes and its
step is undecided (see Induction runs), so that target fails.

A bounded task of depth d checks cycles 0 to d-1, where cycle 0 is the
reset cycle. The first group leaves thread select in cycle 1, takes its
tags in RN1 in cycle 2 and reaches DS in cycle 4. The pre-pick queues are
loaded during reset, so that group can carry registers and register
traffic starts in cycle 1. The harness used to hold the group of cycle 1
to micro-ops without registers, which delayed register traffic to cycle 2.

With traffic from cycle 1, a commit or a full flush that releases a
register is first seen in cycle 5, a cycle earlier than with the hold. A
restore that releases one is still first seen in cycle 6. A thread's part
of a group ends at its branch, so the micro-ops younger than the first
branch come from the next group. A restore or a full flush frees its
registers at the end of its own cycle. A commit's releases reach the free
lists and the committed vector from the commit register a cycle later, in
cycle 6, and ``c_flush_meets_commit`` shows that a full flush of the same
thread can meet them there. With the free start positions each of these
events can straddle the wrap of its thread's queue, for either thread and
with two-slot groups as well as six (see the covers below).

A task of depth 7 therefore checks the state that a full flush leaves after
a wrap, the cycle in which the first commit release arrives together with
the full flush that meets it, and the cycle of a restore on wrapped ids.
It does not check the state that the restore leaves (cycle 7). For the
second invariant and the release assertions that is
``names_narrow_quiet`` in CI, which keeps the group of cycle 1 free of
registers (``KV_FORMAL_QUIET_FIRST``) so that its depth of 8 reaches the
state after a releasing restore, as ``names_narrow`` did before the first
cycle took registers. It passes. For the first invariant it is ``classes_narrow_deep``,
which runs apart from CI as ``make formal-deep`` because of its run time,
and which passes. The CI task ``classes_narrow`` stops at depth 6, in the
cycle of the first commit and full flush. The state after a commit release
(cycle 7) is checked by no task. Every bounded task is one cycle shorter
than with the hold (see First cycle after reset).

.. list-table::
   :header-rows: 1

   * - task
     - target
     - group size
     - checks
     - depth
   * - ``names``
     - ``make formal``
     - up to 6 slots
     - ``a_name_*``, ``a_release_*``
     - 5
   * - ``classes``
     - ``make formal``
     - up to 6 slots
     - first invariant and harness checks
     - 5
   * - ``names_narrow``
     - ``make formal``
     - up to 2 slots
     - ``a_name_*``, ``a_release_*``
     - 7
   * - ``classes_narrow``
     - ``make formal``
     - up to 2 slots
     - first invariant and harness checks
     - 6
   * - ``names_narrow_quiet``
     - ``make formal``
     - up to 2 slots, none with registers in cycle 1
     - ``a_name_*``, ``a_release_*``
     - 8
   * - ``classes_narrow_deep``
     - ``make formal-deep``
     - up to 2 slots
     - first invariant and harness checks
     - 7
   * - ``reach``
     - ``make formal``
     - up to 6 slots
     - every cover
     - 9
   * - ``reach_narrow``
     - ``make formal``
     - up to 2 slots
     - ``c_wrap_commit``, ``c_wrap_restore``, ``c_wrap_flush``
     - 7

``make formal`` passed all seven of its tasks on both commits, two tasks
at a time:

.. list-table:: Wall times of ``make formal``
   :header-rows: 1

   * - task
     - e8cd7b0
     - c2fd59c
   * - ``names``
     - 13 min 46 s
     - 7 min 29 s
   * - ``classes``
     - 9 min 56 s
     - 5 min 35 s
   * - ``names_narrow``
     - 14 min 43 s
     - 8 min 3 s
   * - ``classes_narrow``
     - 7 min 36 s
     - 5 min 27 s
   * - ``names_narrow_quiet``
     - 26 min 20 s
     - 15 min 43 s
   * - ``reach``
     - 25 min 4 s
     - 14 min 50 s
   * - ``reach_narrow``
     - 10 min 29 s
     - 5 min 28 s
   * - load average (eight cores)
     - 90 to 110
     - 60 to 100, from other jobs
   * - whole run
     - not recorded
     - 32 min 20 s

On c2fd59c ``reach`` reached all its covers by cycle 7 and
``reach_narrow`` by cycle 6. ``prove`` and ``classes_narrow_deep`` were
run on neither commit.

On commit 3de78a1, ``make formal`` ran ``names``, ``classes``,
``names_narrow``, ``classes_narrow``, ``reach`` and ``reach_narrow``, two
at a time, in 31 min 4 s at a load average of 86 to 116 on eight cores
from other jobs. Each task spent 2.5 to 4 minutes of its time in
elaboration. ``make formal-deep`` ran on the same commit after those
tasks, beside the ``names_narrow`` trial of First cycle after reset, at a
load average of 66 to 95, and ``classes_narrow_deep`` passed in 28 min
59 s. Its cycle 6 took 23 min 34 s. That is the last run of
``classes_narrow_deep``. The last run with the hold took 23 minutes at a
load average of 65 to 94. The runs on c2fd59c and 3de78a1 are both past
the half hour that CI aims at.

The covers and the first cycle in which each was reached:

.. list-table::
   :header-rows: 1

   * - cover
     - reached when
     - ``reach``
     - ``reach_narrow``
   * - ``c_six_slots``
     - a six-slot group of two threads leaves thread select
     - 1
     - not in task
   * - ``c_two_checkpoints``
     - one group reserves two checkpoints
     - 1
     - not in task
   * - ``c_mispredict``
     - thread 0 restores a checkpoint
     - 5
     - not in task
   * - ``c_full_flush``
     - thread 1 is fully flushed
     - 1
     - not in task
   * - ``c_commit_dst``
     - a micro-op with a destination commits
     - 5
     - not in task
   * - ``c_flush_meets_commit``
     - thread 0 is fully flushed while its commit in the commit register
       releases a register
     - 6
     - not in task
   * - ``c_tag_reuse``
     - the integer free list has handed out more tags than were free at
       reset, so released tags came back
     - 7
     - not in task
   * - ``g_wrap[t].c_wrap_commit``
     - thread t commits a range of ids that straddles its wrap, with a
       destination among them
     - 5 (both threads)
     - 5 (both threads)
   * - ``g_wrap[t].c_wrap_restore``
     - thread t restores a checkpoint whose killed range straddles its wrap
       and holds a micro-op past DS with a destination
     - 6 (both threads)
     - 6 (both threads)
   * - ``g_wrap[t].c_wrap_flush``
     - thread t is fully flushed while its micro-ops past DS straddle its
       wrap, one of them with a destination
     - 5 (both threads)
     - 5 (both threads)
   * - ``g_wrap[t].c_wrap_sequence``
     - thread t makes such a commit, later restores, and later still is
       fully flushed with micro-ops past DS
     - 7 (both threads)
     - not in task

The sequence cover is reached in cycle 7, so the state it leaves would
need a bounded depth of 9, which no task runs (see Not proved).

Engines were chosen by trial runs with the hold on the shared machine, at
load averages of 50 to 76, so their cycles are one later than those of the
harness now. For ``classes_narrow`` at depth 7, smtbmc with Bitwuzla passed
in 8 minutes, with 4.3 minutes spent in cycle 6. Yices had not finished
cycle 6 after 5.5 minutes, and ABC's ``bmc3`` had not finished it after 14
minutes, although it cleared cycles 0 to 5 in 6 seconds. At full width
``bmc3`` took 5 minutes for cycle 5 of ``classes`` and had not finished
cycle 6 after 4.7 minutes. With Bitwuzla, cycle 7 of ``names_narrow`` took
3.8 minutes, and cycle 8 had not finished after 5.8 minutes.

The commands, from the repository root:

.. code-block:: sh

   make formal BUILD=build
   make formal-deep BUILD=build
   make formal-induction BUILD=build

``make formal`` runs ``FORMAL_JOBS`` tasks at a time (two by default), each
one solver process. ``make formal-deep`` runs its one task through the same
recipe, and ``make formal-induction`` runs ``prove`` alone because it takes
two. All three fail unless every task ends in ``DONE (PASS``.
A failed assertion, an unreached cover, a task that did not start, or an
hour without an answer all fail them.

First cycle after reset
-----------------------

We shortened every bounded task by one cycle when the hold was removed:

.. list-table::
   :header-rows: 1

   * - task
     - depth with the hold
     - depth now
     - last cycle checked
   * - ``names``, ``classes``
     - 6
     - 5
     - cycle 4, before the first release
   * - ``names_narrow``
     - 8
     - 7
     - cycle 6, the state after a full flush, the arrival of a commit's
       releases with a full flush that meets them, and the cycle of a
       restore
   * - ``classes_narrow``
     - 7
     - 6
     - cycle 5, the cycle of the first commit and full flush
   * - ``classes_narrow_deep``
     - 8
     - 7
     - cycle 6, as for ``names_narrow``

Without the hold, cycle 5 is the first in which the map holds the writes
of two groups with registers, and cycle 4 costs about what cycle 5 cost
with the hold. We tried
``names`` at depth 6 without the hold, with sby on copies of the harness
of commit c078323, at load averages of 35 to 90 on eight cores:

.. list-table::
   :header-rows: 1

   * - trial
     - result
   * - smtbmc with Bitwuzla, as in CI
     - cycle 4 in 1 min 26 s, no answer in cycle 5 after 6 min 49 s
   * - the same with both start positions fixed at zero
     - cycle 4 in 1 min 33 s
   * - the same with a full flush only while its thread has a micro-op
       past DS
     - cycle 4 in 1 min 37 s, no answer in cycle 5 after 5 min 37 s
   * - the same with ``a_map_exact``, ``a_committed_once``, ``a_held``,
       ``a_rn2``, ``a_renaming``, ``a_rn1``, ``a_stages``, ``a_inflight``
       and ``a_queue`` checked in the task, so that the solver holds them
       for the earlier cycles
     - no answer in cycle 4 after 4 min 21 s
   * - smtbmc with Yices
     - no answer in cycle 4 after 6 min 14 s
   * - ABC's ``bmc3``, with the flush restriction
     - cycles 0 to 3 in under a second, no answer in cycle 4 after
       3 min 39 s

With the hold, ``names`` at depth 6 (``make formal FORMAL_TASKS=names`` on
commit c078323) passed in 6 min 12 s at a load average of 65 to 80. Its
cycle 4 took 6 s and its cycle 5 3 min 9 s. With the start positions
fixed, which served only to find the cause, cycle 4 was as slow, so the
free start positions do not cause the slowdown. The flush restriction
matches the flush controller, which raises a full flush only from an event
at the head of the reorder buffer, but it did not help, so the harness
does not carry it. ``names_narrow`` at its old depth of 8 without the hold,
also with sby on a copy of the harness, cleared cycle 6 in 3 min 24 s and
had no answer in cycle 7 after 26 min 56 s at a load average of 76 to 95,
when we stopped it.

A trace is now checked one cycle less far than with the hold. Traces whose
first group takes no registers, the only ones the hold allowed, lose their
last checked cycle. With two-slot groups the state after a restore that
releases a register (cycle 7) is no longer checked.

Induction runs
--------------

Every run of the k-induction step ended in a counterexample from a state
that reset cannot reach, and each one added or corrected an invariant:

- two checkpoints of one thread in a single DS group, whose older snapshot
  would have held the younger branch's write, so ``a_ckpt_slots`` now
  requires a checkpoint to close its thread's part of a stage;
- an RN2 slot whose allocation bit disagreed with its destination, so
  ``a_rn2`` now ties the two;
- a thread whose ids wrapped between DS and the next id, where the stage
  count was read as a 32-bit difference, so ``a_stages`` now takes it in
  the width of a queue position. This one was a false invariant, which a
  bounded run past the wrap would also have found.

On the shared machine, at a load average of 60 to 76 on eight cores, each
of these counterexamples took 3 to 38 minutes of wall time after three to
four minutes of elaboration. The step with the corrected set ran for 50
minutes, its time-out, with Yices (the solver of ``prove``) and gave no
answer.

The last attempt ran ABC's ``pdr`` engine on the design of ``prove``, with
every assertion and the free start positions, in the hope that it would
find any missing strengthening itself. It ran for 35 minutes of wall time,
of which 31 were in ``pdr`` after 4 minutes of elaboration, at a load
average of 50 to 76 on eight cores. ``pdr`` proved none of its outputs. It
hit its per-output time limit 249 times, started its frames over after
each pass, and got no further than frame 6, so we stopped it to free the
solver slot for the bounded tasks. It found no counterexample either, so no
invariant was shown false, and the step stays undecided. That task is not
kept in ``formal/kv_rename_inv.sby``.

Split proof
-----------

With ``KV_FORMAL_SPLIT`` defined, the harness assumes that every assertion
held one cycle earlier (``all_ok_q``). A task can then keep only some of the
assertions and still prove an induction step over the whole set, and the
set is proved once every such task passes. It is meant to spread the step
over several solver processes once the set is inductive. The pair of split
tasks in ``formal/kv_rename_inv.sby`` (``split_snapshot`` with
``a_snapshot`` alone, ``split_rest`` with every other assertion) had run for more
than 30 minutes each without an answer when this was written.

Simulation checkers
-------------------

Every top-level test binds ``rtl/chk/kv_regs_chk.sv`` and
``rtl/chk/kv_engine_chk.sv`` to ``kv_engine`` through ``rtl/chk/kv_chk.f``,
so the concurrent assertions below run in every test of
``dv/tests/top.list`` and in ``make spike``. Reset cycles are excluded.

``kv_regs_chk`` keeps its own record of the unreleased destinations,
written from ``kv_ds_if`` and cleared by kills and by the registered
commit interface (``u_release_if``), so a destination in the commit
register is still awaiting release. It checks:

.. list-table::
   :header-rows: 1

   * - assertion
     - harness counterpart
   * - ``a_free_mapped``, ``a_free_awaiting``, ``a_mapped_awaiting``,
       ``a_classified``, ``a_awaiting_once``
     - the same names
   * - ``a_committed_once``
     - ``a_committed_once``
   * - ``a_inflight``
     - ``a_inflight``
   * - ``a_queue``
     - ``a_queue``
   * - ``a_committed_not_free``
     - ``a_release_kept``

``kv_free_list_chk`` adds ``a_commit_not_recovered``, the counterpart of
``a_release_apart`` for new tags: no tag committed by the registered commit
is freed by the recovery of the same cycle. Its ``a_release_disjoint``
covers the old tags.

In simulation a register is awaiting release when it is the old tag of an
unreleased micro-op. The proof also counts the new tag of a superseded
writer, which ``a_held`` shows is the old tag of its successor, so the two
classes agree wherever the chain holds.

``kv_engine_chk`` carries ``a_int_one_entry`` and ``a_fp_one_entry``, the
counterparts of ``a_name_mapped`` and ``a_name_once``, and the flush
isolation checks below. Its register balance (``a_int_conserved``,
``a_fp_conserved``) counts the destinations of the commit register as
awaiting release, and it reads commits for flush isolation from the
registered interface, which is where the free lists and the committed
vector take them.

The harness checks proved with the first invariant have counterparts in
unit checkers bound through the same file list: ``a_ds_order`` in
``a_ds_at_tail`` of ``kv_rob_chk``, which compares each DS slot with the
real reorder buffer's tail, and ``a_int_pop_in_queue`` and
``a_fp_pop_in_queue`` in ``a_pop_within_prepick`` of ``kv_free_list_chk``.
The covers have no simulation counterpart.

The remaining strengthening invariants (``a_held``, ``a_map_exact``,
``a_rn2``, ``a_renaming``, ``a_rn1``, ``a_stages``, the checkpoint and
snapshot assertions) are stated against the harness model and have no
concurrent counterpart yet.

Flush isolation
---------------

The third invariant is checked in simulation only. In the cycle after any
kill, ``kv_engine_chk`` compares each thread that was not killed with the
cycle before. Such a thread may change only through its own rename writes
(its DS slots in the cycle after), its own commits, its own dispatch and
branch resolutions. The state compared:

.. list-table::
   :header-rows: 1

   * - assertion
     - state of the spared thread
   * - ``a_flush_map``
     - valid bit, owner and name of every map entry it owns, in both
       classes
   * - ``a_flush_committed``
     - committed vector bits of the registers it owns
   * - ``a_flush_free_list``
     - in-flight bit, owner and reorder buffer id of its in-flight registers
   * - ``a_flush_rob``
     - head and tail of its reorder buffer queue, which move only with its
       own commits and dispatch
   * - ``a_flush_checkpoints``
     - used bit, thread and branch id of each of its checkpoints, and the
       snapshot contents of each

The multi-thread tests of ``dv/tests/top.list`` exercise it: the
``tb_smt2_*`` and ``tb_smt4_*`` tests, ``tb_mode_switch``, ``tb_apb``,
``tb_recovery_short``, ``tb_corner_*`` and ``tb_irq_head``.

With both checkers in place, ``tb_smt2_rr_random``, ``tb_smt2_icount_random``,
``tb_smt4_rr_random``, ``tb_corner_recoveries``, ``tb_corner_released_kill``,
``tb_mode_switch`` and ``tb_random_init`` passed at seed 1. The rest of the
list has not been run with them yet.

Not proved
----------

- Either register invariant beyond the bounded depths above, until the
  induction step passes. With six-slot groups both invariants are checked
  through cycle 4, which ends before the first commit, restore or full
  flush that releases a register. With two-slot groups both invariants
  are checked through cycle 6, the first only by ``make formal-deep``
  outside CI, where the CI task stops at cycle 5. The state after a single
  full flush on wrapped ids is checked for each thread, and a commit's
  release is checked in the cycle it arrives from the commit register but
  not after it. A restore on wrapped ids is checked in its own cycle, but
  the state it leaves is not. A thread that makes such a commit across its
  wrap, then restores, then is fully flushed reaches the flush in cycle 7,
  and the state after it (cycle 8) is not checked by any task. With
  six-slot groups, depth 6 had no answer in the trials of First cycle
  after reset.
- The last cycle that the harness with the hold checked for traces whose
  first group takes no registers, which every task now stops short of.
- Histories longer than the bounded depths. The free start positions place
  the ids of the first groups anywhere in the queue, but do not stand in
  for a long run (see Id relabelling).
- The one- and four-thread reorder buffer layouts, the product and place
  and route sizes, and a mode change.
- Thread select, dispatch, the reorder buffer and the flush controller. The
  harness assumes their behavior, and only the simulation checkers see the
  real units together.
- The third invariant, which is checked in simulation only.
