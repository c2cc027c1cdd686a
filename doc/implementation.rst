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
     - synthesis with the units of ``kv_engine`` kept as modules, layout of
       every unit with ``syn/config.mk`` and ``syn/kv_unit.sdc``, the
       equivalence check of every routed unit in its place in the engine,
       and the table of results, all in ``build/impl/units``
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
pnr-synth-units``, ``make pnr-layout-units``, ``make
pnr-equivalence-routed`` and ``make pnr-report``. ``make pnr-layout-unit
UNIT=u_rob`` lays out a single unit instance, and ``make pnr-budget``
runs the boundary check on that synthesis and derives the budget between
units from it (Constraints). ``make pnr`` runs the budget before the
layouts, which read their port delays from it. None of these targets is
in CI.

A target passes only on a complete result:

- ``make synth`` fails if a figure, the ten worst paths or a watched path
  is missing from its summary, or if the setup slack is negative.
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
  engine's own logic end their equivalence checks with a proof. A layout
  or check that stops early leaves its row of the table unfinished, which
  fails the target. A failed unit does not stop the others.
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
- Hold is repaired with a margin of 20 ps, for the change from estimated
  to routed wires. After the clock tree a second hold repair may add up to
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
- ``syn/signoff.tcl`` writes the figures of each unit after the final
  extraction: cells and area without fill and tap cells, utilization,
  worst and total slack for setup and hold at each corner, the signal nets
  with two pins or more and how many of them have a wire, and the router's
  DRC markers.

Two units are laid out at a time by default (``LAYOUT_JOBS``), the
largest first. A unit of more than 200,000 cells in the synthesis that
keeps the units (``LAYOUT_LARGE``) is laid out one at a time beside them
with two threads (``LAYOUT_LARGE_THREADS``), because detailed routing
needs less memory with fewer threads. Register read is the only such
unit. Each layout runs under a cap of 8 GB on the sum of its processes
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
  minimum of them. A bit with no other end (a constant input or an open
  output) has no delay, because no path of the engine runs through it.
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

The present RTL is that of commit 5c68aaa. Both syntheses, the synthesis
that keeps the units, the budget and the layout and proof of the rename
cluster ran on it, with two or three tool threads and beside simulations.
The reduced build meets 2,778 ps in its own synthesis timing (+29.3 ps).
The full-size build misses it by 107.8 ps, on thread select's paths and
on one path of the flush controller, while its layout estimate meets it.
The rename cluster, the only layout unit whose RTL changed, was laid out
again and is proved equal to its RTL, and it misses setup at WC by
13.2 ps on its paths from an input to an output. The other seven laid-out
units keep their layouts of commit 8a6ae9b, whose RTL they still have.
Register read was not laid out again, so ``make pnr`` fails.

Both syntheses write the worst setup slack of three path groups to their
summary: register to register (``wns_reg_ps``), from an input
(``wns_in_ps``) and to an output (``wns_out_ps``).

Product build
~~~~~~~~~~~~~

.. list-table:: Product build (``make synth``, commit 5c68aaa)
   :header-rows: 1

   * - figure
     - value
   * - worst setup slack
     - -107.8 ps (total -7,914.4 ps)
   * - worst slack by group
     - register to register -83.0 ps, from an input -107.8 ps, to an
       output -98.8 ps
   * - size
     - 1,665,834 cells, 157,016 registers, 221,351.2 um2
   * - worst setup slack of the layout estimate
     - +51 ps, from a writeback input to the reorder buffer's head events
   * - worst path
     - ``fe_uop`` through the first offer's decode, the thread choice, the
       fit and the take selects into a pool deduction register
       (``pool_deduct_q``), 33 levels
   * - run time
     - 857 s

The ten worst paths all belong to thread select. They run from ``fe_uop``
into the deduction registers, and from a deduction register through the
fit to ``fe_take`` (-98.8 ps, 30 levels) or through the fit and the take
selects into another deduction register (-83.0 ps, 41 levels). The take
selects drive nets of 25 to 144 loads. The flush controller's worst path,
from a writeback input to ``redirect_q``, misses by 77.2 ps, although its
RTL has not changed.

Reduced build
~~~~~~~~~~~~~

.. list-table:: Reduced build (``make pnr-synth``, commit 5c68aaa)
   :header-rows: 1

   * - figure
     - value
   * - worst setup slack
     - +29.3 ps (total 0 ps)
   * - worst slack by group
     - register to register +29.3 ps, from an input +43.6 ps, to an
       output +30.3 ps
   * - size
     - 786,870 cells, 76,939 registers, 103,905.0 um2
   * - worst setup slack of the layout estimate
     - +11 ps, from the replay cancel to an integer queue's shadow mask
   * - worst path
     - the replay cancel (``cancel_q``) to an integer queue's shadow mask
       (``mask_q``), 32 levels
   * - run time
     - 167 s

Watched paths
~~~~~~~~~~~~~

.. csv-table:: Watched paths (``make synth`` and ``make pnr-synth``, commit 5c68aaa)
   :header: "path", "name", "product (ps)", "levels", "reduced (ps)", "levels"

   "wakeup-select, integer queues", "``select_int``", "+53.7", "23", "+307.2", "22"
   "wakeup-select, queue A into queue B", "``select_int_cross``", "+145.4", "33", "+453.8", "25"
   "wakeup-select, FP queue", "``select_fp``", "+135.0", "33", "+160.6", "29"
   "wakeup-select, memory queue", "``select_mem``", "+34.1", "34", "+168.8", "29"
   "FP queue wakeup into the other queues", "``fp_wake``", "+680.9", "25", "+997.7", "22"
   "shadow masks, integer queues", "``mask_int``", "+65.8", "36", "+29.3", "32"
   "shadow masks, FP queue", "``mask_fp``", "+70.3", "36", "+85.2", "32"
   "shadow masks, memory queue", "``mask_mem``", "+78.3", "36", "+41.6", "33"
   "CAM lookup, integer map", "``cam_int``", "+1,312.1", "17", "+1,398.6", "17"
   "CAM lookup, FP map", "``cam_fp``", "+1,264.2", "18", "+1,429.7", "16"
   "writeback to operand", "``wb_operand``", "+708.5", "5", "+699.5", "6"
   "RN1 key alignment", "``rn1_keys``", "+27.7", "39", "+180.9", "35"

Worst path per unit
~~~~~~~~~~~~~~~~~~~

.. csv-table:: Worst path ending in each unit (``make synth`` and ``make pnr-synth``, commit 5c68aaa)
   :header: "unit", "product (ps)", "levels", "reduced (ps)", "levels"

   "``u_rename_cluster``", "-107.8", "33", "+84.8", "32"
   "``u_flush_ctrl``", "-77.2", "16", "+258.4", "10"
   "``u_rob``", "+6.2", "16", "+115.3", "15"
   "``u_sched_cluster``", "+34.1", "34", "+29.3", "32"
   "``u_dispatch``", "+217.2", "34", "+577.9", "25"
   "``u_perf_counters``", "+305.2", "44", "+501.4", "41"
   "``u_regread``", "+403.8", "28", "+678.0", "26"
   "``u_commit_stage``", "+590.0", "25", "+813.3", "28"
   "``u_ctrl_apb``", "+1,558.7", "10", "+1,500.2", "8"

The margins are small. The flat synthesis can move a path by more than
100 ps when the RTL changes elsewhere, as the flush controller shows, so
these figures hold for this RTL only.

Units kept
~~~~~~~~~~

``make pnr-synth-units`` on commit 5c68aaa gave 762,585 cells and 78,934
registers. Its own worst slack, -153.2 ps, is that of chains between
units, which the flat syntheses and the layouts time, and it is not a
target.

.. csv-table:: Cells of each layout unit in that synthesis
   :header: "unit", "cells"

   "``u_regread``", "260,532"
   "``u_sched_cluster``", "192,441"
   "``u_rename_cluster``", "183,283"
   "``u_rob``", "110,099"
   "``u_perf_counters``", "6,978"
   "``u_dispatch``", "5,381"
   "``u_flush_ctrl``", "1,592"
   "``u_commit_stage``", "1,422"
   "``u_ctrl_apb``", "503"

Boundary and budget
~~~~~~~~~~~~~~~~~~~

``make pnr-budget`` on commit 5c68aaa ran the boundary check, which fails
with 12 port pairs, and the budget fails with it. No crossing keeps logic
on both sides. Every pair runs from a register of another unit into the
rename cluster and through thread select's fit to ``fe_take``, which the
check counts as a second boundary:

.. csv-table:: Paths across two boundaries (``make pnr-budget``, commit 5c68aaa)
   :header: "from", "input of the rename cluster", "pairs", "depth in the cluster"

   "``u_dispatch``", "``credit.regain_rob``, ``regain_lq``, ``regain_sq``, ``regain_int``, ``regain_fp``", "5", "32"
   "``u_sched_cluster``", "``iq_a.regain``, ``iq_b.regain``, ``iq_fp.regain``, ``iq_mem.regain``", "4", "32"
   "``u_flush_ctrl``", "``flush.kill``", "1", "32"
   "``u_ctrl_apb``", "``cfg.active``, ``cfg.drain``", "2", "32"

The exempt paths (``syn/boundary_exceptions.json``) are those from
``fe_uop`` and ``fe_count`` to ``fe_take`` and the kill mask on the valid
bit of each issued micro-op. The budget gives every crossing bit its
share, but two bits do not fit: two bits of the kill into the rename
cluster, which settle at 208 and 210 ps with an early share of 600 ps and
are needed at 568 and 572 ps. The layout of the rename cluster takes these
shares as its port delays (``doc/known_issues.rst``).

Unit timing before layout
~~~~~~~~~~~~~~~~~~~~~~~~~

``make pnr-units-timing`` was not run on this RTL (``doc/known_issues.rst``).

.. _unit layout table:

Layout
~~~~~~

The rename cluster was laid out on commit 5c68aaa from the netlist of
``make pnr-synth-units`` and the delays of ``make pnr-budget``, by its
``signoff.txt`` target of ``tools/impl.mk`` with three threads, and proved
by ``make pnr-equivalence-routed``, as was the engine's own logic (glue,
363 cells). It is routed with every net and no DRC marker, meets hold at
both corners and setup at BC, and misses setup at WC by 13.2 ps (total
-22.3 ps) on paths from an input to an output, the worst from
``flush.kill[9]`` to ``fe_take[3]``. That kill bit is one of the two whose
budget share does not fit (Boundary and budget). Its paths between
registers meet setup at WC by +0.9 ps. The other seven units other than
register read were laid out on commit 8a6ae9b in the same way, with two
layouts at a time, and their RTL has not changed since. Each of them is
routed with every net, no DRC marker and no negative slack at either
corner, and each was proved equal to its RTL in its place in the engine.
``make pnr-equivalence-routed`` on this RTL proved only the rename cluster
and the glue, because the layouts of the other units were not in its
build folder. Register read has not changed since the layouts of commit 897506e, where
its detailed routing was stopped by the memory cap of 8 GB in both
attempts of the release, and it was not laid out again. ``make
pnr-report`` therefore fails, on register read and on the rename
cluster's setup at WC.

.. csv-table:: Unit layouts of the reduced build (rename cluster on commit 5c68aaa, the others on 8a6ae9b)
   :header: "unit", "cells", "area (um2)", "utilization (%)", "setup WC / BC (ps)", "hold WC / BC (ps)", "DRC markers", "routed nets", "equivalence", "run time (s)", "peak memory (MB)"

   "``u_sched_cluster``", "236,398", "29,786.5", "57.7", "+53.5 / +227.0", "+37.7 / +14.4", "0", "238,081 of 238,081", "proved", "668", "3,966"
   "``u_rename_cluster``", "228,566", "27,047.3", "58.7", "-13.2 / +199.6", "+49.9 / +6.4", "0", "232,993 of 232,993", "proved", "417", "3,387"
   "``u_rob``", "140,048", "17,862.0", "58.6", "+27.9 / +221.1", "+40.0 / +12.8", "0", "141,787 of 141,787", "proved", "257", "2,193"
   "``u_perf_counters``", "8,153", "1,021.9", "56.4", "+347.5 / +1,225.2", "+56.7 / +19.6", "0", "8,546 of 8,546", "proved", "46", "224"
   "``u_dispatch``", "7,364", "924.8", "5.0", "+50.2 / +229.3", "+48.5 / +18.9", "0", "7,930 of 7,930", "proved", "56", "216"
   "``u_flush_ctrl``", "7,161", "730.4", "16.9", "+74.7 / +260.7", "+49.3 / +19.3", "0", "7,747 of 7,747", "proved", "55", "419"
   "``u_commit_stage``", "5,192", "552.3", "12.8", "+62.3 / +121.7", "+50.4 / +20.9", "0", "5,888 of 5,888", "proved", "45", "243"
   "``u_ctrl_apb``", "1,175", "115.6", "9.0", "+81.3 / +243.9", "+65.3 / +17.6", "0", "1,203 of 1,203", "proved", "46", "220"
   "``u_regread``", "260,532 in synthesis", "-", "-", "-", "-", "-", "not laid out on this RTL", "not run", "-", "-"

Cells and area are those of the routed unit without fill and tap cells.
The setup and hold columns give the worst slack of the unit at each
corner, and the paths from an input to an output of a unit are among
them. The rename cluster's check took 91 s on commit 5c68aaa. On commit
8a6ae9b the scheduler cluster's took 577 s, the reorder buffer's 85 s and
every other check less than 10 s.

Gate-level runs
~~~~~~~~~~~~~~~

``make gls`` was not run on this RTL. On commit 897506e it passed
``tb_xstart`` and ``tb_qsort`` on the netlist of ``make pnr-synth``.

Not run
~~~~~~~

- ``make pnr-equivalence-units``, the proofs of the synthesized units,
  ``make pnr-units-timing``, ``make boundary-rtl`` and ``make gls`` were
  not run on this RTL. The routed units are proved instead (above), and
  ``make pnr-budget`` runs the boundary check on the synthesized units.
- Register read was not laid out again (above).
- The rename cluster was laid out once on this RTL. No second layout or
  timing ECO of it was made for its miss at WC.
- No routed run holds the wires between units, hold between units or a
  common clock tree (What the unit layouts leave out).
