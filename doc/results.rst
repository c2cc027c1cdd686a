Results
=======

These are the figures measured at the top level with seed 1, in the
product configuration, on the RTL of commit 5c68aaa. ``make perf SEED=1
POLICY=rr`` ran every target test, and ``make perf SEED=1 POLICY=icount
PERF_ONLY=perf_recovery`` and the same with ``POLICY=icount_gate`` ran the
recovery tests under the other two policies. A test's own mode and policy
in ``dv/tests/perf.list`` come before the command's. Every target test
fixes its mode, and only ``perf_gate_progress`` fixes its policy. Every
run reads the counter registers at its end and checks them against the
counts at the ports, so the figures below hold for both.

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
     - 5.825 per cycle at branch share 0.100 (best possible 5.827), and
       5.420 at branch share 0.200 (best possible 5.413)
     - met
     - ``make perf``, ``perf_rename_rate`` and ``perf_rename_rate_br5``
   * - first correct-path micro-op renamed within 3 cycles of the
       resolution
     - taken in R+2 after every recovery: 635 in SMT4 and 355 in SMT2
       under round robin, 637 and 334 under ICOUNT, 637 and 334 under
       ICOUNT with miss gating
     - met
     - ``make perf``, ``perf_recovery_smt4`` and ``perf_recovery_smt2``
   * - every other thread loses at most one rename cycle to a recovery
     - no cycle lost in 1,569 checks in SMT4 and 261 in SMT2 under round
       robin, 1,608 and 239 under ICOUNT, 1,608 and 239 under ICOUNT with
       miss gating
     - met
     - ``make perf``, ``perf_recovery_smt4`` and ``perf_recovery_smt2``
   * - at least 3.0 committed micro-ops per cycle in SMT4 on ``intmix``
       and ``qsort`` with 10% load misses, replays only in a missing
       load's chain
     - 3.745 per cycle over the 14,448 cycles in which all four threads
       ran; no micro-op issued twice outside a missing load's chain, and
       the select check inside the engine saw 1,880 reselects, all in a
       cancelled chain, over 3,168 miss statuses
     - met
     - ``make perf``, ``perf_commit_miss``
   * - no active thread 2,000 cycles without a commit under ICOUNT with
       miss gating
     - longest gap 227 cycles (thread 2), with 20% load misses, 5% bank
       conflicts and 5% mispredicts
     - met
     - ``make perf``, ``perf_gate_progress``

The rename-rate stream has one conditional branch in ten micro-ops. A
thread's take ends at its branch, so the best rate depends on that share
(5.83 at one in ten, 5.41 at one in five). The best possible figure is
the expected rate for branches placed at random at the measured share, so
one stream can lie slightly above it, as the stream at one in five does.
The recovery runs use one
branch in five, with 10% of them mispredicted. They have no load misses,
so miss gating never acts in them, and the runs under ICOUNT and under
ICOUNT with gating are the same.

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
     - 32,147
     - 32,117
     - 32,151
     - 32,142
   * - COMMITTED
     - 32,094
     - 32,094
     - 32,094
     - 32,094
   * - STALL_IQ
     - 81
     - 84
     - 76
     - 85
   * - STALL_ARB
     - 15,647
     - 15,565
     - 15,714
     - 15,638

Over the whole run of 22,377 cycles, start and drain included, the engine
renamed 5.75 and committed 5.74 micro-ops per cycle. ISSUE_USED read
128,468, equal to the issues seen at the ports.
