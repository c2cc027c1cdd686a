Results
=======

These are the figures measured at the top level with seed 1, in the
product configuration, by ``make perf MODE=smt4 POLICY=icount`` on the RTL
after the timing restructuring. The same command on commit 84ff60b, after
the later changes to the free lists, the reorder buffer, the flush
controller, thread select and the counters, gave the same figures in every
run below. A test's own mode and policy in
``dv/tests/perf.list`` come before the command's, so only the rename-rate
run takes ICOUNT from the command. Every run reads the counter registers at
its end and checks them against the counts at the ports, so the figures
below hold for both.

Targets
-------

.. list-table::
   :header-rows: 1

   * - target
     - measured
     - result
     - run
   * - at least 5.4 micro-ops renamed per cycle in SMT4 over 20,000
       cycles, back end never stalling
     - 5.821 per cycle, branch share 0.100 (best possible 5.827 at that
       share)
     - met
     - ``make perf``, ``perf_rename_rate``
   * - first correct-path micro-op renamed within 3 cycles of the
       resolution
     - taken in R+2 after all 643 recoveries in SMT4 and 347 in SMT2
     - met
     - ``make perf``, ``perf_recovery_smt4`` and ``perf_recovery_smt2``
   * - every other thread loses at most one rename cycle to a recovery
     - no cycle lost in 1,654 checks in SMT4 and 257 in SMT2
     - met
     - ``make perf``, ``perf_recovery_smt4`` and ``perf_recovery_smt2``
   * - at least 3.0 committed micro-ops per cycle in SMT4 on ``intmix``
       and ``qsort`` with 10% load misses, replays only in a missing
       load's chain
     - 3.548 per cycle over the 15,582 cycles in which all four threads
       ran; no micro-op issued twice outside a missing load's chain, and
       the select check inside the engine saw 1,664 reselects, all in a
       cancelled chain, over 3,016 miss statuses
     - met
     - ``make perf``, ``perf_commit_miss``
   * - no active thread 2,000 cycles without a commit under ICOUNT with
       miss gating
     - longest gap 101 cycles (thread 2), with 20% load misses, 5% bank
       conflicts and 5% mispredicts
     - met
     - ``make perf``, ``perf_gate_progress``

The rename-rate stream has one conditional branch in ten micro-ops. A
thread's take ends at its branch, so the best rate depends on that share
(5.83 at one in ten, 5.41 at one in five). The recovery runs use one branch
in five, with 10% of them mispredicted.

Rename-rate run
---------------

.. list-table::
   :header-rows: 1

   * - register
     - thread 0
     - thread 1
     - thread 2
     - thread 3
   * - RENAMED
     - 32,140
     - 32,120
     - 32,155
     - 32,117
   * - COMMITTED
     - 32,094
     - 32,094
     - 32,094
     - 32,094
   * - STALL_IQ
     - 65
     - 72
     - 78
     - 60
   * - STALL_ARB
     - 15,838
     - 15,867
     - 15,748
     - 15,845

Over the whole run of 22,186 cycles the engine renamed 5.79 and committed
5.79 micro-ops per cycle, and took six micro-ops in 20,176 cycles.
ISSUE_USED read 128,427, equal to the issues seen at the ports. These
counts are the same as before the restructuring.

The commit rate on ``intmix`` and ``qsort`` with 10% misses fell from 3.70
before the restructuring to 3.55, and the longest gap under miss gating
went from 160 to 101 cycles. Both runs take the same programs and seed.
Miss gating now acts a cycle after a miss is reported, and the queues'
port balance and thread order changed, so the schedules differ.
