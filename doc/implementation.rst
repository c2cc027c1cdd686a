Implementation
==============

The engine is implemented in ASAP7 with one core clock of 2,778 ps
(360 MHz). We synthesize the product configuration to see its size and its
worst paths, and we place and route the reduced configuration as one block.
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
     - synthesis at the slow corner, reports in ``build/impl/synth``
   * - ``make pnr``
     - reduced (``rtl/kv_engine_pnr.f``)
     - synthesis, layout through the stock OpenROAD-flow-scripts flow with
       ``syn/config.mk``, then the equivalence check of the routed netlist
       against the RTL, results in ``build/impl/pnr``
   * - ``make pnr-equivalence-units``
     - reduced (``rtl/kv_engine_pnr.f``)
     - synthesis with the units of ``kv_engine`` kept as modules, then an
       equivalence check of each unit in its place, results in
       ``build/impl/units``

The steps of ``make pnr`` can also be run one at a time as ``make
pnr-synth``, ``make pnr-layout``, ``make pnr-equivalence`` and ``make
pnr-check``. ``make pnr-equivalence PNR_EQ_NETLIST=FILE`` checks another
netlist, such as the synthesized one, against the same reference.

A target passes only on a complete result:

- ``make synth`` fails if a figure, the ten worst paths or a watched path is
  missing from its summary, or if the setup slack is negative.
- ``make pnr`` fails unless every net is routed, the router leaves no DRC
  marker, setup and hold slack are not negative at WC and BC, and the
  equivalence check ends with a proof. A step that stops early fails.
- ``make pnr`` synthesizes from a copy of ``rtl/`` taken at its start, and
  the reference of the equivalence check is written from the same copy.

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
  Core utilization is 45% and the placement density 0.55.
- Global placement is neither timing- nor routability-driven. With both on,
  the first layout of the reduced build was still in global placement after
  28 minutes and had grown to 7.8 GB, when it was stopped for lack of
  memory.

Sizes for place and route
~~~~~~~~~~~~~~~~~~~~~~~~~

Place and route uses the reduced configuration (``KV_CFG_PNR``): two
threads, 160 integer and 128 FP physical registers, a 128-entry reorder
buffer, 16 checkpoints, queues of 16, 16, 20 and 16 entries, and 32 load
and 24 store ids. It comes from the same ``kv_pkg`` and the same sources as
the product. The block is laid out whole, not unit by unit. Note that the
reduced build is still about 860,000 cells, far past the 40,000 at which the
requirements allow reduced sizes. The units are joined by SystemVerilog
interfaces, which the top of a layout block cannot have as ports, so a
unit-by-unit layout would need a wrapper for every unit.

Constraints
-----------

``syn/kv_engine.sdc`` holds the core clock ``core_clk`` on ``clk``, with a
period of 2,778 ps and 100 ps of uncertainty. The port delays are given on
a virtual clock ``core_clk_io`` of the same period, because the outside
units' flops hang on the same clock tree as the engine's. The layout keeps
the latency of ``core_clk_io`` at the arrival of ``core_clk`` at the
registers (``tools/align_clocks.tcl``), and synthesis counts port delays on
a virtual clock from the edge at the registers. There are no timing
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

Results
-------

Synthesis
~~~~~~~~~

``make synth`` ran on commit 84ff60b, the present RTL, with six threads
while the performance runs and the CI run shared the machine. It misses
the clock by 499.5 ps. The table keeps the run of commit 2f37947, the
first after the timing restructuring (the counts moved by events,
registered partitions and limits, the memory queue on the shared queue
core and the bypass picked from the wakeup schedule), and the RTL before
that restructuring. Since commit 2f37947 the free lists count commit
releases by slot, the reorder buffer compares each exception event with
the record before it picks the oldest and keeps its store ids apart from
the payload, the flush controller frees checkpoints without waiting for
the kill filter, and thread select precomputes its deductions and flops
its stall causes (``doc/microarchitecture.rst``).

.. list-table:: Synthesis at the slow corner, 2,778 ps (``make synth``)
   :header-rows: 1

   * - figure
     - commit 84ff60b
     - commit 2f37947
     - before the restructuring
   * - cells
     - 1,831,756
     - 1,738,012
     - 1,650,817
   * - registers
     - 152,438
     - 151,563
     - 149,007
   * - area (um2)
     - 241,603.5
     - 231,779.6
     - 222,589
   * - worst setup slack (ps)
     - -499.5
     - -630.3
     - -4,494.1
   * - total negative slack (ps)
     - -801,954
     - -1,414,462
     - -44,760,385
   * - run time (s)
     - 896
     - 1,335
     - 395

Synthesis also estimates the layout (wires, clock tree, buffers at the
ports) and puts the miss of commit 84ff60b at 30 ps (277 ps for commit
2f37947), with its latest path from the reorder buffer's commit window
(``u_rob.win_q``) to the ``st_release`` outputs.

.. list-table:: Ten worst paths (``make synth``, commit 84ff60b)
   :header-rows: 1

   * - start point
     - end point
     - slack (ps)
     - levels
   * - ``u_rob.win_q[59]``
     - ``st_release[11]``
     - -499.5
     - 50
   * - ``u_rob.win_q[59]``
     - ``st_release[12]``
     - -499.5
     - 50
   * - ``u_rob.win_q[59]``
     - ``st_release[6]``
     - -492.5
     - 50
   * - ``fe_uop[2102]``
     - ``u_checkpoint_store.ckpt_rob_q[243]``
     - -490.8
     - 46
   * - ``fe_uop[2102]``
     - ``u_checkpoint_store.ckpt_rob_q[246]``
     - -489.7
     - 46
   * - ``fe_uop[2102]``
     - ``u_checkpoint_store.ckpt_rob_q[249]``
     - -489.7
     - 46
   * - ``fe_uop[2102]``
     - ``u_checkpoint_store.ckpt_rob_q[245]``
     - -489.6
     - 46
   * - ``fe_uop[2102]``
     - ``u_checkpoint_store.ckpt_rob_q[248]``
     - -489.5
     - 46
   * - ``fe_uop[2102]``
     - ``u_checkpoint_store.ckpt_rob_q[251]``
     - -489.3
     - 46
   * - ``fe_uop[2102]``
     - ``u_checkpoint_store.ckpt_rob_q[250]``
     - -489.0
     - 46

.. list-table:: Watched paths (``make synth``, commit 84ff60b)
   :header-rows: 1

   * - path
     - start point
     - end point
     - slack (ps)
     - levels
     - slack at commit 2f37947 (ps)
   * - wakeup-select, integer queues
     - ``u_int_sched_a.u_core.tid_q[10]``
     - ``u_int_sched_b.u_core.ready_q[23]``
     - -119.4
     - 42
     - -232.7
   * - wakeup-select, FP queue
     - ``u_fp_sched.u_core.divider_busy_q``
     - ``u_fp_sched.u_core.ready_q[17]``
     - -129.5
     - 39
     - -189.6
   * - wakeup-select, memory queue
     - ``u_fp_sched.u_core.divider_busy_q``
     - ``u_mem_sched.u_core.ready_q[12]``
     - -79.1
     - 38
     - -171.8
   * - CAM lookup, integer map
     - ``u_rename.u_int_cam.entry_name[1263]``
     - ``u_rename.rn2_int_tag[50]``
     - +1,396.3
     - 16
     - +1,337.3
   * - CAM lookup, FP map
     - ``u_rename.u_fp_cam.entry_name[1273]``
     - ``u_rename.rn2_fp_tag[31]``
     - +1,335.3
     - 15
     - +1,282.5
   * - writeback to operand
     - ``wb[150]``
     - ``u_regread.iss_q[2273]``
     - +737.8
     - 4
     - +750.5

.. list-table:: Worst path into each unit (``make synth``, commit 84ff60b)
   :header-rows: 1

   * - unit
     - start point
     - end point
     - slack (ps)
     - levels
   * - ``u_checkpoint_store``
     - ``fe_uop[2102]``
     - ``u_checkpoint_store.ckpt_rob_q[243]``
     - -490.8
     - 46
   * - ``u_ctrl_apb``
     - ``rst_n``
     - ``u_ctrl_apb.drain_state[0]``
     - +1,129.5
     - 18
   * - ``u_dispatch``
     - ``fe_uop[2102]``
     - ``u_dispatch.u_alloc.grant_rob_q[0]``
     - -285.4
     - 44
   * - ``u_flush_ctrl``
     - ``wb[679]``
     - ``u_flush_ctrl.redirect_q[201]``
     - +187.3
     - 14
   * - ``u_fp_free_list``
     - ``u_rob.win_q[59]``
     - ``u_fp_free_list.inflight_q[246]``
     - -252.2
     - 58
   * - ``u_fp_sched``
     - ``u_fp_sched.u_core.divider_busy_q``
     - ``u_fp_sched.u_core.mask_q[476]``
     - -222.4
     - 41
   * - ``u_int_free_list``
     - ``u_rob.win_q[59]``
     - ``u_int_free_list.avail_q[290]``
     - -198.6
     - 50
   * - ``u_int_sched_a``
     - ``u_fp_sched.u_core.divider_busy_q``
     - ``u_int_sched_a.u_core.mask_q[278]``
     - -221.5
     - 41
   * - ``u_int_sched_b``
     - ``u_int_sched_a.u_core.tid_q[10]``
     - ``u_int_sched_b.u_core.mask_q[280]``
     - -214.3
     - 44
   * - ``u_mem_sched``
     - ``u_int_sched_a.u_core.tid_q[10]``
     - ``u_mem_sched.u_core.mask_q[464]``
     - -216.4
     - 41
   * - ``u_perf_counters``
     - ``fe_uop[2102]``
     - ``u_perf_counters.renamed_q[1]``
     - -2.2
     - 39
   * - ``u_regread``
     - ``u_mem_sched.u_core.tid_q[66]``
     - ``u_regread.rr_q[1233]``
     - +144.8
     - 32
   * - ``u_rename``
     - ``u_flush_ctrl.kill_q[10]``
     - ``u_rename.u_int_cam.entry_valid[149]``
     - +768.4
     - 31
   * - ``u_rob``
     - ``u_rob.win_q[59]``
     - ``u_rob.head_q[24]``
     - -199.1
     - 49
   * - ``u_thread_select``
     - ``fe_uop[2102]``
     - ``u_thread_select.key_q[153]``
     - -328.7
     - 48

The worst paths now end at the ``st_release`` outputs, behind 700 ps of
output delay, and at the checkpoint store's allocation state from the
front-end micro-ops through thread select's take (-490.8 ps). The commit
release counts of the free lists and the exception record are no longer
the worst paths into their units, and the flush controller meets the
clock (+187.3 ps). The wakeup-select loops improved by 60 to 110 ps and
still miss by 79 to 130 ps.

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

The second layout of the reduced build took the netlist of commit c3e5c03
(808,865 cells, ``make pnr-synth`` above) through ``make pnr-layout``, with
the port delays on the virtual clock ``core_clk_io``. It was stopped in
detailed routing after 2,162 s, in its seventh pass with 565,642
violations still open, because it held 18.2 GB of the machine's 24 GB and
the CI run on the same machine needed memory. It has no sign-off report,
and ``make pnr-check`` was not run on it. The figures below are
from the flow's reports after clock tree synthesis and after global
routing, at WC.

.. list-table:: Second layout of the reduced build, after global routing (``make pnr-layout``)
   :header-rows: 1

   * - figure
     - value
   * - worst setup slack at WC (ps)
     - -608.5
   * - total negative setup slack at WC (ps)
     - -481,347
   * - setup violations at WC
     - 3,230
   * - worst hold slack at WC (ps)
     - -359.5
   * - hold violations at WC
     - 66,533
   * - hold buffers added in clock tree synthesis
     - 201,023, stopped at the limit of 201,072
   * - design area (um2) and utilization
     - 143,184, 60%
   * - clock latency at the registers (ps)
     - 597 to 704
   * - run time to the end of global routing (s)
     - 8,973 from the floorplan on, of which 2,441 in global placement
       and 4,667 in clock tree synthesis with repair
   * - peak memory (GB)
     - 11.4 through global routing, 18.2 in detailed routing

The worst setup path at WC runs from the reorder buffer's fault flags into
the FP free list's release counts (``u_fp_free_list.release_count_q``),
the path that the free lists now count by slot. The hold misses are at the
inputs again. The virtual clock now follows the tree, but it has one
latency (382 ps on the worst path), while the registers see the clock 597
to 704 ps after the port at WC. An input launched 50 ps after the virtual
clock, such as ``fe_uop`` into ``u_thread_select.payload_q``, therefore
misses hold by about the spread between the two. The tool warns that the
tree differs by corner while the virtual clock has one latency. A mode per
corner, or input delays that take the spread of the tree, would be needed,
and neither was tried. This was the second attempt at the layout, and the
misses are listed in ``doc/known_issues.rst``.

The first layout, of the RTL before the timing restructuring (commit
61d7622), is kept below for comparison.

``make pnr-layout`` took the reduced netlist through every stage of the
flow to a merged GDS in 6,556 s. Every net is routed and the router left no
DRC marker, but setup and hold fail at both corners, so ``make pnr-check``
fails. This run was made with the port delays on ``core_clk`` itself,
before the virtual clock ``core_clk_io`` was added to the constraints. The
virtual clock has been through synthesis but not yet through a layout of
the engine.

.. list-table:: Layout of the reduced build (``make pnr-layout``)
   :header-rows: 1

   * - figure
     - WC
     - BC
   * - worst setup slack (ps)
     - -1,483.5
     - -87.6
   * - total negative setup slack (ps)
     - -4,188,396
     - -1,583
   * - worst hold slack (ps)
     - -645.4
     - -440.5
   * - total negative hold slack (ps)
     - -3,301,331
     - -4,179,732

.. list-table:: Size, routing and run time (``make pnr-layout``)
   :header-rows: 1

   * - figure
     - value
   * - cells, without fill and tap cells
     - 1,126,322
   * - cell area (um2)
     - 133,580
   * - hold buffers added in clock tree synthesis
     - 189,640
   * - nets not routed
     - 0
   * - DRC markers left by the router
     - 0
   * - run time (s)
     - 6,556, of which 1,508 in global placement, 1,052 in clock tree
       synthesis with repair and 2,541 in detailed routing
   * - peak memory (GB)
     - 17.9, in detailed routing

The worst setup path at WC is the memory queue's recount again, from
``u_mem_sched.port_occ_q[3]`` to ``u_mem_sched.port_occ_q[4]`` at
-1,483.5 ps. At BC the setup misses end at ``u_regread.iss_q``, behind the
writeback inputs.

The hold misses come from the constraints, not from the RTL. The clock tree
puts the registers several hundred picoseconds behind the clock port (the
hold requirement at the worst input flop is 743 ps at WC and 513 ps at BC),
while every input launched 50 ps after the port, so each input flop missed
hold by about the tree latency. The worst is
``u_thread_select.payload_q[2129]`` behind ``fe_uop``. Hold repair stopped
at its buffer limit after 189,640 buffers, which are most of the growth
from 768,711 to 1,126,322 cells. The virtual clock and its alignment with
the tree were written for this, and were checked on a small test block
only, where hold was met at both corners.

Equivalence
~~~~~~~~~~~

The equivalence check has not given an answer yet, so the routed netlist
is not proved equal to the RTL.

- ``make pnr-equivalence`` on the routed netlist ended after 2,562 s with
  no answer. The check dropped the synthesis stages that guide it, for
  time and memory, and then found no relation between the registers. Its
  job named no reset. The job now holds the reset (``rst_n`` low for two
  cycles). A second run with it had again dropped the stages and had not
  answered after 1,160 s when this note was written.
- ``make pnr-equivalence PNR_EQ_NETLIST=build/impl/pnr/synth/kv_engine.v``
  on the synthesized netlist was stopped after 2,519 s without an answer,
  to leave memory to detailed routing.

The laid-out netlist is byte for byte the one that ``make pnr-synth``
wrote from the copy of the RTL that the reference of the check was written
from, so the reference fits the layout.

Unit proofs
^^^^^^^^^^^

Because the flat check gives no answer, the reduced build is also proved
unit by unit with ``make pnr-equivalence-units``. Every unit instance of
``kv_engine`` (the ``u_*`` instances) is kept as a module in synthesis,
with the ports of its text and nothing optimized across them. Each unit
module is then proved in its place:

- The reference is ``kv_engine`` written from the RTL with every other unit
  as a black box.
- The netlist is the synthesized ``kv_engine`` module with the unit's own
  module and the same black boxes. Boxes are compared at their pins.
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

- The layout. ``make pnr`` lays out a flat netlist from its own synthesis
  run, which is not the hierarchical netlist proved here. The unit proofs
  cover synthesis only, and the routed netlist is still unproved until the
  flat check answers or a layout keeps the units.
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

The default mode (``UNITS_SYNTH=whole``) was not run. It synthesizes the
whole reduced build in one run, which we expect to need at least the
5.5 GB seen in a flat synthesis of that build, while the machine was
running a layout that needs up to 18 GB of its 24 GB.

What the RTL must still fix
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The clock is not relaxed for any of these, and none has a timing exception.
The clock has been attempted twice at full size, and the misses are listed
in ``doc/known_issues.rst``. Full-size synthesis moved from -630.3 ps
(commit 2f37947) to -499.5 ps (commit 84ff60b), and the reduced build from
-336.5 ps to -217.8 ps. What is left:

- The reorder buffer's commit window to the ``st_release`` outputs, 50
  levels at full size, misses by up to 499.5 ps (217.8 ps in the reduced
  build). The store release could leave from
  a flop, one cycle after the commit, if the load-store unit accepts it.
- The front-end micro-ops and the queue free counts into the checkpoint
  store, dispatch and thread select's keys miss by up to 490.8 ps at full
  size (34 to 100 ps in the reduced build), through thread select's
  steering balance. Prefix counts found for every start balance and selected by it
  would take the balance off the path.
- Thread select's ``source_q`` into the FP free list's free vector misses
  by 99.1 ps.
- The wakeup-select loops, through each entry's kill compare, miss by 79
  to 130 ps at full size and sit between -52.3 ps and +63.9 ps in the
  reduced build.
- The reorder buffer's commit take into its head registers misses by
  199.1 ps at full size, and the commit window into the free lists'
  in-flight and free vectors by up to 252.2 ps.
