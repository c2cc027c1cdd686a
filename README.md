# Kellyville-SMT

Kellyville-SMT is a four-thread, six-wide register rename, dispatch,
out-of-order issue and selective-replay engine for an RV64IMFD application
core, written in SystemVerilog. It takes decoded micro-ops from up to four
hardware threads, renames them into shared integer and FP physical register
files, issues them on nine ports and commits them in order per thread. The
front end, execution units, load-store unit and caches are outside the
engine and are behavioral models in the testbench.

```
            front end (per thread: up to 6 micro-ops, take, redirect)
                 |
   +-------------v--------------------------------------------------+
   |  thread select -> rename map RN1/RN2 -> dispatch               |
   |       |              |   \                 |   \               |
   |  free lists     checkpoint store       4 issue queues   ROB     |
   |                                        A  B  MEM  FP     |      |
   |                     wakeup / replay <-> select           |      |
   |                                           |             commit  |
   |                             register read and bypass      |      |
   |  flush and trap <--------- resolutions, head events ------+      |
   |  APB registers, counters                                        |
   +----------------------------|------------------^-----------------+
                        9 issue ports       10 writeback buses, LSU events
```

## Sizes

| parameter | product | place and route |
|---|---|---|
| threads | 4 | 2 |
| integer / FP physical registers | 320 / 256 | 160 / 128 |
| reorder buffer | 256 | 128 |
| checkpoints | 32 | 16 |
| issue queues | 2 x 32, 40, 32 | 2 x 16, 20, 16 |
| load / store ids | 64 / 48 | 32 / 24 |

Both configurations come from `rtl/kv_pkg.sv`. The place-and-route build
(`rtl/kv_engine_pnr.f`) defines `KV_CFG_PNR` and reduces the design to two
threads and half-size tables. It is far past 40,000 cells, so `make pnr`
lays it out unit by unit, from one configuration (`syn/config.mk`) and one
SDC (`syn/kv_unit.sdc`):

- One synthesis of the reduced engine keeps each of its nine unit
  instances as a module (`make pnr-synth-units`).
- A budget splits every path between units into port delays for both
  sides, and it must fit (`make pnr-budget`, whose boundary check is
  reported but not counted, see Status).
- Every unit is placed and routed alone from its module, with those port
  delays, and signed off at WC and BC. The units over 200,000 cells
  (register read and the scheduler cluster) run one at a time with two
  threads, beside the others, which run two at a time.
- Every routed unit is proved equal to its RTL in its place in the
  engine, and so is the engine's own logic between the units (reset masks
  and the kill mask on the issue ports, 881 cells), which no layout
  holds.
- The flat synthesis of the reduced build then times the paths between
  units, and its netlist runs the gate-level tests (`make pnr-synth`,
  `make gls`).

`make pnr` fails if any of these misses. It takes about an hour and a
half on 8 cores and needs the RISC-V compiler of the test programs for
its gate-level tests. The figures of every unit are in the unit layout
table of `doc/implementation.rst` (Results, Layout).

## Layout

| folder | contents |
|---|---|
| `rtl/` | the engine, one module per file, file lists `kv_engine.f` and `kv_engine_pnr.f`; `rtl/chk/` holds the bound assertion checkers |
| `dv/` | unit testbenches (`dv/unit/`), the top-level testbench and models (`dv/tb/`), test lists (`dv/tests/`) |
| `sw/` | test programs for the engine and the reference simulator |
| `doc/` | `interface.rst` (ports and registers), `microarchitecture.rst`, `implementation.rst` (flow, constraints, timing and layout results), `verification.rst` (testbench, tests and test runs), `results.rst`, `coverage.rst`, `formal.rst`, `design_review.rst`, `known_issues.rst` |
| `include/` | `kv_regs.h`, the register map for software |
| `syn/` | timing constraints |
| `tools/` | everything that names the simulator, synthesis, router and equivalence tools, with their versions |

## Features

- Four hardware threads in one, two or four-thread modes, chosen at run
  time through the APB register block, with a drain on every mode change.
- Six-wide thread select from up to two threads a cycle under round robin,
  ICOUNT or ICOUNT with miss gating, with per-thread caps and reserves on
  registers, queue entries and checkpoints.
- Two-stage rename with integer and FP tag CAMs (18 source and 6
  destination lookups a cycle), intra-group and group-to-group bypass.
- 32 checkpoints of the map's valid vector restored under a thread mask,
  and a committed vector for precise traps.
- Free lists with a twelve-tag pre-pick queue refilled from eight banks,
  release at commit and recovery release.
- Thread select, the map, both free lists and the checkpoint store form
  one rename cluster, laid out as one unit.
- Two 32-entry integer queues, a 40-entry memory queue and a 32-entry FP
  queue with age-matrix select on nine ports, single-cycle wakeup and
  select for back-to-back ALU dependents. The four queues, the replay
  controller, the ready table and the queue write port form one scheduler
  cluster, laid out as one unit.
- Speculative wakeup on a 4-cycle load hit with six shadow slots and
  selective cancel and replay of the missing load's chain.
- Register files with bypass from every writeback bus of the cycle.
- Per-thread reorder buffer queues, six commits a cycle from two threads,
  two store releases a cycle.
- Recovery from mispredicts, memory-order violations, exceptions and
  interrupts per thread, oldest first, several threads in one cycle.
- Counters of renamed, issued, committed and replayed micro-ops, stalls by
  cause, and horizontal and vertical issue waste.

## Running

The CI runs `make ci`, which is
`make lint test spike-all elab formal mutants coverage`, after installing
`gcc-riscv64-unknown-elf` and `qemu-user` from Debian.

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds |
| `make test MODE=smt4 POLICY=icount SEED=11` | unit and top-level regression on the simulator, closing with `N passed, N failed` |
| `make elab` | synthesis lint of both builds: no latch, loop, undriven or multiply driven net |
| `make formal` | bounded proofs of the register invariants at two threads, eight architectural and 24 physical registers |
| `make formal-deep` | a deeper bounded proof of the first invariant with two-slot groups (outside CI) |
| `make formal-induction` | the induction proof of the same invariants, which has not closed yet (outside CI) |
| `make mutants` | every one-line fault of `dv/mutants/mutants.tsv` against its test, with the survivors of `dv/mutants/equivalent.tsv` proved equal to the RTL by synthesis and the equivalence checker |
| `make spike PROG=sw/qsort.elf THREADS=4` | runs a program per thread through the engine and compares each thread's commit log with the reference simulator |
| `make spike-all` | every program of `sw/` on one thread and on four, each compared with the reference simulator |
| `make perf MODE=smt2 POLICY=icount_gate MISS=10` | runs the target measurements and prints the counters they are taken from |
| `make model` | the Murphi models of the load replay protocol (outside CI) |
| `make coverage` | line, branch and cover point coverage under Verilator, on the top-level tests |
| `make synth`, `make pnr` | synthesis at full size, and place and route of the reduced build unit by unit with the proof of every routed unit, its flat synthesis and the gate-level tests (outside CI) |
| `make pnr-equivalence-units` | each unit of the synthesized reduced build proved equal to its RTL in its place in the engine (outside CI) |
| `make boundary-rtl` | the boundary rule between units checked on the elaborated RTL of the reduced build (outside CI) |
| `make pnr-boundary` | the boundary rule checked on the synthesis that keeps the units (outside CI) |
| `make pnr-units-timing` | each unit's module synthesized again with the port delays of its layout, failing on negative slack (outside CI) |
| `make gls` | the synthesized netlist of the reduced build from unknown state: the reset check `tb_xstart`, then `tb_qsort` (outside CI) |
| `make format` | formats the RTL and checkers with the flags in `lint/verible.flags` |

The tools behind each target and their versions are listed in `tools/README.rst`.

Spike is not served by any package registry reachable here, so QEMU's
RISC-V user-mode emulation (`qemu-riscv64`) is the reference simulator for
the commit-log comparison.

## Measured results

Measured in the product configuration with seed 1 on the RTL of commit
5c68aaa (the targets were not measured again on the present RTL, whose
rename cluster and flush controller gave the same outputs as those of
5c68aaa in side-by-side runs), by `make perf SEED=1 POLICY=rr` and, for the recovery tests, by
`make perf SEED=1 POLICY=icount PERF_ONLY=perf_recovery` and the same with
`POLICY=icount_gate` (`doc/results.rst` has the details and the counters
behind each figure). Each target test fixes its mode.

| target | required | measured | run |
|---|---|---|---|
| micro-ops renamed per cycle, SMT4, independent streams, back end never stalling | at least 5.4 | 5.825 at one branch in ten micro-ops, 5.420 at one in five | `perf_rename_rate` and `perf_rename_rate_br5`, round robin |
| first correct-path micro-op renamed after a mispredict | within 3 cycles | 3 cycles in all 990 recoveries under round robin, all 971 under ICOUNT and all 971 under ICOUNT with miss gating | `perf_recovery_smt4` and `perf_recovery_smt2` |
| rename cycles lost by other threads to a recovery | at most 1 | none in 1,830 checks under round robin, 1,847 under ICOUNT and 1,847 under ICOUNT with miss gating | same runs |
| committed micro-ops per cycle, SMT4, mixed integer programs, 10% misses | at least 3.0 | 3.745 | `perf_commit_miss`, round robin |
| longest gap without a commit under ICOUNT with miss gating | under 2,000 cycles | 227 cycles | `perf_gate_progress` |

Timing, area and layout figures are in `doc/implementation.rst` (Results),
test runs in `doc/verification.rst` (Results), coverage in
`doc/coverage.rst` and proofs in `doc/formal.rst`.

## Status

This is not release 1.0. `make synth` and `make pnr` pass, but the nine
mode and policy runs of the suite have not all been run on the present
RTL, and the boundary check between units fails. `doc/known_issues.rst`
lists what is not built, not yet passing or not in CI. The RTL is that of
commit e003867, unchanged since, and the commits after 1731dc6 change only
documents, tool notes and comments, so no layout or synthesis was run
again after them.

- `make synth` meets 360 MHz at full size (+40.4 ps, commit 56ef519).
  Its paths between registers have +83.2 ps, from its inputs +40.4 ps
  and to its outputs +51.6 ps.
- `make pnr` passes (commit 1731dc6, 81 minutes on 8 cores beside a CI
  run). Every unit is routed with no DRC marker, meets setup and hold at
  WC and BC and is proved equal to its RTL in the engine, the budget
  between units fits, the flat synthesis of the reduced build meets the
  clock (+71.6 ps), and the gate-level runs pass `tb_xstart` and
  `tb_qsort`. The margins are thin: setup at WC is +2.4 ps in the
  scheduler cluster, and hold at BC is +7.3 to +10.4 ps.
- The boundary check that `make pnr-budget` runs fails on 12 port pairs
  from other units' registers through thread select's fit to `fe_take`,
  which the plan's thread select cycle needs. `make pnr` reports it
  without counting it, because each such path is timed whole in the
  rename cluster's layout.
- `make pnr-units-timing` fails for the scheduler cluster alone
  (-254.5 ps), whose routed layout meets setup. `make
  pnr-equivalence-units` was not run on this RTL.
- Both lists pass under smt1 with round robin at seed 1 in `.ci/run`.
  Of the nine mode and policy pairs at seed 11, smt4 with ICOUNT, smt2
  with ICOUNT and gating, and smt1 with ICOUNT pass all 183 tests on this
  RTL. The three round-robin pairs were stopped for time after 42 tests
  each, all of which passed, and the other three pairs were not run
  (`doc/verification.rst`, Results).
- The wires and hold between units are in no routed run, and the
  register invariants are proved only to a bounded depth.
