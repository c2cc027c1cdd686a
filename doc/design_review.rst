Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan, and a second time later by reading. Each finding
below was fixed in the plan before the RTL was written, or in the RTL, and
each has the test or run that shows the fix. Test names are those of
``dv/tests/unit.list``, ``dv/tests/top.list`` and ``make model``.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 5 38 10 27 20

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR-1
     - A multiply or integer-to-FP micro-op steered to queue B, or a divide
       to queue A, because that queue had more room. No port there takes
       it, so it never issues and its thread stops committing.
     - hang
     - Steering by class in thread select: multiply and integer-to-FP to A,
       divide to B. Only ALU and branch micro-ops are balanced.
     - ``thread_select`` (steering check on every granted slot);
       ``tb_random_ports``
   * - DR-2
     - A branch behind a missed load resolves mispredicted in R. In R+1 it
       is done at the head, and commit would retire the done wrong-path
       micro-ops behind it, release a wrong-path store and free old tags
       that the restore marks valid. An interrupt at the head has the same
       hole.
     - data corruption
     - Commit stops after a mispredicted branch. A thread commits nothing
       in its restore cycle or in the cycle it takes an interrupt.
     - ``rob_dr2``, ``rob_stops``; ``tb_qsort_mispredict``
   * - DR-3
     - Wrong-path micro-ops selected just before the kill are past the
       queues when it arrives. A wrong-path load in RR issues anyway and
       its late fill writes a freed tag and a reused reorder buffer entry.
       A younger branch resolving in the kill cycle restores a checkpoint
       that the older branch already freed.
     - data corruption
     - The kill also stops that cycle's select, clears RR, drops issue
       valids, delay lines and shadow slots. Results and resolutions in the
       killed range are ignored in the kill cycle, and outside units drop
       killed micro-ops from then on.
     - ``rob_dr3``, ``regread``, ``mem_sched`` (``random_kill``),
       ``flush_ctrl`` (resolution dropped in the killed range),
       ``int_sched_kill``; ``tb_random_ctrl``
   * - DR-4
     - A consumer in dispatch in the cancel cycle of a missed load reads
       the register's ready bit set by the speculative wakeup and enters
       its queue ready, so it reads the register long before the fill. On
       a hit, masks captured in the close cycle keep a dead bit that a
       later reuse of the slot can cancel, stranding them.
     - data corruption, hang
     - A close or cancel also applies to masks captured in its own cycle,
       including dispatch's ready reads. Ready bits clear on a cancel. A
       slot is held through S+5 and reused from S+6.
     - ``make model`` (covers for all three cases); ``mem_sched``
       (``ds_close``, ``ds_cancel``, ``hit_chain``); ``dispatch``;
       ``tb_random_mem``
   * - DR-5
     - A trap with a younger unresolved branch in flight kills that branch,
       which never resolves, so its checkpoint is never freed. Every such
       trap leaks one until thread select stalls for good.
     - hang
     - A full flush frees every checkpoint of the thread.
     - ``checkpoint_store`` (full flush with a reservation still in rename);
       ``tb_ecall``, ``tb_fault_load``
   * - DR-6
     - Thread select counted the whole free pool, but rename can take only
       pre-picked tags. Six old tags released into two banks are granted a
       cycle later, but the banked refill has moved only two, and nothing
       after thread select can stall.
     - data corruption
     - Thread select limits grants to pre-picked tags not yet granted. The
       pre-pick queue holds twelve tags refilled from eight banks
       interleaved by the low tag bits.
     - ``free_list`` (six tags released into two banks, then six takes a
       cycle; sustained six a cycle after reset); ``thread_select``
   * - DR-7
     - After a mispredict another thread had priority and took all six
       slots, or a lagging in-flight count failed the recovering thread's
       register check, so its correct path reached rename late.
     - missed target
     - A thread goes first in the cycle after its restore cycle, ahead of
       every policy and of gating. Its counts are exact then, because
       allocation and commit are monotonic counters and checkpoints hold
       the allocation counts.
     - ``thread_select`` (recovery priority with a full reorder buffer
       queue and a held register pool); ``tb_recovery_short``,
       ``tb_corner_recoveries``; ``perf_recovery_smt4`` and
       ``perf_recovery_smt2`` (``make perf``) check every recovery
   * - DR-8
     - An ALU micro-op bound to port 1 is skipped every cycle because
       multiplies of other threads keep its result slot reserved.
     - missed target
     - A flopped oldest-skipped bit per port masks longer-latency requests
       until the skipped micro-op issues.
     - ``int_sched_dr8`` (ALU under a stream of multiplies on port 1)
   * - DR-9
     - The fit checks of thread select took about 55 gate levels against
       about 25 available in one cycle.
     - timing
     - Slot limits are computed a cycle early less the previous grant, the
       second thread's fit is evaluated for all seven takes of the first in
       parallel, and only lookup keys are aligned in thread select.
     - ``thread_select`` (equivalence of the early limits with a direct fit
       on random states); timing in ``doc/implementation.rst``
   * - DR-10
     - A memory-order violation reported one cycle after the older store
       completes can arrive in the cycle the load commits behind it, and is
       lost.
     - data corruption
     - The LSU reports a violation no later than the completion of the
       store that caused it (``doc/interface.rst``).
     - ``rob_stops`` (violation behind a store); the testbench's LSU keeps
       the rule in ``tb_random_mem``

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 5 38 10 27 20

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R-1
     - A committed store waits in the LSU when its thread is fully flushed,
       or when a branch whose id compares older by the wrap bit
       mispredicts. Dropping it as a killed micro-op loses committed data,
       and its missing drain report leaks a store id and hangs a later mode
       drain.
     - data corruption, hang
     - Released stores are exempt from both kill forms
       (``doc/interface.rst``, Kill). The testbench's LSU keeps them.
     - ``tb_corner_released_kill`` (full flush, and a mispredict whose
       branch id compares older by the wrap bit, with committed stores
       still in the LSU)
   * - R-2
     - A load's cancel kills a multiply dependent in RR, but the multiply's
       wakeup two cycles later was still in the delay line, so a consumer
       selected after it read a register never written.
     - data corruption
     - A cancel also drops pending delay-line wakeups and future shadow
       slots of the micro-ops it kills.
     - ``make model`` (multiply and dependent-load covers);
       ``mem_sched`` (``miss_chain``); ``int_sched_kill``,
       ``int_sched_random``
   * - R-3
     - Two threads mispredict in one cycle. In R+2 the first takes all six
       slots and the second loses its priority, reaching rename late.
     - missed target
     - Mispredict recoveries rank ahead of trap recoveries, and when two
       recovering threads go together the first leaves at least one slot
       for the second.
     - ``thread_select``; ``flush_ctrl`` (two mispredicts and an
       exception in one cycle); ``tb_corner_recoveries``
   * - R-4
     - A thread whose reorder buffer queue or register pool was full before
       the restore is limited in R+2 by counts computed in R+1, before the
       restore, and misses the three-cycle recovery.
     - missed target
     - The recovering thread's limits are computed from the counts of the
       cycle after its restore, and its pool limits get back everything
       freed in the restore cycle by any thread, including the other
       recovering thread's kills. While a thread is in its restore cycle the
       others leave two pre-picked tags per class.
     - ``thread_select`` (each thread recovering alone and in pairs, with
       a queue full of the first thread's killed entries, and beside a
       short pre-pick queue); ``tb_queue_full_recovery``

Timing structure review
-----------------------

The rules for restructuring the counts, limits and allocation paths were
reviewed once more before the RTL was changed, by working cases through
them. Each finding was fixed in the rules.

.. list-table::
   :header-rows: 1
   :widths: 5 38 10 27 20

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - TR-1
     - Counts fed by flopped events show a grant of cycle x only two or
       more cycles later, while the early limit takes off only one cycle's
       grant. A thread holding 58 of 64 reorder buffer entries takes six in
       c and is offered six again in c+2, overwriting live entries.
       Clamping the early limit to six before the last grant is taken off
       also halves the rate.
     - data corruption, missed target
     - The counts that thread select checks are reservations that include
       every grant still in rename or dispatch. The early limit is clamped
       to 0..12, and the previous grant is taken off before the clamp to
       0..6.
     - ``thread_select`` (last six reorder buffer entries, queue entries
       and pool tags, with nothing more granted while the grant is on its
       way to the count); ``tb_rob_fill``
   * - TR-2
     - A thread commits two micro-ops and faults on an ecall in one cycle.
       Its allocation count is set from a commit count that does not yet
       hold that cycle's commits, so its in-flight count goes negative,
       wraps past every cap, and it is never granted a register again. A
       snapshot taken from a lagging allocation count fails the same way.
     - hang
     - A restore or full flush copies the next value of its source,
       including the event cycle's commits and the snapshot group's own
       tags, and drops the thread's allocation events still on their way.
     - ``dispatch_tr2`` (two commits and a fault in one cycle);
       ``tb_flush_commit`` (a trap two cycles after two commits, 24 times)
   * - TR-3
     - A wrong-path load's hit status releases its memory-queue entry in
       the cycle the kill also matches it. A release count and a kill count
       both subtract it, the occupancy drifts below the truth, and thread
       select grants entries that do not exist.
     - data corruption
     - Frees are counted over the OR of each entry's release and kill, so
       an entry leaves a count at most once a cycle.
     - ``mem_sched_release_kill``; the recount check of every queue count
       in ``mem_sched_random_kill``, ``int_sched_random`` and
       ``fp_sched_random``

Second timing pass review
-------------------------

The timing rules of the second pass (registered outputs, ids assigned one
stage later, commit release through a flop, a banked reorder buffer, the
kill compare out of the wakeup-select loop and pre-pick queues loaded at
reset) were worked through once more by cases. TR-4 to TR-7 were fixed in
the rules and in ``doc/interface.rst``. TR-8 is a stated limit of the
sign-off.

.. list-table::
   :header-rows: 1
   :widths: 5 38 10 27 20

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - TR-4
     - In one-thread mode the thread holds every checkpoint. A middle
       branch resolves correctly and frees its id, so a new branch group
       is granted. An id formed as a base plus a prefix count names the
       checkpoint that the oldest branch still holds, and the new snapshot
       overwrites it. The oldest branch's later restore marks freed
       registers valid.
     - data corruption
     - Checkpoint ids come from pre-picked free ids in flops. Thread select
       grants a group only against a pre-picked id not yet granted. Only
       reorder buffer, load and store ids use a base and a prefix.
     - ``tb_ckpt_full_restore``
   * - TR-5
     - A wrong-path load selected in the cycle before a mispredict's kill
       sits in an issue output flop in the kill cycle. If nothing may stand
       behind an output flop, its valid cannot be dropped by that kill. The
       LSU keeps it, it misses, and its late fill writes a tag already
       freed and renamed, and completes the micro-op now at its reorder
       buffer index.
     - data corruption
     - The kill mask on the issue valids is a named exception to the
       registered-output rule (``doc/interface.rst``, Clock and reset).
     - ``tb_kill_issue_stage``; the LSU model fails any killed load or
       store on ports 4 to 6 in the kill cycle or the three after it in
       every test
   * - TR-6
     - A micro-op M commits one cycle ahead of a faulting micro-op. Its
       release of the old tag and its committed-vector update reach the
       free lists and the checkpoint store through the new flop in the
       cycle of the full flush. The flush frees the thread's in-flight
       registers while M's tag is still in flight, so M's tag is freed
       while the committed vector maps it.
     - data corruption
     - A register in the release flop counts as awaiting release. A restore
       or flush in the cycle the flopped commit arrives acts on the state
       after it.
     - ``tb_flush_after_commit`` (exception traps in the cycle after a
       commit report, interrupts with reports in their kill cycle);
       ``tb_flush_commit``
   * - TR-7
     - Store S commits just ahead of a load flagged for a memory-order
       violation. S's release leaves in the cycle of the whole-thread kill.
       The LSU still holds S as unreleased and drops it as killed, and the
       refetched load reads memory without S.
     - data corruption
     - A full-flush kill names the recovery point's reorder buffer id, and
       a store released in the kill cycle is older than it and kept
       (``doc/interface.rst``, Kill).
     - ``tb_refetch_release``; the LSU model takes releases ahead of the
       kill of their cycle in every test
   * - TR-8
     - Unit-by-unit layout times each unit against input and output delays.
       The wire between queue A's wakeup output and queue B's input is in
       no routed run, and separately built clock trees share no root, so a
       routed engine could miss the wakeup-select loop by that wire, or
       hold between a large and a small unit, while every unit passes.
     - unsound sign-off
     - Not fixed in the flow. Wires and hold between units are in no
       routed run. The flat synthesis of both builds, with its wire
       estimate, must meet the clock, and the budget table leaves a wire
       allowance on every path between units.
     - ``make synth`` and ``make pnr-synth`` (flat synthesis of both
       builds with the wire estimate), and the wire allowance of the cycle
       budget

Review of the second timing pass RTL
------------------------------------

The RTL and the documents of the second timing pass were read once more
against the rules above. These findings do not change the plan. They were
fixed in the RTL and the unit constraints.

.. list-table::
   :header-rows: 1
   :widths: 5 38 10 27 20

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - RR-1
     - The shared queue core derives the same-cycle wakeup from each
       entry's class, so synthesis keeps a path from the FP queue's pick
       through its tag mux into the ready bits of the integer and memory
       queues, although no FP-queue micro-op has a one-cycle result. All
       three watched wakeup-select paths started at the FP queue's divider
       busy flop.
     - timing
     - The same-cycle wakeup from the pick is a core parameter, set for the
       two integer queues only. The FP and memory queues wake from flops.
       The core checker asserts that no entry of a queue without it holds
       a one-cycle result (``a_no_one_cycle_offset``).
     - ``make synth`` watched paths ``select_int``, ``select_int_cross``
       and ``fp_wake``; the assertion in ``tb_fpmix``, ``tb_random_fp``
       and the FP queue unit tests
   * - RR-2
     - A thread's slots of a group hold consecutive reorder buffer ids and
       there are more banks than slots, yet every payload bank had six
       write ports and every row a six-way write select. The reorder
       buffer was the unit whose layout stopped in clock tree synthesis.
     - area, timing
     - Each payload and store id bank has one write port per thread of the
       group, with the slot picked once per bank ahead of the array. The
       reorder buffer checker asserts that no bank port takes two slots in
       a cycle (``a_bank_write_once``).
     - ``rob_random`` and every top-level test; the unit table of
       ``make pnr``
   * - RR-3
     - The commit register passed some head events and dropped
       ``head_rob``, so its output interface showed a partial head.
     - latent
     - Every head event field passes through the commit register.
     - ``make lint``, every top-level test
   * - RR-4
     - The unit constraints applied the 100 ps setup uncertainty to hold
       inside each unit, and hold repair roughly doubled most units (the
       checkpoint store from 30,709 to 69,304 cells).
     - area
     - Checks inside a unit have a hold uncertainty of 30 ps, with its
       reason in ``syn/kv_unit.sdc``. Setup keeps 100 ps, and the minimum
       port delays between units keep their hold share.
     - ``make pnr`` (unit table)

Third timing pass review
------------------------

The third pass forms thread select's sums and clamps a cycle ahead from
registers, makes every count that thread select reads a register, and puts
the ready table behind the boundary rule. Its rules were worked through by
cases once, and the three findings below were fixed in the plan before the
RTL was changed.

.. list-table::
   :header-rows: 1
   :widths: 5 38 10 27 20

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - TR-9
     - Two threads. A long miss holds thread 0's wrong path, which has
       filled the thread's share of queue A with multiplies, and its
       branch resolves mispredicted in R. The kill clears the share in
       R+1, but the limit for R+2 is built in R+1 from registers that
       still show it full, so the first multiply of the correct path is
       refused in R+2. A thread whose wrong path holds nearly every
       integer register frees them in R+1, yet they are pre-picked only at
       the end of R+2. Checkpoint ids freed by a restore are late in the
       same way.
     - missed target (R+3)
     - In R+1 each queue, each free list and the checkpoint store flop
       what the recovery frees for the thread, clamped to six, and show
       it in R+2 (``regain``). Thread select adds it to the R+2 limit with
       its one subtraction and may grant tags and ids that the refill of
       R+2 pre-picks, since RN1 takes them in R+3. Dispatch shows the
       same for its counts, which take the commits of R from the commit
       register.
     - ``tb_tr9_queue_share``, ``tb_tr9_queue_share_b``,
       ``tb_tr9_regs_held``, ``tb_tr9_ckpt_held``; the unit tests ``sched_cluster``,
       ``free_list``, ``checkpoint_store``, ``dispatch`` and
       ``thread_select``; ``make synth`` for the correction on the path
       to ``fe_take``
   * - TR-10
     - Four threads. Threads 0 and 1 mispredict in R, and in R+1 threads
       2 and 3 take six integer tags, which leaves six of the twelve
       pre-picked. Thread 0 may take six in R+2. If the second thread of
       a cycle were checked against the most that the first could take,
       thread 1 would get no tag and miss R+3. After any six-tag take the
       next cycle's second thread would be starved the same way.
     - missed target (R+3, rename rate)
     - The second thread stays checked against the first thread's actual
       take, with its fit evaluated for every take of the first beside
       the first thread's fit.
     - ``tb_tr10_double``, ``thread_select``, ``perf_rename_rate`` and
       ``perf_rename_rate_br5``; ``make synth`` for the second thread's
       fit on the path to ``fe_take``
   * - TR-11
     - Producer X is selected in cycle w and broadcasts p40. The ready
       table takes wakeups from flops under the boundary rule, so it
       holds p40 from w+2. A dependent in DS in w+1 reads p40 not ready
       from the table, and the write port compares only with the
       broadcasts of w+1, so the dependent is written not ready and never
       wakes. Dependents of a load's speculative wakeup and of a late-bus
       wakeup are lost in the same way.
     - hang
     - The write port also compares each incoming source with the
       wakeups of the previous cycle, which the scheduler cluster holds in
       flops with their masks, that cycle's cancel and close applied.
     - ``tb_tr11_write_wake``, ``tb_tr11_spec_cancel``,
       ``tb_tr11_late_wake``, ``sched_cluster``

Fourth timing pass review
-------------------------

The fourth pass lays the rename path out as one unit, builds thread
select's fit from limits that are complete at the clock edge, and corrects
the limits of R+2 with one cycle of logic from registers of R+1. Its rules
were worked through by cases once, and the five findings below were fixed
in the plan before the RTL was changed. The tests of TR-12, TR-13, TR-14
and TR-16 were each run once, when they were written, on a copy of the
RTL without the fix, where they failed. Their runs on the present RTL are
part of the whole lists (``doc/verification.rst``, Results).

.. list-table::
   :header-rows: 1
   :widths: 5 38 10 27 20

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - TR-12
     - One thread has taken the whole integer pool behind a missing load,
       so the pre-picked queue is empty. A younger branch mispredicts in
       R and the restore frees about 150 tags in R+1. A regain built over
       two cycles is in a register only in R+3, so the first correct-path
       micro-op is taken in R+3 and renamed in R+4.
     - missed target (R+3)
     - Every correction of the R+2 limits is one cycle of logic from
       registers of R+1. The pre-picked term takes a lower bound of the
       refill, which lets the first micro-op through, and the exact
       amount follows in R+3.
     - ``tb_tr12_pool_held``, ``rename_cluster``, ``tb_tr9_regs_held``;
       ``make perf`` (``perf_recovery_smt4``, ``perf_recovery_smt2``)
   * - TR-13
     - Four threads, integer cap 48. Thread 0 sits at its cap through a
       long miss while the twelve pre-picked tags stay queued, because no
       other thread takes an integer tag in R+1. A regain taken from the
       refill is then zero, and thread 0's cap headroom stays zero in R+2.
     - missed target (R+3)
     - The cap and pool reserve terms are corrected by the freed count
       from the allocation counters (dispatch's in-flight regain), clamped
       to six. Only the pre-picked term uses the refill.
     - ``tb_tr13_cap_held``, ``rename_cluster`` (cap exhausted while
       gated)
   * - TR-14
     - The MODE write completes in W while thread select takes a group for
       a thread whose reorder buffer queue is empty. If the drain trusted
       idle in W+1, the partitions would be rewritten and dispatch would
       write the group in W+3 outside the thread's new queue.
     - data corruption
     - Thread select takes nothing from W+1. The drain trusts idle only
       from W+5, when a group taken in W is in the reorder buffer and shows
       in its registered idle flag, so no group is in RN1, RN2 or DS when
       the partitions change.
     - ``ctrl_apb_mode_take``, ``tb_tr14_mode_offers``,
       ``tb_tr14_mode_offers_2to4``, ``tb_tr14_mode_offers_4to1``,
       ``tb_tr14_mode_offers_chain``
   * - TR-15
     - When the first thread takes two, RN1 positions 2 to 5 take the
       second thread's slots 0 to 3. About 200 key bits are muxed by the
       fit result, which the rule that nothing follows the fit forbids,
       and moving the mux into RN1 puts it in front of the CAM.
     - missed clock
     - The key alignment is the one mux allowed after the fit, selected by
       the per-slot fit bits, and is budgeted with its fanout. The second
       thread's slots stay packed in program order, so the mux is one-hot
       over up to seven offers (``doc/known_issues.rst``).
     - ``thread_select``, ``rename_cluster``; the watched path
       ``rn1_keys`` of ``make synth`` on commit 681f3c0 (+24.6 ps, 28
       levels, the worst path of the product build) and of ``make
       pnr-synth`` on commit 897506e, which has the same RTL (+305.1 ps)
   * - TR-16
     - The master drives the setup phase in the last reset cycle and the
       access phase in the first cycle after reset. A decode registered in
       the setup phase still holds its reset value, so the read returns
       the wrong counter with no error, or never completes.
     - wrong data, hang
     - A decode-valid flag, reset to zero, loads the decode in any
       selected cycle that has none, whatever ``penable`` shows.
     - ``ctrl_apb_reset``, ``ctrl_apb_back_to_back``,
       ``tb_tr16_apb_reset``, ``tb_reset_ports``
