Microarchitecture
=================

Kellyville-SMT renames, dispatches, issues and commits micro-ops for up to
four hardware threads. Execution units, the LSU and the caches sit outside
it. This note describes the units inside ``kv_engine`` and the contract on
each internal interface. What is seen at the top's ports is specified in
``interface.rst``.

Every size comes from ``kv_pkg``. A build picks its configuration with a
define in its file list: none for the product, ``KV_CFG_PNR`` for place and
route, ``KV_CFG_FORMAL`` for the proofs.

.. list-table:: Configurations
   :header-rows: 1

   * - parameter
     - product
     - place and route
     - formal
   * - threads
     - 4
     - 2
     - 2
   * - architectural registers per class
     - 32
     - 32
     - 8
   * - integer / FP physical registers
     - 320 / 256
     - 160 / 128
     - 24 / 24
   * - reorder buffer entries
     - 256
     - 128
     - 16
   * - checkpoints
     - 32
     - 16
     - 4
   * - integer, memory and FP queue entries
     - 2 x 32, 40, 32
     - 2 x 16, 20, 16
     - 2 x 8, 8, 8
   * - load and store ids
     - 64, 48
     - 32, 24
     - 8, 8

Pipeline
--------

.. list-table::
   :header-rows: 1

   * - stage
     - unit
     - work
   * - TS
     - ``kv_thread_select``
     - choose up to two threads and six slots, fit each thread's offers
       against limits built a cycle earlier, reserve checkpoints
   * - RN1
     - ``kv_rename``
     - CAM lookups against the map at the start of the cycle, take pre-picked
       tags, ids formed from thread select's flopped bases
   * - RN2
     - ``kv_rename``
     - bypass from older slots and from the thread's previous group, map
       write, checkpoint snapshot command
   * - DS
     - ``kv_sched_cluster``, ``kv_rob``, ``kv_dispatch``
     - write the queues and the reorder buffer, read ready bits, bind ports,
       count the allocations
   * - SEL
     - ``kv_sched_cluster``
     - wakeup and select in one cycle
   * - RR
     - ``kv_regread``
     - read-port mapping, register file read, bypass, operands flopped
   * - EX
     - outside
     - issue port driven from flops
   * - CM
     - ``kv_rob``
     - commit

A group taken in TS in cycle c is on ``kv_ts_if`` (flopped) in c+1 (RN1),
in RN2 in c+2, on ``kv_ds_if`` (flopped) in c+3 (DS), and its entries are
valid in their queues from c+4, when they can first be selected. A micro-op
selected in cycle S is in RR in S+1 and drives its issue port in S+2.

A branch that resolves mispredicted in cycle R is decided and flopped in
R, and the kill or restore acts in R+1. TS takes the thread's correct path
in R+2, so its first micro-op is in RN1 in R+3. Every other thread loses at
most one rename cycle to the recovery.

Nothing after TS back-pressures. TS reserves every resource that a
micro-op will use, and every later unit accepts what it is given.

Unit boundaries
---------------

The engine is laid out unit by unit, and a path between two layout units
has logic on one side of the boundary only. It either leaves a register of
the driving unit, with at most a mask or a mux with a flopped select of
that unit behind it, or it ends at a register of the loading unit, with at
most such a mask or mux before it. No path crosses two boundaries in one
cycle. Two paths are exempt:

- ``fe_uop`` and ``fe_count`` through thread select to ``fe_take``, the one
  path from an input of the engine to an output,
- the kill mask on the valid bit of each issued micro-op, which clears a
  pick killed in its select cycle on its way into register read.

The layout units are the rename cluster, dispatch, the scheduler cluster,
register read, the reorder buffer, the commit register, the flush
controller, the APB block and the counters. The two integer queues, the
memory queue with its replay controller and the FP queue are one module,
``kv_sched_cluster``, which ``kv_engine`` instantiates once and which is
laid out as one unit. The wakeup-select loop, the cancel and the tag
broadcast between the queues therefore stay inside one layout and are
timed with their real wires. The rename path is grouped the same way
(Rename cluster). The checks of the rule and their exemptions are
described in ``implementation.rst`` (Constraints, Boundary rule).

An output that no unit reads is removed rather than passed through a unit.

Rename cluster
~~~~~~~~~~~~~~

Thread select, rename with both map CAMs, the two free lists and the
checkpoint store sit in one module, ``kv_rename_cluster``
(``u_rename_cluster``), which ``kv_engine`` instantiates once and which is
laid out as one unit. Each of these units keeps its own module, interfaces,
bound checker and unit testbench. The map restore, the regains of the free
lists and the checkpoint store, the checkpoint reservations, the RN1 slots
and the kill inside rename are paths inside that layout, so the boundary
rule applies at the cluster's ports only.

The interfaces that join only these units (``kv_ts_if``, the two
``kv_fl_if``, ``kv_map_if`` and ``kv_ckpt_if``) are instantiated inside the
cluster. Every other interface stays in ``kv_engine`` and enters by its
modport. Dispatch reads the allocation state of each reservation, so the
engine keeps a ``kv_ckpt_if`` of its own, which the cluster drives through
its ``state`` modport and dispatch reads through ``ds``. Reservations,
snapshot commands and offers never leave the cluster.

.. list-table:: Ports of ``kv_rename_cluster``
   :header-rows: 1

   * - port
     - type
     - carries
   * - ``fe_uop``, ``fe_count``, ``fe_take``
     - flat
     - the offer and the take of the front end
   * - ``cfg``
     - ``kv_cfg_if.unit``
     - mode, partitions, policy, caps, drain
   * - ``flush``
     - ``kv_flush_if.unit``
     - kill, restore and checkpoint frees of the flush controller
   * - ``wbus``
     - ``kv_wb_if.unit``
     - outstanding load misses for gating
   * - ``credit``
     - ``kv_credit_if.ts``
     - dispatch's counts and regains in, thread select's grants out
   * - ``iq_a``, ``iq_b``, ``iq_mem``, ``iq_fp``
     - ``kv_iq_if.ts``
     - queue occupancies, free counts and regains
   * - ``ckpt_state``
     - ``kv_ckpt_if.state``
     - the allocation state of each reservation, to dispatch
   * - ``commit``
     - ``kv_commit_if.unit``
     - releases and committed-vector updates from the commit register
   * - ``ds_out``
     - ``kv_ds_if.rn``
     - the renamed group into DS
   * - ``perf``
     - ``kv_perf_if.ts``
     - renamed micro-ops and stall causes

The reset mask of ``fe_take`` stays in ``kv_engine`` with the masks of the
other outputs.

Groups
------

``kv_ts_if.slot`` holds up to six slots, packed from slot 0, the first
thread's micro-ops first and then the second thread's, each in program
order. ``last`` marks the last slot of a thread in the group. A slot
carries its target queue, the reserved checkpoint on the branch that ends
a thread's group, and three counts over the thread's earlier slots in the
group: the slots (``index``), and the load and store ids they take
(``loads``, ``stores``). Beside the slots, ``kv_ts_if`` carries the first
reorder buffer, load and store id of each thread (``rob_base``,
``lq_base``, ``sq_base``). Thread select drives all of these from flops of
its take, through the slot mux alone. A base is the tail that
``kv_credit_if`` shows in the TS cycle plus the thread's grant of the
previous cycle, which that tail does not show yet. The slot mux is deeper
than the boundary rule allows, so the payload that rename decodes in RN1
and the load and store counts still cross with logic on both sides (``known_issues.rst``, Design
weaknesses).

Rename forms the ids in RN1, beside the CAM lookup. The reorder buffer id
is the thread's base advanced by ``index`` within the thread's queue of
the partition (``cfg.part``). A load without an exception gets the load
base advanced by ``loads``, and a store without one the store base
advanced by ``stores``. Every other slot gets zero for both ids.

Rename clears ``uop.src*.valid`` for an integer x0 source and
``uop.dst.valid`` for an integer x0 destination. A source whose valid is
clear reads as zero everywhere downstream. ``kv_ds_if.slot`` adds the
physical source tags, the new destination tag and the old mapping of the
destination.

A micro-op that arrives with an exception, or of class ``UC_NONE``, is
dispatched as done. It takes a reorder buffer entry and nothing else: no
register, queue entry, load or store id, or checkpoint, and rename clears
its source and destination valids. It still ends its thread's group when
it needs a checkpoint.

A slot of thread t that is in TS, RN1, RN2 or DS in a cycle where
``flush.kill[t].valid`` is set is dropped there and writes nothing. Every
micro-op in the rename pipeline is younger than any branch that can
resolve, so no age compare is needed.


Resources and counters
----------------------

Per thread and resource, dispatch keeps monotonic allocation and release
counters, and in-flight counts are their difference. Every field of
``kv_credit_if`` is a register of dispatch. The tails, the free counts of
reorder buffer entries and of load and store ids, and the allocation and
in-flight counts of both register classes are loaded at the end of each
cycle from that cycle's events, so thread select reads flops with no
subtract or multiplexer behind them.

- Reorder buffer, load ids and store ids: commit frees reorder buffer
  entries and load ids. A store id is freed when the LSU reports the store
  drained.
- Registers: allocation moves by the grant, and commit of a micro-op with
  a destination of the class moves the commit count.
- A mispredict restore reloads the allocation state of its checkpoint
  from dispatch's own copy (below). The used counts are measured from the
  registered heads, and the commits and drains of the cycle are taken off
  after the wrap compare, which keeps the commit counts off that compare.
  Neither can pass the restored tails. A full flush sets allocation to the
  commit counts, and the store tail to the committed stores not yet
  drained.
- A restore takes its kind from the flush broadcast (``kill`` and
  ``restore_ckpt``), not from the checkpoint store.

Dispatch keeps the allocation state of every checkpoint in an array of
``CHECKPOINTS`` entries of ``alloc_state_t`` (``u_state_ram``), with two
write ports and one read port per thread. Thread select sends the state of
each reservation (``kv_ckpt_if.alloc_state``, ``alloc_state_valid``,
``alloc_state_id``, ``alloc_state_tid``) from its flops a cycle after the
reservation. Dispatch registers it and writes the array in the next cycle.
The valid leaves thread select unmasked, and dispatch drops the state of a
thread killed in that cycle before its register, so the kill crosses only
one unit boundary on its way. A restore reads the
array at ``flush.ckpt[t]``, a register of the flush controller, so the
read, the restore mux and the used-count arithmetic all sit in dispatch.
A branch cannot resolve before the state of its checkpoint is written.

Thread select sends its grants (``kv_credit_if.grant_*``) from flops in
the cycle after TS, and dispatch adds them in that cycle. Each count
therefore shows an event as follows.

.. list-table:: Cycle from which ``kv_credit_if`` shows an event
   :header-rows: 1

   * - event
     - cycle of the event
     - shown from
   * - grant (every field)
     - TS cycle c
     - c+2
   * - grant of a thread killed in c+1
     - TS cycle c
     - never (dropped)
   * - commit (reorder buffer, load ids, registers, committed stores)
     - commit cycle R
     - R+2
   * - store drained
     - reported in X
     - X+2
   * - restore or full flush
     - kill in R+1
     - R+2
   * - repartition
     - ``cfg.repartition`` in X
     - X+2 (free counts are zero in X+1)

The commit counts reach dispatch through the commit register, so the
commits of R arrive in R+1 and show in R+2, one cycle after the free lists
release the same registers. A full flush in R+1 sets the allocation counts to the
commit counts of that cycle, which hold the commits of R. A restore
takes the same commits off the used counts it measures from the heads. A thread
commits nothing in its recovery cycle, so the counts shown in R+2 are
exact.

Queue occupancy per thread, per port and in total is a register of each
queue, moved every cycle by popcounts of the cycle's events
(``kv_iq_if.occ``, ``free_count`` and, inside the cluster, ``port_occ``).
The events are the DS writes and the entries that leave, counted over the
OR of each entry's release and kill so that an entry leaves at most once.
A select that frees its entry is taken off after the grant, at most one
per port.

No count is recomputed over all entries, and nothing in the cycle decodes
the mode. The partitions (queue size, base and end per thread of the
reorder buffer and the load and store ids) are registers of the APB block
(``kv_cfg_if.part``), written only while the engine is drained.

Thread select limits
~~~~~~~~~~~~~~~~~~~~

Every resource that a micro-op can need has up to three limits per
thread, each a take of 0 to 6 micro-ops' worth. The fit checks a prefix of
the offered slots against all of them in parallel:

- the own limit, within the thread's partition or cap (reorder buffer,
  load ids, store ids, the cap of each queue and register class, the
  checkpoint cap),
- the pool limit, within a shared pool less the reserves of the other
  active threads (each queue, each register class, checkpoints),
- the offer limit, within what RN1 can take from flops (the pre-picked tags
  of each class, the checkpoint ids offered by the store).

The TS cycle holds only this, and every limit is complete at the clock
edge. A limit reaches the fit as its room, bit j set when the limit is at
least j (j of 1 to 6), and a prefix is over the limit when some bit of its
level is set where the room is clear. The sum of two prefixes is checked
the same way against the pairs of their level bits. Each value behind a
limit is flopped as a level, bit i set when the value is at least i - 6,
and the room is that level shifted by registered amounts. A shift is a
one-hot decode of a register and an AND-OR, so the fit waits for no adder,
compare or value mux, and no regain is added with an adder:

- Own limit: the own level shifted by the thread's grant of the previous
  cycle. A thread in R+2 took nothing in its restore cycle, so its own
  limit is instead its early value plus its own regain.
- Pool limit: the pool level shifted by the thread's deduction, in its two
  parts (below), and then up by the OR of the threads' regains. The early
  value less the deduction is taken as no less than -6 before the regain is
  added, which loses nothing for a regain of at most 6.
- Pre-pick limit of a class: each free list flops its pre-pick count of
  the next cycle as a level (``kv_fl_if.prepick_level``). Thread select
  shifts it by the two positions' grants of the previous cycle, whose sum
  is the grant total, and then up by the free list's regain option. A grant
  total above 6 leaves no room. The room is formed both as it is and less
  ``REG_HOLD``, and while any thread is in its restore cycle the kill flops
  pick the second at the end, so the kill passes no shift.
- Checkpoint offer limit: the store's ``offer_count`` less the reservations
  now in RN1, picked by the reservation flops.

The prefix fit, the thread choice and ``fe_take`` follow. Nothing after the
fit but the grant registers, ``fe_take`` and the lookup key alignment. The
deduction parts and the grant of each position are picked for every take
beside the fit, and that position's take alone selects them into their
flops (see Fit, steering and outputs).

The thread choice takes the first two eligible threads in the thread
order. A thread is eligible when it is active, offers at least one
micro-op, is not killed in the cycle, no drain or repartition hold is on,
and its first offered micro-op fits its own limits. That last check reads
only the first slot's needs and bit 1 of each own room, a mux of
registers, so the choice does not wait for the prefix fit. A thread
stalled on its own limits leaves its position to the others under every
policy. The pool and pre-pick limits settle later and are left out, so a
thread whose first micro-op finds a shared pool empty still takes a
position. A thread in R+2 skips the room check and keeps its place ahead
of the others. The order alone gives the two positions for each of the
16 sets of eligible threads, and the eligible set picks one of them, so
the offer reaches the choice through a single mux.

The first position's fit and take are found for every thread beside the
thread choice, against that thread's own, pool and pre-pick limits and,
for a recovering thread, the room it leaves the second position. The
choice then selects one thread's fit vector and take.

The early value for cycle x is formed in x-1 from the counts of x-1, the
grant pipeline registers and the reserve registers, and it is clamped to
-6 to 18. Below -6 no regain can lift the limit above zero, and above 18
the limit stays at 6 after the largest deduction, which is two takes. The
value is flopped as a level over that range, the own value up to 12, which
is a room of 6 above a grant of 6.

- Own value: the count, less the thread's grant of x-2, and for a queue
  also less its groups in RN2 and DS. A thread killed in x-1 drops its
  pending grants, because its groups in RN1, RN2 and DS never reach a
  count.
- Pool value: the pool count, less the total grant of x-2 (the sum of the
  two positions' grant registers), for a queue less the total of the
  groups in RN2 and DS, and less the reserves of the other threads. A
  thread killed in x-1 leaves its own groups out of these totals, because
  they never reach a count. For a queue or checkpoints, each reserve is
  formed here from the counts of x-1, like the pool count, and is no less
  than the thread's reserve register. A reserve a cycle
  older would still show a unit that its thread has just released as held
  while the pool count shows it free, and another thread could take it.
  A register pool takes the reserve registers instead, because the free
  list shows a commit or recovery release one cycle after dispatch's
  in-flight count does, in the same cycle as the register. It also adds
  the OR of the in-flight regains of x-1 (see Recovery regain).
- Reserve of a thread: what it still lacks of its share (6 registers per
  class, 1 checkpoint, 2 entries per queue), counting its grants up to the
  previous cycle. An inactive thread is owed nothing.

The deduction that TS takes off a pool value is the thread's own grant of
x-1 plus, for each other thread, what that thread's grant took beyond its
reserve register, because the reserve was already set aside. At most two
threads take in a cycle, so the deduction is kept in two parts, one per
position: the thread's own grant where it held the position, and otherwise
that position's excess. An empty position gives zero. Nothing is added
after the fit, and the pool level is shifted by one part and then the
other.

.. list-table:: Grant pipeline registers of thread select
   :header-rows: 1

   * - register
     - holds
   * - ``grant_q``
     - per thread and resource, the grant of the previous cycle (the group
       in RN1), also sent to dispatch as ``grant_*`` and, for the register
       classes, to the free lists as ``kv_fl_if.grant``
   * - ``rn2_q``, ``ds_q``
     - per thread, the reorder buffer and queue grants of the groups in RN2
       and DS, cleared by a kill
   * - ``flight_q``
     - per thread, the running sum of ``rn2_q`` and ``ds_q``, moved by the
       group that enters from ``grant_q`` and the group that leaves DS
   * - ``flight_total_q``
     - per queue, the sum of ``flight_q`` over the threads
   * - ``first_grant_q``, ``second_grant_q``
     - per shared resource, the grant of each position in the previous
       cycle, one-hot for the first and binary for the second, whose sum is
       the grant total
   * - ``take_kept_q``
     - per register class, the tags that RN1 took in the previous cycle,
       which is the grant total less a thread killed in that cycle, the
       take count of the free list
   * - ``deduct_first_q``, ``deduct_second_q``
     - per thread and shared resource, the two parts of the deduction of
       the previous cycle's grants, one-hot for the first position and
       binary for the second
   * - ``reserve_q``
     - per thread and shared resource, the reserve that the deductions
       take
   * - ``own_level_q``, ``pool_level_q``
     - per thread and resource, the own and pool early values as levels

The second thread is checked against what the first thread actually
takes. Its fit is evaluated for each of the seven takes of the first
beside the first thread's fit, and for every shared or offered resource
its prefix plus the first thread's prefix at that take must stay within
its pool and offer limits. The first take then selects the second take.
Checking the second thread against the most the first could take would
leave it no tags after any six-tag take, because the pre-pick queue holds
only twelve.

Lag rule
~~~~~~~~

Every count that thread select reads is a register of the unit that
drives it (``kv_credit_if``, ``kv_iq_if.occ`` and ``free_count``,
``kv_fl_if.free_count`` and ``prepick_count``, ``kv_ckpt_if.free_count``
and ``used``). A count may lag its events by up to two cycles, but only
where the lag hides free resources: a release, commit, drain or kill seen
late. A grant is never seen late, because the grant pipeline registers
carry it from the cycle after TS until the count shows it. Thread select
assumes the latest showing below. A count that shows a grant earlier
makes thread select count that grant twice for a cycle, which costs room
but never correctness.

.. list-table:: Showing of a grant of TS cycle c
   :header-rows: 1

   * - resource
     - count
     - grant shown from
     - events that may lag
   * - reorder buffer, load ids, store ids
     - ``kv_credit_if`` free counts and tails
     - c+2
     - commits, store drains
   * - each issue queue
     - ``kv_iq_if.occ``, ``free_count``
     - c+4
     - issue, replay frees, kills
   * - each register class
     - ``kv_credit_if`` in-flight and allocation counts,
       ``kv_fl_if.free_count``
     - c+2
     - commit releases, recovery frees
   * - pre-pick queue of each class
     - ``kv_fl_if.prepick_count``
     - c+2
     - refills
   * - checkpoints
     - ``kv_ckpt_if.free_count``, ``used``
     - c+2
     - releases
   * - checkpoint offers
     - ``kv_ckpt_if.free_id``, ``offer_count``
     - c+2 (the id leaves the offers)
     - refills

The argument for each resource is as follows:

- Reorder buffer, load ids and store ids: dispatch adds the flopped grant
  of c in c+1. The count of x-1, from which the early value for x is
  formed, does not yet show the grant of x-2, so the early value subtracts
  it, and TS takes off the grant of x-1 as its deduction. Commits arrive
  through the commit register and drains from the LSU, and both only
  raise the free count.
- Each queue: the cluster writes the group of c in its DS cycle c+3, and
  the registered occupancy and free count show it from c+4. The early value
  subtracts the groups in RN1, RN2 and DS of x-1, which the count of x-1
  does not show. Issue, replay frees and kills only raise the free count.
- Each register class: RN1 takes the tags in c+1, and the in-flight count
  and the free count show them from c+2. Commit releases and recovery frees
  only raise them.
- Pre-pick queue: the count shows the takes of c+1 from c+2. Its level
  is flopped in the free list in the cycle the count is formed and read in
  TS less the grant of the previous cycle, so the refill of the previous
  cycle is used at once. A refill seen late only hides tags.
- Checkpoints: the store takes the flopped reservation of c in c+1, so its
  free and per-thread counts show it from c+2. Releases only raise them.
- Checkpoint offers: the store removes a reserved id from its offers in the
  cycle the reservation arrives, so an id granted in c is still offered in
  c+1. Thread select masks those offers by their place, not by comparing
  ids. The store keeps its offers in order and packs the ones it keeps to
  the front, and thread select grants the first open offers, so the place
  of each reservation among the offers of c+1 is known in c from the open
  offers, the reservations in RN1 and the kill flops. It is kept one-hot
  per position (``pos_place_q``). A reservation that a kill drops in RN1
  never reaches the store, so its offer stays and is open again in the
  next cycle.

Recovery regain
~~~~~~~~~~~~~~~

A thread whose kill is valid in R+1 goes first in R+2, ahead of every
policy and of gating, and a checkpoint restore goes ahead of a full flush.
Its limits for R+2 are built in R+1 like any other, from the registered
counts of R+1, which do not yet show what the recovery freed. The kill is
in flops only from R+1, so the correction of R+2 is one cycle of logic from
R+1 registers: each unit registers in R+1 what the recovery frees for the
thread, clamped to ``WIDTH``, and thread select adds it beside the fit.
Every regain is zero in other cycles and for other threads.

.. list-table:: Regain registers, valid in R+2
   :header-rows: 1

   * - field
     - driven by
     - amount
   * - ``kv_credit_if.regain_rob``, ``regain_lq``, ``regain_sq``
     - dispatch
     - rise of the free count from R+1 to R+2
   * - ``kv_credit_if.regain_int``, ``regain_fp``
     - dispatch
     - fall of the in-flight count from R+1 to R+2
   * - ``kv_iq_if.regain``
     - each queue
     - the thread's valid entries that the kill cleared
   * - ``kv_fl_if.regain_option``
     - each free list
     - for each take count of R+1, a lower bound on the freed tags that
       the refill of R+2 adds to the pre-pick queue, ORed over the threads
   * - ``kv_ckpt_if.regain`` (one bit)
     - checkpoint store
     - an offer is left for the thread in R+2

Dispatch's in-flight regain is the allocation count less the restored
checkpoint's stored count, or less the commit count on a full flush, with
the commits of R. It needs no scan of the free list's banks. Grants still
on their way in R+1 are not in it, because dispatch never counts them. It
is the exact difference of two registers, so the corrected limit never
exceeds what the count of R+2 allows. The free list shows the tags that
this regain names one cycle later in ``free_count``, so the pool may count
them in R+2.

The correction is applied as follows:

- Own limits add the thread's own regain (``kv_credit_if.regain_*`` for
  the reorder buffer, the ids and the in-flight registers,
  ``kv_iq_if.regain`` for each queue, ``kv_ckpt_if.regain`` for
  checkpoints).
- Pool limits add the bitwise OR of the regains of every thread, because
  what a recovery freed is free for all. A register pool takes dispatch's
  in-flight regain.
- Pre-pick limits add the free list's regain option picked by
  ``take_kept_q``, so a thread may be granted tags that the refill of R+2
  pre-picks. RN1 takes them in R+3.

The pools keep nothing back for a recovery beyond the reserves of the
other active threads, so in every mode a thread can hold the whole pool
less those reserves. A recovering thread's first correct-path micro-op in
R+2 takes its registers from what the recovery freed, from the thread's
own reserve or from what the pool has left. A recovery that frees no
register of the class, by a thread that holds at least its reserve while
the pool is used up, leaves that micro-op waiting for a release.

The free list shows the tags of an in-flight regain of R+2 only from R+3,
so the register pool values formed in R+2 add the OR of that cycle's
regains. Without it, the grants that the regain allowed in R+2 would come
off every pool value of R+3 while no count showed the tags. When a second
thread recovers one cycle after the first, its R+2 is the first thread's
R+3, and the first thread's grants and reserve would use up the second
thread's regain. With the regain added and the register reserves taken
from the reserve registers, the other threads' grants of R+1 no longer
use up a recovering thread's own regain. Only a reserve that another
thread is owed and that the pool count does not cover can still hold its
first correct-path micro-op in R+2.

The free list counts, for each recovering thread, the banks that receive a
tag freed for it, and limits that count by the queue's room after the
refill of R+1. Finding that room exactly would need the available vector
of R+1 on the path, so the room is taken as if every bank had refilled,
``PREPICK_DEPTH - FREE_BANKS`` plus the take of R+1 less the queue count,
and no less than zero. With an empty queue behind a pool used up, the case
of a long miss, that is still four tags for one recovering thread. When the
queue held more, the other threads left ``REG_HOLD`` pre-picked tags in
R+1. The exact amount shows in ``prepick_count`` at R+3. With two
recovering threads the room is halved, with three or four quartered, and a
bank freed for two threads counts for the lower one, so the regains never
sum past what the refill adds.

The OR is at least each thread's regain and at most their sum, so it is
safe for two threads recovering together and lets the second use what the
first one's recovery freed. A sum over the threads would put an adder on
the path to ``fe_take``.

A recovering thread in the first position leaves room for the second
position's thread. When the second thread's first micro-op fits its own,
pool and pre-pick limits alone, the first thread takes at most five
micro-ops, and beyond its own first micro-op it takes only what leaves the
second's first micro-op room in every shared and offered resource. It
never gives up its own first micro-op for this. Together with a killed
thread taking no position, other threads then lose at most one rename
cycle to each recovery, also when two recoveries fall in adjacent cycles.
While a thread is in its restore cycle, the other threads leave
``REG_HOLD`` pre-picked tags of each class.

Fit, steering and outputs
~~~~~~~~~~~~~~~~~~~~~~~~~

The fit keeps each prefix count of a thread's offers also as a level, a
vector with bit j set when the count is at least j. A level is compared
with a limit through a few gates, and the sum of two prefixes (the second
thread's fit) is compared by an OR over the pairs of levels. Fits only
shrink as a prefix grows, so each take is the edge of its fit vector, and
the first take is kept one-hot for the selects that follow, and each
second take one-hot for its first take. The lookup keys of each position's
offers are picked while the fit runs, so the takes only shift them into
slots. That shift, selected by the per-slot fit bits, is the one mux after
the fit. The second thread's keys stay packed behind the first thread's in
program order, as rename expects, so a slot chooses among the first
thread's offer and up to six offers of the second, one-hot.

What the next cycle needs is picked before the takes are known, and
nothing is summed after the fit. For every take k of the first position
and every thread, the first deduction part (the thread's own prefix at k
if it holds that position, else that position's excess at k) and that
position's prefix are picked beside the fit, and the first take alone
selects them into ``deduct_first_q`` and ``first_grant_q``. The second
position's part and prefix are picked likewise for every take j, and the
second take selects them into ``deduct_second_q`` and ``second_grant_q``.
The first part is kept one-hot, so the limits shift by it at once. The
second take settles later and also selects the grants, so its part stays
binary to keep the load on it low, and the limits decode it while they
shift by the first. An excess is a prefix less the thread's reserve
register, clamped at zero.

Thread select is split into four modules, each with the interfaces of the
units around it:

.. list-table::
   :header-rows: 1

   * - module
     - holds
   * - ``kv_thread_select_limits``
     - thread order, grant pipeline registers, reserves, early values,
       limit options and the limits of the TS cycle
   * - ``kv_thread_select_fit``
     - steering, offers and prefixes, the thread choice, the fit, the
       grants and deductions, ``fe_take``
   * - ``kv_thread_select_rn1``
     - checkpoint offers and reservations, the lookup key alignment, the
       id bases, the RN1 slots, the grants to dispatch and the free lists,
       the allocation state of each reservation
   * - ``kv_thread_select_stall``
     - the stall candidates of every take, for the counters

``kv_thread_select`` holds only these four and the wires between them.

``fe_take`` answers in the TS cycle. Everything else that thread select
drives leaves from flops of the take:

- the grants to dispatch and to the free lists (``kv_fl_if.grant``),
- the RN1 group, with its slot valids masked by a kill of the thread, and
  the id bases of each thread,
- the checkpoint reservations (``kv_ckpt_if.alloc_valid``, ``alloc_id``,
  ``alloc_tid``, ``alloc_rob``), in RN1, masked by a kill of the thread in
  that cycle, with ``alloc_rob`` added up in RN1 from the flopped base and
  take,
- the allocation state of each reservation a cycle after it, for
  dispatch,
- the counters' inputs (``kv_perf_if.renamed`` and ``stall_source``).

The counters' inputs show the take of TS cycle c in c+1, together with the
stall candidates of every take it could have ended at. Thread select does
not pick the stall cause itself (see APB block and counters).

Checkpoint ids are never formed from a base, because checkpoints are freed
out of order. TS reserves only ids that the checkpoint store offers in
``kv_ckpt_if.free_id`` (see Map and checkpoints). The reservation names the
reorder buffer index of its branch (``alloc_rob``), which is the last
micro-op of the thread's take: the thread's base advanced by the take less
one within the thread's queue. The branch stays in the queue until it
resolves, so its index always lies within a lap of a kill point and
``rob_younger`` orders the two correctly. The group's first index cannot
stand in for it. The micro-ops ahead of the branch can commit while the
branch waits on a miss, and the queue can then fill to a kill point more
than a lap after the first index, which would compare as younger than the
kill point and free the checkpoint of a live branch.

TS steers ALU and branch micro-ops between the integer queues from flops
alone. Slot i of a thread goes to queue A when i plus the thread's phase is
even, and to queue B otherwise. The phase is the parity of the thread's
earlier takes, so a thread alternates across its groups. When the previous
cycle's free count of one integer queue exceeds the other's by at least
``WIDTH``, every ALU and branch micro-op goes to the queue with more free
entries. Multiply and integer-to-FP micro-ops always go to queue A and
divides to queue B.

In reset, ``reserve_q``, ``own_level_q`` and ``pool_level_q`` load the
limits of the empty engine in the reset mode and with the reset caps, so
the first cycle after a reset of any length, one cycle included, has them
whatever the counts showed before. While reset is
held no thread is eligible and nothing is taken.

The reorder buffer, load ids and store ids are split by mode into one,
two or four equal queues. Thread t's queue starts at t times the queue
size. An id is the index plus a wrap bit that flips when the thread's
pointer passes the end of its queue, and ``kv_pkg::rob_younger`` compares
two ids of one thread. A mode change happens only when the engine is idle,
and ``cfg.repartition`` is asserted for one cycle before the new mode and
partitions are in force, so every unit resets its pointers to the new
queue bases.

Thread select checkers
~~~~~~~~~~~~~~~~~~~~~~

Among its assertions, the checker bound in thread select
(``kv_thread_select_chk``) asserts that:

- every valid checkpoint offer holds a distinct id (``a_offers_distinct``),
- each reservation in RN1 sits at the place that thread select keeps for
  it, with the id it reserved, so masking by place leaves no reserved id
  open and no id is granted twice (``a_offer_place``),
- the two reservations of a cycle sit at different offers
  (``a_offer_places_apart``).

Its pre-pick assertions add the grant of the previous cycle only when that
cycle was out of reset, because a grant made while reset is held never
reaches RN1.

A second checker, ``kv_thread_select_room_chk``, is bound in the engine,
where the count of every unit is real. It asserts that every grant fits
the room of its resource, which bounds every limit that thread select
applies. The own rooms take the caps of the previous cycle, from which
thread select formed its own limits, so a cap written in access cycle W
binds the grants from W+2.

.. list-table:: Room checked by ``kv_thread_select_room_chk``
   :header-rows: 1

   * - resource
     - room the grant must fit
   * - reorder buffer, load ids, store ids (per thread)
     - free count plus regain, less the thread's grant of the previous
       cycle
   * - each queue (per thread)
     - cap less occupancy plus regain, less the thread's groups in RN1,
       RN2 and DS
   * - each queue (pool)
     - free count plus every regain, less all groups in RN1, RN2 and DS
   * - integer and FP registers (per thread)
     - cap less in-flight plus regain, less the grant of the previous
       cycle
   * - integer and FP registers (pool)
     - free count plus every thread's in-flight regain, less all grants of
       the previous cycle
   * - pre-pick queue of each class
     - the take of RN1 in each cycle is within ``prepick_count`` of that
       cycle
   * - checkpoints (per thread and pool)
     - cap less used, or the free count, plus regain, less the
       reservations in RN1
   * - checkpoint offers
     - valid offers whose id no reservation in RN1 holds

A kill drops the thread's groups in RN1, RN2 and DS from this record, and
the pools keep a group killed in the current cycle. Reserves and held tags
are not part of the room, since they are policy rather than capacity. The
regains are taken as the units report them. The room is built from the
registered counts of the units, so it is at most the true free amount, and
the record of grants not yet shown is the checker's own. The counts are
not compared with the entries of the units (for example the reorder
buffer's head and tail).


Free lists
----------

Each class has a free bit vector and a queue of ``PREPICK_DEPTH`` pre-picked
tags, refilled every cycle by find-first logic over ``FREE_BANKS`` banks
interleaved by the low tag bits. RN1 takes tags from the head of
``prepick_tag``, and the k-th destination of the class in slot order takes
tag k. TS never grants more tags than ``prepick_count`` less what it
granted in the previous cycle and RN1 has not yet taken.

The free list counts the take itself. Thread select sends, from flops, the
tags of each thread's group in RN1 (``kv_fl_if.grant``, its grant of the
TS cycle before), and the free list adds those of the threads that
``flush.kill`` does not name in that cycle (``take_count``). The slots of
a killed thread are dropped in RN1 and take no tag, so the count equals
the number of tags that rename hands out. The register checker
(``kv_regs_chk``) compares the two counts every cycle
(``a_int_take_count``, ``a_fp_take_count``).

Each register records its owner, the reorder buffer id of the micro-op that
allocated it and an in-flight bit. The free list holds the take for a
cycle in an owner register (``held_count_q``, ``held_tag_q``) and writes
the owner, the id and the in-flight bit at the end of the next cycle.
Rename sends the owner and id of each taken tag from its own flops in that
cycle (``kv_fl_if.taken_tid``, ``taken_rob``), so no path runs from thread
select through rename into the free list.

.. list-table:: State of a tag granted in TS cycle c
   :header-rows: 1

   * - cycle
     - stage of its group
     - free list state
   * - c+1
     - RN1, taken from the queue head
     - leaves the pre-pick queue
   * - c+2
     - RN2
     - in the owner register, neither free nor in flight
   * - c+3 on
     - DS and later
     - in flight, owner and id written

No tag is taken for a thread killed in the take cycle. The rename checker
asserts it on the take, and the free list checker on the owner of each
held tag, so the free list needs no return path for such a take. A kill of the thread in the next cycle frees
the tags in the owner register in that cycle. The kill valid alone decides,
because their group is in RN2 and younger than any branch that can resolve
by then. From DS on, the recovery compare of the in-flight bits frees the
killed registers: every in-flight register of the killed thread younger
than ``kill.rob``, or every one for a full flush. Every register is
therefore one of free, mapped (which includes the RN2 group in the owner
register) or awaiting release in every cycle.

Commit clears the in-flight bit of each committed new tag when the commit
leaves the commit register (see Commit), and frees the old tag of every
committed micro-op with a destination in the same cycle. A micro-op
commits at least two cycles after its take, so its in-flight bit is always
set by then.

A recovery in the cycle that a commit leaves the commit register acts on
the state after that commit. The recovery compare skips every new tag of
the registered commit, so a full flush cannot free a register that the
committed vector maps from that cycle on. The old tags of the registered
commit are never in flight, because their writers have committed, so
commit and recovery never release the same tag.

``free_count`` and ``prepick_count`` are registers. A take in RN1 (cycle
c+1, for a grant of TS cycle c) shows in both from c+2. A release is added
to ``free_count`` one cycle after it reaches the free vector, so the count
can only fall short of the free registers, never exceed them. Every release
term comes from registers:

- Commit releases are counted by slot from the commit slot valids of the
  last cycle. This is exact because the old tags of one cycle are distinct,
  and each was written by an older micro-op than the one committing, which
  no recovery of the same cycle can free.
- Recovery releases are popcounted in groups of 32 registers and summed in
  the next cycle.
- Tags freed from the owner register are counted by slot, like commit
  releases.

``kv_fl_if.regain_option`` is nonzero only in R+2, after a recovery in
R+1. For each take count k of R+1 it holds the tags freed by the
recoveries of R+1 that the refill of R+2 adds at least, ORed over the
recovering threads and clamped to ``WIDTH``:

- A bank that receives a freed tag of the thread in R+1 is not empty in
  R+2, so the refill of R+2 takes one tag from it if the queue has room.
- The room in R+2 is at least ``PREPICK_DEPTH`` less the queue count after
  the take of R+1. That count depends on the refill of R+1, so the free
  list takes the most that refill can add, ``FREE_BANKS``, and the room
  bound is ``PREPICK_DEPTH - FREE_BANKS + k`` less the queue count of R+1.
  The bank picks and the available vector stay off this path.
- A thread's regain is its number of freed banks, limited by that room. A
  bank freed for two threads counts for the lower thread only. With two
  recovering threads each gets at most half the room, and with more than
  two a quarter, so the sum of the regains never exceeds what the refill
  of R+2 adds.
- Thread select picks the option of R+2 by its own flopped take count of
  R+1 (``take_kept_q``), so the free list's take count does not reach the
  output, which is a register.

``kv_fl_if.prepick_level`` holds, from flops, the pre-pick count of the
cycle as a level, bit x set when the count is at least x. The free list
forms it from the queue count it loads, so it always matches
``prepick_count``.

A full queue in R+1 gives no regain, because the refill of R+2 then adds
only what R+2 takes. Tags of the owner register freed in R+1 count with the
recovery releases.

At reset, thread t's architectural register a maps to physical register
t x ``ARCH_REGS`` + a in each class, for every thread whatever the mode, and
every other register is free. The pre-pick queue is loaded during reset
with the lowest free tags (``NUM_THREADS`` x ``ARCH_REGS`` upward), so RN1
can take tags in the first cycle after reset. Those tags are not in the
free vector, and ``free_count`` starts at every free register.

Map and checkpoints
-------------------

``kv_rename`` holds the two CAMs (``kv_map_cam``). Each physical register
has an owner thread, an architectural name and a valid bit. The registered
valid and owner vectors are exported on ``kv_map_if``.

Thread select grants checkpoints in TS and sends each reservation
(``alloc_valid``, ``alloc_id``, ``alloc_tid``, ``alloc_rob``) from flops of
the take one cycle later, in RN1. The store writes the thread and the
branch's index into its table and marks the entry used at the end of that
cycle. A kill of the thread in that cycle drops the reservation, because
the group in RN1 is younger than any branch that can resolve by then. The
free and per-thread counts take only the reservations that are kept, so a
grant of TS cycle c shows in ``free_count`` and ``used`` from c+2. The allocation state of the
thread after the group (``alloc_state``, with ``alloc_state_valid`` and
``alloc_state_id``) follows a cycle after the reservation and is kept by
dispatch (see Resources and counters). The store does not read it.

The store keeps ``CKPT_OFFERS`` (2 x ``NUM_BRANCH_PORTS``) offered ids in a
queue of registers, oldest first, with their number in ``offer_count``:

- An id leaves the queue only when its reservation arrives and is kept,
  so an id granted in TS cycle c is still offered in c+1, and thread
  select masks it there (Resources and counters, Lag rule). With four
  offers it still finds two.
- The id of a dropped reservation stays in its place.
- Behind the kept offers the queue is refilled in the same cycle, first
  with the ids that the flush controller names in that cycle (the restored
  checkpoint of each thread, the checkpoint of each correct resolution),
  then with the lowest ids of the table that are neither held nor offered.
- Checkpoints freed by the kill compare (the younger ones of a restore, all
  of a full flush) are offered from the next cycle. This keeps the compare
  out of the refill.
- An id is offered only while it is free, and the offers hold distinct
  ids.
- Kept offers stay in their order at the front of the queue. Thread
  select masks reserved offers by place and relies on this rule, on
  distinct ids and on an offer leaving only when its reservation arrives.
  Its checker asserts them (``a_offers_distinct``, ``a_offer_place``).

``kv_ckpt_if.regain`` is a register, set in R+2 for a thread whose
recovery in R+1 can be served by an offer in R+2:

- Thread select's grants of R+1 take at most two of the offers kept in
  R+1, and the store sees them only in R+2.
- A restore refills the offers with its own checkpoint in R+1. With one
  restore at least one offer is left after those grants, and with two at
  least two. Thread select serves two threads a cycle and each takes at
  most one checkpoint, so a restore always sets the regain.
- A full flush sets it only when the thread held a checkpoint and the kept
  offers and the free ids of the table leave at least two after the grants
  of R+1. The thread's own checkpoints are offered from R+2 and can be
  granted in R+3.

The store takes a snapshot command from RN2 on ``kv_ckpt_if``. In the
following cycle it copies the registered valid vector of both classes,
masked to entries owned by the thread, so the snapshot is the map after the
group's write.

In the restore cycle (``flush.kill[t].valid``), the store drives
``kv_map_if`` restore masks and values: for every entry owned by t, valid
from snapshot ``flush.ckpt[t]`` when ``flush.restore_ckpt[t]`` is set, or
from the committed vector for a full flush. The map applies the restore
below its own RN2 writes, so an allocation to another thread in the same
cycle keeps its write. The restored checkpoint and every younger
checkpoint of the thread are freed, and a full flush frees all of the
thread's checkpoints. ``flush.ckpt_free`` frees the checkpoint of a branch
that resolved correctly.

The committed vector is set for each committed new tag and cleared for
each committed old tag, from the commit register. A full flush in the cycle
that a commit leaves the register restores the committed vector with that
commit applied, so the new tag is restored as mapped and the released old
tag is not.

.. list-table:: Logic at the ports of the free lists and the checkpoint store
   :header-rows: 1

   * - port
     - driving side
     - loading side
   * - ``kv_fl_if.grant``
     - thread select flops
     - kill mask and take count, queue advance, free count, regain select
   * - ``kv_fl_if.taken_tid``, ``taken_rob``
     - rename flops
     - owner register write, kill of held tags
   * - ``kv_fl_if`` outputs
     - registers
     - thread select, rename
   * - ``kv_ckpt_if.alloc_valid``, ``alloc_id``, ``alloc_tid``
     - thread select flops
     - table, counts and offers
   * - ``kv_ckpt_if.alloc_rob``
     - branch index adder on thread select flops
     - table write
   * - ``kv_ckpt_if.alloc_state*``
     - thread select flops
     - registers of dispatch
   * - ``kv_ckpt_if`` outputs to thread select
     - registers
     - thread select
   * - ``kv_ckpt_if.snap_*``
     - rename
     - registers of the store
   * - ``kv_map_if`` valid and owner vectors
     - map registers
     - owner compare into the snapshot array
   * - ``kv_map_if`` restore mask and value
     - snapshot read and committed vector update
     - restore mux and RN2 set and clear in the map
   * - ``kv_commit_if`` (commit register)
     - registers
     - decode into the free vector, in-flight bits and committed vector
   * - ``kv_flush_if``
     - flush controller registers
     - recovery compare, releases, restore

Every port of this table but ``kv_ckpt_if.alloc_state*``, ``kv_commit_if``
and ``kv_flush_if`` lies inside the rename cluster. Two of them have logic
on both sides, inside the cluster's layout (``known_issues.rst``, Design
weaknesses). The map restore runs from the map's owner registers through
the store's compare and back into the map. The branch index of a
reservation is added in thread select and written into the store's table
at the reservation's id.

Schedulers and wakeup
---------------------

.. list-table:: Ports
   :header-rows: 1

   * - port
     - queue
     - work
     - wakeup
   * - 0, 2
     - A, B
     - ALU, branch
     - S
   * - 1
     - A
     - ALU, multiply, integer to FP
     - S, S+2, S+3
   * - 3
     - B
     - ALU, divide
     - S, divide on the late bus
   * - 4, 5
     - memory
     - load
     - S+3, speculative
   * - 6
     - memory
     - store
     - none
   * - 7, 8
     - FP
     - FP, FP to integer
     - S+3, divide on the late bus


The four queues sit in the scheduler cluster (``kv_sched_cluster``)
together with the queue write port (``kv_sched_write``), which holds the
ready table, source readiness and port binding. The cluster reads the DS
group from rename's flops on ``kv_ds_if``. Dispatch keeps only the
allocation counters and the allocation state of the checkpoints
(``kv_dispatch`` wraps ``kv_dispatch_alloc``). Inside
the cluster the write port and each queue sit on the two sides of an
internal ``kv_iq_if``, and the queues share an internal ``kv_wake_if``, so
``wr_valid``, ``wr_entry``, ``port_occ`` and the wakeup buses never leave
the cluster. Its own ports carry the queue counts, the bus schedule and the
shadow masks through modports.

.. list-table:: Ports of the scheduler cluster
   :header-rows: 1

   * - port
     - direction
     - cluster side
     - other side
   * - ``kv_ds_if.slot``
     - in
     - binding, ready table and held-wakeup compare of the write port,
       wakeup compare of each queue
     - rename's DS flops
   * - ``kv_flush_if.kill``
     - in
     - kill compares
     - flush controller's decision flops
   * - ``kv_wb_if`` (late buses, load status)
     - in
     - flops (late wakeups, replay delay line)
     - engine inputs
   * - ``kv_iq_if`` ``occ``, ``free_count``, ``regain``
     - out
     - flops
     - thread select
   * - ``kv_bypass_if`` ``next_valid``, ``next_class``, ``next_tag``
     - out
     - bus schedule flops
     - register read's bypass schedule flops
   * - ``kv_bypass_if`` ``close_mask``, ``cancel_mask``
     - out
     - replay controller flops
     - register read's RR flops (mask before) and drop (logic after)
   * - ``kv_sel_if.uop``
     - out
     - select and payload read
     - register read's RR flops, with the close mask before them
   * - ``kv_perf_if`` ``replay_miss``, ``replay_bank``
     - out
     - flops
     - counters

TS decides the queue of every micro-op, as described under Resources and
counters. The write port binds a branch or a three-source FP micro-op to
the first port of its pair, and a multiply, an integer to FP move, a
divide or an FP divide to the second, so no rule between the two ports of
a queue sits in the select loop. Stores go to port 6. ALU micro-ops,
loads and two-source FP micro-ops alternate between the two ports of their
queue in slot order. The first of them in a group takes the port with
fewer bound entries in the queue's registered ``port_occ``, ties to the
first port. The fixed bindings of a group reach the counts, and so the
start of the next group, through the count registers. Each queue gets the
group with its own port field and decides from its own counts and slots,
so no queue's binding reaches the counts of another. A slot whose thread
is killed in its DS cycle writes nothing. A micro-op in DS in c+3 is
written at the end of c+3 and can be selected from c+4.

Each queue drives ``kv_iq_if.regain`` from a register. In the cycle after
a kill of thread t (R+2, for a kill in R+1) it holds the number of the
thread's valid entries that the kill cleared, clamped to ``WIDTH``, and it
is zero in every other cycle.

A wakeup (``wakeup_t``) names the class and tag and carries a shadow mask.
Channel i of ``kv_wake_if.wake`` belongs to writeback bus i. A wakeup in
cycle W makes a matching source ready for select in W+1.

Each scheduler keeps one result slot reservation per port, so no two
fixed-latency results of a port are due in one cycle, and a flopped
oldest-skipped bit per port that masks longer-latency requests until the
skipped micro-op issues. The integer divider and the FP divider each take
one micro-op at a time. The scheduler selects no divide while an earlier one
has neither returned on its late bus nor been killed.

The three schedulers share one queue core (``kv_sched_core``), with its
allocation prefix in ``kv_sched_alloc``, its counts in ``kv_sched_count``
and the per-port select, reservation and delay line in ``kv_sched_port``.

Only the two integer queues are built with the same-cycle wakeup from the
pick (``SAME_CYCLE_WAKE``). The FP and memory queues hold no one-cycle
result, so they wake dependents from their delay lines and the replay
controller alone, and their picks reach no ready bit. The core checker
asserts that such a queue never holds a one-cycle result offset. The
memory queue is also built without the PC and front-end tag array of the
payload (``KEEP_PC``), which it never reads.

Allocation gives the free entries to the valid dispatch slots in index
order, so the age matrix (``kv_age_matrix``) takes only the set of entries
written in the cycle and orders two of them by index. That set comes
straight from the prefix count, without the mapping of slots to entries.

The write of a dispatch slot into its entry is selected by the one-hot
allocation itself, with no entry index formed and decoded again. The
allocation module builds several copies of each select, and each copy
drives one part of the write: the ready bits, masks and valid, the
sources, the other entry fields, and each 20-bit slice of the payload.
The copies are marked ``dont_touch`` so that synthesis does not join them
into one net of the whole entry's fan-out, and they start from the kept
entry ranks and slot valids. A valid slot that finds no free entry writes
the payload of entry 0, the highest such slot winning, as an indexed write
with a zero index would.

The wakeup-select loop of a queue holds only the ready bits, the request
gating from flops, the age-matrix pick, the tag and mask multiplexer, the
broadcast and the tag compare. The mask of a pick is the OR of its
sources' flopped masks and is muxed beside the tag. Close and cancel come
from the replay controller's flops and are applied beside the compare.
A woken source replaces the mask it keeps with the OR of the masks of the
matching wakeups, so the mask register waits for the OR of the hits. A
source can be woken twice without a cancel between, so ORing the new mask
into the kept one would leave slot bits that a later cancel of the reused
slot would hit.

Each port keeps two flops per entry for its request gating, one for a
result slot already reserved at the entry's offset and one for a latency
held back by the oldest-skipped rule (``slot_busy``, ``held_back``). They
are set a cycle ahead from the next reservations, the next skip mask and
the offsets the entries will hold, so select starts from one flop per
entry and not from the shared reservation register through an AND-OR.

The kill compare of each entry is kept out of that loop:

- The same-cycle wakeup of a one-cycle micro-op is driven by the pick. An
  entry picked in the cycle its kill arrives therefore broadcasts its tag
  once. Every consumer of the tag is younger in the same thread and leaves
  with the same kill, and dispatch drops the thread's slots of that cycle.
  The tag is free at the earliest from the restore cycle, so a new owner
  and its consumers reach a queue no earlier than the next cycle.
- Everything that lasts past the cycle takes the grant, which is the pick
  less the kill: the issue valid, the entry release and the counts, the
  result slot reservation, the delay line and the divider. A killed pick
  therefore never reaches register read, leaves its entry once through the
  kill, and leaves no pending wakeup or busy divider behind.
- The memory queue follows the same rule. A killed load or store can take
  its port's pick in the kill cycle, which costs that port one select. The
  replay controller and the held entry state take the grant, so a killed
  pick opens no shadow slot and sends no speculative wakeup. Loads already
  in the replay controller are dropped from its flops by the kill of the
  cycle.
- The memory queue's ports 4 to 6 share three integer reads. When their
  picks need four, the store yields, or port 5 yields if the store yielded
  at its last pick (``store_skipped_q``). This read budget and the store
  turn take the pick, and the kill is masked last on the issue valid, as
  in the other queues. A pick killed in its select cycle therefore still
  counts its reads and takes its turn. When that puts the cycle over
  budget, a live load on port 5 or a live store yields and is picked again
  later, so the kill can cost one more select in that cycle.

The unit test ``int_sched_kill_reuse`` selects a producer in its kill cycle
and gives its tag to a new owner in the next cycle, in another thread or in
the same thread's correct path. It checks that no wakeup of the tag goes
out and no consumer of it is selected before the new owner issues.

Ready table and write port
~~~~~~~~~~~~~~~~~~~~~~~~~~

The write port keeps a ready bit and a shadow mask per physical register
of each class. A new destination clears its bit in its DS cycle. A
register whose mask meets the cycle's cancel becomes not ready, and the
cycle's close clears its bit from every mask, as in the queues.

The table takes wakeups only from flops. Each cycle the write port holds
the ten wakeup channels of the cycle in flops, with that cycle's cancel
dropping a channel and its close taken off the masks, and the table takes
these held wakeups one cycle later. A wakeup of cycle W is therefore in the
table from W+2. A held wakeup replaces the register's mask, as a wakeup of
a resident source does, and a held wakeup that the cancel of W+1 reaches
leaves the register not ready. A new destination in DS wins over a held
wakeup of the same tag.

The write port hands each source of a DS slot in cycle D the first of
these that applies:

- not ready, if an older slot of the group writes its tag,
- a held wakeup of D-1 that names it, with the cancel and close of D
  applied,
- the table, with the cancel and close of D applied.

The masks handed on never hold a bit of the cancel of D. The queue then
compares the sources of the slot with the wakeups of D, through the same
tag compare and mask selection as its resident sources. A hit makes the
source ready with the OR of the matching masks less the close of D, and
replaces the mask from the write port. Otherwise the queue applies the
cancel and close of D once more to the state from the write port. The
compare takes the tags of the slot straight from the DS group, ahead of
allocation, so only the slot-to-entry AND-OR follows the broadcast and the
write port is in no wakeup path. The core checker asserts that no wakeup
of a write cycle names the destination of an entry written in it
(``a_no_wake_of_new_dst``), which is what lets the older-slot rule stay
out of the compare.

A wakeup of cycle W reaches a dependent in DS in cycle D in every case:

- D < W: the entry is already in its queue, and its own compare takes the
  wakeup in W.
- D = W: the queue compares the written sources with the buses of W.
- D = W+1: the write port compares with the held wakeups of W.
- D >= W+2: the table holds the wakeup, with every cancel and close of
  W+1 and later applied by the table itself.

A dependent is therefore never written not ready after its producer's
wakeup. Every close and cancel of W is applied at capture and every later
one on the held copy or in the table, so a mask read in DS is settled like
a resident source's mask, and a cancelled broadcast never readies a
source. A stale wakeup cannot set the bit of a reused tag. A killed
producer's last wakeup is in its kill cycle K, which the table takes in
K+1, and the tag's next owner reaches DS in K+4 at the earliest and clears
the bit.

.. list-table:: Select of a dependent by its DS cycle
   :header-rows: 1

   * - producer
     - dependent in DS
     - selected
   * - ALU selected in S (wakeup in S)
     - S-1, S, S+1, S+2, S+3
     - S+1, S+1, S+2, S+3, S+4
   * - load selected in S, hit
     - S+2 to S+6
     - S+4, S+4, S+5, S+6, S+7
   * - load selected in S, miss, late bus in S+12
     - S+2, S+3
     - S+4 (cancelled in S+5), then S+14
   * - load selected in S, miss, late bus in S+12
     - S+4, S+5, S+6, S+11, S+12, S+13
     - S+14
   * - the same, later
     - S+14, S+15
     - S+15, S+16

Late wakeups and register read
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A late-bus result in cycle X is flopped in the cluster at the end of X,
written to the register file at the end of X+1 and broadcast on its wakeup
channel in X+1, so its first dependent reads the file in X+3. The kill of X
is applied before the flops and the kill of X+1 on the broadcast, both
inside the cluster, so the kill filter and the tag compare stay in one
unit. Register read no longer forms a late wakeup.

Register read picks the bypass of every operand from flops. Each wakeup
names the tag that its bus carries two cycles later. The cluster flops the
wakeups of buses 0 to 7 once, after the kill and cancel of their cycle, and
drives these flops on ``kv_bypass_if`` as the bus schedule of the next
cycle. Register read flops the schedule again and compares it with the
source tags at the start of register read, so only the AND-OR data
multiplexer follows the late writeback inputs. The first flop sits in the
cluster because the kill of the wakeup cycle would otherwise cross the
cluster and reach register read in the same cycle, which is a path across
two boundaries. The timing is the one of two flops in register read, so an
ALU dependent selected in the cycle after its producer still takes its
operand off the bus of its RR cycle. The register files are written from
the flopped buses a cycle later, and those flopped buses are bypassed by
their flopped tags.

Register read takes every input into a register of its own or through a
mask, and drives every output from a register:

- The select interfaces are flopped into the RR stage. The shadow bits
  pass the close mask of the cycle, which comes from the replay
  controller's flops.
- The bus schedule goes straight from the cluster's flops into the
  schedule register.
- The kill, the cancel mask and the writeback buses end at the issue flops
  and the writeback flops.
- The issue ports leave the issue flops with no logic behind them. The kill
  mask of the issue cycle, which the architecture allows as an exception
  to the registered outputs of the engine, is applied in ``kv_engine`` at
  the issue ports beside the reset mask. It compares the flush
  controller's kill register with the issue flops and passes through no
  unit.
- The issue events for the counters (``kv_perf_if.issued`` and
  ``issued_tid``) are flopped after the same kill compare, made inside
  register read, so they show the issues of the cycle before.

Shadow slots and replay
-----------------------

A load selected at S opens a shadow slot at S+3 with its speculative
wakeup, whose mask is the OR of the load's sources' masks and its own slot.
Every wakeup carries the OR of its producer's source masks. The LSU status
(``ld_status``) arrives at S+4 and the replay controller acts at S+5 on
``kv_wake_if``:

- ``close_mask``: the load hit. Every mask clears the bit, including masks
  captured in the same cycle (wakeups and DS ready reads).
- ``cancel_mask``: the load missed or had a bank conflict. Every source and
  ready bit whose mask has the bit becomes not ready. Micro-ops in select
  or RR whose mask has the bit are killed and return to waiting in their
  queues. Wakeups of the same cycle and pending delay-line wakeups that
  carry the bit are dropped, and so is any shadow slot that a dropped load
  would have opened.

A slot is held from S+3 through S+5 and is free from S+6. The slot of a
load is fixed by its port and by a three-phase rotation of its select
cycle, so a slot is reused at exactly S+6 and needs no free list. A status
that arrives in its load's kill cycle is ignored, and a cancel drops the
loads it kills before they open a slot. A scheduler
never frees an entry whose mask has a live slot. A missed load's memory
queue entry is freed, since the LSU completes it on the late bus. A load
with a bank conflict returns to ready in its queue.

Flush
-----

``kv_flush_ctrl`` flops its decision at the end of the resolving cycle R.
In R+1 (the restore cycle) it drives ``kv_flush_if`` and the top's kill,
redirect and trap ports. Every unit then:

- drops the thread's micro-ops younger than ``kill.rob`` (everything, for
  ``kill.all``) from queues, the select of the cycle, RR, the issue ports,
  delay lines and shadow slots,
- drops writebacks and resolutions of the cycle that fall in the killed
  range (``kv_pkg::is_killed``),
- returns the credits of what it dropped through its event counts or the
  restored allocation state, which show from R+2,
- shows in its ``regain`` register in R+2 what the recovery freed for the
  thread and its count of R+1 did not show (Resources and counters,
  Recovery regain).

TS takes nothing from a thread in its restore cycle and puts it first in
R+2. The reorder buffer does not commit the thread in the restore cycle.
Its head events of that cycle are masked in the flush controller by the
controller's own kill register (see Commit). The reorder buffer knows the
restore cycle from a register of its own (``restore_q``), loaded in R by
the rule that loads the flush controller's kill: a head event of a thread
that is not in its restore cycle, or a mispredict on a branch port that
the kill of R does not remove, for an active thread. The register
therefore equals ``kill[t].valid`` in every cycle, and the kill itself
does not reach the commit take.

A full flush names the recovery point in ``kill.rob``: the reorder buffer
id of the head that raised the event (``kv_commit_if.head_rob``), which is
the faulting micro-op, the refetched load or the interrupted micro-op.
Units inside the engine still treat ``kill.all`` as the whole thread. The
field is there for the LSU, which keeps every store released in the kill
cycle, because such a store is older than the recovery point. The flush
checker asserts the value, and that the kill, redirect and trap are the
decision flops of the previous cycle.

The two branch resolutions of a cycle are compared with each other, and
each with every thread's kill, in parallel from the writeback inputs. A
decode of each resolution's thread id then selects the results per
thread, so the id never waits for a compare. Between two mispredicts of
one thread the older is taken by the compare made before the kill filter,
because a resolution removed by the kill is always younger than one of its
thread that survives it. The flush checker asserts that every restore
names the oldest live mispredict. A correct resolution frees its
checkpoint unless its thread has a head event or a mispredict of the same
thread on the other port is older.

The writeback arrives late in the cycle, so the decision is kept short
behind it. Each thread forms one take per branch port from its head event,
its live mispredict and the pick of the older port. The kill's ``rob``
and the redirect ``pc`` are each an AND-OR of the head's value and the two
ports' values under these takes, and the checkpoint is one of the two
ports' values, so only the take follows the kill filter. A take selects
about 80 bits, so it is built five times per thread and port, once for
each quarter of ``pc`` and once for the kill and checkpoint fields. The copies carry the ``dont_touch``
attribute and the three signals they are built from carry ``keep``.
Without them synthesis joins the copies into one late net of about 80
loads.

Commit
------

``kv_commit_if`` carries the committed slots of the cycle with their new
and old tags, per-thread counts and head events. The top's ``cm`` and
``st_release`` are the same slots and releases flopped once, so they leave
the engine one cycle after the commit.

The commit register (``kv_commit_stage``) is a flop at the reorder
buffer's boundary. It holds the committed slots with their new and old
tags and the per-thread counts (micro-ops, integer and FP destinations,
loads and stores) for one cycle, and drives them on a second
``kv_commit_if`` (``u_release_if`` in ``kv_engine``) through the modport
``stage``. It carries no head events, which the flush controller reads
from the reorder buffer.

.. list-table:: Consumers of the commit
   :header-rows: 1

   * - consumer
     - interface
     - fields read
   * - ``kv_free_list`` (both classes)
     - commit register
     - slots, new and old tags
   * - ``kv_checkpoint_store``
     - commit register
     - slots, new and old tags
   * - ``kv_perf_counters``
     - commit register
     - per-thread count
   * - ``kv_dispatch``
     - commit register
     - per-thread counts
   * - ``kv_flush_ctrl``
     - reorder buffer
     - head events

The commits of R are therefore a register in R+1 for every unit that
counts them, and the commit register is the only logic between the reorder
buffer's commit take and those units. A register held in the commit
register is awaiting release.

A head event (exception, memory-order violation, accepted interrupt) is
raised in the cycle the faulting or interrupted micro-op is at the head
with everything older committed, and the flush controller recovers in the
next cycle. The reorder buffer shows its head events on ``kv_commit_if``
from registers, which it loads at the end of each cycle with the events of
the next head. The flush controller masks them with its own kill register
and takes the decision into its flops, so the crossing has logic on the
controller's side only. The reorder buffer reports its head events
unmasked, also for a thread in its restore cycle, and the flush checker
asserts that no head event acts in a restore cycle.

.. list-table:: Head fields of ``kv_commit_if``
   :header-rows: 1

   * - field
     - meaning
     - source
   * - ``head_exc``
     - the head is done with an exception
     - register
   * - ``head_refetch``
     - the head is marked for a memory-order violation
     - register
   * - ``head_irq``
     - the head can take an interrupt (valid, no exception, no violation,
       no exception pending in the event flops), and the thread's ``irq``
       and ``cfg.active`` were set in the previous cycle
     - register
   * - ``head_cause``, ``head_tval``
     - the thread's exception record, zero without ``head_exc``
     - record register, masked
   * - ``head_pc``
     - PC of the head, zero for an empty thread
     - register
   * - ``head_rob``
     - reorder buffer id of the head, the recovery point of a full flush
     - window register

The reorder buffer loads ``head_irq`` with the interrupt offer of the next
head ANDed with the thread's ``irq`` and ``cfg.active``, so the request and
the active mask reach the commit take, and through it the commit register,
from a register of the reorder buffer. A thread whose ``head_irq`` is set
commits nothing. The flush controller takes the interrupt when
``head_irq``, ``irq`` and ``cfg.active`` are all set in the same cycle, so
every interrupt it takes falls in a cycle in which the thread commits
nothing. A request that falls in that cycle costs the thread one commit
cycle and no interrupt, and a request high for one cycle only is not
taken.

A completion with an exception marks its entry done one
cycle after the writeback, to keep the age compare of the exception record
off the late writeback inputs. The interrupt offer of the next head is
therefore withdrawn when an exception completion of the cycle names that
head, which the reorder buffer finds by comparing the writeback ids with
the ids of the next heads.

The reorder buffer drives ``kv_cfg_if.idle`` from a register, one cycle
after the queues and the released stores became empty. A drained engine
dispatches nothing, so idle does not fall again while the APB block waits
on it.

The exception record of each thread is updated from the completions
flopped in the previous cycle. Every flopped event is compared with every
other one and with the record at the same time, and only the pick of the
oldest event that is older than the record drives the record multiplexer.
The entries named by the event flops are marked done with a fault in the
same cycle (``fault_mark``).

A micro-op that arrives with an exception enters the record with its
``tval`` set as the interface specification (Traps and interrupts)
requires: the PC for a fetch fault (cause 0, 1 or 12) and for EBREAK
(cause 3), zero for every other cause.

The reorder buffer is split by function. ``kv_rob`` is the unit top and
holds the restore register, the commit hold, the head report and the idle
count.

.. list-table:: Modules of the reorder buffer
   :header-rows: 1

   * - module
     - contents
   * - ``kv_rob_part``
     - partition decode registers and the settle hold
   * - ``kv_rob_flags``
     - entry flags, dispatch and completion decode, window flags of the
       next cycle
   * - ``kv_rob_window``
     - head and tail, window ids, flags, store gates and bank rows, head
       event registers
   * - ``kv_rob_take``
     - thread pick, commit take and commit counts
   * - ``kv_rob_fault``
     - exception record
   * - ``kv_rob_payload``
     - payload and store id banks
   * - ``kv_rob_report``
     - slot assembly, store releases and output registers

Outputs at the boundary
~~~~~~~~~~~~~~~~~~~~~~~

The kill reaches the reorder buffer from the flush controller's register
and is applied inside the reorder buffer. No output leaves a register with
the kill mask behind it.

.. list-table:: Outputs of the reorder buffer
   :header-rows: 1

   * - output
     - source
     - kill
     - loading unit
   * - ``cm_report``, ``st_release``
     - register
     - none behind the register
     - engine ports, through the reset mask
   * - ``idle``
     - register
     - none
     - APB block, into its drain state register
   * - ``head_exc``, ``head_refetch``, ``head_irq``, ``head_pc``,
       ``head_rob``
     - register
     - none
     - flush controller, which masks them with its own kill register into
       its decision registers
   * - ``head_cause``, ``head_tval``
     - record register masked by ``head_exc``
     - none
     - flush controller, into its trap register
   * - ``cm``, ``old_tag`` and the counts of ``kv_commit_if``
     - window registers through the pick, take and slot assembly
     - none, the restore register holds the thread in the pick
     - commit register, which takes them with no logic in front

The commit slots and counts are the one output with logic behind the
registers, and the commit register takes them straight into flops. Every
input of that logic is a register of the reorder buffer, so no path runs
from another unit through the reorder buffer into the commit register.
The kill still reaches the tail, the entry flags and the exception record,
which are registers.

Commit window
~~~~~~~~~~~~~

Each thread keeps in registers the ids of the twelve entries from its head
(``win_q``) and the flags of the first six (``flag_q``: valid, done,
fault, violation, mispredict, store, load, integer and FP destination).
The commit take reads only these registers, so no flag read through an
index lies in front of the thread pick.

In every cycle the reorder buffer forms the flags that head + 0 to 11 will
have in the next cycle:

- the flags of head + 0 to 5 from the window registers, and those of
  head + 6 to 11 from the entry flags,
- the completions, the mispredict flags of the branch ports, the
  memory-order violation and the exception marks of the cycle, found by
  comparing their ids with the ids of these entries,
- a dispatch write, which replaces every flag of its entry.

The entries are named by the window id registers, so no adder lies in
front of the compares or the entry flag reads. The take then selects six
of these twelve as the next window, with the same one-hot take that moves
the head. The next window ids themselves are formed from the head register
and the partition decode, beside the take.

The store gates of a window (which entries have fewer than one or two
stores ahead of them, and where its first and second stores are) depend on
the store flags alone. They are worked out for each of the seven next
windows and registered with it (``gates_q``), so no store count lies in
front of the thread pick. The done flags are kept out of them, because the
completions arrive late in the cycle.

An entry is valid in the next cycle when it is before the present tail and
not younger than the entry that a kill of the cycle names, or when
dispatch writes it in the cycle. A full flush leaves no entry valid. This
keeps the dispatch count and the tail adder out of the take. A mispredicted
branch can commit before its kill arrives, so a kill that names the entry
just before the head empties the thread. Nothing is valid
while the partition settles (below). Every thread is empty then, and the
window follows the cleared head.

The window registers repeat the entry flags. The reorder buffer checker
asserts this for the completion, mispredict and store flags of every valid
window entry, that the valid bits end exactly at the tail, and that the
first six window ids are the entries from the head except in the cycle
after the partition settles. It also recomputes the head events, the interrupt
offer and the head PC from the present head every cycle and asserts that
the registers hold them.

The payload (PC, destination, new and old tags, class, load id) sits in
eight banks selected by the low three bits of the entry index, each a
``kv_ram_mp`` over an eighth of the depth. Every partition is a multiple
of eight entries and starts on a multiple of eight, so the eight entries
from a head fall in eight different banks. A thread's slots of a group
hold consecutive ids, so each bank takes at most one write from each of
the group's two threads. Each bank therefore has two write ports, one for
the first thread of the group and one for the second, and the slot for
each port is picked once for the bank ahead of the array. A slot belongs
to the second thread when its thread differs from that of slot 0. The
checker asserts that no port takes two slots in a cycle.

Each bank has one read port per thread. The row each bank reads for a
thread is a register (``row_q``) loaded beside ``win_q``, so every read
address is a flop and the reads run beside the commit pick. The window
order is restored by rotating the eight bank outputs by the head's bank.
Store ids are held in eight banks of their own, written and read in the
same way, so a store release does not wait for the payload. The checker
asserts that every window entry is read by its own bank at the row of that
entry.

The head PC of each thread is a register, loaded with the PC of the next
head. The take selects it from the bank reads of head + 0 to 6, or from
the dispatch write of that entry in the cycle.

The entries a thread may commit form a prefix of its window. The take is
kept as a prefix mask for each number of stores still allowed, formed from
the window flags and the registered store gates, and the second thread's
mask is cut by the first thread's mask reversed, which is the limit of six
slots. The pick of the two threads is one-hot, and the second thread's
mask is worked out for every thread that could be first, beside the pick,
so the pick only selects it. The pointer and window registers and the
commit counts are selected with the one-hot form of the mask, so no adder
sits between the window registers and those registers. The commit slots
are assembled from the same masks and from the two picked threads' window
reads, each an AND-OR over the threads.

The store releases are taken from the window, not from the commit slots.
For every thread, the first and second store of its window are marked from
the store flags of the window registers ahead of the pick. The first
release is the first store of the first thread's take, or else of the
second thread's, and the second release is the next one in the same
order. The releases are worked out for every pair of first and second
thread from the per-thread prefix limits, beside the thread pick, and the
pick selects one pair, so the take masks are not on the path from the
commit window to the release registers.

Partition decode
~~~~~~~~~~~~~~~~

The reorder buffer reads the partition registers (``cfg.part``) only
through its own decode registers in ``kv_rob_part``: the queue size, the
offset mask, the step back to the entry before the head, and the base of
each thread's queue. They are loaded from ``cfg.part`` every cycle and
reset to the decode of the one-thread mode, which is the partition's own
reset value. No per-cycle path starts at the partition registers.

The APB block rewrites the partition at the end of the repartition cycle
(X, ``cfg.repartition`` set). The decode is stale in X+1, and the window
ids formed from it in X+1 are stale in X+2. The reorder buffer therefore
holds every queue empty from X to X+2 (``settle``). Head and tail stay
clear and no window flag is valid, so nothing formed from the stale decode
or the stale ids reaches a flag, a pointer, a head event or the commit.
From X+3 the decode and the window ids are those of the new
partition. Thread select takes nothing before X+1 and a group reaches
dispatch three cycles after its take, so the first write comes at X+4 at
the earliest and the hold costs no cycle.

The checker asserts that the partition changes only at the end of a
repartition cycle, that the decode registers equal the decode of
``cfg.part`` whenever the reorder buffer does not settle, and that
dispatch writes nothing while it settles.

APB block and counters
----------------------

The counters of ``kv_perf_counters`` add the renamed counts of thread
select, the issues that register read shows from its flops and the commit
counts from the commit register in the cycle they are shown, without a
register of their own. Each of these is shown in the cycle after its own,
so the counter register takes it at the end of that next cycle. Replays
are flopped in the counters and added a cycle later.

Stall causes are picked in the counters. Beside each take, thread select
flops the cause for every take that the thread could have ended at
(``stall_source_t`` in ``kv_pkg``): the solo row per thread, the rows of
the second position by the first thread's take, the early cause, the
largest take and the gate. The counters pick the cause by the shown take
with ``stall_pick`` and flop it one-hot per thread and cause
(``stall_pending_q``). The stall counter adds the pending bit in the next
cycle. The pick is too deep to put an adder behind it in the same cycle,
and with the pick in the counters the crossing from thread select's flops
has logic on one side only.

A read must still see every event up to the cycle before its wait state.
A stall counter is therefore read as the register, plus its pending bit,
plus one if the cause picked in the wait state matches. The counter, its
pending bit and both increments are selected by the registered decode. The
match of the picked cause only chooses, in front of the read data
register, between the read data and the stepped stall count.

An event shown in the cycle after a clear belongs to the clear's cycle and
is dropped. A clear also empties the pending flops, so the stall events of
the cycle of the write are dropped with the rest. The issue flops show
their reset value in the first cycle after reset, so that cycle adds no
issue and no vertical waste. The stall candidates reset to no stall, so
the first cycle after reset shows none either.

Testbenches and coverage that need the picked cause per thread call
``kv_pkg::stall_pick`` on ``stall_source`` and ``renamed`` themselves, as
the counters do. The interface carries no copy of it.

The APB transfer is split between the register block (``kv_ctrl_apb``)
and the counters, so that no path between them has logic on both sides.
Each keeps the same decode-valid flag and wait flag, computed from the APB
inputs. The decode is loaded in any selected cycle without one and held
until the transfer completes. The flag resets to zero, so a transfer set
up in reset or held through it is decoded again after reset from the
values of that cycle. The register block flops the error and the write
acceptance, holds the writable registers and the drain, and drives
``pready`` and ``pslverr``. The reset masks of ``pready``, ``pslverr`` and
``prdata`` are applied in ``kv_engine`` at the ports, so the reset does
not pass through either unit to a port. A read at 0x100 or above sets the wait flag for
the cycle after its decode. The counters register the counter select there
as one-hot thread, field, cause and engine-counter selects, and sample the
counter through and-or muxes into the read data register in the wait
state, so no path runs from ``paddr`` through the counter mux. Register
reads still load the read data register in their decode cycle. Both take
the address map from ``kv_ctrl_regs_pkg`` (``ctrl_reg_hit``,
``counter_hit``, ``counter_wait``), so a read of an address off the map is
refused by the register block and reads zero from the counters.

We kept register transfers without a wait state. Their read mux is small
and it met the clock, and MODE writes, STATUS polls and the drain then keep
their timing.

.. list-table:: Signals between the register block and the counters
   :header-rows: 1

   * - signal
     - from
     - to
     - use
   * - ``kv_perf_if.regs``
     - register block, written registers
     - counters
     - read-back of MODE, POLICY and the caps
   * - ``kv_perf_if.clear``
     - register block, flop
     - counters
     - clear of every counter
   * - ``kv_cfg_if`` mode, drain, repartition
     - register block, flops
     - counters
     - STATUS fields
   * - ``kv_cfg_if.idle``
     - reorder buffer, flop
     - register block, counters
     - drain switch, STATUS.idle

A register transfer is decided in its decode cycle, which is always the
cycle before it completes and never a reset cycle, so the decode reads the
state that the access cycle will have:

- A drain is busy in the access cycle exactly when it is waiting in the
  decode cycle (drain set, repartition clear), because only an accepted
  MODE write starts one and a switching drain ends. The STATUS mode and
  active fields take the written mode while switching for the same reason.
- A counter read is sampled in its wait state. A clear is applied in the
  cycle after the COUNTER_CTRL write completes, and the wait state of the
  next counter read comes a cycle later, so a read never meets a clear.
- CYCLES_HI is latched in the wait state of a read of CYCLES_LO, with the
  sample of CYCLES_LO.

A write takes effect in its access phase only if its registered acceptance
is set, so the refusal and the write come from the same decision. The
saturated caps are written beside the caps themselves, and drain and
repartition are flopped from the next drain state, so every configuration
output leaves a flop. The checkers assert that ``prdata`` equals the read
data chosen in the previous cycle, that ``pslverr`` comes only with
``pready``, that a counter read waits exactly one cycle and any other
transfer none, and that no decode survives reset.

The drain trusts idle from the fifth cycle after the MODE write completes
(W+5). Thread select takes nothing from W+1, so the last group it can take
is that of W, which is in the reorder buffer from W+4 and in the idle flop
from W+5. The count of four follows the depth from thread select to the
reorder buffer. A stage added between them must raise it.
