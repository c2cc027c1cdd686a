Formal proofs
=============

We check the two register invariants of the rename path with SymbiYosys on
the formal configuration (``KV_CFG_FORMAL``): two threads, eight
architectural registers per class, 24 integer and 24 FP physical registers,
four checkpoints and a 16-entry reorder buffer. The proof design is
``formal/kv_formal_rename.sv``. It instantiates ``kv_rename``, both
``kv_free_list`` instances and ``kv_checkpoint_store``, connected as in
``kv_engine``, and drives everything else from free inputs.

Harness
-------

Thread select, the reorder buffer and the flush controller are replaced by
an in-order model. Per thread it keeps three positions in the reorder
buffer queue (eight entries in two-thread mode): the oldest uncommitted
micro-op, the first one not yet through DS, and the next id to hand out.
Each micro-op that leaves DS is recorded with its destination class,
architectural register, new tag and old tag. Each checkpoint is recorded
with its thread and the position of its branch.

The free inputs pick, every cycle, a thread select group, the commits and
the recoveries. Assumptions keep them to what the engine can do:

- A group holds up to ``GROUP_SLOTS`` slots (six unless a task lowers it)
  of at most two different threads, packed from slot 0, with ids taken in order from the thread's next id and no
  more slots than the thread's queue has room for.
- A group takes no more tags of a class than ``prepick_count`` less the
  grant still in RN1.
- A thread's part of the group may end at a branch that reserves a
  checkpoint from ``free_id``, only when ``free_count`` covers it. A slot
  without registers (``UC_NONE``) takes no checkpoint.
- A thread in its restore cycle gets no slots and commits nothing.
- Commits take the oldest micro-ops that have passed DS, at most six a
  cycle, and never a branch whose checkpoint stays held after the cycle's
  resolutions.
- A mispredict restores a live checkpoint of its own thread whose branch has
  left DS, and kills everything younger. A full flush kills every
  uncommitted micro-op of the thread.
- A correct resolution frees a live checkpoint whose branch has left DS, at
  most two a cycle and never the same one twice.

Source operands are left invalid, and the program counter, immediate and
queue fields are tied to zero, because none of them reaches the map, the
free lists or the checkpoints.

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
     - the old tag of an uncommitted micro-op that has reached DS, or the new
       tag of such a micro-op that a younger one of its thread, class and
       architectural register has superseded

Micro-ops on ``kv_ds_if`` count as uncommitted, because the map already
holds their write. A register taken in RN1 is counted as mapped for the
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
     - no two uncommitted micro-ops hold the same old tag
   * - ``a_name_mapped``
     - every thread and architectural register has a valid map entry
   * - ``a_name_once``
     - no thread and architectural register has two valid map entries

The first five together are the first invariant, and the last two the
second. The harness also checks that DS delivers each thread's ids in order
(``a_ds_order``) and that RN1 never takes more tags than are pre-picked
(``a_int_pop_in_queue``, ``a_fp_pop_in_queue``).

Results
-------

All runs use the smtbmc engine with Bitwuzla. A bounded task of depth d
checks cycles 0 to d-1, where cycle 0 is the reset cycle. The first group leaves thread
select in cycle 1 and reaches DS in cycle 4, so a commit or a restore can
first be seen in cycle 6. The times below were measured on a shared
machine and include about 45 seconds of elaboration.

.. list-table::
   :header-rows: 1

   * - task
     - group size
     - assertions
     - depth
     - result
     - time
   * - ``names``
     - up to 6 slots
     - ``a_name_*``
     - 6
     - pass
     - 2 min
   * - ``classes``
     - up to 6 slots
     - all others
     - 6
     - pass
     - 2 min
   * - ``names_narrow``
     - up to 2 slots
     - ``a_name_*``
     - 8
     - pass
     - 2 min
   * - ``classes_narrow``
     - up to 2 slots
     - all others
     - 7
     - pass
     - 3 min
   * - ``reach``
     - up to 6 slots
     - covers
     - 12
     - all reached by cycle 8
     - 6 min

The depths were chosen from longer runs. With six-slot groups neither task
finished cycle 6 within 30 minutes, so the full group width is checked only
until just before the first commit or restore takes effect. With groups of
at most two slots, ``names_narrow`` also passed cycle 8 (depth 9, 18
minutes), while ``classes_narrow`` had not finished cycle 7 after 26
minutes.

The ``reach`` task shows that the assumptions leave the interesting cases
open. It reaches a six-slot group of two threads, two checkpoints reserved
in one group, a mispredict restore, a full flush, a commit with a
destination, and an integer free list that has handed out more tags than
were free at reset, so released tags come back.

The commands, from the repository root:

.. code-block:: sh

   cd formal && sby -f kv_rename_inv.sby names -d ../build/formal/names
   cd formal && sby -f kv_rename_inv.sby classes -d ../build/formal/classes
   cd formal && sby -f kv_rename_inv.sby names_narrow -d ../build/formal/names_narrow
   cd formal && sby -f kv_rename_inv.sby classes_narrow -d ../build/formal/classes_narrow
   cd formal && sby -f kv_rename_inv.sby reach -d ../build/formal/reach

Every task exits with a non-zero status on a failed assertion, an
unreached cover, or when it has run for an hour without an answer.

Induction
---------

The ``prove`` task runs k-induction at depth 4. Its base case passes and
its induction step fails, in about 5 minutes in all, so the result is
undecided and the task is not part of the regular run. The counterexample
to induction starts from a state that reset cannot reach, in which several
DS slots carry tag 31, outside the 24 registers.

A proof by induction needs invariants that tie every state element to the
model. We have not written them. They would have to cover at least:

- the in-flight bits, owners and ids of each free list against the new tags
  of the uncommitted micro-ops;
- the map's valid bits, owners and names against the committed mapping and
  the newest uncommitted writer of each register;
- the committed vector against the committed mapping;
- each live checkpoint's snapshot against the mapping just after its
  branch, and the checkpoint table against the model's checkpoints;
- the RN2, previous-group and DS registers of rename against the micro-ops
  the model has in those stages, including the lookups done in RN1.

Not proved
----------

- Either invariant beyond the depths above. The first invariant is
  checked through cycle 6 only, the first cycle in which a commit or a
  restore can be seen, and six-slot groups only through cycle 5.
- The one- and four-thread reorder buffer layouts, the product and place
  and route sizes, and a mode change.
- Thread select, dispatch, the reorder buffer and the flush controller. The
  harness assumes their behavior, and only the simulation checker below
  sees the real units together.
- The third invariant, that a flush of one thread changes no other
  thread's state.

Simulation checker
------------------

``rtl/chk/kv_engine_chk.sv`` is bound to ``kv_engine`` and checks the same
invariants as concurrent assertions in every top-level simulation, reset
excluded:

- no register is both free and valid in the map (``a_int_free_not_valid``,
  ``a_fp_free_not_valid``);
- every thread and architectural register has exactly one valid map entry
  (``a_int_one_entry``, ``a_fp_one_entry``);
- free, mapped and held registers add up to the number of registers
  (``a_int_conserved``, ``a_fp_conserved``).

The held count is the sum of dispatch's per-thread in-flight counts
(``kv_credit_if.int_inflight`` and ``fp_inflight``) less the tags RN1 takes
in the cycle, since dispatch counts a grant from the cycle after thread
select while the free list gives up the tags only at the RN1 take. The
count is not checked in a restore cycle, because dispatch already shows the
restored counts while the map and the free lists change at the end of that
cycle. The checker reads the free vectors and the map's architectural names
through hierarchical references into ``kv_free_list`` and ``kv_map_cam``.
