Results
=======

These are the figures measured at the top level with seed 1, in the
product configuration, by ``make perf`` on commit e96064d, the RTL of the
second attempt of the third timing pass. A test's own mode and policy in ``dv/tests/perf.list``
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
     - taken in R+2 after all 664 recoveries in SMT4 and 321 in SMT2
     - met
     - ``make perf``, ``perf_recovery_smt4`` and ``perf_recovery_smt2``
   * - every other thread loses at most one rename cycle to a recovery
     - no cycle lost in 1,664 checks in SMT4 and 214 checks in SMT2
     - met
     - ``make perf``, ``perf_recovery_smt4`` and ``perf_recovery_smt2``
   * - at least 3.0 committed micro-ops per cycle in SMT4 on ``intmix``
       and ``qsort`` with 10% load misses, replays only in a missing
       load's chain
     - 3.718 per cycle over the 14,607 cycles in which all four threads
       ran; no micro-op issued twice outside a missing load's chain, and
       the select check inside the engine saw 1,805 reselects, all in a
       cancelled chain, over 3,066 miss statuses
     - met
     - ``make perf``, ``perf_commit_miss``
   * - no active thread 2,000 cycles without a commit under ICOUNT with
       miss gating
     - longest gap 104 cycles (thread 0), with 20% load misses, 5% bank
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
     - 32,139
     - 32,144
     - 32,149
     - 32,153
   * - COMMITTED
     - 32,094
     - 32,094
     - 32,094
     - 32,094
   * - STALL_IQ
     - 80
     - 78
     - 83
     - 79
   * - STALL_ARB
     - 15,690
     - 15,753
     - 15,674
     - 15,741

Over the whole run of 22,315 cycles, start and drain included, the engine
renamed 5.76 and committed 5.75 micro-ops per cycle, and took six
micro-ops in 20,183 cycles. ISSUE_USED read 128,474, equal to the issues
seen at the ports.

The commit rate on ``intmix`` and ``qsort`` with 10% misses was 3.70
after the first attempt of the third timing pass and is 3.72 now, and the
longest gap under miss gating went from 235 to 104 cycles. Both runs take
the same programs and seed, and the schedules differ with the port
binding, the queue write and the commit window.
