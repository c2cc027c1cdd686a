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
  It keeps an earlier synthesis only if that copy equals ``rtl/`` and the
  netlist is newer than the engine's constraints and the synthesis script.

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
- Core utilization is 50% and placement density 0.60. Dispatch (10,906
  port bits) is placed at 30% so that its edge holds its pins. Thread
  select was placed at 40% for its 6,215 port bits while it was a unit of
  its own. Inside the rename cluster its front-end ports are shared with
  far more cells, so the cluster takes the default. The control registers get a fixed die of
  40 um, and the flush controller and the commit register (1,970 pins)
  one of 70 um.
- Global placement is neither timing- nor routability-driven, to keep
  register read and the reorder buffer within their share of time and
  memory.
- Hold is repaired with a margin of 20 ps. With 10 ps, rename and dispatch
  still missed hold at BC after routing by up to 7.8 ps, on outputs
  launched straight from a register. After the clock tree a second hold
  repair may add up to as many buffers as the unit has cells, in up to
  three passes (``syn/repair_hold.tcl``). Every port bit needs its own hold
  delay, and the small units have more port bits than cells.
- That second hold repair may take setup slack. On an output launched from
  a register with an early share, the setup window at WC and the hold
  window at BC overlap, and without it the repair left hold failing there
  (integer queue B's ``port_occ``, -28.4 ps at BC). A hold miss cannot be
  recovered by a slower clock, so setup carries the miss instead.
- Setup repair works on the worst 5% of the failing endpoints
  (``TNS_END_PERCENT``). With all of them, the repair after the clock tree
  took 1,398 s of the 1,473 s clock tree stage of rename, mostly on ports
  whose chains already miss in synthesis. The worst path of every unit is
  still repaired.
- Incremental repair after global routing is skipped, because the router
  can stop with an error after it on a clock that is missed by far.
- ``syn/signoff.tcl`` writes the figures of each unit after the final
  extraction: cells and area without fill and tap cells, utilization,
  worst and total slack for setup and hold at each corner, the signal nets
  with two pins or more and how many of them have a wire, and the router's
  DRC markers.

At most two units are laid out at a time (``LAYOUT_JOBS``), the largest
first, and a unit of more than 150,000 cells is laid out alone after them
(``LAYOUT_LARGE``). Register read is such a unit. The scheduler cluster
holds the cells of the four queues (144,390 in the synthesis of commit
511b3fe) and the ready table, so it lies near that limit, and the sizes of
the synthesis decide where it runs. The units of the rename cluster held
168,966 cells together in that synthesis, so the cluster is laid out
alone as well. All three take the default utilization of 50%, so their
die follows their area. Each layout runs under a cap of 8 GB on the sum
of its processes (``LAYOUT_CAP_MB``, ``syn/run_capped.py``) and is
stopped past it.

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

Fourth timing pass, second attempt
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Both builds were synthesized on commit 1f993e7, whose RTL equals that of
the present commit. Against the first attempt it carries thread select's
limits to the fit as room vectors, with each regain shifting a reach
decoded from its option register instead of an add and a clamp ahead of
the compare. The reorder buffer holds a restoring thread's commit from a
register of its own, the kill mask of the issue valids and the reset
masks of the APB response moved into the engine's glue, the memory
queue's read budget and store turn take the pick, and ``fe_take`` leaves
the rename cluster without the reset mask. The full-size run took four
tool threads beside the boundary check and the reduced one three.

.. list-table::
   :header-rows: 1

   * - figure
     - value
     - target
   * - worst setup slack, product build
     - +24.6 ps (total 0.0 ps)
     - ``make synth``
   * - size, product build
     - 1,654,006 cells, 156,964 registers, 220,011.5 um2
     - ``make synth``
   * - worst setup slack of the layout estimate, product build
     - +43 ps
     - ``make synth``
   * - worst setup slack, reduced build
     - +12.7 ps (total 0.0 ps)
     - ``make pnr-synth``
   * - size, reduced build
     - 784,363 cells, 76,957 registers, 103,350.6 um2
     - ``make pnr-synth``
   * - worst setup slack of the layout estimate, reduced build
     - +19 ps
     - ``make pnr-synth``

``make synth`` ran in 1,235 s and ``make pnr-synth`` in 262 s. Both builds
meet 2,778 ps. At full size the worst path runs from ``fe_count`` through
the thread choice and the fit into the RN1 lookup keys (28 levels). In the
reduced build it runs from the integer free list's queue count through
the pre-pick room and the fit to ``fe_take`` (+12.7 ps, 26 levels), and the
worst path between registers of the rename cluster, from one deduction
register to another, has +35.5 ps (38 levels).

.. csv-table:: Worst path ending in each unit (commit 1f993e7)
   :header: "unit", "product (ps)", "levels", "reduced (ps)", "levels"

   "``u_rename_cluster``", "+24.6", "28", "+35.5", "38"
   "``u_sched_cluster``", "+34.6", "40", "+149.8", "40"
   "``u_flush_ctrl``", "+37.2", "13", "+195.7", "11"
   "``u_rob``", "+67.1", "33", "+87.8", "16"
   "``u_dispatch``", "+260.1", "29", "+478.7", "27"
   "``u_perf_counters``", "+462.8", "37", "+454.6", "40"
   "``u_regread``", "+572.3", "26", "+547.4", "21"
   "``u_commit_stage``", "+594.1", "26", "+837.5", "23"
   "``u_ctrl_apb``", "+1,537.6", "11", "+1,584.3", "8"

.. csv-table:: Watched paths (commit 1f993e7)
   :header: "path", "product (ps)", "levels", "reduced (ps)", "levels"

   "wakeup-select, integer queues", "+153.8", "32", "+300.2", "35"
   "wakeup-select, queue A into queue B", "+235.1", "34", "+300.2", "35"
   "wakeup-select, FP queue", "+114.8", "36", "+244.3", "33"
   "wakeup-select, memory queue", "+124.1", "36", "+186.0", "35"
   "FP queue wakeup into the other queues", "+749.2", "26", "+686.0", "28"
   "shadow masks, integer queues", "+57.5", "38", "+190.3", "20"
   "shadow masks, FP queue", "+44.6", "38", "+178.7", "37"
   "shadow masks, memory queue", "+34.6", "40", "+149.8", "40"
   "CAM lookup, integer map", "+1,466.1", "18", "+1,430.2", "17"
   "CAM lookup, FP map", "+1,359.3", "15", "+1,571.1", "12"
   "writeback to operand", "+723.6", "5", "+738.9", "4"
   "RN1 key alignment (``rn1_keys``)", "+24.6", "28", "+305.1", "31"

The RN1 key alignment (design review row TR-15) is the worst path of the
product build, at +24.6 ps from ``fe_count`` through the thread choice and
the fit's per-slot bits into the key registers.

The margins are small, and the flat synthesis moves by more than 100 ps on
a small change elsewhere. A variant that counted ``fe_take`` from the fit
vectors in a cone of its own, with the rest of the RTL unchanged, gave
-128.9 ps in the reduced build (``make pnr-synth``), all of it in the
scheduler cluster's shadow masks from the memory queue's cancel flops
(38 levels), which that change does not touch. It was left out. An
earlier run of the limit rework alone (commit 062e360, before the other
units' changes were merged) gave -203.9 ps in the reduced build, on two
bits of ``fe_take`` behind the take decode with 85 and 72 loads.

``make boundary-rtl`` on this RTL had been elaborating for more than 80
minutes beside the syntheses and the CI run when the work was landed, and
has no result. By design the paths across two boundaries through the
reorder buffer, register read, the register block and the counters are
gone, and ``rst_n`` no longer reaches ``fe_take`` through the rename
cluster. The regains of the other units, the kill and the mode's masks
still reach ``fe_take`` through the fit (``doc/known_issues.rst``). The
unit timing before layout (``make pnr-units-timing``), ``make
pnr-boundary``, the budget and the layouts were not run on this RTL.

Fourth timing pass, first attempt
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Both builds were synthesized on commit 7f71b2f. It holds the rename
cluster, thread select split into its limits, fit, RN1 and stall modules
with limits built from flopped options, the reorder buffer's registered
partition decode and interrupt request, the counters' read with one wait
state, and the scheduler cluster's bus schedule flopped after the kill.
The full-size run took four tool threads beside the CI run, and the
reduced one followed it.

.. list-table::
   :header-rows: 1

   * - figure
     - value
     - target
   * - worst setup slack, product build
     - -267.6 ps (total -25,432.0 ps)
     - ``make synth``
   * - size, product build
     - 1,656,578 cells, 156,960 registers, 219,902.5 um2
     - ``make synth``
   * - worst setup slack of the layout estimate, product build
     - +49 ps
     - ``make synth``
   * - worst setup slack, reduced build
     - -40.2 ps (total -153.7 ps)
     - ``make pnr-synth``
   * - size, reduced build
     - 777,530 cells, 76,954 registers, 102,818.4 um2
     - ``make pnr-synth``
   * - worst setup slack of the layout estimate, reduced build
     - +29 ps
     - ``make pnr-synth``

``make synth`` ran in 1,204 s and ``make pnr-synth`` in 332 s. Only the
rename cluster misses, in both builds. Its worst paths start at the
checkpoint store's regain register, pass the recovering thread's limit
option, the fit and the thread choice, and end at the deduction registers
of the next cycle or at ``fe_take``:

.. csv-table:: Worst path of each unit (commit 7f71b2f)
   :header: "unit", "product (ps)", "levels", "reduced (ps)", "levels"

   "``u_rename_cluster``", "-267.6", "30", "-40.2", "37"
   "``u_sched_cluster``", "+28.7", "39", "+138.8", "21"
   "``u_rob``", "+96.0", "12", "+122.0", "16"
   "``u_flush_ctrl``", "+122.0", "13", "+269.9", "12"
   "``u_dispatch``", "+294.6", "31", "+390.4", "31"
   "``u_perf_counters``", "+340.9", "41", "+419.5", "45"
   "``u_regread``", "+506.1", "30", "+683.7", "22"
   "``u_commit_stage``", "+556.4", "23", "+810.7", "26"
   "``u_ctrl_apb``", "+1,486.0", "13", "+1,531.6", "12"

At full size the path from the checkpoint store's ``regain_q`` to
``fe_take`` has -244.3 ps (28 levels), and from dispatch's integer regain
to ``fe_take`` -0.8 ps in the reduced build. The reorder buffer's store
gates, the free lists' regain options and the counters' APB read path,
which missed after the third pass, no longer appear among the misses.
Against the third pass the reduced build moved from -120.8 ps to -40.2 ps,
and the product build from -135.3 ps to -267.6 ps, because the regains of
the recovery cycle now enter each limit option ahead of the fit at full
width.

.. csv-table:: Watched paths (commit 7f71b2f)
   :header: "path", "product (ps)", "levels", "reduced (ps)", "levels"

   "wakeup-select, integer queues", "+111.0", "34", "+341.5", "20"
   "wakeup-select, queue A into queue B", "+228.8", "32", "+519.3", "30"
   "wakeup-select, FP queue", "+109.9", "35", "+156.5", "21"
   "wakeup-select, memory queue", "+113.0", "37", "+435.9", "22"
   "FP queue wakeup into the other queues", "+766.5", "29", "+1,140.7", "26"
   "shadow masks, integer queues", "+28.7", "39", "+156.1", "26"
   "shadow masks, FP queue", "+32.0", "39", "+138.8", "21"
   "shadow masks, memory queue", "+60.4", "37", "+287.7", "32"
   "CAM lookup, integer map", "+1,359.3", "17", "+1,498.5", "15"
   "CAM lookup, FP map", "+1,336.9", "20", "+1,529.3", "13"
   "writeback to operand", "+741.3", "6", "+708.3", "5"

The RN1 key alignment behind the fit (design review row TR-15) is not
among the ten worst paths of either build. Its watched path ``rn1_keys`` was
added after these runs and has no figures yet. Its patterns were tried
only on a small design with the same instance names, flat and with the
rename cluster kept. The unit timing before layout
(``make pnr-units-timing``), ``make pnr-boundary``, the budget and the
layouts were not run on this RTL.

``make boundary-rtl`` on the same RTL elaborated in 3,208 s beside the
syntheses and the CI run, and fails with 24 offending port pairs, against
76 on commit b80f553 after the third pass. No crossing keeps logic on
both sides. Every pair is a path across two boundaries:

.. csv-table:: Paths across two boundaries (commit 7f71b2f)
   :header: "through", "from", "to", "pairs", "levels through"

   "``u_rename_cluster``", "``rst_n``, ``cfg.active``, ``cfg.drain``, dispatch's five regains, the four queues' regains, the kill", "``fe_take``", "13", "107"
   "``u_rob``", "the kill", "the commit register (``commit.cm``, the counts and ``old_tag``)", "7", "18 to 27"
   "``u_regread``", "the kill", "``iss`` valids", "1", "12"
   "``u_ctrl_apb``", "``rst_n``", "``pready``, ``pslverr``", "2", "2 to 3"
   "``u_perf_counters``", "``rst_n``", "``prdata``", "1", "1"

``make boundary-rtl`` ran again on commit eaf8064, whose RTL differs only
in the kill mask of thread select's modules, now formed by one package
function. It elaborated in 2,972 s (50 minutes in all, at a load average
near 100) and fails with the same 24 pairs and depths. Of the 1,417 s of
processor time of the elaboration, read_slang's process lowering took
886 s in proc_prune and 425 s in proc_mux. The largest process, in thread
select's fit, drives 37,802 signals. Lowering the processes without
proc_prune was tried as a speed-up and is not used. proc_mux then slowed
down on that process, and both runs without proc_prune were stopped in
proc_mux, so there is no report to compare.

The regains, the kill and the mode's masks reach ``fe_take`` through
thread select's fit, which adds the other units' regain registers in its
TS cycle. The kill reaches the commit register through the reorder
buffer's commit pick, which holds a thread in its restore cycle. The kill
mask on the issue valids is the plan's exception, which
``syn/boundary_exceptions.json`` lists for its first part only. The
interrupt request and the active mask no longer pass through the reorder
buffer in one cycle, and the map restore, the regains, the checkpoint
reservations and the RN1 slots lie inside the rename cluster.

Third timing pass, second attempt
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Both builds were synthesized on commit b80f553, whose RTL equals that of
the present commit but for one comment. The two syntheses ran side by side,
with four and three threads, beside test runs.

.. list-table::
   :header-rows: 1

   * - figure
     - value
     - target
   * - worst setup slack, product build
     - -135.3 ps (total -2,875.9 ps)
     - ``make synth``
   * - size, product build
     - 1,625,002 cells, 154,642 registers, 216,086.2 um2
     - ``make synth``
   * - worst setup slack of the layout estimate, product build
     - +57 ps
     - ``make synth``
   * - worst setup slack, reduced build
     - -120.8 ps (total -2,581.1 ps)
     - ``make pnr-synth``
   * - size, reduced build
     - 765,825 cells, 75,747 registers, 101,425.7 um2
     - ``make pnr-synth``
   * - worst setup slack of the layout estimate, reduced build
     - +17 ps
     - ``make pnr-synth``

``make synth`` ran in 1,426 s and ``make pnr-synth`` in 1,162 s. The worst
path into each unit that misses:

.. csv-table:: Misses by unit (commit b80f553)
   :header: "build", "unit", "start point", "end point", "slack (ps)", "levels"

   "product", "``u_thread_select``", "``u_int_free_list.held_count_q[0]``", "``u_thread_select.u_limits.grant_hold_q[31]``", "-135.3", "40"
   "product", "``u_thread_select``", "``u_thread_select.u_limits.grant_q[3]``", "``fe_take[0]``", "-114.0", "37"
   "product", "``u_fp_free_list``", "``u_fp_free_list.avail_q[200]``", "``u_fp_free_list.regain_option_q[14]``", "-44.2", "45"
   "product", "``u_rob``", "``u_ctrl_apb.part[5]``", "``u_rob.gates_q[41]``", "-38.1", "30"
   "product", "``u_int_free_list``", "``u_int_free_list.avail_q[0]``", "``u_int_free_list.regain_option_q[14]``", "-2.7", "47"
   "reduced", "``u_thread_select``", "``u_fp_free_list.held_count_q[2]``", "``u_thread_select.u_limits.grant_hold_q[31]``", "-120.8", "45"
   "reduced", "``u_rob``", "``u_ctrl_apb.part[1]``", "``u_rob.gates_q[41]``", "-84.4", "28"
   "reduced", "``u_perf_counters``", "``paddr[9]``", "``u_perf_counters.read_data_q[31]``", "-72.3", "40"

Thread select still misses in its TS cycle. The free lists' regains are
selected by their flopped take counts, which is a mux with a flopped
select as the boundary rule allows, but the select decode, the regain OR,
the offer limit add, the fit and the grant registers behind it make 40 to
45 levels. From the own limits the fit reaches ``fe_take`` in 37 levels.
The free lists' regain options, the reorder buffer's registered store
gates from the partition registers, and in the reduced build the APB
read path of the counters are the other misses. The scheduler cluster
meets the clock in both builds.

.. csv-table:: Watched paths (commit b80f553)
   :header: "path", "product (ps)", "levels", "reduced (ps)", "levels"

   "wakeup-select, integer queues", "+158.3", "34", "+321.2", "18"
   "wakeup-select, queue A into queue B", "+158.3", "34", "+572.7", "28"
   "wakeup-select, FP queue", "+205.5", "31", "+365.0", "19"
   "wakeup-select, memory queue", "+92.5", "27", "+136.8", "22"
   "FP queue wakeup into the other queues", "+737.2", "26", "+1,006.9", "24"
   "shadow masks, integer queues", "+55.9", "34", "+91.2", "25"
   "shadow masks, FP queue", "+122.2", "39", "+246.6", "21"
   "shadow masks, memory queue", "+26.6", "36", "+183.6", "21"
   "CAM lookup, integer map", "+1,407.1", "16", "+1,489.2", "15"
   "CAM lookup, FP map", "+1,392.6", "14", "+1,575.7", "12"
   "writeback to operand", "+711.0", "6", "+726.8", "4"

Against the first attempt (below) the worst slack of the product build
moved from -150.2 ps to -135.3 ps and that of the reduced build from
-196.0 ps to -120.8 ps. The reorder buffer's commit window into the commit
report and the commit register, thread select's checkpoint offer compare,
the stall counters, the cluster's port binding and the write port into
the FP queue no longer miss.

``make boundary-rtl`` on commit b80f553 (57 min at a load average of 15
to 30) fails with 76 offending port pairs, where commit dc987d9 gave 114.
Logic stays on both sides of six crossings:

- the checkpoint store's restore value into the map (3 and 10 levels),
- each free list's regain into thread select (9 and 108 levels), because
  the select of the flopped regain options by the flopped take count is
  wider than the allowance of two levels,
- thread select's checkpoint reservations into the store (3 and 39
  levels), masked by the kill of the RN1 cycle,
- thread select's RN1 slots into rename (9 and 54 levels), through the
  slot mux.

Paths that cross two boundaries remain through the checkpoint store (the
commit, the flush decision and the map owners into the restore mask and
value), through the reorder buffer (``irq`` and ``cfg.active`` into the
commit report that the commit register takes), through thread select (the
units' regains, counts and offers into ``fe_take``, and the kill into its
RN1 outputs), through rename (the kill into the snapshot request), through
the cluster (the kill into the wakeups that register read takes), and
through register read (the kill mask on the issue valids, an exception of
the plan that the check lists). The reset masks of the APB response are
listed too.

The unit timing before layout (``make pnr-units-timing``), the boundary
check on the synthesis that keeps the units (``make pnr-boundary``) and
the budget were not run on this RTL, and no unit of it was laid out.

Third timing pass, first attempt
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The present RTL (commit d299654) was synthesized at full size. The reduced
build was synthesized on commit 4555fa5, which lacks the counter read
change of commit 932a3ae and the reset mask of ``fe_take`` of commit
bf006b3. ``make synth`` of commit 4555fa5 gave -171.5 ps.

.. list-table::
   :header-rows: 1

   * - figure
     - value
     - target
     - commit
   * - worst setup slack, product build
     - -150.2 ps (total -10,841.8 ps)
     - ``make synth``
     - d299654
   * - size, product build
     - 1,603,869 cells, 154,216 registers, 213,185.9 um2
     - ``make synth``
     - d299654
   * - worst setup slack of the layout estimate, product build
     - +25 ps
     - ``make synth``
     - d299654
   * - worst setup slack, reduced build
     - -196.0 ps (total -3,611.0 ps)
     - ``make pnr-synth``
     - 4555fa5
   * - size, reduced build
     - 758,919 cells, 75,535 registers, 100,509.7 um2
     - ``make pnr-synth``
     - 4555fa5
   * - worst setup slack of the layout estimate, reduced build
     - +20 ps
     - ``make pnr-synth``
     - 4555fa5

``make synth`` ran in 2,764 s with two threads beside the CI run. Its
misses, by unit:

.. csv-table:: Worst path into each unit that misses (``make synth``, commit d299654)
   :header: "unit", "start point", "end point", "slack (ps)", "levels"

   "``u_rob``", "``u_rob.row_q[157]``", "``u_rob.u_report.cm_report[562]``", "-150.2", "38"
   "``u_thread_select``", "``u_thread_select.pos_ckpt_id_q[7]``", "``fe_take[4]``", "-146.5", "35"
   "``u_commit_stage``", "``u_rob.row_q[157]``", "``u_commit_stage.cm_q[562]``", "-114.2", "37"
   "``u_thread_select``", "``u_thread_select.pos_ckpt_id_q[7]``", "``u_thread_select.u_limits.pool_deduct_q[150]``", "-90.7", "45"
   "``u_perf_counters``", "``u_thread_select.pos_take_q[0]``", "``u_perf_counters.stall_cycles[415]``", "-35.1", "54"
   "``u_sched_cluster``", "``u_int_sched_b.u_core.valid_q[0]``", "``u_int_sched_b.u_core.ready_q[91]``", "-22.7", "24"

The reorder buffer misses from its commit window rows into the commit
report and the commit register. Thread select misses where the checkpoint
offers are masked by compare with the ids it reserved in the two cycles
before, ahead of the fit and ``fe_take``. The counters miss from the stall
pick into the stall counters.

.. csv-table:: Watched paths (``make synth``, commit d299654)
   :header: "path", "slack (ps)", "levels"

   "wakeup-select, integer queues", "-22.7", "24"
   "wakeup-select, queue A into queue B", "+346.5", "30"
   "wakeup-select, FP queue", "+213.5", "22"
   "wakeup-select, memory queue", "+220.7", "29"
   "FP queue wakeup into the other queues", "+696.0", "29"
   "shadow masks, integer queues", "+50.5", "23"
   "shadow masks, FP queue", "+58.8", "40"
   "shadow masks, memory queue", "-8.2", "42"
   "CAM lookup, integer map", "+1,453.4", "18"
   "CAM lookup, FP map", "+1,227.8", "17"
   "writeback to operand", "+707.8", "5"

On commit 4555fa5 the shadow masks of the memory queue were the worst path
(-171.5 ps), and the integer wakeup-select loop had +137.8 ps. The loops
and masks of the scheduler cluster move by more than 150 ps between
syntheses of nearly equal RTL, so their margin is not settled. The reduced
build misses mostly on the port binding of the write port, from the memory
queue's bound-entry counts into integer queue A's (-196.0 ps, 54 levels),
and on the write port into the FP queue's ready bits and masks (-66.1 and
-50.7 ps).

The boundary check, the budget and the unit timing before layout
(``make pnr-boundary``, ``make pnr-budget``, ``make pnr-units-timing``)
were not run on this RTL, and no unit of it was laid out.

Second timing pass
~~~~~~~~~~~~~~~~~~

Every figure below comes from the run of the named make target on the
named commit. The RTL of this release is that of commit 2175791 (the same
RTL as commit 68e8d29), which differs from commit e3dcc4c only in the
shadow mask update of the queues (``doc/known_issues.rst``, Design
weaknesses). The runs shared the machine with simulations and proofs, so
the run times are long.

.. list-table::
   :header-rows: 1

   * - figure
     - value
     - target
     - commit
   * - worst setup slack, product build
     - -199.9 ps (total -20,383.6 ps)
     - ``make synth``
     - 68e8d29
   * - size, product build
     - 1,592,597 cells, 153,918 registers, 212,852.0 um2
     - ``make synth``
     - 68e8d29
   * - worst setup slack of the layout estimate, product build
     - +47 ps
     - ``make synth``
     - 68e8d29
   * - worst setup slack, reduced build
     - -144.7 ps (total -5,642.7 ps)
     - ``make pnr-synth``
     - e3dcc4c
   * - size, reduced build
     - 748,064 cells, 75,206 registers, 99,484.6 um2
     - ``make pnr-synth``
     - e3dcc4c
   * - worst setup slack of the layout estimate, reduced build
     - +22 ps
     - ``make pnr-synth``
     - e3dcc4c
   * - size, reduced build with the units kept
     - 779,887 cells, 77,127 registers
     - ``make pnr-synth-units``
     - 511b3fe
   * - units laid out
     - 14 of 16 routed with every net and no DRC marker, 1 of them meeting
       setup and hold at both corners, worst setup -480.1 ps (WC) and
       worst hold -45.9 ps (BC), in the `unit layout table`_
     - ``make pnr``
     - 15a90e8 (RTL of 511b3fe)
   * - routed units proved equal to the RTL
     - only the commit register, laid out after the run; every other check
       ends with exit 3 on a net of the synthesized engine with two drivers
       (Unit proofs)
     - ``make pnr``, then ``make pnr-equivalence-routed``
     - 15a90e8 and 77562ff (RTL of 511b3fe)
   * - synthesized units proved equal to the RTL
     - 14 of 14 checks and 13 of 13 per-run glue checks
     - ``make pnr-equivalence-units UNITS_SYNTH=apart``
     - c3e5c03
   * - size and worst setup slack, reduced build with the units kept
     - 751,268 cells, 77,276 registers, -509.8 ps
     - ``make pnr-synth-units``
     - d29fffc
   * - boundary rule on that synthesis
     - fails: 448 port pairs, 46 with logic on both sides and 402 paths
       through a unit (Boundary rule)
     - ``make pnr-boundary``
     - f7ff152 (RTL of d29fffc)
   * - boundary rule on the RTL
     - fails: 460 port pairs, the same 402 paths through a unit and 58
       crossings with logic on both sides
     - ``make boundary-rtl``, its last step run again on e1fd3c6
     - 0cbbbaa (RTL of d29fffc)
   * - budget between units
     - fails: 1,844 rows, 540 of them with logic on both sides, and 586
       crossing bits that do not fit
     - ``make pnr-budget``
     - 8530df1 (RTL of d29fffc)
   * - unit timing before layout
     - fails: 3 of 16 units meet the clock, worst -888.9 ps (dispatch)
     - ``make pnr-units-timing``
     - eccd5b9 (RTL of d29fffc)
   * - gate-level simulation of the reduced netlist
     - ``tb_xstart`` and ``tb_qsort`` passed, ``tb_qsort`` with 20,949
       micro-ops committed in 6,768 cycles
     - ``make gls`` (``tb_xstart`` of commit 31d5f9b)
     - netlist of e3dcc4c

Synthesis
~~~~~~~~~

``make synth`` ran on commit 68e8d29 with four threads in 1,711 s at a
peak of 5.8 GB. Its RTL holds the second attempt at the clock: thread
select's early limits no longer read the counts of a checkpoint restore
and its grants leave registered, the checkpoint store writes its table in
RN1 from the flopped take, the FP and memory queues wake from flops only,
the memory queue takes its kill after the pick, and the reorder buffer
reads its banks by window row with two write ports per bank. The layout
estimate of synthesis meets the clock with 47 ps to spare, with its
latest path from the integer free list's free count to ``fe_take``.
Commit e3dcc4c, whose queues ORed the shadow masks, gave -225.6 ps in two
runs (1,588,219 cells).

The ten worst paths start at thread select's flopped take
(``u_thread_select.pos_take_q[0]``) and end in its early pool limits
(``u_thread_select.u_limits.early_pool_q``), at -169.3 to -199.9 ps and
42 to 45 levels, or start at its flopped deduction
(``u_limits.deduct_first_q[52]``) and end at ``fe_take`` (-170.7 and
-186.1 ps, 39 and 40 levels). The first run through the pending grants
that the take selects and then a chain of full adders.

.. csv-table:: Watched paths (``make synth``, commit 68e8d29)
   :header: "path", "start point", "end point", "slack (ps)", "levels"

   "wakeup-select, integer queues", "``u_int_sched_a.u_core.g_port[1].u_port.reserved_q[2]``", "``u_int_sched_b.u_core.ready_q[32]``", "+299.8", "36"
   "wakeup-select, queue A into queue B", "``u_int_sched_a.u_core.g_port[1].u_port.reserved_q[2]``", "``u_int_sched_b.u_core.ready_q[32]``", "+299.8", "36"
   "wakeup-select, FP queue", "``u_mem_sched.u_replay.cancel_q[4]``", "``u_fp_sched.u_core.ready_q[47]``", "+298.1", "34"
   "wakeup-select, memory queue", "``u_int_sched_a.u_core.g_port[1].u_port.reserved_q[2]``", "``u_mem_sched.u_core.ready_q[39]``", "+308.8", "36"
   "FP queue wakeup into the other queues", "``u_fp_sched.u_core.g_port[0].u_port.line_data_q[9]``", "``u_int_sched_a.u_core.ready_q[89]``", "+756.3", "26"
   "shadow masks, integer queues", "``u_int_sched_a.u_core.g_port[1].u_port.reserved_q[2]``", "``u_int_sched_a.u_core.mask_q[275]``", "+188.2", "40"
   "shadow masks, FP queue", "``u_int_sched_a.u_core.g_port[1].u_port.reserved_q[2]``", "``u_fp_sched.u_core.mask_q[131]``", "+226.3", "38"
   "shadow masks, memory queue", "``u_mem_sched.u_replay.cancel_q[2]``", "``u_mem_sched.u_core.mask_q[45]``", "+180.1", "38"
   "CAM lookup, integer map", "``u_rename.u_int_cam.entry_name[137]``", "``u_rename.rn2_int_tag[108]``", "+1,418.8", "16"
   "CAM lookup, FP map", "``u_rename.u_fp_cam.entry_name[1042]``", "``u_rename.rn2_fp_tag[103]``", "+1,331.9", "15"
   "writeback to operand", "``wb[863]``", "``u_regread.iss_q[2296]``", "+713.2", "5"

No watched path into the ready bits of the integer or memory queues starts
in the FP queue's pick. The FP queue reaches them only from its wakeup
delay line, with 756.3 ps to spare. The integer row is the worst of the
loops within a queue and across the two queues.

.. csv-table:: Worst path into each unit (``make synth``, commit 68e8d29)
   :header: "unit", "start point", "end point", "slack (ps)", "levels"

   "``u_checkpoint_store``", "``u_thread_select.u_limits.deduct_first_q[52]``", "``u_checkpoint_store.used_count_q[7]``", "-107.4", "46"
   "``u_commit_stage``", "``u_rob.win_q[55]``", "``u_commit_stage.cm_q[570]``", "+60.4", "43"
   "``u_ctrl_apb``", "``u_thread_select.pos_take_q[0]``", "``u_ctrl_apb.read_data_q[31]``", "+18.9", "48"
   "``u_dispatch``", "``u_rob.win_q[55]``", "``u_dispatch.u_alloc.commit_int_q[9]``", "+214.5", "36"
   "``u_flush_ctrl``", "``wb[678]``", "``u_flush_ctrl.redirect_q[73]``", "+195.2", "15"
   "``u_fp_free_list``", "``u_thread_select.source_q[11]``", "``u_fp_free_list.owner_q[499]``", "-103.7", "34"
   "``u_fp_sched``", "``u_int_sched_a.u_core.u_count.port_occ_q[0]``", "``u_fp_sched.u_core.u_count.port_occ_q[11]``", "+61.0", "52"
   "``u_int_free_list``", "``u_thread_select.source_q[23]``", "``u_int_free_list.owner_q[196]``", "+170.9", "26"
   "``u_int_sched_a``", "``u_fp_sched.u_core.u_count.port_occ_q[0]``", "``u_int_sched_a.u_core.u_count.port_occ_q[11]``", "+20.0", "45"
   "``u_int_sched_b``", "``u_fp_sched.u_core.u_count.port_occ_q[0]``", "``u_int_sched_b.u_core.u_count.port_occ_q[5]``", "+1.7", "47"
   "``u_mem_sched``", "``u_fp_sched.u_core.u_count.port_occ_q[0]``", "``u_mem_sched.u_core.u_count.port_occ_q[11]``", "+59.3", "49"
   "``u_perf_counters``", "``u_thread_select.pos_take_q[0]``", "``u_perf_counters.stall_cycles[767]``", "+193.0", "45"
   "``u_regread``", "``wb[2298]``", "``u_regread.late_valid_q[1]``", "+405.7", "13"
   "``u_rename``", "``u_rename.rn2_slot[40]``", "``u_rename.u_int_cam.entry_valid[262]``", "+719.3", "21"
   "``u_rob``", "``u_rob.win_q[55]``", "``u_rob.u_report.st_release[29]``", "-17.2", "45"
   "``u_thread_select``", "``u_thread_select.pos_take_q[0]``", "``u_thread_select.u_limits.early_pool_q[50]``", "-199.9", "45"

The paths left for the RTL at full size are:

- thread select's flopped take through the pending grants into its early
  pool limits (up to -199.9 ps, 45 levels), and its flopped deduction to
  ``fe_take`` (-186.1 ps)
- thread select's deduction into the checkpoint store's reserved counts
  (-107.4 ps), which still take the grant of the TS cycle
- thread select's ``source_q`` into the FP free list (-103.7 ps)
- the reorder buffer's commit window into its store release registers
  (-17.2 ps)

Boundary rule and budget
~~~~~~~~~~~~~~~~~~~~~~~~

These runs are of the RTL of commit d29fffc, before the scheduler
cluster, so the four queues are still four units. The synthesis that
keeps the units (``make pnr-synth-units IMPL_THREADS=2``) took 744 s and
misses by 509.8 ps, from the memory queue's cancel flops into integer
queue B's shadow masks.

``make pnr-boundary`` took 3 min 44 s in 750 MB and fails on 448 port
pairs. The crossings with logic on both sides are dispatch's queue write
entries into every queue, the wakeup outputs of every queue and of
register read into every queue and into dispatch, dispatch's credits
(``*_inflight``, ``*_early``) and thread select's grants, take and stall
counts, the reorder buffer's head events into the flush controller, and
the checkpoint store's restore state into dispatch. The paths through a
unit are mostly thread select (from ``fe_uop``, ``fe_count`` and the counts
of the other units to its outputs), dispatch, the reorder buffer and the
checkpoint store (from the flush controller and the commit register to
rename's restore values). The exempt paths were found where expected:
``fe_uop`` to ``fe_take``, and the kill to the valid bit of the issue ports
of the integer and FP queues.

The RTL check elaborates each unit as a module, which needs a modport on
every interface port of a unit. A unit whose port takes an interface
without a modport stops the elaboration, and the target fails.

``make boundary-rtl`` took 11 min 35 s to elaborate under a load average
above 50 (334 s of CPU, 989 MB) and 51 s to check. It finds the same 402
paths through a unit. Of the crossings with logic on both sides it adds
13, where its estimate of a comparison or sum is deeper than the cells
that synthesis chose, and misses one, the checkpoint store's restore
state into dispatch. It is a pre-check for the designers, and the
synthesis check decides.

``make pnr-budget`` took 2 min 35 s in 2.1 GB, its boundary check
included. Of 23,594 crossing bits,
9,403 are constant or load a bit that reaches nothing and have no share.
The rest make 520 early rows (shares 480 to 1,220 ps), 784 late rows and
540 rows with logic on both sides. 586 bits do not fit, mostly dispatch's
queue write entries, whose loading queues need them before the early
share and the wire allow.

.. csv-table:: Unit timing before layout (``make pnr-units-timing``, commit eccd5b9, RTL of d29fffc)
   :header: "unit", "worst slack (ps)", "total slack (ps)", "cells", "run time (s)"

   "``u_thread_select``", "-674.4", "-166,966.1", "26,429", "11"
   "``u_rename``", "-282.5", "-23,494.2", "72,108", "31"
   "``u_checkpoint_store``", "-181.8", "-1,225.9", "30,859", "10"
   "``u_int_free_list``", "+24.0", "0.0", "23,328", "8"
   "``u_fp_free_list``", "-43.7", "-9,388.0", "18,736", "5"
   "``u_dispatch``", "-888.9", "-449,723.5", "66,762", "32"
   "``u_int_sched_a``", "-604.2", "-1,549,724.1", "36,962", "16"
   "``u_int_sched_b``", "-626.9", "-1,698,027.3", "37,125", "15"
   "``u_mem_sched``", "-494.0", "-813,061.4", "31,989", "19"
   "``u_fp_sched``", "-697.2", "-2,006,508.3", "36,328", "21"
   "``u_regread``", "-162.1", "-290.4", "261,789", "165"
   "``u_rob``", "-295.4", "-36,154.3", "101,765", "55"
   "``u_commit_stage``", "+159.3", "0.0", "1,712", "1"
   "``u_flush_ctrl``", "-101.3", "-9,676.4", "1,598", "0"
   "``u_ctrl_apb``", "+125.3", "0.0", "594", "1"
   "``u_perf_counters``", "-345.2", "-6,937.8", "6,419", "2"

The whole run took 8 min 14 s, two units at a time, in at most 1.7 GB.
Every unit that misses has crossings that break the boundary rule or
shares that do not fit. The worst path of dispatch runs from the
checkpoint store's ``ckpt.restore_valid`` through dispatch to its
``credit.fp_inflight_early``, a path across two boundaries. The budget
gives such paths no share that both units can meet, so the table shows
where the RTL must change before the units can be laid out.

Reduced build synthesis
~~~~~~~~~~~~~~~~~~~~~~~

``make pnr-synth`` ran on commit e3dcc4c with four threads in 2,647 s at a
peak of 2.6 GB. Its queues still ORed the shadow masks, which commit
2175791 took back, and the reduced build was not synthesized after that. Its worst paths run from ``fe_count`` to ``fe_take``, 23 to
29 levels, at -111.2 to -144.7 ps. ``fe_take`` answers the offer of its own
cycle, and the constraints leave it 1,778 ps between the input delay of
``fe_count`` and the output delay of ``fe_take``. The layout estimate of
synthesis meets the clock with 22 ps to spare.

.. csv-table:: Paths of the reduced build (``make pnr-synth``, commit e3dcc4c)
   :header: "path", "slack (ps)"

   "``fe_count`` to ``fe_take`` (worst)", "-144.7"
   "into thread select, ``fe_count`` to ``u_limits.deduct_second_q``", "-109.5"
   "into the FP free list, from thread select's ``source_q``", "-105.0"
   "into the checkpoint store, ``fe_count`` to ``used_count_q``", "-16.1"
   "into the integer queues, from the memory queue's cancel flops", "+67.3 and +68.2"
   "into the memory queue", "+109.7"
   "into the reorder buffer", "+106.4"
   "into dispatch", "+235.9"
   "wakeup-select, integer queues, within a queue and from A into B", "+248.9 and +375.5"
   "wakeup-select, FP queue", "+101.8"
   "wakeup-select, memory queue", "+168.6"
   "shadow masks, integer, FP and memory queues", "+68.2, +82.2 and +117.8"
   "CAM lookup, integer and FP map", "+1,443.2 and +1,589.3"
   "writeback to operand", "+707.8"

``make pnr-synth-units`` (``UNITS_SYNTH=whole``) ran on commit 511b3fe
with four threads in 588 s and kept all sixteen unit instances (779,887
cells, 77,127 registers, 104,334.2 um2). Its worst setup slack is
-913.0 ps, from the memory queue's cancel flops into dispatch's FP shadow
registers, because no logic moves across the kept units. On commit
29eda61 it gave -729.4 ps on the same kind of path. The flat synthesis
stays the measure of the paths between units.

Unit synthesis
~~~~~~~~~~~~~~

A unit can be synthesized in the engine with every other unit as a black
box (``make $PWD/build/impl/units/check/<module>/synth/kv_engine.v
UNITS_SYNTH=apart``, from a copy of ``rtl`` in ``build/impl/units/rtl``,
with ``RTL_PNR_LIST=rtl/kv_engine.f`` for the product sizes). Paths that
start or end at a black box pin get a guessed share of the cycle, so these
runs judge the paths inside a unit. The reorder buffer was measured this
way before and after its two write ports per bank (commit 7ff7986) and its
commit paths off the pick (commit 3ce3881). The full-size runs keep the
commit register flat beside it.

.. csv-table:: Reorder buffer unit synthesis
   :header: "commit", "sizes", "``kv_rob`` cells", "worst path into ``u_rob``", "slack (ps), levels"

   "511b3fe", "reduced", "138,351", "``win_q[58]`` to ``u_report.st_release[1]``", "-564.3, 45"
   "7ff7986", "reduced", "113,017", "``win_q[74]`` to ``head_pc_q[84]``", "-376.1, 44"
   "511b3fe", "product", "286,273", "``win_q[109]`` to ``u_report.st_release[11]``", "-407.3, 55"
   "3ce3881", "product", "246,134", "``win_q[69]`` to ``u_report.st_release[33]``", "-98.2, 41"
   "84d78b9", "product", "265,639", "``wb[909]`` to ``u_window.head_irq_q[0]``", "+30.3, 19"

Two write ports per bank remove 25,334 cells (18%) of the reduced reorder
buffer. In the flat synthesis of commit e3dcc4c the reorder buffer meets
the clock with 85.5 ps to spare. The unit layout table below is of the
reorder buffer before both changes.

The run of commit 84d78b9 has the partition decode registers, the window
flags named by the window id registers and the registered interrupt
request (``microarchitecture.rst``, Partition decode). It ran with four
threads at a load average near 90, in 894 s, with the commit register
boxed like every other unit. Its worst setup slack is +30.3 ps (total
0 ps), from the writeback input through the window flags to the interrupt
register, and the layout estimate of the run meets the clock with 54 ps to
spare. No path of the reorder buffer starts at the partition registers,
and no store gate (``gates_q``) is among the ten worst endpoints, the last
of which has +157.0 ps. The estimate of the module alone, whose ports get
guessed shares, misses by up to -178.8 ps from ``flush.kill`` to
``commit.cm``, by -161.2 ps from the writeback input to the interrupt
register and by -155.1 ps from the dispatch slots to ``gates_q``.

Layout
~~~~~~

``make pnr`` ran end to end on commit 15a90e8, with the RTL of commit
511b3fe and two layouts at a time with four threads each. It kept the
synthesis of ``make pnr-synth-units`` made on the same RTL (779,887 cells,
77,127 registers, 588 s), laid out the units, ran the equivalence checks
and wrote the table, and it failed with 56 misses. Fourteen of the sixteen
units were routed with every net and no DRC marker. The commit register
stopped in pin placement, because its 1,970 pins did not fit the edge of
its core. It was laid out again after the run on a fixed die. Register
read (262,939 cells), which runs alone after the others, was stopped at
its start so that the layouts ended before the machine was needed. The
machine was shared with simulations and other syntheses at a load average
near 90 on eight cores for the first hour.

Three settings were changed while the run went on, each for the units
that started after it (Unit layout): rename and the reorder buffer were
laid out with setup repair on every failing endpoint and a hold margin of
10 ps, dispatch with a 10 ps margin, and the FP queue and integer queue B
without the setup trade of the second hold repair. Every other unit had
the settings of commit 5af8589.

.. _unit layout table:

.. csv-table:: Unit layouts of the reduced build (``make pnr``, commit 15a90e8, RTL of 511b3fe)
   :header: "unit", "cells in synthesis", "cells", "area (um2)", "utilization (%)", "setup WC / BC (ps)", "hold WC / BC (ps)", "setup at registers, WC (ps)", "DRC markers", "routed nets", "equivalence", "run time (s)", "peak memory (MB)"

   "``u_checkpoint_store``", "30,523", "37,653", "5,101.9", "58.3", "-151.2 / +8.5", "+42.3 / +4.4", "-151.2", "0", "38,554 of 38,554", "exit 3", "308", "776"
   "``u_commit_stage``", "1,696", "stopped in pin placement", "-", "-", "-", "-", "-", "-", "-", "not run", "-", "-"
   "``u_commit_stage``, laid out again", "1,696", "9,929", "955.8", "22.1", "-1,127.1 / -988.3", "+51.3 / +17.9", "-163.1", "0", "10,899 of 10,899", "proved", "133", "271"
   "``u_ctrl_apb``", "586", "1,529", "152.1", "11.9", "-170.0 / -5.6", "+47.2 / +13.3", "-164.8", "0", "1,590 of 1,590", "exit 3", "116", "397"
   "``u_dispatch``", "65,771", "85,139", "9,218.0", "36.4", "-225.3 / +77.9", "+49.0 / -7.8", "-28.8", "0", "87,086 of 87,086", "exit 3", "1,127", "1,581"
   "``u_flush_ctrl``", "1,594", "7,149", "735.6", "17.0", "-140.3 / +12.8", "+46.4 / +8.4", "-140.3", "0", "7,733 of 7,733", "exit 3", "96", "428"
   "``u_fp_free_list``", "18,928", "20,856", "2,496.1", "55.0", "-156.5 / -0.3", "+50.5 / +16.3", "-156.5", "0", "21,206 of 21,206", "exit 3", "264", "508"
   "``u_fp_sched``", "37,404", "45,824", "5,977.5", "57.9", "-107.3 / +26.3", "+34.5 / -3.5", "-107.3", "0", "47,454 of 47,454", "exit 3", "765", "1,030"
   "``u_int_free_list``", "23,037", "25,423", "3,046.2", "54.7", "-175.2 / -10.9", "+56.7 / +16.2", "-175.2", "0", "25,807 of 25,807", "exit 3", "283", "551"
   "``u_int_sched_a``", "37,231", "45,138", "5,893.0", "57.4", "-155.3 / -2.4", "+37.6 / +15.4", "-155.3", "0", "46,767 of 46,767", "exit 3", "378", "918"
   "``u_int_sched_b``", "37,273", "45,336", "5,915.2", "57.6", "-96.0 / +32.9", "+41.1 / -28.4", "-96.0", "0", "46,967 of 46,967", "exit 3", "617", "990"
   "``u_mem_sched``", "32,482", "39,988", "5,106.7", "58.3", "-480.1 / -74.3", "+52.8 / +16.3", "-480.1", "0", "41,033 of 41,033", "exit 3", "313", "868"
   "``u_perf_counters``", "6,211", "6,851", "908.8", "53.8", "+25.8 / +136.2", "+49.3 / +16.9", "+74.4", "0", "6,945 of 6,945", "exit 3", "112", "273"
   "``u_regread``", "262,939", "stopped at its start", "-", "-", "-", "-", "-", "-", "-", "not run", "-", "-"
   "``u_rename``", "71,765", "95,377", "11,111.0", "61.8", "-144.5 / +27.1", "+17.5 / -1.8", "-144.5", "0", "97,238 of 97,238", "exit 3", "2,519", "1,674"
   "``u_rob``", "127,704", "162,874", "20,861.3", "58.4", "-30.0 / +25.1", "-21.7 / -45.9", "+18.7", "0", "164,584 of 164,584", "exit 3", "3,926", "2,816"
   "``u_thread_select``", "24,713", "44,438", "4,825.4", "61.1", "-234.1 / +57.4", "+44.5 / +7.8", "-117.4", "0", "47,792 of 47,792", "exit 3", "262", "700"

Cells and area are those of the routed unit without fill and tap cells.
The setup and hold columns give the worst slack of the unit at each
corner. The column of setup at the registers leaves out the paths from an
input to an output of the unit. The equivalence column is the check of the
routed module in its place in the engine (Unit proofs). The commit
register was laid out again after the run, on commit 77562ff with its
70 um die (``make pnr-layout-unit UNIT=u_commit_stage``), and every routed
module was then checked again with ``make pnr-equivalence-routed``.

- Only the counters meet setup and hold at both corners. Every unit that
  finished is routed with no DRC marker.
- The reorder buffer misses setup at WC (-30.0 ps) and hold at both
  corners (-21.7 and -45.9 ps) on ``commit.head_rob``. Its worst setup
  path runs from the partition inputs (``cfg.part``) straight to that
  output.
- With 30 ps of hold uncertainty the units grow far less in hold repair
  than before. The checkpoint store grew from 30,523 cells in synthesis to
  37,653 (it was 69,304 on commit 29eda61), the queues from about 37,300 to
  about 45,300 (about 65,000 before), dispatch to 85,139 (86,603) and rename
  to 95,377 (107,070).
- Most setup misses at WC are on outputs with an early share: the queues'
  ``port_occ``, the free counts of the free lists and the checkpoint store,
  the flush controller's freed checkpoint ids and rename's
  ``ds_out.slot``, by up to 175.2 ps. An output launched from a register
  must not change for 100 ps at BC and must settle by its share at WC, and
  with a share near 250 ps its hold buffers leave no room at WC. Where the
  hold repair could not take setup slack (rename, reorder buffer,
  dispatch, FP queue, integer queue B), hold at BC stayed failing instead,
  by 1.8 to 45.9 ps.
- The commit register misses by -1,127.1 ps on the head events that it
  passes straight through. Their outputs have no other end in the engine,
  so they take the last budget entry (1,200 ps), while their inputs from
  the reorder buffer settle late.
- The memory queue misses by -480.1 ps at its registers, from the late
  share of the queue write entries to its occupancy counts (Budget table).
- Thread select (-234.1 ps) and dispatch (-225.3 ps) miss on paths through
  the unit that lie on chains that already miss in synthesis.

Unit proofs
~~~~~~~~~~~

In ``make pnr`` on commit 15a90e8 every check of a routed module, and the
glue check, ended with exit 3 within 2 to 5 s, before any proof. The
engine module of the synthesis drives net ``_14266_`` from all sixteen
bits of the commit register's ``release_out.head_rob`` output and from a
tie cell, and the checker refuses a net with two drivers. The commit
register never assigns ``release_out.head_rob``, and synthesis ties off the
interface signal that the other units read. The same rejection ended a
copy of every check with the tie cell taken out of the netlist, because
the sixteen output bits still share the net. In the second run of ``make
pnr-equivalence-routed``, with the commit register routed, its own check
was proved in 8 s (its outputs are not driven inside it there), and every
other check again ended with exit 3. No other routed unit is proved on
this RTL.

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

- The layout of register read, which was stopped at its start.
- Any layout or proof of a routed unit on the RTL of the second timing
  pass (commit e3dcc4c or later). The layout and proofs above are of the
  RTL of commit 511b3fe.
- ``make pnr-synth`` and ``make gls`` on the released RTL (commit
  2175791), whose shadow mask update differs from commit e3dcc4c.
- ``make pnr-equivalence-units`` on the RTL of the second timing pass.
- The checks of whole mode on the netlist of ``make pnr-synth-units`` of
  commit 29eda61.
- Any routed run of the wires and hold between units.
- Any layout with the port delays of the per-bit budget, and ``make
  pnr-units-timing UNITS_SYNTH=apart``.
- The boundary check, the budget and the unit timing on RTL with the
  scheduler cluster.
- Any synthesis that keeps the units, unit timing, layout or proof of the
  rename cluster. The rows of thread select, rename, the free lists and
  the checkpoint store in the tables above are of the RTL before it.
- ``make synth`` and ``make pnr-synth`` with the watched path
  ``rn1_keys``.
