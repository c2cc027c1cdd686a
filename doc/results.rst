Results
=======

These are the figures measured at the top level with seed 1, in the
product configuration, by ``make perf MODE=smt4 POLICY=icount`` on commit
2df9728, whose RTL is that of commit 2175791 (the second attempt at the
clock). The same runs on commit e3dcc4c, before the shadow mask update was
taken back, gave the same figures. A test's own mode and policy in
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
     - 5.827 per cycle, branch share 0.100 (best possible 5.828 at that
       share)
     - met
     - ``make perf``, ``perf_rename_rate``
   * - first correct-path micro-op renamed within 3 cycles of the
       resolution
     - taken in R+2 after all 627 recoveries in SMT4 and 319 in SMT2
     - met
     - ``make perf``, ``perf_recovery_smt4`` and ``perf_recovery_smt2``
   * - every other thread loses at most one rename cycle to a recovery
     - no cycle lost in 1,607 checks in SMT4 and 223 checks in SMT2
     - met
     - ``make perf``, ``perf_recovery_smt4`` and ``perf_recovery_smt2``
   * - at least 3.0 committed micro-ops per cycle in SMT4 on ``intmix``
       and ``qsort`` with 10% load misses, replays only in a missing
       load's chain
     - 3.606 per cycle over the 15,401 cycles in which all four threads
       ran; no micro-op issued twice outside a missing load's chain, and
       the select check inside the engine saw 1,779 reselects, all in a
       cancelled chain, over 3,111 miss statuses
     - met
     - ``make perf``, ``perf_commit_miss``
   * - no active thread 2,000 cycles without a commit under ICOUNT with
       miss gating
     - longest gap 151 cycles (thread 0), with 20% load misses, 5% bank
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
     - 32,133
     - 32,126
     - 32,117
     - 32,132
   * - COMMITTED
     - 32,094
     - 32,094
     - 32,094
     - 32,094
   * - STALL_IQ
     - 85
     - 68
     - 98
     - 76
   * - STALL_ARB
     - 15,809
     - 15,868
     - 15,825
     - 15,844

Over the whole run of 22,160 cycles the engine renamed 5.80 and committed
5.79 micro-ops per cycle, and took six micro-ops in 20,220 cycles.
ISSUE_USED read 128,427, equal to the issues seen at the ports.

The commit rate on ``intmix`` and ``qsort`` with 10% misses was 3.70
before the first timing restructuring, 3.55 after it, 3.60 after the
first attempt of the second timing pass, and is 3.61 now. The longest gap
under miss gating is 151 cycles, against 128 before. All these runs take
the same programs and seed, and the schedules differ with the thread
order, the queue steering, the commit register and the registered grants.
