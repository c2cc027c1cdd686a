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
threads and half-size tables.

## Layout

| folder | contents |
|---|---|
| `rtl/` | the engine, one module per file, file lists `kv_engine.f` and `kv_engine_pnr.f`; `rtl/chk/` holds the bound assertion checkers |
| `dv/` | unit testbenches (`dv/unit/`), the top-level testbench and models (`dv/tb/`), test lists (`dv/tests/`) |
| `sw/` | test programs for the engine and the reference simulator |
| `doc/` | `interface.rst` (ports and registers), `microarchitecture.rst`, `design_review.rst`, `verification.rst` |
| `include/` | `kv_regs.h`, the register map for software |
| `syn/` | timing constraints |
| `tools/` | everything that names the simulator, synthesis, router and equivalence tools, with their versions |

## Running

The CI runs `make lint test elab`, after installing `gcc-riscv64-unknown-elf`
and `qemu-user` from Debian.

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds |
| `make test MODE=smt1 POLICY=rr SEED=1` | unit and top-level regression on the simulator, closing with `N passed, N failed` |
| `make elab` | synthesis lint of both builds: no latch, loop, undriven or multiply driven net |

The tools behind each target and their versions are listed in `tools/README.rst`.

Spike is not served by any package registry reachable here, so QEMU's
RISC-V user-mode emulation (`qemu-riscv64`) is the reference simulator for
the commit-log comparison.

## Status

See `doc/known_issues.rst` for what is not built or not yet passing.
