Implementation
==============

The engine is implemented in ASAP7 with one core clock of 2,778 ps
(360 MHz). We synthesize the product configuration to see its size and its
worst paths, and we place and route the reduced configuration unit by unit.
Timing is judged at the slow corner in synthesis and at the slow (WC) and
fast (BC) corners after routing. The tools that run each step, and their
versions, are listed in ``tools/README.rst``, and their commands are in
``tools/impl.mk``.

Flow
----

.. list-table::
   :header-rows: 1

   * - target
     - configuration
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
       every unit through the stock OpenROAD-flow-scripts flow with
       ``syn/config.mk`` and ``syn/kv_unit.sdc``, the equivalence check of
       every routed unit in its place in the engine, and the table of
       results, all in ``build/impl/units``
   * - ``make pnr-equivalence-units``
     - reduced
     - the same synthesis, then the equivalence check of each synthesized
       unit in its place

The steps of ``make pnr`` can also be run one at a time as ``make
pnr-synth-units``, ``make pnr-layout-units``, ``make
pnr-equivalence-routed`` and ``make pnr-report``. ``make pnr-layout-unit
UNIT=u_rob`` lays out one unit instance.

A target passes only on a complete result:

- ``make synth`` fails if a figure, the ten worst paths or a watched path is
  missing from its summary, or if the setup slack is negative.
- ``make pnr`` fails unless every unit has its sign-off figures, every net
  of every unit is routed, the router leaves no DRC marker, setup and hold
  slack are not negative at WC and BC, and every routed unit and the
  engine's own logic end their equivalence checks with a proof. A layout
  or check that stops early leaves its row of the table unfinished, which
  fails the target. A failed unit does not stop the others.
- ``make pnr`` synthesizes from a copy of ``rtl/`` taken at its start, and
  the references of the equivalence checks are written from the same copy.

The whole-block layout of the reduced build (``make pnr-layout``) and the
flat equivalence check of its routed netlist (``make pnr-equivalence``)
were removed. The first ran for hours in most of the machine's memory and
missed hold at every input, and the second gave no answer. The unit
layouts and the unit proofs of the routed units replace them.

Libraries and settings
~~~~~~~~~~~~~~~~~~~~~~

- Synthesis uses the regular-threshold cells at the slow corner (SS, 0.63 V,
  100 C), NLDM tables. The platform's barred cells (``*x1p*``, ``*xp*``,
  ``SDF*``, ``ICG*``) are not used.
- Registers keep the polarity of the RTL, so that the equivalence check can
  pair them.
- The register files, the reorder buffer payload and the checkpoint
  snapshots are flop arrays behind ``kv_ram_mp``, because no macro of the
  PDK has their ports. The memory limit of synthesis is raised so that
  they are built from flops.
- Layout corners are WC (SS, 0.63 V, 100 C) and BC (FF, 0.77 V, 25 C).

Sizes for place and route
~~~~~~~~~~~~~~~~~~~~~~~~~

Place and route uses the reduced configuration (``KV_CFG_PNR``): two
threads, 160 integer and 128 FP physical registers, a 128-entry reorder
buffer, 16 checkpoints, queues of 16, 16, 20 and 16 entries, and 32 load
and 24 store ids. It comes from the same ``kv_pkg`` and the same sources as
the product. The reduced build is still about 860,000 cells, far past the
40,000 at which the requirements allow reduced sizes, so it is laid out
unit by unit.

Unit layout
-----------

Each unit instance of ``kv_engine`` (the ``u_*`` instances) is laid out
alone. The unit comes from the synthesis of the reduced build that keeps
every unit as a module, with the ports that synthesis gives it, so no
wrapper is written for any unit. An interface port becomes one port for
each member of its modport (``cfg.mode``). ``kv_free_list`` and
``kv_int_sched`` have two instances each, with other parameters, and each
instance is its own module and its own layout.

- ``syn/config.mk`` serves every unit. ``UNIT`` names the instance, and
  the make include passes the module that synthesis kept for it and its
  netlist.
- Pins go on M4 and M6 at the left and right edges and on M5 and M7 at the
  top and bottom, because several units have more port bits than their
  core's edge holds on one layer. Core utilization is 50% and placement
  density 0.60. Dispatch (10,906 port bits) takes 30% and thread select
  (6,215) 40%, so that their edges hold their pins. The control registers
  and the flush controller get fixed dies of 40 um and 70 um.
- Global placement is neither timing- nor routability-driven, to keep the
  two large units (register read, reorder buffer) within their share of
  time and memory.
- Hold is repaired with a margin of 10 ps. After the clock tree a second
  hold repair may add up to as many buffers as the unit has cells, in up to
  three passes, because every port bit needs its own hold delay and the
  small units have more port bits than cells (``syn/repair_hold.tcl``).
- Incremental repair after global routing is skipped, because the router
  can stop with DRT-9419 after it on a clock that is missed by far.
- ``syn/signoff.tcl`` writes the figures of each unit after the final
  extraction: cells and area without fill and tap cells, utilization,
  worst and total slack for setup and hold at each corner, the signal
  nets with two pins or more and how many of them have a wire, and the
  router's DRC markers.

At most two units are laid out at a time (``LAYOUT_JOBS``), and a unit of
more than 150,000 cells alone (``LAYOUT_LARGE``). Each layout runs under a
cap of 8 GB on the sum of its processes (``LAYOUT_CAP_MB``,
``syn/run_capped.py``), and is stopped past it.

Constraints
-----------

The engine's constraints are ``syn/kv_engine.sdc``, read by both
syntheses. They hold the core clock ``core_clk`` on ``clk``, with a
period of 2,778 ps and 100 ps of uncertainty. The port delays are given on
a virtual clock ``core_clk_io`` of the same period, because the outside
units' flops hang on the same clock tree as the engine's, and synthesis
counts them from the clock's edge at the registers. There are no timing
exceptions.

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

``syn/kv_unit.sdc`` constrains every unit. It has the same clock and
uncertainty, and it gives every port of the unit a maximum and a minimum
delay from a table of the unit's ports. That table is written from the
engine module of the synthesized netlist (``tools/unit_netlist.py
ports``), and names for each port the engine ports and the other units at
its other end, through the engine's own gates.

- A port that meets an engine port takes that port's delays from the table
  above.
- A port between units takes its delays from one budget table. An entry
  gives the time after the clock at which the driving unit's output has
  settled (its share) and a wire allowance. The driving unit's output
  delay is the period less the share, and the loading unit's input delay
  is the share plus the wire allowance. Both sides of a path therefore
  split the cycle the same way, with the wire allowance left between them.
- For hold, an output between units must not change before 100 ps after
  its clock, and the loading unit's input delay assumes exactly that. The
  check at the output adds the clock uncertainty to its delay, so the
  output's minimum delay is 0 ps, and the uncertainty is counted once on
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
the tree's latency at that register at each corner, so hold at the ports
is judged against the unit's own tree at WC and at BC. The first register
of the unit is taken, and the spread of the tree within a unit is left to
hold repair.

What the unit layouts do not cover
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The wires between units and hold between units are in no routed run. A
unit's output is timed against an output delay and the next unit's input
against an input delay, and each unit builds its own clock tree, with no
common root. A routed engine could therefore miss the wakeup-select loop
by the wire between two queues, or hold between a large and a small unit,
while every unit passes. Setup on those wires rests on the wire allowance
of the budget and on the flat synthesis of both builds (``make synth``,
``make pnr-synth``), whose layout estimate includes wires and which must
meet the clock. Hold between units rests on the 100 ps hold share alone.

Results
-------

Synthesis
~~~~~~~~~

``make synth`` ran on commit 97b26ff with four threads, while tests and
proofs shared the machine. That commit holds the second timing pass
(``doc/microarchitecture.rst``) except the registered APB response, which
changes only the register block. The commit report and store releases
leave from flops, the reorder buffer payload is banked, thread select
leaves reorder buffer, load and store ids to RN1 and steers from flopped
state, commit releases pass a register before the free lists, and the
kill compare is out of the wakeup-select loop. It misses the clock by
296.7 ps, against 499.5 ps for commit 84ff60b. The table keeps the earlier
runs.

.. list-table:: Synthesis at the slow corner, 2,778 ps (``make synth``)
   :header-rows: 1

   * - figure
     - commit 97b26ff
     - commit 84ff60b
     - commit 2f37947
     - before the restructuring
   * - cells
     - 1,640,562
     - 1,831,756
     - 1,738,012
     - 1,650,817
   * - registers
     - 153,673
     - 152,438
     - 151,563
     - 149,007
   * - area (um2)
     - 218,630.7
     - 241,603.5
     - 231,779.6
     - 222,589
   * - worst setup slack (ps)
     - -296.7
     - -499.5
     - -630.3
     - -4,494.1
   * - total negative slack (ps)
     - -166,763
     - -801,954
     - -1,414,462
     - -44,760,385
   * - run time (s)
     - 1,794
     - 896
     - 1,335
     - 395

Synthesis also estimates the layout (wires, clock tree, buffers at the
ports) and puts commit 97b26ff at 66 ps to spare (a 30 ps miss for commit
84ff60b), with its latest path from the reorder buffer's commit window
(``u_rob.win_q``) into the head PC registers.

.. list-table:: Ten worst paths (``make synth``, commit 97b26ff)
   :header-rows: 1

   * - start point
     - end point
     - slack (ps)
     - levels
   * - ``u_flush_ctrl.ckpt_q[15]``
     - ``u_thread_select.u_limits.regain_base_q[109]``
     - -296.7
     - 44
   * - ``u_flush_ctrl.ckpt_q[15]``
     - ``u_thread_select.u_limits.regain_base_q[99]``
     - -296.3
     - 44
   * - ``u_flush_ctrl.ckpt_q[15]``
     - ``u_thread_select.u_limits.regain_base_q[98]``
     - -296.3
     - 44
   * - ``u_flush_ctrl.ckpt_q[15]``
     - ``u_thread_select.u_limits.regain_base_q[383]``
     - -278.5
     - 43
   * - ``u_flush_ctrl.ckpt_q[15]``
     - ``u_thread_select.u_limits.regain_base_q[384]``
     - -278.5
     - 43
   * - ``u_flush_ctrl.ckpt_q[15]``
     - ``u_thread_select.u_limits.regain_base_q[385]``
     - -278.5
     - 43
   * - ``u_flush_ctrl.ckpt_q[15]``
     - ``u_thread_select.u_limits.regain_base_q[386]``
     - -278.5
     - 43
   * - ``u_flush_ctrl.ckpt_q[15]``
     - ``u_thread_select.u_limits.regain_base_q[387]``
     - -278.5
     - 43
   * - ``u_flush_ctrl.ckpt_q[15]``
     - ``u_thread_select.u_limits.regain_base_q[388]``
     - -278.5
     - 43
   * - ``u_flush_ctrl.ckpt_q[15]``
     - ``u_thread_select.u_limits.regain_base_q[103]``
     - -271.5
     - 46

.. list-table:: Watched paths (``make synth``, commit 97b26ff)
   :header-rows: 1

   * - path
     - start point
     - end point
     - slack (ps)
     - levels
     - slack at commit 84ff60b (ps)
   * - wakeup-select, integer queues
     - ``u_fp_sched.u_core.divider_busy_q``
     - ``u_int_sched_a.u_core.ready_q[85]``
     - -75.9
     - 37
     - -119.4
   * - wakeup-select, FP queue
     - ``u_fp_sched.u_core.divider_busy_q``
     - ``u_fp_sched.u_core.ready_q[27]``
     - -22.7
     - 39
     - -129.5
   * - wakeup-select, memory queue
     - ``u_fp_sched.u_core.divider_busy_q``
     - ``u_mem_sched.u_core.ready_q[55]``
     - -95.6
     - 36
     - -79.1
   * - CAM lookup, integer map
     - ``u_rename.u_int_cam.entry_name[1263]``
     - ``u_rename.rn2_int_tag[51]``
     - +1,352.8
     - 17
     - +1,396.3
   * - CAM lookup, FP map
     - ``u_rename.u_fp_cam.entry_name[920]``
     - ``u_rename.rn2_fp_tag[40]``
     - +1,378.7
     - 17
     - +1,335.3
   * - writeback to operand
     - ``wb[848]``
     - ``u_regread.iss_q[2281]``
     - +713.8
     - 6
     - +737.8

.. list-table:: Worst path into each unit (``make synth``, commit 97b26ff)
   :header-rows: 1

   * - unit
     - start point
     - end point
     - slack (ps)
     - levels
   * - ``u_checkpoint_store``
     - ``fe_count[2]``
     - ``u_checkpoint_store.ckpt_rob_q[12]``
     - -206.6
     - 47
   * - ``u_commit_stage``
     - ``u_rob.row_q[36]``
     - ``u_commit_stage.cm_q[563]``
     - -13.5
     - 45
   * - ``u_ctrl_apb``
     - ``rst_n``
     - ``u_ctrl_apb.cap_int_reg[5]``
     - +1,029.1
     - 21
   * - ``u_dispatch``
     - ``fe_count[0]``
     - ``u_dispatch.u_alloc.grant_sq_q[9]``
     - -53.2
     - 41
   * - ``u_flush_ctrl``
     - ``wb[218]``
     - ``u_flush_ctrl.kill_q[23]``
     - +194.6
     - 11
   * - ``u_fp_free_list``
     - ``u_thread_select.source_q[11]``
     - ``u_fp_free_list.inflight_q[68]``
     - -25.1
     - 36
   * - ``u_fp_sched``
     - ``u_fp_sched.u_core.divider_busy_q``
     - ``u_fp_sched.u_core.mask_q[505]``
     - -143.6
     - 40
   * - ``u_int_free_list``
     - ``u_thread_select.source_q[11]``
     - ``u_int_free_list.avail_q[246]``
     - -6.8
     - 37
   * - ``u_int_sched_a``
     - ``u_fp_sched.u_core.divider_busy_q``
     - ``u_int_sched_a.u_core.mask_q[108]``
     - -146.2
     - 41
   * - ``u_int_sched_b``
     - ``u_fp_sched.u_core.divider_busy_q``
     - ``u_int_sched_b.u_core.mask_q[558]``
     - -128.8
     - 39
   * - ``u_mem_sched``
     - ``u_fp_sched.u_core.divider_busy_q``
     - ``u_mem_sched.u_core.mask_q[25]``
     - -188.0
     - 42
   * - ``u_perf_counters``
     - ``fe_count[0]``
     - ``u_perf_counters.renamed_q[1]``
     - +272.3
     - 39
   * - ``u_regread``
     - ``wb[2067]``
     - ``u_regread.late_valid_q[0]``
     - +319.9
     - 12
   * - ``u_rename``
     - ``u_rename.rn2_slot[1013]``
     - ``u_rename.u_int_cam.entry_valid[248]``
     - +804.0
     - 27
   * - ``u_rob``
     - ``u_rob.row_q[36]``
     - ``u_rob.u_report.cm_report[572]``
     - -71.5
     - 47
   * - ``u_thread_select``
     - ``u_flush_ctrl.ckpt_q[15]``
     - ``u_thread_select.u_limits.regain_base_q[109]``
     - -296.7
     - 44

The worst paths now run from the flush controller's checkpoint registers
into thread select's recovery pool base (``regain_base_q``), 44 levels.
The checkpoint store misses by 206.6 ps from ``fe_count`` into the group's
first reorder buffer index, which is still written in the TS cycle with its
enable from the take. The queues miss by 128.8 to 188.0 ps into their mask
registers, the reorder buffer by 71.5 ps into the commit report registers,
dispatch by 53.2 ps from ``fe_count`` into its store id reservation, and
the commit register and the free lists by 6.8 to 25.1 ps. The integer and
FP wakeup-select loops improved by 43.5 and 106.8 ps and miss by 75.9 and
22.7 ps. The memory queue's loop misses by 95.6 ps, 16.5 ps more than
before. The CAM lookups
and writeback to operand meet the clock. The reduced build was not
synthesized on this RTL.

``make pnr-synth`` of the reduced build (two threads, half-size tables)
was run twice more. On commit c3e5c03, the RTL of the full-size run above
with only the divide owner reset and a shared id advance added, it gave
808,865 cells, 73,555 registers and a worst setup slack of -336.5 ps, from
thread select's early pool limits into the stall counters and
``fe_take``. The RTL was then changed in four units
(``doc/microarchitecture.rst``): the free lists count commit releases by
slot from flopped valids, the reorder buffer compares each exception event
with the record before it picks the oldest and keeps its store ids apart
from the payload, the flush controller frees checkpoints without waiting
for the kill filter, and thread select precomputes its deductions and
flops its stall causes. ``make pnr-synth`` of that RTL (commit 6d048af,
which differs from the released RTL only in formatting) gives the figures
below.

.. list-table:: Synthesis of the reduced build (``make pnr-synth``)
   :header-rows: 1

   * - figure
     - commit 6d048af
     - commit c3e5c03
   * - cells
     - 857,612
     - 808,865
   * - registers
     - 74,119
     - 73,555
   * - area (um2)
     - 111,936.1
     - 107,718.7
   * - worst setup slack (ps)
     - -217.8
     - -336.5
   * - total negative slack (ps)
     - -20,954.8
     - -107,035.7
   * - wakeup-select, integer queues (ps)
     - -2.7
     - +259.5
   * - wakeup-select, FP queue (ps)
     - -20.9
     - +152.3
   * - wakeup-select, memory queue (ps)
     - +63.9
     - +252.2
   * - CAM lookup, integer and FP map (ps)
     - +1,522.2 and +1,585.1
     - +1,495.2 and +1,611.3
   * - writeback to operand (ps)
     - +711.0
     - +708.4
   * - run time (s)
     - 1,232
     - 769

On commit 6d048af the worst paths run from the reorder buffer's commit
window (``u_rob.win_q``) to the ``st_release`` outputs, 38 to 40 levels,
at -188 to -218 ps, which leaves 700 ps of output delay behind them. The
commit release into the free lists no longer shows among the misses. The
worst path into each unit misses in the checkpoint store (-100.2 ps from a
queue free count), the FP free list (-99.1 ps from thread select's
``source_q``), the four queues (-32.2 to -52.3 ps from the memory queue's
cancel flops through the kill compare) and thread select (-33.6 ps from a
queue free count into ``deduct_q``). The reorder buffer's own registers
meet the clock (+68.6 ps), as do dispatch (+86.9 ps), the counters
(+289.4 ps) and the flush controller (+361.2 ps). The wakeup-select loops
sit within 21 ps of the clock in both runs, and their slack moves by more
than that between runs of nearly equal logic.

Gate-level runs
~~~~~~~~~~~~~~~

``make gls`` ran on the reduced netlists of commits c3e5c03 and 6d048af,
with the PDK's cell models and every flop starting unknown, and passed on
both. ``tb_xstart`` checks that every control output is known from the
second reset cycle on and that ID and POLICY are read and written in the
first cycles after reset. ``tb_qsort`` then ran against the reference
model and committed 20,949 micro-ops in 7,083 cycles on each netlist.

Each unit was also synthesized alone with registered inputs and outputs
through the same script while it was restructured. Those runs met
2,778 ps for the four queues together (+94.0 ps), the free list
(+462.0 ps), the checkpoint store (+519.2 ps), the counters (+355.6 ps
with the APB ports), dispatch (+127.2 ps), register read (+326.3 ps),
rename (+664.8 ps) and the flush controller (+63.2 ps). After the last
changes the reorder buffer missed by 44.2 ps, in its commit take into the
head and window registers, and thread select by 187.7 ps, from a queue
free count through the steering balance to the RN1 keys. The reorder
buffer was synthesized alone twice more, with four threads, after its
commit report and store releases were registered and its payload banked:

- Commit cbcc10c has 282,775 cells and misses by 14.5 ps, from a window
  register through the commit take into the count of store releases kept
  for idle (55 levels). Its other nine worst endpoints are that count's
  second bit (+5.9 ps) and the store release and commit report registers
  (+15.8 to +32.6 ps). The take into the head and window registers is not
  among the ten worst endpoints.
- Commit ab89b18 counts the releases from the output registers. It has
  279,335 cells and misses by 199.8 ps, from a bank row register
  (``row_q``) through the commit take and the slot assembly into the
  commit report registers (47 levels). The ten worst endpoints are all
  commit report bits, at -173.9 ps and worse.

The two runs differ by about 216 ps on the same kind of path, although the
logic between them differs only in the idle count. The slot assembly was
then changed to select by the prefix masks and the one-hot first take
instead of the binary takes, and that version has not been synthesized. Thread select's
figure moved by up to 226 ps between runs of nearly equal logic. The
misses that remain in the whole engine are paths between units, which the
unit runs cut at registered ports.

Layout
~~~~~~

``make pnr`` has not been run end to end yet. Its steps were run one at a
time on the RTL of commit 29eda61: ``make pnr-synth-units`` (above),
``make pnr-layout-units`` with two layouts at a time, each routed module's
check as soon as its instances were routed (the rules of ``make
pnr-equivalence-routed``), and ``make pnr-report``. The machine was shared
with the simulations and proofs of other work, at a load average near 70
on eight cores, so the run times are long. The two units over 150,000
cells must be laid out alone, after the others. The reorder buffer
(210,428 cells in synthesis) was stopped in clock tree synthesis after
1,020 s, at a peak of 3,062 MB, to end the runs in time, and register read
(262,223 cells) was not started.

.. _unit layout table:

.. list-table:: Unit layouts of the reduced build (``make pnr`` steps, commit 29eda61)
   :header-rows: 1

   * - unit
     - cells
     - area (um2)
     - utilization (%)
     - setup WC / BC (ps)
     - hold WC / BC (ps)
     - setup at registers, WC (ps)
     - DRC markers
     - routed nets
     - equivalence
     - run time (s)
     - peak memory (MB)
   * - ``u_checkpoint_store``
     - 69,304
     - 7,735.3
     - 86.5
     - -970.2 / -639.6
     - +27.5 / +8.5
     - +165.7
     - 0
     - 70,175 of 70,175
     - proved
     - 571
     - 928
   * - ``u_ctrl_apb``
     - 1,184
     - 111.3
     - 8.7
     - +125.3 / +387.9
     - +49.0 / +6.7
     - +656.0
     - 0
     - 1,245 of 1,245
     - proved
     - 105
     - 335
   * - ``u_dispatch``
     - 86,603
     - 9,326.0
     - 37.0
     - -1,544.3 / -883.2
     - +31.0 / -0.6
     - -508.1
     - 0
     - 88,469 of 88,469
     - proved
     - 1,396
     - 2,313
   * - ``u_flush_ctrl``
     - 6,762
     - 685.2
     - 15.8
     - +27.4 / +517.7
     - +26.2 / +6.7
     - +27.4
     - 0
     - 7,330 of 7,330
     - proved
     - 117
     - 409
   * - ``u_fp_free_list``
     - 26,274
     - 2,935.4
     - 64.7
     - +113.8 / +739.4
     - +62.3 / +10.1
     - +113.8
     - 0
     - 26,583 of 26,583
     - proved
     - 227
     - 531
   * - ``u_fp_sched``
     - 65,109
     - 7,666.4
     - 75.0
     - -1,162.7 / -711.6
     - +40.9 / +1.0
     - -84.3
     - 0
     - 66,719 of 66,719
     - proved
     - 790
     - 1,045
   * - ``u_int_free_list``
     - 30,080
     - 3,512.9
     - 65.9
     - +107.6 / +733.9
     - +67.7 / +9.3
     - +107.6
     - 0
     - 30,420 of 30,420
     - proved
     - 352
     - 579
   * - ``u_int_sched_a``
     - 65,299
     - 7,684.0
     - 75.2
     - -1,186.7 / -724.0
     - +35.1 / +2.1
     - -79.3
     - 0
     - 66,919 of 66,919
     - proved
     - 678
     - 1,043
   * - ``u_int_sched_b``
     - 64,579
     - 7,645.5
     - 74.8
     - -1,187.3 / -732.3
     - +41.2 / +8.6
     - -78.1
     - 0
     - 66,184 of 66,184
     - proved
     - 579
     - 1,038
   * - ``u_mem_sched``
     - 53,852
     - 6,349.3
     - 72.3
     - -1,450.0 / -864.8
     - +41.8 / +2.7
     - -247.9
     - 0
     - 54,909 of 54,909
     - proved
     - 628
     - 973
   * - ``u_perf_counters``
     - 13,120
     - 1,446.2
     - 85.4
     - -851.2 / -539.3
     - +34.9 / +8.7
     - -420.2
     - 0
     - 13,214 of 13,214
     - proved
     - 189
     - 421
   * - ``u_regread``
     - not started
     - -
     - -
     - -
     - -
     - -
     - -
     - -
     - not run
     - -
     - -
   * - ``u_rename``
     - 107,070
     - 12,008.7
     - 66.8
     - -959.2 / -599.4
     - +27.3 / +5.4
     - +132.6
     - 0
     - 108,928 of 108,928
     - proved
     - 1,554
     - 1,875
   * - ``u_rob``
     - stopped in clock tree synthesis after 1,020 s, 3,062 MB
     - -
     - -
     - -
     - -
     - -
     - -
     - -
     - not run
     - -
     - -
   * - ``u_thread_select``
     - 45,547
     - 5,050.9
     - 57.4
     - -2,010.0 / -1,118.5
     - +5.8 / +3.6
     - -924.4
     - 0
     - 48,900 of 48,900
     - proved
     - 355
     - 755

Cells and area are those of the routed unit without fill and tap cells.
The setup and hold columns give the worst slack of the unit at each
corner, and the last column the worst setup slack of the paths that start
or end at a register of the unit, leaving out the paths from an input to
an output. The equivalence column is the check of the routed module in its
place in the engine. ``kv_free_list`` and ``kv_int_sched`` are proved
once for both of their routed instances. The engine's own logic (glue, 44
cells) was proved as well. The checks of the routed units took 7 to 498 s
each (dispatch the longest) and at most 1.2 GB.

What the layouts show:

- Every finished unit is routed with every net and no DRC marker, and
  meets hold at both corners except dispatch, whose ``credit`` outputs
  miss hold at BC by up to 0.6 ps after routing.
- The setup misses are on paths from an input to an output of the unit.
  With the one entry of the budget table, such a path has 1,350 ps of
  input delay and 1,578 ps of output delay, more than the period before
  any logic. Either the budget table gets an entry for each pair of units
  on such a chain, with shares taken from the flat synthesis, or the RTL
  puts a register on the chain. The worst of these paths are:

  .. list-table::
     :header-rows: 1

     * - unit
       - from
       - to
     * - checkpoint store
       - ``flush.kill``
       - the map restore values
     * - dispatch
       - the memory queue's ``port_occ``
       - the queue write entries
     * - integer and FP queues
       - the cancel mask
       - the selected micro-op
     * - memory queue
       - ``flush.kill``
       - the selected micro-op
     * - counters
       - the APB read address
       - the read data
     * - thread select
       - the queue free counts
       - the checkpoint allocation state
     * - rename
       - thread select's slots
       - the free lists' pop counts

- At the registers, setup at WC is missed by thread select (924.4 ps),
  dispatch (508.1 ps), the counters (420.2 ps), the memory queue
  (247.9 ps) and the integer and FP queues (78 to 84 ps). Where such a
  path starts at an input from another unit, it also depends on the
  budget. The other finished units meet setup at their registers, and
  every finished unit meets it there at BC.
- Hold buffers are most of each unit's growth. The 100 ps clock
  uncertainty of the constraints holds for hold checks too, and at BC
  many paths between registers inside a unit are shorter than that (hold
  repair found 6,135 failing endpoints in the checkpoint store). The
  checkpoint store grew from 30,709 cells in synthesis to 69,304, and the
  queues from about 36,700 to about 65,000.

Before the unit layouts, the reduced build was laid out twice as one block
through the removed ``make pnr-layout``. The layout of commit 61d7622
(1,126,322 cells, 189,640 of them hold buffers) was routed with no DRC
marker in 6,556 s and 17.9 GB, and missed setup by 1,483.5 ps at WC and
hold by 645.4 ps, with every input flop short of hold by about the tree's
latency. The layout of commit c3e5c03 was stopped in detailed routing
after 2,162 s at 18.2 GB with 565,642 violations open, and had missed
setup by 608.5 ps and hold by 359.5 ps after global routing.

Equivalence
~~~~~~~~~~~

The flat check of the whole routed netlist of the block layout (the
removed ``make pnr-equivalence``) ended after 2,562 s with no answer, and
the same check of the synthesized netlist was stopped after 2,519 s. The
reduced build is therefore proved unit by unit, both as synthesized and
as routed.

Unit proofs
^^^^^^^^^^^

``make pnr-equivalence-units`` proves the synthesized units and ``make
pnr`` the routed ones. Every unit instance of ``kv_engine`` (the ``u_*``
instances) is kept as a module in synthesis, with the ports of its text
and nothing optimized across them. Each unit module is then proved in its
place:

- The reference is ``kv_engine`` written from the RTL with every other unit
  as a black box.
- The netlist is the synthesized ``kv_engine`` module with the unit's own
  module and the same black boxes. Boxes are compared at their pins. In
  ``make pnr`` the unit's module is its routed netlist, without fill and
  tap cells, and a module with two instances is proved once both are
  routed, with both routed modules.
- One more check, ``glue``, takes the engine's own logic with every unit
  boxed. That logic is the wiring of the interfaces and the reset masks of
  the outputs.

A unit is proved inside the engine and not alone, because the width of an
interface at its ports can depend on a parameter set where the interface
is instantiated (``PORTS`` of ``kv_sel_if`` is 3 for the memory queue).
``kv_free_list`` and ``kv_int_sched`` have two instances each with other
parameters, and their checks cover both.

Every check uses the settings of the flat check. The run starts with
``rst_n`` low for two cycles, an X of the RTL may take any value, and
registers without a reset may start in any state that the RTL can match.
Of the references only that of the ``kv_ctrl_apb`` check holds an X, for
``drain_count`` where no arm of a ``unique case`` is taken, and none names
an undriven net. At most two checks run at once, each with a budget of
1,800 s and 6 GB (``UNIT_WALL_S``, ``UNIT_RSS_GB``). A check passes only
if the checker exits with 0. A unit whose check does not end with 0, or
whose reference, synthesis or netlist cannot be made, fails the target,
and so does a unit instance that synthesis did not keep.

By default one synthesis run of the whole reduced build keeps every unit
(``UNITS_SYNTH=whole``). With ``UNITS_SYNTH=apart`` the engine is
synthesized once for each unit, with only that unit kept and every other
unit as a black box, which needs far less memory. Each of these runs has
its own copy of the engine's logic, so the target also proves that copy
against the RTL with every unit boxed (the checks named ``unit/glue``).
The ``kv_engine`` module of the glue check's run and the unit modules of
the other runs are then joined into one netlist,
``build/impl/units/synth/kv_engine.v``, where whole mode writes its own.

How the proofs cover the block
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Each unit check holds for any values at the output pins of the boxed units
and at the engine's inputs, and it compares the engine's outputs and the
input pins of every boxed unit in every cycle. The engine's logic in the
netlist is proved equal to that of the RTL by a glue check, so it can be
swapped for the RTL's in the unit check. What is left shows that, inside
the RTL of the engine, the unit's netlist can stand in for its RTL without
a change at any port of the engine or any pin of another unit, whatever
the other units do. Replacing the units one at a time, and then the
engine's logic, turns the RTL into the netlist. The units and the engine's
logic are all of ``kv_engine``, so together the checks show that the
netlist made of the proved engine module and the unit modules equals the
RTL from reset.

The argument holds because every signal between units crosses the pins of
a kept module, as kept modules have the ports of their text and nothing is
optimized across them. No unit has to be free of combinational paths from
inputs to outputs, because each step keeps every pin equal in every
cycle. That netlist is ``build/impl/units/synth/kv_engine.v`` in both
modes.

The unit proofs do not cover:

- The wiring between units. It is the engine module of the synthesis,
  which is proved by the glue check but is not routed.
- Timing of the proved netlist. In apart mode each unit is timed only in
  its own run, against black boxes.
- Cases that the check settings leave open: a start without two reset
  cycles, X values of the RTL, and clock crossings (the engine has one
  clock).

Unit results
^^^^^^^^^^^^

``make pnr-equivalence-units UNITS_SYNTH=apart`` ran on the RTL of commit
c3e5c03, with two checks at a time, on a machine that also ran a layout of
the reduced build and other jobs (load average near 65 on eight cores).
Every check ended with a proof. The unit checks took 2,586 s of wall time
in all, synthesis included. The per-run glue checks were added to the
target after that, and were run on the same synthesis results in 80 s.

.. list-table:: Unit proofs of the reduced build (``make pnr-equivalence-units UNITS_SYNTH=apart``)
   :header-rows: 1

   * - check
     - instance
     - cells
     - result
     - check (s)
     - peak memory (MB)
     - synthesis (s)
   * - ``glue``
     - ``kv_engine``
     - 44
     - proved
     - 17
     - 199
     - 9
   * - ``kv_checkpoint_store``
     - ``u_checkpoint_store``
     - 31,306
     - proved
     - 74
     - 466
     - 68
   * - ``kv_ctrl_apb``
     - ``u_ctrl_apb``
     - 492
     - proved
     - 12
     - 311
     - 6
   * - ``kv_dispatch``
     - ``u_dispatch``
     - 69,769
     - proved
     - 338
     - 1,126
     - 170
   * - ``kv_flush_ctrl``
     - ``u_flush_ctrl``
     - 1,586
     - proved
     - 5
     - 224
     - 6
   * - ``kv_fp_sched``
     - ``u_fp_sched``
     - 39,921
     - proved
     - 168
     - 606
     - 81
   * - ``kv_free_list``
     - ``u_int_free_list``, ``u_fp_free_list``
     - 22,588 and 18,437
     - proved
     - 66
     - 513
     - 59
   * - ``kv_int_sched``
     - ``u_int_sched_a``, ``u_int_sched_b``
     - 40,192 and 38,795
     - proved
     - 332
     - 703
     - 188
   * - ``kv_mem_sched``
     - ``u_mem_sched``
     - 34,374
     - proved
     - 153
     - 607
     - 156
   * - ``kv_perf_counters``
     - ``u_perf_counters``
     - 6,177
     - proved
     - 7
     - 228
     - 7
   * - ``kv_regread``
     - ``u_regread``
     - 260,866
     - proved
     - 981
     - 2,649
     - 408
   * - ``kv_rename``
     - ``u_rename``
     - 72,314
     - proved
     - 68
     - 582
     - 95
   * - ``kv_rob``
     - ``u_rob``
     - 161,107
     - proved
     - 470
     - 1,262
     - 393
   * - ``kv_thread_select``
     - ``u_thread_select``
     - 33,604
     - proved
     - 580
     - 1,205
     - 143

The cells are those of the unit's module in the netlist, and the glue's
are those of the engine's own module. Together they make 831,572 cells.
The thirteen per-run glue checks (``unit/glue``, 44 cells each) were
proved in 5 to 12 s each, under 250 MB.

The checker found a fault in both kinds of check when one was planted by
hand in a copy: a two-input AND turned into an OR inside
``kv_flush_ctrl``, and the reset pin of ``u_rob`` fed from the clock in
the glue. Both ended with exit 1.

The joined netlist was then checked once more with the checks of whole
mode, which take the engine module and the units from that one file. We
ran them by hand with ``UNITS_SYNTH=whole`` and ``UNITS_DIR`` set to a
folder that held the joined netlist, at most two at a time. All 14 were
proved, in 1,571 s of check time together. The longest was
``kv_regread`` (499 s, 2,636 MB). A first pass had been stopped for
memory while ``kv_regread`` and ``kv_thread_select`` ran, and both were
run again.

The synthesis of the default mode (``UNITS_SYNTH=whole``) was run on its
own with ``make pnr-synth-units`` on commit 29eda61, with four threads. It
kept all fifteen unit instances, gave 860,356 cells and 75,604 registers,
and took 668 s with a peak of 1.7 GB. Its worst setup slack is -729.4 ps,
from the memory queue's cancel flops into dispatch and the other queues,
because no logic moves across the kept units. The flat synthesis stays the
measure of the paths between units. The checks of whole mode have not been
run on that netlist.

What the RTL must still fix
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The clock is not relaxed for any of these, and none has a timing exception.
Full-size synthesis moved from -499.5 ps (commit 84ff60b) to -296.7 ps
(commit 97b26ff) in the second timing pass, which is its first attempt at
the clock. The reduced build has not been synthesized on that RTL. What is
left at full size:

- The flush controller's checkpoint registers into thread select's
  recovery pool base (``regain_base_q``) miss by up to 296.7 ps, 44 levels.
- The checkpoint store's group index was written in the TS cycle from the
  take and missed by 206.6 ps from ``fe_count``. Since commit 3de5fa3 the
  store writes its table and picks its offered ids from the flopped take in
  RN1, but its free and per-thread counts still take the grant in the TS
  cycle (``doc/known_issues.rst``). Dispatch's store id reservation misses
  by 53.2 ps on the same kind of path.
- The queues' shadow mask registers miss by 128.8 to 188.0 ps, and the
  wakeup-select loops by 22.7 to 95.6 ps.
- The reorder buffer's slot assembly into the commit report registers
  misses by 71.5 ps, and the commit register and the free lists by 6.8 to
  25.1 ps.
