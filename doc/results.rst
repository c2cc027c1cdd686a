Results
=======

These are the figures measured at the top level with seed 1, in the
product configuration, by ``make perf`` on commit 9963560, whose RTL
differs from the present one only by an unused package function. A
test's own mode and policy in ``dv/tests/perf.list`` come before the
command's. Every target test fixes its mode, and only
``perf_gate_progress`` fixes its policy, so the other target tests ran
under round robin from the command. Every run reads the counter registers at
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
     - 5.824 per cycle at branch share 0.099 (best possible 5.830), and
       5.407 at branch share 0.201 (best possible 5.410)
     - met
     - ``make perf``, ``perf_rename_rate`` and ``perf_rename_rate_br5``
   * - first correct-path micro-op renamed within 3 cycles of the
       resolution
     - taken in R+2 after all 625 recoveries in SMT4 and 317 in SMT2
     - met
     - ``make perf``, ``perf_recovery_smt4`` and ``perf_recovery_smt2``
   * - every other thread loses at most one rename cycle to a recovery
     - no cycle lost in 1,578 checks in SMT4 and 243 checks in SMT2
     - met
     - ``make perf``, ``perf_recovery_smt4`` and ``perf_recovery_smt2``
   * - at least 3.0 committed micro-ops per cycle in SMT4 on ``intmix``
       and ``qsort`` with 10% load misses, replays only in a missing
       load's chain
     - 3.707 per cycle over the 14,668 cycles in which all four threads
       ran; no micro-op issued twice outside a missing load's chain, and
       the select check inside the engine saw 1,711 reselects, all in a
       cancelled chain, over 3,064 miss statuses
     - met
     - ``make perf``, ``perf_commit_miss``
   * - no active thread 2,000 cycles without a commit under ICOUNT with
       miss gating
     - longest gap 161 cycles (thread 0), with 20% load misses, 5% bank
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
     - 32,130
     - 32,145
     - 32,148
     - 32,151
   * - COMMITTED
     - 32,094
     - 32,094
     - 32,094
     - 32,094
   * - STALL_IQ
     - 73
     - 78
     - 73
     - 75
   * - STALL_ARB
     - 15,652
     - 15,775
     - 15,757
     - 15,822

Over the whole run of 22,386 cycles, start and drain included, the engine
renamed 5.74 and committed 5.73 micro-ops per cycle. ISSUE_USED read
128,472, equal to the issues seen at the ports.
