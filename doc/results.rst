Results
=======

These are the figures measured at the top level with seed 1, in the
product configuration, by ``make perf`` on commit d299654, the RTL of the
third timing pass. A test's own mode and policy in ``dv/tests/perf.list``
come before the command's, so only the rename-rate runs take their policy
(round robin) from the command. Every run reads the counter registers at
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
     - 5.825 per cycle at branch share 0.100 (best possible 5.828), and
       5.413 at branch share 0.199 (best possible 5.416)
     - met
     - ``make perf``, ``perf_rename_rate`` and ``perf_rename_rate_br5``
   * - first correct-path micro-op renamed within 3 cycles of the
       resolution
     - taken in R+2 after all 603 recoveries in SMT4 and 336 in SMT2
     - met
     - ``make perf``, ``perf_recovery_smt4`` and ``perf_recovery_smt2``
   * - every other thread loses at most one rename cycle to a recovery
     - one cycle lost in 2 of 1,558 checks in SMT4, none in 230 checks in
       SMT2
     - met
     - ``make perf``, ``perf_recovery_smt4`` and ``perf_recovery_smt2``
   * - at least 3.0 committed micro-ops per cycle in SMT4 on ``intmix``
       and ``qsort`` with 10% load misses, replays only in a missing
       load's chain
     - 3.698 per cycle over the 14,812 cycles in which all four threads
       ran; no micro-op issued twice outside a missing load's chain, and
       the select check inside the engine saw 1,734 reselects, all in a
       cancelled chain, over 2,961 miss statuses
     - met
     - ``make perf``, ``perf_commit_miss``
   * - no active thread 2,000 cycles without a commit under ICOUNT with
       miss gating
     - longest gap 235 cycles (thread 0), with 20% load misses, 5% bank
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
     - 32,114
     - 32,121
     - 32,151
     - 32,125
   * - COMMITTED
     - 32,094
     - 32,094
     - 32,094
     - 32,094
   * - STALL_IQ
     - 84
     - 84
     - 83
     - 81
   * - STALL_ARB
     - 15,727
     - 15,733
     - 15,755
     - 15,806

Over the whole run of 22,182 cycles the engine renamed 5.79 and committed
5.79 micro-ops per cycle, and took six micro-ops in 20,161 cycles.
ISSUE_USED read 128,427, equal to the issues seen at the ports.

The commit rate on ``intmix`` and ``qsort`` with 10% misses was 3.70
before the first timing restructuring, 3.55 after it, 3.61 after the
second timing pass, and is 3.70 now. The longest gap under miss gating is
235 cycles, against 151 after the second pass. All these runs take the
same programs and seed, and the schedules differ with the thread order,
the queue steering, the commit register and the registered counts.
