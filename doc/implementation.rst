Implementation
==============

The engine is built in ASAP7 with one core clock, ``core_clk`` on ``clk``,
at 360 MHz (2,778 ps). We synthesize the product configuration to see its
size and its worst paths, and we place and route the reduced configuration
unit by unit. Setup is judged at the slow corner in synthesis, and setup
and hold at the slow (WC) and fast (BC) corners after routing. The tool
behind each step and its version are listed in ``tools/README.rst``, and
the commands are in ``tools/impl.mk``.

Flow
----

.. list-table::
   :header-rows: 1

   * - target
     - build
     - what it does
   * - ``make synth``
     - product (``rtl/kv_engine.f``)
     - flat synthesis at the slow corner, reports in ``build/impl/synth``
   * - ``make pnr-synth``
     - reduced (``rtl/kv_engine_pnr.f``)
     - flat synthesis at the slow corner, reports and the netlist of
       ``make gls`` in ``build/impl/pnr``
   * - ``make pnr``
     - reduced
     - synthesis with the units of ``kv_engine`` kept as modules, layout of
       every unit with ``syn/config.mk`` and ``syn/kv_unit.sdc``, the
       equivalence check of every routed unit in its place in the engine,
       and the table of results, all in ``build/impl/units``
   * - ``make pnr-equivalence-units``
     - reduced
     - the same synthesis, then the equivalence check of each synthesized
       unit in its place
   * - ``make gls``
     - reduced
     - the netlist of ``make pnr-synth`` in simulation from unknown state
       (``doc/verification.rst``, Gate-level runs)

The steps of ``make pnr`` can be run one at a time as ``make
pnr-synth-units``, ``make pnr-layout-units``, ``make
pnr-equivalence-routed`` and ``make pnr-report``. ``make pnr-layout-unit
UNIT=u_rob`` lays out a single unit instance. None of these targets is in
CI.

A target passes only on a complete result:

- ``make synth`` fails if a figure, the ten worst paths or a watched path
  is missing from its summary, or if the setup slack is negative.
- ``make pnr`` fails unless every unit has its sign-off figures, every net
  of every unit is routed, the router leaves no DRC marker, setup and hold
  slack are not negative at WC and BC, and every routed unit and the
  engine's own logic end their equivalence checks with a proof. A layout
  or check that stops early leaves its row of the table unfinished, which
  fails the target. A failed unit does not stop the others.
- ``make pnr`` synthesizes from a copy of ``rtl/`` taken at its start, and
  the references of the equivalence checks are written from the same copy.

We no longer lay out the reduced build as one block, and no longer check
its routed netlist flat. The block layout ran for hours in most of the
machine's memory and missed hold at every input flop by about the clock
tree's latency, and the flat check gave no answer. The unit layouts and
the unit proofs replace both.

Libraries and settings
~~~~~~~~~~~~~~~~~~~~~~

- Synthesis uses the regular-threshold cells at the slow corner (SS,
  0.63 V, 100 C) with NLDM tables. The platform's barred cells (``*x1p*``,
  ``*xp*``, ``SDF*``, ``ICG*``) are not used.
- Registers keep the polarity of the RTL, so that the equivalence check can
  pair them.
- The register files, the reorder buffer payload and the checkpoint
  snapshots are flop arrays behind ``kv_ram_mp``, because no macro of the
  PDK has their ports. The memory limit of synthesis is raised so that
  they can be built from flops.
- The layout corners are WC (SS, 0.63 V, 100 C) and BC (FF, 0.77 V, 25 C).

Reduced configuration
~~~~~~~~~~~~~~~~~~~~~

Place and route uses the reduced configuration (``KV_CFG_PNR``) of the
same ``kv_pkg`` and sources: two threads, 160 integer and 128 FP physical
registers, a 128-entry reorder buffer, 16 checkpoints, queues of 16, 16, 20
and 16 entries, and 32 load and 24 store ids. The requirements allow
reduced sizes above 40,000 cells. The reduced build is still far larger
(Results), so it is laid out unit by unit.

Unit layout
-----------

Each unit instance of ``kv_engine`` (the ``u_*`` instances) is laid out
alone. Its netlist is its module from the synthesis that keeps every unit,
with the ports that synthesis gives it, so no wrapper is written. An
interface port becomes one port for each member of its modport
(``cfg.mode``). ``kv_free_list`` and ``kv_int_sched`` have two instances
each with other parameters, and each instance is its own module and its
own layout.

- ``syn/config.mk`` serves every unit. ``UNIT`` names the instance, and the
  make include passes the kept module and its netlist.
- Pins go on M4 and M6 at the left and right edges and on M5 and M7 at the
  top and bottom, because several units have more port bits than one layer
  of their core's edge can hold.
- Core utilization is 50% and placement density 0.60. Dispatch (10,906
  port bits) is placed at 30% and thread select (6,215) at 40% so that
  their edges hold their pins. The control registers and the flush
  controller get fixed dies of 40 um and 70 um.
- Global placement is neither timing- nor routability-driven, to keep the
  two large units (register read, reorder buffer) within their share of
  time and memory.
- Hold is repaired with a margin of 10 ps. After the clock tree a second
  hold repair may add up to as many buffers as the unit has cells, in up to
  three passes (``syn/repair_hold.tcl``). Every port bit needs its own hold
  delay, and the small units have more port bits than cells.
- Incremental repair after global routing is skipped, because the router
  can stop with an error after it on a clock that is missed by far.
- ``syn/signoff.tcl`` writes the figures of each unit after the final
  extraction: cells and area without fill and tap cells, utilization,
  worst and total slack for setup and hold at each corner, the signal nets
  with two pins or more and how many of them have a wire, and the router's
  DRC markers.

At most two units are laid out at a time (``LAYOUT_JOBS``), and a unit of
more than 150,000 cells is laid out alone (``LAYOUT_LARGE``). Each layout
runs under a cap of 8 GB on the sum of its processes (``LAYOUT_CAP_MB``,
``syn/run_capped.py``) and is stopped past it.

Constraints
-----------

Engine
~~~~~~

``syn/kv_engine.sdc`` is read by both syntheses. It defines ``core_clk``
with a period of 2,778 ps and 100 ps of uncertainty. The port delays are
given on a virtual clock ``core_clk_io`` of the same period, because the
flops of the outside units hang on the same clock tree as the engine's and
synthesis counts their delays from the clock's edge at the registers.
There are no timing exceptions, and the clock is not relaxed for any path.

.. list-table::
   :header-rows: 1

   * - ports
     - input delay max / min (ps)
     - output delay max / min (ps)
   * - ``rst_n`` and the other inputs (LSU events, APB, trap vectors, ``irq``)
     - 500 / 50
     -
   * - ``wb*`` (writeback buses)
     - 1,700 / 50
     -
   * - ``fe_uop*``, ``fe_count*``
     - 300 / 50
     -
   * - all outputs
     -
     - 700 / -50

Every output drives 2 fF. The writeback buses arrive late because their
results are computed in the same cycle from the issue flops, which leaves
only the bypass multiplexer and the register file write behind them.

Units
~~~~~

``syn/kv_unit.sdc`` constrains every unit with the same clock and
uncertainty. Each port gets a maximum and a minimum delay from a table of
the unit's ports, which ``tools/unit_netlist.py ports`` writes from the
engine module of the synthesized netlist. The table names, for each port,
the engine ports and the other units at its other end, followed through
the engine's own gates.

- A port that meets an engine port takes that port's delays from the table
  above.
- A port between units takes its delays from one budget table. An entry
  gives the time after the clock at which the driving unit's output has
  settled (its share) and a wire allowance. The driving unit's output
  delay is the period less the share, and the loading unit's input delay is
  the share plus the wire allowance. Both sides of a path therefore split
  the cycle the same way, with the wire allowance between them.
- For hold, an output between units must not change before 100 ps after
  its clock, and the loading unit's input delay assumes exactly that. The
  check at the output adds the clock uncertainty to its delay, so the
  output's minimum delay is 0 ps and the uncertainty is counted once on
  each side.
- A port with several other ends takes the largest maximum and the
  smallest minimum of them. A port with none (a constant input or an open
  output) takes the budget of a path between units.
- Every output drives 2 fF.

.. list-table:: Budget between units (``syn/kv_unit.sdc``)
   :header-rows: 1

   * - driving unit
     - loading unit
     - share (ps)
     - wire allowance (ps)
     - output delay max / min (ps)
     - input delay max / min (ps)
   * - any
     - any
     - 1,200
     - 150
     - 1,578 / 0
     - 1,350 / 100

Every port delay counts from the clock's arrival at one register of the
unit (``-reference_pin``), not from the clock's edge at the clock port.
Before the clock tree that arrival is ideal, and after it the arrival is
the tree's latency at that register at each corner, so hold at the ports is
judged against the unit's own tree at WC and BC. The first register of the
unit is taken, and the spread of the tree within a unit is left to hold
repair.

The budget table has a single entry, so a path that runs straight through
a unit from an input to an output gets 1,350 ps of input delay and
1,578 ps of output delay, more than the period before any logic. Such a
chain needs its own budget entries, with shares taken from the flat
synthesis, or a register in the RTL.

What the unit layouts leave out
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The wires between units and hold between units are in no routed run. A
unit's output is timed against an output delay and the next unit's input
against an input delay, and each unit builds its own clock tree with no
common root. A routed engine could therefore miss the wakeup-select loop
by the wire between two queues, or hold between a large and a small unit,
while every unit passes. Setup on those wires rests on the wire allowance
of the budget and on the flat synthesis of both builds, whose layout
estimate includes wires and which must meet the clock. Hold between units
rests on the 100 ps hold share alone.

Equivalence
-----------

``make pnr-equivalence-units`` proves the synthesized units and ``make
pnr`` the routed ones. Every unit instance is kept as a module in
synthesis, with the ports of its text and nothing optimized across them,
and each unit module is proved in its place in the engine:

- The reference is ``kv_engine`` written from the RTL with every other unit
  as a black box.
- The netlist is the synthesized ``kv_engine`` module with the unit's own
  module and the same black boxes. Boxes are compared at their pins. In
  ``make pnr`` the unit's module is its routed netlist without fill and tap
  cells, and a module with two instances is proved once both are routed,
  with both routed modules.
- One more check, ``glue``, takes the engine's own logic with every unit
  boxed. That logic is the wiring of the interfaces and the reset masks of
  the outputs.

A unit is proved inside the engine and not alone, because the width of an
interface at its ports can depend on a parameter set where the interface is
instantiated (``PORTS`` of ``kv_sel_if`` is 3 for the memory queue).

Settings
~~~~~~~~

- The run starts with ``rst_n`` low for two cycles. An X of the RTL may
  take any value, and registers without a reset may start in any state that
  the RTL can match.
- Of the references, only that of ``kv_ctrl_apb`` holds an X (for
  ``drain_count`` where no arm of a ``unique case`` is taken), and none
  names an undriven net.
- At most two checks run at once, each with a budget of 1,800 s and 6 GB
  (``UNIT_WALL_S``, ``UNIT_RSS_GB``).
- A check passes only if the checker exits with 0. A unit whose check ends
  otherwise, or whose reference, synthesis or netlist cannot be made, fails
  the target, and so does a unit instance that synthesis did not keep.

By default one synthesis of the whole reduced build keeps every unit
(``UNITS_SYNTH=whole``). With ``UNITS_SYNTH=apart`` the engine is
synthesized once for each unit, with only that unit kept and every other
unit boxed, which needs far less memory. Each of these runs has its own
copy of the engine's logic, so the target also proves that copy against
the RTL (the checks named ``unit/glue``). The engine module of the glue
run and the unit modules of the other runs are then joined into one
netlist. Both modes write ``build/impl/units/synth/kv_engine.v``.

How the proofs cover the block
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A unit check holds for any values at the output pins of the boxed units and
at the engine's inputs, and it compares the engine's outputs and the input
pins of every boxed unit in every cycle. The glue check lets the engine's
logic of the netlist be swapped for that of the RTL. What is left shows
that, inside the RTL of the engine, the unit's netlist can stand in for its
RTL without a change at any port of the engine or any pin of another unit,
whatever the other units do. Replacing the units one at a time, and then
the engine's logic, turns the RTL into the netlist, so the checks together
show that the netlist of the proved modules equals the RTL from reset.

This holds because every signal between units crosses the pins of a kept
module. No unit has to be free of combinational paths from inputs to
outputs, because each step keeps every pin equal in every cycle.

The unit proofs do not cover:

- The wiring between units. It is the engine module of the synthesis,
  which the glue check proves but which is not routed.
- Timing of the proved netlist. In apart mode each unit is timed only in
  its own run, against black boxes.
- A start without two reset cycles, X values of the RTL, and clock
  crossings (the engine has one clock).

Results
-------

Every figure below comes from the run of the named make target on the
named commit. The present RTL is that of commit b42df80. The runs shared
the machine with simulations and proofs, so the run times are long.

.. list-table::
   :header-rows: 1

   * - figure
     - value
     - target
     - commit
   * - worst setup slack, product build
     - -296.7 ps (total -166,763 ps)
     - ``make synth``
     - 97b26ff
   * - size, product build
     - 1,640,562 cells, 153,673 registers, 218,630.7 um2
     - ``make synth``
     - 97b26ff
   * - worst setup slack of the layout estimate, product build
     - +66 ps
     - ``make synth``
     - 97b26ff
   * - worst setup slack, reduced build
     - -217.8 ps (total -20,954.8 ps)
     - ``make pnr-synth``
     - 6d048af
   * - size, reduced build with the units kept
     - 860,356 cells, 75,604 registers
     - ``make pnr-synth-units``
     - 29eda61
   * - units laid out
     - 13 of 15 routed with every net and no DRC marker, 4 of them
       meeting setup and hold at both corners, worst setup -2,010.0 ps
       (WC) and worst hold -0.6 ps (BC), in the `unit layout table`_
     - ``make pnr`` steps
     - 29eda61
   * - routed units proved equal to the RTL
     - all 13 routed instances (11 modules) and the glue
     - ``make pnr`` steps
     - 29eda61
   * - synthesized units proved equal to the RTL
     - 14 of 14 checks and 13 of 13 per-run glue checks
     - ``make pnr-equivalence-units UNITS_SYNTH=apart``
     - c3e5c03
   * - gate-level simulation of the reduced netlist
     - ``tb_xstart`` and ``tb_qsort`` passed, ``tb_qsort`` with 20,949
       micro-ops committed in 7,083 cycles
     - ``make gls``
     - 6d048af

Synthesis
~~~~~~~~~

``make synth`` ran on commit 97b26ff with four threads in 1,794 s. That
commit holds the second timing pass (``doc/microarchitecture.rst``) except
the registered APB response, which changes only the register block.
Synthesis also estimates the layout (wires, clock tree, buffers at the
ports), and the latest path of that estimate runs from the reorder
buffer's commit window (``u_rob.win_q``) into the head PC registers.

All ten worst paths start at ``u_flush_ctrl.ckpt_q[15]`` and end in thread
select's recovery pool base (``u_thread_select.u_limits.regain_base_q``,
bits 98, 99, 103, 109 and 383 to 388), at -271.5 to -296.7 ps and 43 to
46 levels.

.. csv-table:: Watched paths (``make synth``, commit 97b26ff)
   :header: "path", "start point", "end point", "slack (ps)", "levels"

   "wakeup-select, integer queues", "``u_fp_sched.u_core.divider_busy_q``", "``u_int_sched_a.u_core.ready_q[85]``", "-75.9", "37"
   "wakeup-select, FP queue", "``u_fp_sched.u_core.divider_busy_q``", "``u_fp_sched.u_core.ready_q[27]``", "-22.7", "39"
   "wakeup-select, memory queue", "``u_fp_sched.u_core.divider_busy_q``", "``u_mem_sched.u_core.ready_q[55]``", "-95.6", "36"
   "CAM lookup, integer map", "``u_rename.u_int_cam.entry_name[1263]``", "``u_rename.rn2_int_tag[51]``", "+1,352.8", "17"
   "CAM lookup, FP map", "``u_rename.u_fp_cam.entry_name[920]``", "``u_rename.rn2_fp_tag[40]``", "+1,378.7", "17"
   "writeback to operand", "``wb[848]``", "``u_regread.iss_q[2281]``", "+713.8", "6"

.. csv-table:: Worst path into each unit (``make synth``, commit 97b26ff)
   :header: "unit", "start point", "end point", "slack (ps)", "levels"

   "``u_checkpoint_store``", "``fe_count[2]``", "``u_checkpoint_store.ckpt_rob_q[12]``", "-206.6", "47"
   "``u_commit_stage``", "``u_rob.row_q[36]``", "``u_commit_stage.cm_q[563]``", "-13.5", "45"
   "``u_ctrl_apb``", "``rst_n``", "``u_ctrl_apb.cap_int_reg[5]``", "+1,029.1", "21"
   "``u_dispatch``", "``fe_count[0]``", "``u_dispatch.u_alloc.grant_sq_q[9]``", "-53.2", "41"
   "``u_flush_ctrl``", "``wb[218]``", "``u_flush_ctrl.kill_q[23]``", "+194.6", "11"
   "``u_fp_free_list``", "``u_thread_select.source_q[11]``", "``u_fp_free_list.inflight_q[68]``", "-25.1", "36"
   "``u_fp_sched``", "``u_fp_sched.u_core.divider_busy_q``", "``u_fp_sched.u_core.mask_q[505]``", "-143.6", "40"
   "``u_int_free_list``", "``u_thread_select.source_q[11]``", "``u_int_free_list.avail_q[246]``", "-6.8", "37"
   "``u_int_sched_a``", "``u_fp_sched.u_core.divider_busy_q``", "``u_int_sched_a.u_core.mask_q[108]``", "-146.2", "41"
   "``u_int_sched_b``", "``u_fp_sched.u_core.divider_busy_q``", "``u_int_sched_b.u_core.mask_q[558]``", "-128.8", "39"
   "``u_mem_sched``", "``u_fp_sched.u_core.divider_busy_q``", "``u_mem_sched.u_core.mask_q[25]``", "-188.0", "42"
   "``u_perf_counters``", "``fe_count[0]``", "``u_perf_counters.renamed_q[1]``", "+272.3", "39"
   "``u_regread``", "``wb[2067]``", "``u_regread.late_valid_q[0]``", "+319.9", "12"
   "``u_rename``", "``u_rename.rn2_slot[1013]``", "``u_rename.u_int_cam.entry_valid[248]``", "+804.0", "27"
   "``u_rob``", "``u_rob.row_q[36]``", "``u_rob.u_report.cm_report[572]``", "-71.5", "47"
   "``u_thread_select``", "``u_flush_ctrl.ckpt_q[15]``", "``u_thread_select.u_limits.regain_base_q[109]``", "-296.7", "44"

The paths left for the RTL at full size are:

- the flush controller's checkpoint registers into thread select's
  recovery pool base (up to -296.7 ps, 44 levels)
- ``fe_count`` into the checkpoint store's group index, which is still
  written in the TS cycle with its enable from the take (-206.6 ps), and
  into dispatch's store id reservation (-53.2 ps)
- the queues' shadow mask registers (-128.8 to -188.0 ps) and the
  wakeup-select loops (-22.7 to -95.6 ps)
- the reorder buffer's slot assembly into the commit report registers
  (-71.5 ps), and the commit register and the free lists (-6.8 to
  -25.1 ps)

Reduced build synthesis
~~~~~~~~~~~~~~~~~~~~~~~

``make pnr-synth`` was last run on commit 6d048af, before the second timing
pass, in 1,232 s. It gave 857,612 cells, 74,119 registers and
111,936.1 um2.

.. csv-table:: Paths of the reduced build (``make pnr-synth``, commit 6d048af)
   :header: "path", "slack (ps)"

   "``u_rob.win_q`` to the ``st_release`` outputs, 38 to 40 levels (worst)", "-188 to -217.8"
   "into the checkpoint store, from a queue free count", "-100.2"
   "into the FP free list, from thread select's ``source_q``", "-99.1"
   "into the four queues, from the memory queue's cancel flops through the kill compare", "-32.2 to -52.3"
   "into thread select's ``deduct_q``, from a queue free count", "-33.6"
   "into the reorder buffer's own registers", "+68.6"
   "into dispatch", "+86.9"
   "into the counters", "+289.4"
   "into the flush controller", "+361.2"
   "wakeup-select, integer queues", "-2.7"
   "wakeup-select, FP queue", "-20.9"
   "wakeup-select, memory queue", "+63.9"
   "CAM lookup, integer and FP map", "+1,522.2 and +1,585.1"
   "writeback to operand", "+711.0"

The paths to ``st_release`` leave 700 ps of output delay behind them. The
wakeup-select loops sit within 21 ps of the clock, and their slack moves
by more than that between runs of nearly equal logic.

``make pnr-synth-units`` (``UNITS_SYNTH=whole``) ran on commit 29eda61 with
four threads in 668 s, at a peak of 1.7 GB, and kept all fifteen unit
instances. Its worst setup slack is -729.4 ps, from the memory queue's
cancel flops into dispatch and the other queues, because no logic moves
across the kept units. The flat synthesis stays the measure of the paths
between units.

Layout
~~~~~~

``make pnr`` has not run end to end. Its steps were run one at a time on
the RTL of commit 29eda61, before the second timing pass: ``make
pnr-synth-units``, ``make pnr-layout-units`` with two layouts at a time,
the check of each routed module as soon as its instances were routed (the
rules of ``make pnr-equivalence-routed``), and ``make pnr-report``. The
reorder buffer (210,428 cells in synthesis) was stopped in clock tree
synthesis after 1,020 s at a peak of 3,062 MB, to end the runs in time,
and register read (262,223 cells) was not started.

.. _unit layout table:

.. csv-table:: Unit layouts of the reduced build (``make pnr`` steps, commit 29eda61)
   :header: "unit", "cells", "area (um2)", "utilization (%)", "setup WC / BC (ps)", "hold WC / BC (ps)", "setup at registers, WC (ps)", "DRC markers", "routed nets", "equivalence", "run time (s)", "peak memory (MB)"

   "``u_checkpoint_store``", "69,304", "7,735.3", "86.5", "-970.2 / -639.6", "+27.5 / +8.5", "+165.7", "0", "70,175 of 70,175", "proved", "571", "928"
   "``u_ctrl_apb``", "1,184", "111.3", "8.7", "+125.3 / +387.9", "+49.0 / +6.7", "+656.0", "0", "1,245 of 1,245", "proved", "105", "335"
   "``u_dispatch``", "86,603", "9,326.0", "37.0", "-1,544.3 / -883.2", "+31.0 / -0.6", "-508.1", "0", "88,469 of 88,469", "proved", "1,396", "2,313"
   "``u_flush_ctrl``", "6,762", "685.2", "15.8", "+27.4 / +517.7", "+26.2 / +6.7", "+27.4", "0", "7,330 of 7,330", "proved", "117", "409"
   "``u_fp_free_list``", "26,274", "2,935.4", "64.7", "+113.8 / +739.4", "+62.3 / +10.1", "+113.8", "0", "26,583 of 26,583", "proved", "227", "531"
   "``u_fp_sched``", "65,109", "7,666.4", "75.0", "-1,162.7 / -711.6", "+40.9 / +1.0", "-84.3", "0", "66,719 of 66,719", "proved", "790", "1,045"
   "``u_int_free_list``", "30,080", "3,512.9", "65.9", "+107.6 / +733.9", "+67.7 / +9.3", "+107.6", "0", "30,420 of 30,420", "proved", "352", "579"
   "``u_int_sched_a``", "65,299", "7,684.0", "75.2", "-1,186.7 / -724.0", "+35.1 / +2.1", "-79.3", "0", "66,919 of 66,919", "proved", "678", "1,043"
   "``u_int_sched_b``", "64,579", "7,645.5", "74.8", "-1,187.3 / -732.3", "+41.2 / +8.6", "-78.1", "0", "66,184 of 66,184", "proved", "579", "1,038"
   "``u_mem_sched``", "53,852", "6,349.3", "72.3", "-1,450.0 / -864.8", "+41.8 / +2.7", "-247.9", "0", "54,909 of 54,909", "proved", "628", "973"
   "``u_perf_counters``", "13,120", "1,446.2", "85.4", "-851.2 / -539.3", "+34.9 / +8.7", "-420.2", "0", "13,214 of 13,214", "proved", "189", "421"
   "``u_regread``", "not started", "-", "-", "-", "-", "-", "-", "-", "not run", "-", "-"
   "``u_rename``", "107,070", "12,008.7", "66.8", "-959.2 / -599.4", "+27.3 / +5.4", "+132.6", "0", "108,928 of 108,928", "proved", "1,554", "1,875"
   "``u_rob``", "stopped in clock tree synthesis after 1,020 s, 3,062 MB", "-", "-", "-", "-", "-", "-", "-", "not run", "-", "-"
   "``u_thread_select``", "45,547", "5,050.9", "57.4", "-2,010.0 / -1,118.5", "+5.8 / +3.6", "-924.4", "0", "48,900 of 48,900", "proved", "355", "755"

Cells and area are those of the routed unit without fill and tap cells.
The setup and hold columns give the worst slack of the unit at each
corner. The column of setup at the registers leaves out the paths from an
input to an output of the unit. The equivalence column is the check of the
routed module in its place in the engine, and ``kv_free_list`` and
``kv_int_sched`` are proved once for both of their instances. The glue
(44 cells) was proved as well. The checks took 7 to 498 s each (dispatch
the longest) and at most 1.2 GB.

- Every finished unit meets hold at both corners except dispatch, whose
  ``credit`` outputs miss hold at BC by up to 0.6 ps.
- The setup misses at both corners are on paths from an input to an output
  of the unit, which the single budget entry cannot meet (Constraints). The
  worst of them are listed below.
- At the registers, setup at WC is missed by thread select, dispatch, the
  counters, the memory queue and the integer and FP queues. Where such a
  path starts at an input from another unit, it also depends on the
  budget. Every finished unit meets setup at its registers at BC.
- Hold buffers are most of each unit's growth, because the 100 ps clock
  uncertainty also applies to hold and many paths between registers inside
  a unit are shorter than that at BC. Hold repair found 6,135 failing
  endpoints in the checkpoint store, which grew from 30,709 cells in
  synthesis to 69,304. The queues grew from about 36,700 to about 65,000.

.. csv-table:: Worst paths through a unit (``make pnr`` steps, commit 29eda61)
   :header: "unit", "from", "to"

   "checkpoint store", "``flush.kill``", "the map restore values"
   "dispatch", "the memory queue's ``port_occ``", "the queue write entries"
   "integer and FP queues", "the cancel mask", "the selected micro-op"
   "memory queue", "``flush.kill``", "the selected micro-op"
   "counters", "the APB read address", "the read data"
   "thread select", "the queue free counts", "the checkpoint allocation state"
   "rename", "thread select's slots", "the free lists' pop counts"

Unit proofs
~~~~~~~~~~~

``make pnr-equivalence-units UNITS_SYNTH=apart`` ran on the RTL of commit
c3e5c03 with two checks at a time. Every check ended with a proof, in
2,586 s of wall time for the unit checks with their synthesis. The per-run
glue checks (``unit/glue``, 44 cells each) were run on the same synthesis
results and proved in 5 to 12 s each, under 250 MB.

.. csv-table:: Unit proofs of the reduced build (``make pnr-equivalence-units UNITS_SYNTH=apart``, commit c3e5c03)
   :header: "check", "instance", "cells", "result", "check (s)", "peak memory (MB)", "synthesis (s)"

   "``glue``", "``kv_engine``", "44", "proved", "17", "199", "9"
   "``kv_checkpoint_store``", "``u_checkpoint_store``", "31,306", "proved", "74", "466", "68"
   "``kv_ctrl_apb``", "``u_ctrl_apb``", "492", "proved", "12", "311", "6"
   "``kv_dispatch``", "``u_dispatch``", "69,769", "proved", "338", "1,126", "170"
   "``kv_flush_ctrl``", "``u_flush_ctrl``", "1,586", "proved", "5", "224", "6"
   "``kv_fp_sched``", "``u_fp_sched``", "39,921", "proved", "168", "606", "81"
   "``kv_free_list``", "``u_int_free_list``, ``u_fp_free_list``", "22,588 and 18,437", "proved", "66", "513", "59"
   "``kv_int_sched``", "``u_int_sched_a``, ``u_int_sched_b``", "40,192 and 38,795", "proved", "332", "703", "188"
   "``kv_mem_sched``", "``u_mem_sched``", "34,374", "proved", "153", "607", "156"
   "``kv_perf_counters``", "``u_perf_counters``", "6,177", "proved", "7", "228", "7"
   "``kv_regread``", "``u_regread``", "260,866", "proved", "981", "2,649", "408"
   "``kv_rename``", "``u_rename``", "72,314", "proved", "68", "582", "95"
   "``kv_rob``", "``u_rob``", "161,107", "proved", "470", "1,262", "393"
   "``kv_thread_select``", "``u_thread_select``", "33,604", "proved", "580", "1,205", "143"

The cells are those of the unit's module in the netlist, and those of the
glue are the engine's own module. Together they make 831,572 cells.

The joined netlist of that run was checked again by the checks of whole
mode, with ``UNITS_SYNTH=whole`` and ``UNITS_DIR`` on the command line
pointing at a folder that held it. All 14 checks were proved, in 1,571 s of
check time together, the longest being ``kv_regread`` (499 s, 2,636 MB).

Both kinds of check were also run on copies with a fault planted by hand
(an AND turned into an OR inside ``kv_flush_ctrl``, and the reset pin of
``u_rob`` fed from the clock in the glue), and both ended with exit 1.

Not run
-------

- ``make pnr`` end to end, on any commit.
- The layouts of the reorder buffer and register read.
- ``make pnr-synth``, ``make gls``, ``make pnr-equivalence-units`` and the
  unit layouts on the RTL of the second timing pass (97b26ff and later).
- ``make synth`` on the present RTL (b42df80), which adds the registered
  APB response.
- The checks of whole mode on the netlist of ``make pnr-synth-units`` of
  commit 29eda61.
- Any routed run of the wires and hold between units.
