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
     - flat synthesis at the slow corner, reports in ``build/impl/synth``,
       failing on negative slack
   * - ``make pnr-synth``
     - reduced (``rtl/kv_engine_pnr.f``)
     - flat synthesis at the slow corner, reports and the netlist of
       ``make gls`` in ``build/impl/pnr``, failing on negative slack
   * - ``make pnr``
     - reduced
     - synthesis with the units of ``kv_engine`` kept as modules, the
       budget between units, layout of every unit with ``syn/config.mk``
       and ``syn/kv_unit.sdc``, the equivalence check of every routed unit
       in its place in the engine, then ``make pnr-synth`` and ``make
       gls``, and the table of results, in ``build/impl/units``
   * - ``make pnr-equivalence-units``
     - reduced
     - the same synthesis, then the equivalence check of each synthesized
       unit in its place
   * - ``make boundary-rtl``
     - reduced
     - the boundary rule on the elaborated RTL, in minutes, in
       ``build/impl/boundary/rtl``
   * - ``make pnr-boundary``
     - reduced
     - the boundary rule on the synthesis that keeps the units, in
       ``build/impl/boundary/cells``
   * - ``make pnr-units-timing``
     - reduced
     - each unit's module synthesized again with the port delays of its
       layout, in ``build/impl/units/timing``
   * - ``make gls``
     - reduced
     - the netlist of ``make pnr-synth`` in simulation from unknown state
       (``doc/verification.rst``, Gate-level runs)

The steps of ``make pnr`` can be run one at a time as ``make
pnr-synth-units``, ``make pnr-budget``, ``make pnr-layout-units``, ``make
pnr-equivalence-routed``, ``make pnr-synth``, ``make gls`` and ``make
pnr-report``. ``make pnr-layout-unit
UNIT=u_rob`` lays out a single unit instance, and ``make pnr-budget``
runs the boundary check on that synthesis and derives the budget between
units from it (Constraints). ``make pnr`` runs the budget before the
layouts, which read their port delays from it. None of these targets is
in CI.

A target passes only on a complete result:

- ``make synth`` and ``make pnr-synth`` fail if a figure, the ten worst
  paths or a watched path is missing from the summary, if the SDC reader
  skipped a line, or if the setup slack is negative.
- ``make boundary-rtl`` and ``make pnr-boundary`` fail on any crossing
  that breaks the boundary rule, on a cell or statement that the check
  does not know, and on a combinational loop.
- ``make pnr-budget`` fails if the boundary check fails or a crossing bit's
  share leaves either side less than its floor.
- ``make pnr-units-timing`` fails if a unit has negative setup slack, no
  timed path or no result, or if the SDC reader skipped a line.
- ``make pnr`` fails unless every unit has its sign-off figures, every net
  of every unit is routed, the router leaves no DRC marker, setup and hold
  slack are not negative at WC and BC, and every routed unit and the
  engine's own logic end their equivalence checks with a proof. A corner
  whose worst slack shows no timed path fails too. A layout or check that
  stops early leaves its row of the table unfinished, which fails the
  target. A failed unit does not stop the others.
- ``make pnr`` also fails if the budget does not fit, that is if
  ``budget.txt`` is missing or lists a miss, or the budget step left no
  exit status or a non-zero one. The layouts still run with such a budget.
  The report shows the boundary check's result but does not count it,
  because ``make pnr-budget`` already fails on it.
- ``make pnr`` then runs the flat synthesis of the reduced build and the
  gate-level runs on its netlist, and fails if either fails. The flat
  synthesis times the paths between units and the engine's own logic,
  which no unit layout holds.
- A unit is laid out again when its netlist, its port delays, the layout
  settings of ``syn/`` or the repair hook change.
- ``make pnr`` synthesizes from a copy of ``rtl/`` taken at its start, and
  the references of the equivalence checks are written from the same copy.
  It reuses an existing synthesis only if that copy equals ``rtl/`` and
  the netlist is newer than the engine's constraints and the synthesis
  script.

Both flat syntheses report the worst path of each watched path in their
``summary.txt`` (``watch_<name>``). A pattern that matches nothing leaves
the path missing, which fails the target.

.. list-table:: Watched paths
   :header-rows: 1

   * - name
     - from
     - to
   * - ``select_int``
     - registers of the integer queues
     - their ready bits
   * - ``select_int_cross``
     - registers of integer queue A
     - the ready bits of queue B
   * - ``select_fp``, ``select_mem``
     - any start point
     - the ready bits of the FP and memory queues
   * - ``fp_wake``
     - registers of the FP queue
     - the ready bits of the integer and memory queues
   * - ``mask_int``, ``mask_fp``, ``mask_mem``
     - any start point
     - the shadow masks of each queue
   * - ``cam_int``, ``cam_fp``
     - the CAM entries of the integer and FP maps
     - any end point
   * - ``wb_operand``
     - the writeback inputs (``wb*``)
     - the issue flops of register read
   * - ``rn1_keys``
     - the front end's offers (``fe_uop``, ``fe_count``) and the registers
       of thread select
     - the RN1 lookup keys of thread select (``u_rn1.key_q``)

The reduced build is laid out and proved unit by unit, not as one block.
A layout of the whole block takes hours in most of the machine's memory
and leaves hold failing at the input flops by about the clock tree's
latency, and a flat equivalence check of its routed netlist gives no
answer.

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
reduced sizes above 40,000 cells. The reduced build is far larger
(Results), so it is laid out unit by unit.

Unit layout
-----------

Each unit instance of ``kv_engine`` (the ``u_*`` instances) is laid out
alone. Its netlist is its module from the synthesis that keeps every unit,
with the ports that synthesis gives it, so no wrapper is written. An
interface port becomes one port for each member of its modport
(``cfg.mode``). ``kv_free_list`` has two instances with other
parameters, and each instance is its own module and its own layout. The
two integer queues, the memory queue with its replay controller and the
FP queue are one module, ``kv_sched_cluster`` (``u_sched_cluster``), and
one layout, so the wakeup-select loop, the cancel and the tag broadcast
between queues are timed inside it with their real wires. Thread select,
rename, the two free lists and the checkpoint store are likewise one
module, ``kv_rename_cluster`` (``u_rename_cluster``), and one layout, so
the map restore, the regains and the checkpoint reservations stay inside
it. Register read is a layout unit like the others. The units are taken
from the engine's text, so no file of the flow names a queue or a unit of
a cluster.

- ``syn/config.mk`` serves every unit. ``UNIT`` names the instance, and the
  make include passes the kept module and its netlist.
- Pins go on M4 and M6 at the left and right edges and on M5 and M7 at the
  top and bottom, because several units have more port bits than one layer
  of their core's edge can hold.
- Core utilization is 50% and placement density 0.60. The rename
  cluster, whose cells far outnumber the pins of thread select's
  front-end ports, takes the default. The small units get a fixed die,
  because their pins need more edge than their cells give a core: 40 um
  for the control registers, 70 um for the flush controller and the
  commit register, and 140 um for dispatch, whose 3,860 pins need about
  494 um of edge.
- Register read is placed at 20% with a density of 0.30, and its global
  placement is routability-driven. Its read muxes over the register files
  need far more wire than its cells suggest, and at 50% global routing
  found 95% of its die over capacity.
- Global placement of the other units is neither timing- nor
  routability-driven, to keep the large units within their share of time
  and memory.
- Hold is repaired with a margin of 10 ps before routing. After the
  clock tree a second hold repair may add up to
  as many buffers as the unit has cells, in up to three passes
  (``syn/repair_hold.tcl``). Every port bit needs its own hold delay, and
  the small units have more port bits than cells.
- That second hold repair may take setup slack. On an output launched from
  a register with an early share, the setup window at WC and the hold
  window at BC overlap, so hold can be met there only at the cost of
  setup. A hold miss cannot be recovered by a slower clock, so setup
  carries the miss instead.
- Setup repair works on the worst 5% of the failing endpoints
  (``TNS_END_PERCENT``). A repair of all of them after the clock tree
  spends most of that stage on ports whose chains already miss in
  synthesis. The worst path of every unit is repaired.
- Hold and setup are repaired again after global routing, on the
  estimate of the routed wires. Without that repair two outputs of the
  scheduler cluster lost 23 ps of hold at BC to routing and missed by
  3.5 ps.
- Every unit is repaired once more for setup and hold on its detailed
  routes, with extracted wires and 5 ps in hand, before the filler cells
  go in (``tools/routed_repair.tcl``). Before routing, the slack of
  register read's port paths was estimated 20 to 54 ps off, because its
  clock tree and its long port wires were timed on estimated wires. Its
  select inputs arrive up to 2,500 ps into the cycle and still need hold
  buffers, and registered outputs with an early share must hold for
  100 ps at BC, so these paths have no room for such an error. The
  repair on routed wires also mends the hold that routing takes, which a
  margin of 20 ps before routing used to cover, and that margin left a
  kill output of the flush controller 0.6 ps short of setup at WC. The
  DRC report is written again from the final wires.
- ``syn/signoff.tcl`` writes the figures of each unit after the final
  extraction: cells and area without fill and tap cells, utilization,
  worst and total slack for setup and hold at each corner, the signal nets
  with two pins or more and how many of them have a wire, and the router's
  DRC markers.

Two units are laid out at a time by default (``LAYOUT_JOBS``), the
largest first. A unit of more than 200,000 cells in the synthesis that
keeps the units (``LAYOUT_LARGE``) is laid out one at a time beside them
with two threads (``LAYOUT_LARGE_THREADS``), because detailed routing
needs less memory with fewer threads. Register read and the scheduler
cluster (261,444 and 206,474 cells on commit 1731dc6) are such units. Each layout runs under a cap of 8 GB on the sum of its processes
(``LAYOUT_CAP_MB``, ``syn/run_capped.py``) and is stopped past it.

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
The library's slew limit of 320 ps is also set on the design, because
synthesis builds buffer trees for wide nets only under a limit on the
design. Without it, registers and decodes with 25 to 40 loads were left
on one small cell, and the full-size synthesis missed the clock on them.

.. list-table::
   :header-rows: 1

   * - ports
     - input delay max / min (ps)
     - output delay max / min (ps)
   * - ``rst_n`` and the other inputs (front end offer, LSU events, APB, trap vectors, ``irq``)
     - 500 / 50
     -
   * - ``wb*`` (writeback buses)
     - 1,700 / 50
     -
   * - all outputs
     -
     - 700 / -50

Every output drives 2 fF. The writeback buses arrive late because their
results are computed in the same cycle from the issue flops, which leaves
only the bypass multiplexer and the register file write behind them.

Units
~~~~~

``syn/kv_unit.sdc`` constrains every unit with the same clock and 100 ps of
setup uncertainty. Hold checks within a unit use 30 ps, because clock
jitter does not enter a check between launch and capture on the same edge,
and after clock tree synthesis the skew is in the propagated clock. Each
port gets a maximum and a minimum delay from a table of the unit's ports,
which ``tools/unit_netlist.py ports`` writes from the engine module of the
synthesized netlist. The table names, for each port, the engine ports and
the ports of other units at its other end, followed through the engine's
own gates.

- A port that meets an engine port takes that port's delays from the table
  above.
- A bit between units takes its delay from the budget (Budget table). Each
  bit that crosses has one share, the time after the clock by which the
  driving unit's output has settled, and a wire allowance of 150 ps after
  it. The driving unit's output delay is the period less the share, and
  the loading unit's input delay is the share plus the wire allowance.
  Both sides of a crossing therefore split the cycle the same way, with
  the wire allowance between them. ``make pnr-budget`` writes these delays
  for each unit as runs of bits, and the SDC reads them (``UNIT_DELAYS``).
- A bit with several other ends takes the largest maximum and the smallest
  minimum of them. A bit with no path of the engine through it (a
  constant input, an open output, or a bit whose other end reaches
  nothing) gets the whole cycle as its maximum delay (0 ps) and the
  minimum delay of a bit between units.
- For hold, an output between units must not change before 100 ps after
  its clock, and the loading unit's input delay assumes exactly that. Hold
  at the ports is still judged with the full 100 ps of uncertainty,
  because the unit at the other end has its own clock tree, so every
  minimum port delay is lowered by the 70 ps that the clock's hold
  uncertainty leaves out.
- Every output drives 2 fF.

.. list-table:: Minimum port delays (``syn/kv_unit.sdc``)
   :header-rows: 1

   * - port
     - input delay min (ps)
     - output delay min (ps)
   * - engine port
     - -20
     - -120
   * - port between units
     - 30
     - -70

Every port delay counts from the clock's arrival at one register of the
unit (``-reference_pin``), not from the clock's edge at the clock port.
Before the clock tree that arrival is ideal, and after it the arrival is
the tree's latency at that register at each corner, so hold at the ports is
judged against the unit's own tree at WC and BC. The first register of the
unit is taken, and the spread of the tree within a unit is left to hold
repair.

Boundary rule
~~~~~~~~~~~~~

A path between units has logic on one side of the boundary only. It
either leaves a register of the driving unit with at most a mask or a mux
with a flopped select behind it, or it ends at a register of the loading
unit with at most such a mask or mux before it. No path crosses two
boundaries in one cycle. ``syn/boundary.py`` checks this on the engine
with every unit kept as a module:

- For every port bit of every unit it finds the deepest logic between the
  bit and the unit's registers, and for every output the inputs that reach
  it without a register.
- A crossing fails when the driving side (the driving unit and any logic
  of the engine's own) and the loading side both exceed the allowance.
  An output reached from an input of its unit, with other units or engine
  ports at both ends, fails as a path across two boundaries.
- Buffers and inverters count nothing. A register, a latch or a memory
  ends a path, and an asynchronous memory read counts one level for each
  address bit.
- The check fails on a cell or netlist statement it does not know, on a
  combinational loop, and on a unit instance of the engine's text that is
  not kept as a module.

.. list-table::
   :header-rows: 1

   * - check
     - input
     - depth counted in
     - allowance
   * - ``make pnr-boundary``
     - the synthesis that keeps the units
     - library cells
     - 3
   * - ``make boundary-rtl``
     - the RTL of the reduced build, elaborated with the units kept and
       flattened below them
     - two-input gates, from each word-level cell's width
     - 2

The allowance is a mask or a four-way mux on a flopped select, the widest
mux the rule means (one input per thread). In the RTL that is two levels of
2:1 muxes, and in library cells a select decode, an AND-OR and an OR. A
mask and a 2:1 mux together also fit, which the rule does not allow, so a
pass is necessary but not sufficient. In the RTL check a comparison or sum
counts its tree over the operand width, two more for a carry, and a
one-hot mux the levels of a tree over its cases, so its figures are
estimates. The synthesis check is the one that counts.

Two paths are exempt (``syn/boundary_exceptions.json``):

.. list-table::
   :header-rows: 1

   * - path
     - reason
   * - ``fe_uop`` and ``fe_count`` through thread select in the rename
       cluster to ``fe_take``
     - the one input-to-output path of the engine
   * - ``flush.kill`` of the flush controller through a queue to the valid
       bit of each issued micro-op into register read
     - a pick killed in its select cycle leaves with its valid cleared by
       the kill mask

The exemption of the issue ports covers only the valid bit, the top bit of
each ``sel_uop_t``, whose width the check reads from the RTL. Every queue
masks the kill last on that bit. The memory queue's read budget and store
turn take the pick before the kill, so only the budget's mask follows the
grant there. The report (``boundary.txt``) lists the crossings with logic
on both sides by pair of units, with the ports, the depth on each side and
the bits, then the paths across two boundaries by the unit they pass, then
the exempt paths.

Budget table
~~~~~~~~~~~~

Under the boundary rule every crossing has its logic on one side, so its
share follows from that side. ``make pnr-budget`` runs the boundary check
on the synthesis that keeps the units and times that synthesis with
``syn/kv_engine.sdc`` alone (``syn/budget.tcl``), which gives the arrival
and required time of every unit port bit. Then for each bit that crosses
(``tools/unit_netlist.py budget``):

- An output launched from a register, within the allowance and reached
  from no input, has an early share: its arrival, plus a floor of 150 ps
  for the ports, buffers and wire that its layout adds, plus 240 ps for
  its hold buffers. An output must not change for 100 ps at BC, and the
  kit's buffers are up to 2.4 times slower at SS than at FF, so those
  buffers take up to 240 ps at WC.
- Any other crossing bit must end at a register of the loading unit and
  has a late share: its required time at the loading unit, less the floor
  and the wire allowance.
- A crossing with logic on both sides gets the late share and fails the
  target.
- Shares are rounded outwards to 10 ps. A share fails the target if it
  leaves the driving unit less than its floor after its arrival, or the
  loading unit less than its floor before its required time.

A port whose bits are of both kinds is split into rows, one per run of
bits with the same kind and share. ``budget.txt`` gives each row the
driving and loading port and bits, the kind, the share and its reason
(the depth, and the arrival or required time it came from).
``budget/delays`` holds the port delays of every unit. Nothing of the
table is written by hand, so it follows the RTL of the synthesis it was
taken from. The wire allowance (150 ps), floor (150 ps) and hold room
(240 ps) are set in ``tools/impl.mk``.

Unit timing before layout
~~~~~~~~~~~~~~~~~~~~~~~~~

Before a unit is laid out, its module from the synthesis of the engine is
synthesized again alone with the port delays of its layout
(``syn/kv_unit.sdc`` and the budget's tables) and must meet the clock
(``make pnr-units-timing``). Two units run at a time with two threads
each. By default the modules come from the synthesis that keeps every
unit. With ``UNITS_SYNTH=apart`` each comes from the engine run that kept
that unit and boxed the others (``make pnr-equivalence-units
UNITS_SYNTH=apart``, which also joins the netlist that ``make pnr-budget``
times). The clock is ideal here, so the port delays count from its edge.
``units.txt`` lists each unit's worst and total slack, cells and run time.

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
  boxed. That logic is the wiring of the interfaces, the reset masks of
  the outputs and the kill mask of the issue valids.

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

The RTL is that of commit e003867, unchanged since. ``make synth`` ran
from a clean checkout of commit 56ef519 and ``make pnr`` from one of
commit 1731dc6, both plain, on 8 cores. The commits between them change
only the layout settings and the repair hook, which ``make synth`` does
not read, and the commits after 1731dc6 change only documents, tool notes
and comments. Both targets pass. The full-size build meets 2,778 ps in its
synthesis timing with +40.4 ps, the reduced build meets it in its own with
+71.6 ps, every unit of the reduced build is routed with no DRC marker,
meets setup and hold at WC and BC and is proved equal to its RTL, the
budget between units fits, and the gate-level runs pass. ``make pnr`` took
81 minutes, with a ``.ci/run`` of the same commit beside it for most of
that time.

Both syntheses write the worst setup slack of three path groups to their
summary: register to register (``wns_reg_ps``), from an input
(``wns_in_ps``) and to an output (``wns_out_ps``).

Product build
~~~~~~~~~~~~~

.. list-table:: Product build (``make synth``, commit 56ef519)
   :header-rows: 1

   * - figure
     - value
   * - worst setup slack
     - +40.4 ps (total 0 ps)
   * - worst slack by group
     - register to register +83.2 ps, from an input +40.4 ps, to an
       output +51.6 ps
   * - size
     - 1,669,640 cells, 156,022 registers, 223,364.1 um2
   * - worst setup slack of the layout estimate
     - +58 ps, from a writeback input to the reorder buffer's head events
   * - worst path
     - ``fe_uop`` through thread select's fit to its stall cause register
       (``second_cause_q``), 33 levels
   * - run time
     - 495 s

The worst path to an output runs from ``fe_uop`` to ``fe_take`` with
+51.6 ps, and the worst between registers from the replay controller's
cancel to a shadow mask of integer queue B with +83.2 ps. The same RTL
missed by 36.7 ps before the slew limit was set on the design
(Constraints, Engine).

Reduced build
~~~~~~~~~~~~~

.. list-table:: Reduced build (``make pnr-synth``, run by ``make pnr`` on commit 1731dc6)
   :header-rows: 1

   * - figure
     - value
   * - worst setup slack
     - +71.6 ps (total 0 ps)
   * - worst slack by group
     - register to register +253.1 ps, from an input +71.6 ps, to
       an output +73.0 ps
   * - size
     - 787,901 cells, 76,457 registers, 104,552.9 um2
   * - worst setup slack of the layout estimate
     - +64 ps, from a writeback input to the reorder buffer's head events
   * - worst path
     - ``fe_uop`` through thread select's fit to an RN1 position register (``pos_place_q``), 30 levels
   * - run time
     - 302 s

Watched paths
~~~~~~~~~~~~~

.. csv-table:: Watched paths (``make synth`` on commit 56ef519 and ``make pnr-synth`` on 1731dc6)
   :header: "path", "name", "product (ps)", "levels", "reduced (ps)", "levels"

   "wakeup-select, integer queues", "``select_int``", "+229.7", "35", "+485.8", "30"
   "wakeup-select, queue A into queue B", "``select_int_cross``", "+272.8", "35", "+485.8", "30"
   "wakeup-select, FP queue", "``select_fp``", "+256.6", "37", "+485.8", "30"
   "wakeup-select, memory queue", "``select_mem``", "+266.4", "35", "+548.7", "30"
   "FP queue wakeup into the other queues", "``fp_wake``", "+677.4", "28", "+926.8", "28"
   "shadow masks, integer queues", "``mask_int``", "+83.2", "40", "+461.4", "32"
   "shadow masks, FP queue", "``mask_fp``", "+84.5", "40", "+467.3", "32"
   "shadow masks, memory queue", "``mask_mem``", "+141.7", "37", "+443.9", "33"
   "CAM lookup, integer map", "``cam_int``", "+1,406.9", "16", "+1,551.8", "14"
   "CAM lookup, FP map", "``cam_fp``", "+1,355.4", "16", "+1,552.6", "13"
   "writeback to operand", "``wb_operand``", "+680.4", "7", "+704.2", "6"
   "RN1 key alignment", "``rn1_keys``", "+167.3", "31", "+229.7", "30"

Worst path per unit
~~~~~~~~~~~~~~~~~~~

.. csv-table:: Worst path ending in each unit (``make synth`` on commit 56ef519 and ``make pnr-synth`` on 1731dc6)
   :header: "unit", "product (ps)", "levels", "reduced (ps)", "levels"

   "``u_rename_cluster``", "+40.4", "33", "+71.6", "30"
   "``u_sched_cluster``", "+83.2", "40", "+416.4", "11"
   "``u_rob``", "+129.2", "17", "+188.4", "14"
   "``u_flush_ctrl``", "+156.4", "15", "+311.2", "11"
   "``u_dispatch``", "+311.2", "32", "+577.9", "21"
   "``u_perf_counters``", "+416.5", "42", "+445.9", "41"
   "``u_commit_stage``", "+464.3", "34", "+795.8", "23"
   "``u_regread``", "+591.7", "28", "+704.2", "6"
   "``u_ctrl_apb``", "+1,587.4", "10", "+1,391.3", "7"

The ``fe_take`` paths end at an output, not in a unit. The flat
synthesis moves the slack of a unit whose RTL did not change by 100 to
200 ps from one RTL change to the next (``doc/known_issues.rst``), so
these figures hold for this RTL and these constraints only.

Units kept
~~~~~~~~~~

``make pnr-synth-units`` in that run of ``make pnr`` gave 773,097 cells
and 78,445 registers. Its own worst slack, +16.7 ps, is not a target,
because the layouts and the flat syntheses time the chains between units.

.. csv-table:: Cells of the layout units in that synthesis
   :header: "unit", "cells"

   "``u_regread``", "261,444"
   "``u_sched_cluster``", "206,474"
   "``u_rename_cluster``", "177,064"
   "``u_rob``", "111,271"
   "``u_perf_counters``", "6,980"
   "``u_dispatch``", "5,422"
   "``u_flush_ctrl``", "1,644"
   "``u_commit_stage``", "1,422"
   "``u_ctrl_apb``", "504"

Boundary and budget
~~~~~~~~~~~~~~~~~~~

``make pnr-budget`` in the same run gave every one of the 5,470 crossing
bits that carry a path its share, and every share fits. The other 5,064
crossing bits are constant or load a bit that reaches nothing. The
boundary check that it runs fails with 12 port pairs, and the target
fails with it. ``make pnr`` reports that result but does not count it
(``doc/known_issues.rst``). No crossing keeps logic on both sides. Every
pair runs from a register of another unit into the rename cluster and
through thread select's fit to ``fe_take``, which the check counts as a
second boundary:

.. csv-table:: Paths across two boundaries (``make pnr-budget``, commit 1731dc6)
   :header: "from", "input of the rename cluster", "pairs", "depth in the cluster"

   "``u_dispatch``", "``credit.regain_rob``, ``regain_lq``, ``regain_sq``, ``regain_int``, ``regain_fp``", "5", "23"
   "``u_sched_cluster``", "``iq_a.regain``, ``iq_b.regain``, ``iq_fp.regain``, ``iq_mem.regain``", "4", "23"
   "``u_flush_ctrl``", "``flush.kill``", "1", "23"
   "``u_ctrl_apb``", "``cfg.active``, ``cfg.drain``", "2", "23"

The exempt paths (``syn/boundary_exceptions.json``) are those from
``fe_uop`` and ``fe_count`` to ``fe_take`` and the kill mask on the valid
bit of each issued micro-op.

Unit timing before layout
~~~~~~~~~~~~~~~~~~~~~~~~~

``make pnr-units-timing``, run after ``make pnr`` on the same build
folder of commit 1731dc6, fails for the scheduler cluster alone.

.. csv-table:: Unit synthesis with the port delays of the layout (``make pnr-units-timing``, commit 1731dc6)
   :header: "unit", "worst setup slack (ps)", "cells", "run time (s)"

   "``u_sched_cluster``", "-254.5", "206,458", "46"
   "``u_rename_cluster``", "+15.9", "177,074", "43"
   "``u_regread``", "+153.3", "261,444", "57"
   "``u_commit_stage``", "+156.1", "1,422", "1"
   "``u_perf_counters``", "+164.8", "6,980", "1"
   "``u_rob``", "+199.5", "111,294", "22"
   "``u_dispatch``", "+200.7", "5,422", "1"
   "``u_ctrl_apb``", "+262.3", "504", "0"
   "``u_flush_ctrl``", "+281.2", "1,644", "1"

The scheduler cluster's worst path runs from ``ds_in.slot`` through the
FP queue's allocation to its payload register (``store_q``), and its
routed layout meets setup (``doc/known_issues.rst``).

.. _unit layout table:

Layout
~~~~~~

Every unit was laid out by ``make pnr`` on commit 1731dc6 from the
netlist of its synthesis and the delays of its budget, the two large
units one at a time with two threads and the others two at a time with
four, and proved by its equivalence step, as was the engine's own logic
(glue). Every unit is routed with every net and no DRC marker and meets
setup and hold at WC and BC. The worst setup paths at WC of the
scheduler cluster (``perf.replay_miss``), the flush controller
(``flush.kill``) and register read (a ``sel_mem.uop`` input into its
register) are outputs launched from a register, or inputs that end at
one, whose hold buffers take most of their window.

.. csv-table:: Unit layouts of the reduced build (``make pnr``, commit 1731dc6)
   :header: "unit", "cells", "area (um2)", "utilization (%)", "setup WC / BC (ps)", "hold WC / BC (ps)", "DRC markers", "routed nets", "equivalence", "run time (s)", "peak memory (MB)"

   "``u_regread``", "378,954", "45,790.8", "25.4", "+6.5 / +87.9", "+33.0 / +7.3", "0", "381,173 of 381,173", "proved", "2,064", "7,379"
   "``u_sched_cluster``", "245,376", "31,146.8", "56.3", "+2.4 / +204.3", "+49.0 / +9.8", "0", "247,225 of 247,225", "proved", "1,489", "4,199"
   "``u_rename_cluster``", "217,835", "25,839.0", "57.7", "+50.7 / +220.6", "+49.3 / +8.7", "0", "221,570 of 221,570", "proved", "623", "3,225"
   "``u_rob``", "139,644", "17,866.7", "58.3", "+57.5 / +229.5", "+31.2 / +9.9", "0", "141,383 of 141,383", "proved", "397", "2,240"
   "``u_perf_counters``", "7,819", "998.5", "55.1", "+320.3 / +1,222.6", "+32.5 / +10.4", "0", "8,212 of 8,212", "proved", "71", "378"
   "``u_commit_stage``", "7,385", "731.4", "16.9", "+55.7 / +135.4", "+28.9 / +10.2", "0", "8,081 of 8,081", "proved", "65", "243"
   "``u_dispatch``", "7,116", "899.3", "4.9", "+81.5 / +243.0", "+32.1 / +9.3", "0", "7,685 of 7,685", "proved", "80", "395"
   "``u_flush_ctrl``", "6,545", "684.8", "15.8", "+7.6 / +218.1", "+23.9 / +9.3", "0", "7,131 of 7,131", "proved", "70", "375"
   "``u_ctrl_apb``", "1,247", "119.2", "9.3", "+49.1 / +232.0", "+64.2 / +8.2", "0", "1,275 of 1,275", "proved", "60", "222"

Cells and area are those of the routed unit without fill and tap cells.
The setup and hold columns give the worst slack of the unit at each
corner, and the paths from an input to an output of a unit are among them.
The checks took 347 s for the scheduler cluster, 274 s for the rename
cluster, 124 s for register read, 38 s for the reorder buffer and 5 s or
less for every other unit and for the engine's own logic (881 cells).

Gate-level runs
~~~~~~~~~~~~~~~

``make gls``, run by ``make pnr`` on commit 1731dc6, passed ``tb_xstart`` (the netlist leaves reset from X with every control output known) and ``tb_qsort`` on the netlist of ``make pnr-synth``.

Not run
~~~~~~~

- ``make pnr-equivalence-units``, the proofs of the synthesized units,
  and ``make boundary-rtl`` were not run on this RTL. The routed units are proved instead (above), and ``make
  pnr-budget`` runs the boundary check on the synthesized units.
- No routed run holds the wires between units, hold between units or a
  common clock tree (What the unit layouts leave out).
