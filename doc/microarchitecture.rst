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
     - choose up to two threads and six slots, check every resource, debit
       the reservations, reserve checkpoints
   * - RN1
     - ``kv_rename``
     - CAM lookups against the map at the start of the cycle, take pre-picked
       tags, assign reorder buffer, load and store ids
   * - RN2
     - ``kv_rename``
     - bypass from older slots and from the thread's previous group, map
       write, checkpoint snapshot command
   * - DS
     - ``kv_dispatch``, ``kv_rob``
     - write the queues and the reorder buffer, read ready bits, bind ports
   * - SEL
     - schedulers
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

Nothing after TS back-pressures. TS reserves every resource that a
micro-op will use, and every later unit accepts what it is given.

Groups
------

``kv_ts_if.slot`` holds up to six slots, packed from slot 0, the first
thread's micro-ops first and then the second thread's, each in program
order. ``last`` marks the last slot of a thread in the group. A slot
carries its reorder buffer id, load id (loads), store id (stores), target
queue and, on the branch that ends a thread's group, the reserved
checkpoint.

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
counters. In-flight counts are their difference.

- Reorder buffer, load ids and store ids: TS sends its grant registered
  in the cycle after TS, and the tail moves by it in that cycle, so
  ``kv_credit_if`` shows it in the cycle after TS. Commit
  frees reorder buffer entries and load ids. A store id is freed when the
  LSU reports the store drained.
- Registers: allocation moves by the grant, and commit of a micro-op with
  a destination of the class moves the commit count.
- A mispredict restore reloads the allocation state stored with the
  checkpoint (``kv_ckpt_if.restore_state``). A full flush sets allocation
  to the commit counts, and the store tail to the committed stores.
- Queue occupancy per thread, per port and in total is a register moved
  every cycle by popcounts of the cycle's events (``kv_iq_if.occ``): the
  DS writes, and the entries that leave, counted over the OR of each
  entry's release and kill so that an entry leaves at most once. A select
  that frees its entry is taken off after the grant, at most one per port.
  The counts are exact every cycle, so the kill of R+1 shows at R+2. TS
  adds its own grants still in RN1, RN2 and DS.

No count is recomputed over all entries, and nothing in the cycle decodes
the mode. The partitions (queue size, base and end per thread of the
reorder buffer and the load and store ids) are registers of the APB block
(``kv_cfg_if.part``), written only while the engine is drained. Tails,
heads, in-flight counts and credits are registers fed by flopped events,
and ``kv_credit_if`` shows their next values, so a restore is visible in
its own cycle. The free and in-flight counts are also shown without the
restore (the ``_early`` fields), and TS builds its early limits from
those, so the checkpoint read never reaches TS's limit registers through
its arithmetic. The counters of ``kv_perf_counters`` add each event one
cycle after it. Commit counts already arrive a cycle late through the
commit register, so the counters take them without a register of their
own.

TS starts its cycle from registers. Each thread's limits are prepared a
cycle early from these counts, and at the start of the cycle only the
flopped grant of the previous cycle is taken off. The exception is a thread
in the cycle after its restore cycle, whose pool limits must also get back
what the restore cycle freed. For it we flop the early pool limit less the
pool's base, so that cycle only adds the registered free count of the
queue, free list or checkpoint store and takes off the flopped deduction
before the fit. The clamp of the early pool limit at twelve becomes a cap
on that sum, applied in the same cycle.

The deduction that the next cycle takes off a pool limit is the thread's
own grant plus what the other threads took beyond their reserves. Only the
two threads of the group take anything, so each thread's deduction is a
share from the first position plus a share from the second. Both shares are
selected by the first thread's take beside the fit and flopped apart, and
the next cycle adds them in the sum that forms the limit, so no adder
follows the fit.

A killed thread's counts may be restored in its kill cycle, so TS keeps
them out of that cycle's arithmetic:

- Its register reserve is left out of the other threads' early pool
  limits. TS computes the reserve from the restored in-flight count, sums
  it for every other thread and flops it, and the next cycle takes it off
  their pool limits. Early pool limits saturate at 30 instead of 12, so
  that up to three such reserves can still be taken off exactly.
- Its own reorder buffer, id and register limits for the cycle after the
  restore come from the restored counts, saturated and flopped in the
  restore cycle.

The limits are therefore the same as if the early limits had read the
restored counts.

The fit keeps each prefix count of a thread's offers also as a level, a
vector with bit j set when the count is at least j. A level is compared
with a limit through a few gates, and the sum of two prefixes (the second
thread's fit) is compared by an OR over the pairs of levels. Fits only
shrink as a prefix grows, so each take is the edge of its fit vector, and
the first take is kept one-hot for the selects that follow. The lookup keys
are aligned from the fit vectors, so no adder or compare chain sits between
the fit and the key registers.

The stall cause of a thread is found for every take it could end at,
beside the fit. TS flops these candidates with the takes and picks the
cause in the next cycle, so ``kv_perf_if.stall`` shows the cause of the
previous cycle, already masked by the active threads. The counters add it
in the cycle it is shown and drop the one shown in the cycle after a clear,
so an APB read still sees every event up to the cycle before its setup
phase, as the interface specification (Register map) requires.

The APB block answers from registers. It decodes a transfer whenever
``psel`` is high and the next cycle is its access phase (the setup phase,
or any reset cycle) and flops the read data, the error and the write
acceptance. The counters see ``kv_perf_if.rd_addr`` only in those cycles,
so the CYCLES_HI latch moves with the sample. The decode reads the state
that the access cycle will have:

- In reset, every register reads its reset value and the counters read
  zero. The writable registers are held as one structure, and in reset
  the read mux takes its reset constant in their place.
- A drain is busy in the access cycle exactly when it is waiting in the
  setup cycle, because only an accepted MODE write starts one and a
  switching drain ends. The STATUS mode and active fields take the
  written mode while switching for the same reason.
- The counters read zero while a clear is applied, since they hold zero
  in the access cycle.

A write takes effect in its access phase only if its registered acceptance
is set, so the refusal and the write come from the same decision. The
checker asserts that ``prdata`` and ``pslverr`` equal the decode of the
previous cycle.

TS decides only how many micro-ops each thread gives. Every id is assigned
in RN1 from flops, beside the CAM lookup:

- TS flops the tails that ``kv_credit_if`` shows in its cycle. They already
  hold every earlier grant, so they are the group's bases in RN1.
- TS also flops each position's prefix counts of loads, stores and
  destinations over its offers, which do not depend on the take.
- The grants that dispatch counts (``kv_credit_if.grant_*``) come from the
  same flopped takes and prefix counts, so no allocation register is
  written from the offers in the TS cycle.
- A slot's reorder buffer id is its thread's base advanced by its index in
  the thread's group. A load or store id is the base advanced by the
  loads or stores before it. Both wrap at the end of the thread's queue
  with the wrap bit flipped.
- Checkpoint ids are never formed from a base, because checkpoints are
  freed out of order. TS reserves only the ids that the checkpoint store
  offers in ``kv_ckpt_if.free_id``. The store searches the next offers for
  each way the present ones can be taken and flops them, and in the next
  cycle the flopped reservation picks one, so an id is never granted twice.

The reservation on ``kv_ckpt_if`` names the group's first reorder buffer
index (``alloc_rob``). A partial kill always names a branch, and a branch
ends its group, so this index releases the checkpoint exactly as the
branch's own index would. The store flops the reservation and writes the
thread and index into its table at the end of RN1, when the entry also
becomes used. A kill of the thread in that cycle drops the reservation,
because the group in RN1 is younger than any branch that can resolve by
then. The free and per-thread checkpoint counts are reservations and take
the grant in the TS cycle. In the next cycle RN1 sends the thread's
allocation state after the group (``alloc_state``, with ``alloc_state_valid``
and ``alloc_state_id``), and the store writes it one cycle later. Its branch
cannot resolve before that write.

TS steers ALU and branch micro-ops between the integer queues from flops
alone. Slot i of a thread goes to queue A when i plus the thread's phase is
even, and to queue B otherwise. The phase is the parity of the thread's
earlier takes, so a thread alternates across its groups. When the previous
cycle's free count of one integer queue exceeds the other's by at least
``WIDTH``, every ALU and branch micro-op goes to the queue with more free
entries. Multiply and integer-to-FP micro-ops always go to queue A and
divides to queue B.

The early limit registers load in reset too, from the counts in their reset
state, so the first cycle after reset has full limits. While reset is held
no thread is eligible and nothing is taken.

The reorder buffer, load ids and store ids are split by mode into one,
two or four equal queues. Thread t's queue starts at t times the queue
size. An id is the index plus a wrap bit that flips when the thread's
pointer passes the end of its queue, and ``kv_pkg::rob_younger`` compares
two ids of one thread. A mode change happens only when the engine is idle,
and ``cfg.repartition`` is asserted for one cycle before the new mode and
partitions are in force, so every unit resets its pointers to the new
queue bases.

Free lists
----------

Each class has a free bit vector and a queue of ``PREPICK_DEPTH`` pre-picked
tags, refilled every cycle by find-first logic over ``FREE_BANKS`` banks
interleaved by the low tag bits. RN1 takes ``pop_count`` tags from the head
of ``prepick_tag`` and names the owner thread and reorder buffer id of each.
TS never grants more tags than ``prepick_count`` less what it granted in the
previous cycle and RN1 has not yet taken.

Each register records its owner, the reorder buffer id of the micro-op that
allocated it and an in-flight bit, set at the RN1 take and cleared when that
micro-op's commit leaves the commit register (see Commit). Commit frees the
old tag of every committed micro-op with a destination, in the same cycle.
In the restore cycle the free list frees every in-flight register of the
killed thread that is younger than ``kill.rob`` (or every one, for a full
flush). Tags taken by squashed groups still in the rename pipeline are
in-flight with younger ids, so the same compare frees them. A tag taken in
the restore cycle by a thread with a kill goes straight back to the free
vector. The kill valid alone decides this, without the reorder buffer id,
because the group in RN1 is the youngest of its thread.

A recovery in the cycle that a commit leaves the commit register acts on
the state after that commit. The recovery compare skips every new tag of
the registered commit, so a full flush cannot free a register that the
committed vector maps from that cycle on. The old tags of the registered
commit are never in flight, because their writers have committed, so
commit and recovery never release the same tag.

``free_count`` counts the free vector and the pre-picked tags. A take is
subtracted in its own cycle, and a release is added one cycle after it
reaches the free vector, so the count can only fall short of the free
registers, never exceed them. Every release term comes from registers:

- Commit releases are counted by slot from the commit slot valids of the
  last cycle. This is exact because the old tags of one cycle are distinct,
  and each was written by an older micro-op than the one committing, which
  no recovery of the same cycle can free.
- Recovery releases are popcounted in groups of 32 registers and summed in
  the next cycle.
- Tags taken in the restore cycle for killed micro-ops are counted by slot.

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

The checkpoint store takes a snapshot command from RN2 on ``kv_ckpt_if``.
In the following cycle it copies the registered valid vector of both
classes, masked to entries owned by the thread, so the snapshot is the map
after the group's write. The allocation state arrives from RN1 a cycle after
the reservation.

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

TS decides the queue of every micro-op, as described under Resources and
counters. Dispatch binds
an ALU micro-op to the port of its pair with fewer bound entries
(``kv_iq_if.port_occ``), and every other micro-op to the only port that
takes it. Loads alternate between ports 4 and 5 by the same rule. A
three-source FP micro-op is bound to port 7 and an FP divide to port 8, as
an integer divide is bound to port 3, so no rule between the two ports of a
queue sits in the select loop. Other FP micro-ops take the port of the
pair with fewer bound entries.

A wakeup (``wakeup_t``) names the class and tag and carries a shadow mask.
Channel i of ``kv_wake_if.wake`` belongs to writeback bus i. A wakeup in
cycle W makes a matching source ready for select in W+1. Dispatch keeps a
ready bit and mask per physical register, clears it for each new
destination tag in DS, and catches the wakeups of the DS cycle itself.

A late-bus result in cycle X is flopped at the end of X, written to the
register file at the end of X+1 and broadcast by ``kv_regread`` on its
wakeup channel in X+1, so its first dependent reads the file in X+3.

Register read picks the bypass of every operand from flops. Each wakeup
names the tag that its bus carries two cycles later. The wakeups are
flopped twice and compared with the source tags at the start of register
read, so only the AND-OR data multiplexer follows the late writeback
inputs. The register files are written from the flopped buses a cycle
later, and those flopped buses are bypassed by their flopped tags.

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
  read budget, the store turn, the replay controller and the held entry
  state all take the grant, so a killed pick opens no shadow slot and sends
  no speculative wakeup. Loads already in the replay controller are
  dropped from its flops by the kill of the cycle.

The unit test ``int_sched_kill_reuse`` selects a producer in its kill cycle
and gives its tag to a new owner in the next cycle, in another thread or in
the same thread's correct path. It checks that no wakeup of the tag goes
out and no consumer of it is selected before the new owner issues.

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
  delay lines and shadow slots;
- drops writebacks and resolutions of the cycle that fall in the killed
  range (``kv_pkg::is_killed``);
- returns the credits of what it dropped through its event counts or the
  restored allocation state.

TS takes nothing from a thread in its restore cycle and puts it first in
R+2. The reorder buffer does not commit the thread in the restore cycle.

A full flush names the recovery point in ``kill.rob``: the reorder buffer
id of the head that raised the event (``kv_commit_if.head_rob``), which is
the faulting micro-op, the refetched load or the interrupted micro-op.
Units inside the engine still treat ``kill.all`` as the whole thread. The
field is there for the LSU, which keeps every store released in the kill
cycle, because such a store is older than the recovery point. The flush
checker asserts the value, and that the kill, redirect and trap are the
decision flops of the previous cycle.

The two branch resolutions of a cycle are compared with each other, and
each with every thread's kill, in parallel from the writeback inputs.
Between two mispredicts of one thread the older is taken by the compare
made before the kill filter, because a resolution removed by the kill is
always younger than one of its thread that survives it. The flush checker
asserts that every restore names the oldest live mispredict. A correct
resolution frees its checkpoint unless its thread has a head event or a
mispredict of the same thread on the other port is older.

Commit
------

``kv_commit_if`` carries the committed slots of the cycle with their new
and old tags, per-thread counts and head events. The top's ``cm`` and
``st_release`` are the same slots and releases flopped once, so they leave
the engine one cycle after the commit.

The releases pass through one register at the reorder buffer's boundary
(``kv_commit_stage``), which drives a second ``kv_commit_if``
(``u_release_if`` in ``kv_engine``) a cycle after commit decides them. The
head events pass through it unregistered, every field of them, so both
interfaces carry the same head events. No unit reads them from the
registered side. Its consumers are listed below.

.. list-table::
   :header-rows: 1

   * - consumer
     - interface
     - fields read
   * - ``kv_free_list`` (both classes)
     - registered
     - slots, new and old tags
   * - ``kv_checkpoint_store``
     - registered
     - slots, new and old tags
   * - ``kv_perf_counters``
     - registered
     - per-thread count
   * - ``kv_dispatch``
     - direct
     - per-thread counts, which it registers itself
   * - ``kv_flush_ctrl``
     - direct
     - head events

A register in the commit register is awaiting release. Dispatch moves its
commit counts in the same cycle as the free lists release, so the
reservations that thread select reads already hold the extra cycle, and a
full flush still sets the allocation counts from commit counts that hold
the commits of the cycle before the flush. A head event (exception,
memory-order violation, accepted interrupt) is raised in the cycle the
faulting or interrupted micro-op is at the head with everything older
committed, and the flush controller recovers in the next cycle. A
completion with an exception marks its entry done one cycle after the
writeback, to keep the age compare of the exception record off the late
writeback inputs, so an interrupt at that head is held off in between. The
reorder buffer raises no head event for a thread in its restore cycle.

The exception record of each thread is updated from the completions
flopped in the previous cycle. Every flopped event is compared with every
other one and with the record at the same time, and only the pick of the
oldest event that is older than the record drives the record multiplexer.
The entries named by the event flops are also decoded into a bit per entry
as the flops are loaded, and each head reads its bit with its flags to hold
off an interrupt.

The ids of the six entries from each head are registers (``win_q``), so
the flag reads of the commit window start at flops. An entry of the window
is valid when neither it nor an earlier one equals the tail, which needs
no occupancy count. The window registers are not reloaded at a
repartition. Every thread is empty in the cycle after it, the window is
held invalid in that cycle, and it follows the cleared head from then on.
The reorder buffer's checker asserts that the window equals the head in
every other cycle, and that every thread is empty in that one.

The reorder buffer is split into four files: ``kv_rob`` holds the
pointers, flags, window, pick and take, ``kv_rob_fault`` the exception
record, ``kv_rob_payload`` the banks and ``kv_rob_report`` the slot
assembly, store releases and output registers.

The payload (PC, destination, new and old tags, class, load id) sits in
eight banks selected by the low three bits of the entry index, each a
``kv_ram_mp`` over an eighth of the depth. Every partition is a multiple
of eight entries and starts on a multiple of eight, so the eight entries
from a head fall in eight different banks. A thread's slots of a group
hold consecutive ids, so each bank takes at most one write from each of
the group's two threads. Each bank therefore has two write ports, one for
the first thread of the group and one for the second, and the slot for
each port is picked once for the bank ahead of the array. A slot belongs
to the second thread when its thread differs from that of slot 0. The checker
asserts that no port takes two slots in a cycle.

Each bank has one read port per thread. The row each bank reads for a
thread is a register (``row_q``) loaded beside ``win_q``, so every read
address is a flop and the reads run beside the commit pick. The window
order is restored by rotating the eight bank outputs by the head's bank.
Store ids are held in eight banks of their own, written and read in the
same way, so a store release does not wait for the payload.

The head PC of each thread is a register, because the new head is known
only after the take. A commit loads it from the thread's window read,
which covers the head and the seven entries after it, so it reaches the
new head after a take of six. When the new head is the tail, the register
takes the PC of the thread's first dispatch slot of the cycle, and
otherwise it holds. The new head is the tail when the window entry after
the take is not valid, or, after a take of six, when the head plus six is
the tail, which is compared from flops. The checker asserts that every
window entry is read by its own bank at the row of that entry.

The entries a thread may commit form a prefix of its window. The take is
kept as a prefix mask for each number of stores still allowed, and the
second thread's mask is cut by the first thread's mask reversed, which is
the limit of six slots. The pick of the two threads is one-hot, and the
second thread's mask is worked out for every thread that could be first,
beside the pick, so the pick only selects it. The pointer, window and head
PC registers and the commit counts are selected with the one-hot form of
the mask, so no adder sits between the flag reads and those registers.
The commit slots are assembled from the same masks and from the two picked
threads' window reads, each an AND-OR over the threads.

The store releases are taken from the window, not from the commit slots.
For every thread, the first and second store of its window are marked from
the class flags ahead of the pick. The first release is the first store
of the first thread's take, or else of the second thread's, and the second
release is the next one in the same order.

A micro-op that arrives with an exception enters the record with its
``tval`` set as the interface specification (Traps and interrupts)
requires: the PC for a fetch fault (cause 0, 1 or 12) and for EBREAK
(cause 3), zero for every other cause.
