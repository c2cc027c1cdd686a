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
- Register read is repaired once more for setup and hold on its detailed
  routes, with extracted wires and 5 ps in hand, before the filler cells
  go in. Before routing, the slack of its port paths was estimated 20 to
  54 ps off, because its clock tree and its long port wires were timed on
  estimated wires. Its select inputs arrive up to 2,500 ps into the cycle
  and still need hold buffers, and its issue outputs must hold for 150 ps
  at BC, so these paths have no room for such an error. The DRC report of
  register read is written again from its final wires.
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
cluster (205,896 cells on commit e003867) are such units. Each layout runs under a cap of 8 GB on the sum of its processes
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

The present RTL is that of commit e003867. Both syntheses ran on it. The
synthesis that keeps the units, the budget, and the layouts and proofs of
the rename cluster and the flush controller ran on commit b915be8, whose
RTL differs only in the scheduler core's queue write, and the scheduler
cluster was synthesized with its units kept and laid out again on
e003867. Every run used two to four tool threads, beside simulations.
The reduced build meets 2,778 ps in its own synthesis timing
(+30.7 ps). The full-size build misses it by 36.7 ps, on paths from the
checkpoint store's regain register through thread select's fit to
``fe_take``, while its paths between registers and from its inputs meet
and its layout estimate meets the clock. Register read was not laid out
again, so ``make pnr`` fails.

Both syntheses write the worst setup slack of three path groups to their
summary: register to register (``wns_reg_ps``), from an input
(``wns_in_ps``) and to an output (``wns_out_ps``).

Product build
~~~~~~~~~~~~~

.. list-table:: Product build (``make synth``, commit e003867)
   :header-rows: 1

   * - figure
     - value
   * - worst setup slack
     - -36.7 ps (total -36.7 ps)
   * - worst slack by group
     - register to register +20.6 ps, from an input +22.1 ps, to an
       output -36.7 ps
   * - size
     - 1,663,522 cells, 156,022 registers, 221,835.7 um2
   * - worst setup slack of the layout estimate
     - +35 ps, from a writeback input to the reorder buffer's head events
   * - worst path
     - the checkpoint store's ``regain_q`` through the regain shift of
       thread select's checkpoint rooms and the fit to ``fe_take``,
       23 levels
   * - run time
     - 1,087 s

Only one path misses. Its start, the checkpoint store's regain register,
drives an AND4 gate with 25 loads and an inverter with 30 loads, which
take about 500 ps between them. The same register starts the worst path
between registers (+20.6 ps, into ``first_grant_q``). The worst path from
``fe_uop`` to ``fe_take`` has +32.4 ps.

Reduced build
~~~~~~~~~~~~~

.. list-table:: Reduced build (``make pnr-synth``, commit e003867)
   :header-rows: 1

   * - figure
     - value
   * - worst setup slack
     - +30.7 ps (total 0 ps)
   * - worst slack by group
     - register to register +256.5 ps, from an input +30.7 ps, to an
       output +30.7 ps
   * - size
     - 785,324 cells, 76,457 registers, 103,881.0 um2
   * - worst setup slack of the layout estimate
     - +56 ps, from a writeback input to the reorder buffer's head events
   * - worst path
     - ``fe_uop`` through the fit to ``fe_take``, 24 levels
   * - run time
     - 886 s

Watched paths
~~~~~~~~~~~~~

.. csv-table:: Watched paths (``make synth`` and ``make pnr-synth``, commit e003867)
   :header: "path", "name", "product (ps)", "levels", "reduced (ps)", "levels"

   "wakeup-select, integer queues", "``select_int``", "+339.9", "23", "+581.7", "27"
   "wakeup-select, queue A into queue B", "``select_int_cross``", "+374.4", "35", "+581.7", "27"
   "wakeup-select, FP queue", "``select_fp``", "+391.3", "32", "+542.1", "30"
   "wakeup-select, memory queue", "``select_mem``", "+354.3", "32", "+533.3", "30"
   "FP queue wakeup into the other queues", "``fp_wake``", "+738.3", "28", "+864.8", "26"
   "shadow masks, integer queues", "``mask_int``", "+226.8", "33", "+426.7", "32"
   "shadow masks, FP queue", "``mask_fp``", "+268.5", "33", "+430.7", "32"
   "shadow masks, memory queue", "``mask_mem``", "+321.3", "33", "+413.6", "33"
   "CAM lookup, integer map", "``cam_int``", "+1,365.2", "16", "+1,476.6", "17"
   "CAM lookup, FP map", "``cam_fp``", "+1,330.9", "16", "+1,523.6", "12"
   "writeback to operand", "``wb_operand``", "+679.9", "7", "+703.2", "6"
   "RN1 key alignment", "``rn1_keys``", "+119.3", "34", "+145.0", "31"

Worst path per unit
~~~~~~~~~~~~~~~~~~~

.. csv-table:: Worst path ending in each unit (``make synth`` and ``make pnr-synth``, commit e003867)
   :header: "unit", "product (ps)", "levels", "reduced (ps)", "levels"

   "``u_rename_cluster``", "+20.6", "30", "+39.9", "31"
   "``u_rob``", "+84.6", "19", "+172.9", "16"
   "``u_flush_ctrl``", "+113.2", "15", "+332.3", "12"
   "``u_dispatch``", "+164.8", "32", "+662.5", "25"
   "``u_sched_cluster``", "+226.8", "33", "+367.1", "32"
   "``u_perf_counters``", "+351.0", "42", "+397.4", "40"
   "``u_regread``", "+496.3", "30", "+703.2", "6"
   "``u_commit_stage``", "+660.1", "24", "+805.0", "28"
   "``u_ctrl_apb``", "+1,568.0", "9", "+1,552.6", "7"

The ``fe_take`` paths end at an output, not in a unit, so the rename
cluster's row does not show the miss. The flat synthesis moves the slack
of a unit whose RTL did not change by 100 to 200 ps from one RTL change
to the next (``doc/known_issues.rst``), so these figures hold for this
RTL only.

Units kept
~~~~~~~~~~

``make pnr-synth-units`` on commit b915be8 gave 756,554 cells and 78,443
registers. Its own worst slack, -389.7 ps (from the flush controller's
kill into a payload register of the memory queue), is that of chains
between units, which the flat syntheses and the layouts time, and it is
not a target.

.. csv-table:: Cells of the changed layout units in that synthesis
   :header: "unit", "cells"

   "``u_rename_cluster``", "176,807"
   "``u_flush_ctrl``", "1,661"

Boundary and budget
~~~~~~~~~~~~~~~~~~~

``make pnr-budget`` on commit b915be8 ran the boundary check, which fails
with 12 port pairs, and the budget fails with it. No crossing keeps logic
on both sides. Every pair runs from a register of another unit into the
rename cluster and through thread select's fit to ``fe_take``, which the
check counts as a second boundary:

.. csv-table:: Paths across two boundaries (``make pnr-budget``, commit b915be8)
   :header: "from", "input of the rename cluster", "pairs", "depth in the cluster"

   "``u_dispatch``", "``credit.regain_rob``, ``regain_lq``, ``regain_sq``, ``regain_int``, ``regain_fp``", "5", "21"
   "``u_sched_cluster``", "``iq_a.regain``, ``iq_b.regain``, ``iq_fp.regain``, ``iq_mem.regain``", "4", "21"
   "``u_flush_ctrl``", "``flush.kill``", "1", "21"
   "``u_ctrl_apb``", "``cfg.active``, ``cfg.drain``", "2", "21"

The exempt paths (``syn/boundary_exceptions.json``) are those from
``fe_uop`` and ``fe_count`` to ``fe_take`` and the kill mask on the valid
bit of each issued micro-op. The budget gives every crossing bit its
share, but three do not fit:

.. csv-table:: Crossing bits whose share does not fit (``make pnr-budget``, commit b915be8)
   :header: "bit", "into", "early share (ps)", "settles at (ps)", "needed at (ps)"

   "``flush.kill[4]``", "``u_rename_cluster``", "1,160", "767", "1,406"
   "``flush.kill[4]``", "``u_sched_cluster``", "1,160", "767", "1,437"
   "``flush.kill[9]``", "``u_sched_cluster``", "660", "269", "947"

The layouts take these shares as their port delays.

Unit timing before layout
~~~~~~~~~~~~~~~~~~~~~~~~~

``make pnr-units-timing`` was not run on this RTL (``doc/known_issues.rst``).

.. _unit layout table:

Layout
~~~~~~

The rename cluster and the flush controller were laid out on commit
b915be8 from the netlist of ``make pnr-synth-units`` and the delays of
``make pnr-budget``, by their ``signoff.txt`` targets of
``tools/impl.mk`` with three and two threads, side by side, and proved by
``make pnr-equivalence-routed``, as was the engine's own logic (glue,
363 cells). Their RTL at commit e003867 is the same. Both are routed with
every net and no DRC marker and meet setup and hold at WC and BC. The
rename cluster's worst setup path at WC runs from thread select's stall
cause register (``second_cause_q``) to ``perf.stall_source``, and its
paths from an input to an output meet with +83.9 ps at WC.
The scheduler cluster was synthesized with the units kept on commit
e003867 (770,344 cells), given the delays of ``make pnr-budget`` on that
netlist, laid out with three threads and proved by ``make
pnr-equivalence-routed`` in the same build folder. It was laid out by
its own ``signoff.txt`` target, so with three threads rather than the two
of a large unit in ``make pnr-layout-units``. It is routed with every
net and no DRC marker and meets setup and hold at WC and BC. That budget
run failed on the same 12 boundary pairs and had two bits that do not
fit, ``flush.kill[0]`` and ``flush.kill[4]`` into the rename cluster,
and none into the scheduler cluster.
The five units other than register read that were not laid out again
keep their layouts of commit 8a6ae9b, whose RTL they still have. Each is
routed with every net, no DRC marker and no negative slack at either
corner, and each was proved equal to its RTL in its place in the engine.
Register read has not changed since the layouts of commit 897506e, where
its detailed routing was stopped by the memory cap of 8 GB in both
attempts of the release, and it was not laid out again. ``make
pnr-report`` therefore fails, on register read.

.. csv-table:: Unit layouts of the reduced build (rename cluster and flush controller on commit b915be8, scheduler cluster on e003867, the others on 8a6ae9b)
   :header: "unit", "cells", "area (um2)", "utilization (%)", "setup WC / BC (ps)", "hold WC / BC (ps)", "DRC markers", "routed nets", "equivalence", "run time (s)", "peak memory (MB)"

   "``u_sched_cluster``", "245,186", "31,195.4", "56.8", "+54.2 / +220.8", "+59.7 / +10.8", "0", "246,836 of 246,836", "proved", "602", "4,056"
   "``u_rename_cluster``", "221,667", "26,154.4", "58.8", "+32.1 / +215.3", "+46.0 / +12.1", "0", "225,290 of 225,290", "proved", "556", "3,381"
   "``u_rob``", "140,048", "17,862.0", "58.6", "+27.9 / +221.1", "+40.0 / +12.8", "0", "141,787 of 141,787", "proved", "257", "2,193"
   "``u_perf_counters``", "8,153", "1,021.9", "56.4", "+347.5 / +1,225.2", "+56.7 / +19.6", "0", "8,546 of 8,546", "proved", "46", "224"
   "``u_dispatch``", "7,364", "924.8", "5.0", "+50.2 / +229.3", "+48.5 / +18.9", "0", "7,930 of 7,930", "proved", "56", "216"
   "``u_flush_ctrl``", "7,192", "733.9", "17.0", "+86.8 / +250.7", "+45.7 / +19.6", "0", "7,778 of 7,778", "proved", "51", "380"
   "``u_commit_stage``", "5,192", "552.3", "12.8", "+62.3 / +121.7", "+50.4 / +20.9", "0", "5,888 of 5,888", "proved", "45", "243"
   "``u_ctrl_apb``", "1,175", "115.6", "9.0", "+81.3 / +243.9", "+65.3 / +17.6", "0", "1,203 of 1,203", "proved", "46", "220"
   "``u_regread``", "260,532 in synthesis", "-", "-", "-", "-", "-", "not laid out on this RTL", "not run", "-", "-"

Cells and area are those of the routed unit without fill and tap cells.
The setup and hold columns give the worst slack of the unit at each
corner, and the paths from an input to an output of a unit are among
them. The rename cluster's check took 152 s and the flush controller's
2 s on commit b915be8, and the scheduler cluster's 474 s on e003867. On
commit 8a6ae9b the reorder buffer's took 85 s and every other check less
than 10 s.

Gate-level runs
~~~~~~~~~~~~~~~

``make gls`` on commit e003867 passed ``tb_xstart`` (the netlist leaves
reset from X with every control output known) and ``tb_qsort`` on the
netlist of ``make pnr-synth``.

Not run
~~~~~~~

- ``make pnr-equivalence-units``, the proofs of the synthesized units,
  ``make pnr-units-timing`` and ``make boundary-rtl`` were not run on
  this RTL. The routed units are proved instead (above), and ``make
  pnr-budget`` runs the boundary check on the synthesized units.
- Register read was not laid out again (above).
- No routed run holds the wires between units, hold between units or a
  common clock tree (What the unit layouts leave out).
