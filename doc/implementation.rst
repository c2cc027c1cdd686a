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
reduced build is still about 770,000 cells, far past the 40,000 at which the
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

``make synth`` ran on the RTL of commit 61d7622. ``make pnr-synth`` ran on
an earlier copy of the RTL, and its netlist is the one that was laid out.
Both builds miss the clock by far.

.. list-table:: Synthesis at the slow corner, 2,778 ps
   :header-rows: 1

   * - figure
     - product (``make synth``)
     - reduced (``make pnr-synth``)
   * - cells
     - 1,650,817
     - 768,711
   * - registers
     - 149,007
     - 71,823
   * - area (um2)
     - 222,589
     - 103,244
   * - worst setup slack (ps)
     - -4,494.1
     - -2,072.0
   * - total negative slack (ps)
     - -44,760,385
     - -5,995,553
   * - run time (s)
     - 395
     - 1,042

The slacks are timed with ideal clocks and wires estimated from fan-out.
Synthesis reported the clock as out of reach in both builds and then aimed
at what it could meet, so paths other than the worst can miss by nearly as
much as the worst does. The slacks below show where the logic is deep. They
do not say how much each path would miss once the worst ones are fixed.

.. list-table:: Ten worst paths, product build (``make synth``)
   :header-rows: 1

   * - start point
     - end point
     - slack (ps)
     - levels
   * - ``u_rename.ds_slot[51]``
     - ``u_mem_sched.port_occ_q[11]``
     - -4,494.1
     - 177
   * - ``u_rename.ds_slot[51]``
     - ``u_mem_sched.port_occ_q[5]``
     - -4,467.2
     - 176
   * - ``u_rename.ds_slot[545]``
     - ``u_mem_sched.occ_q[11]``
     - -4,449.4
     - 174
   * - ``u_rename.ds_slot[545]``
     - ``u_mem_sched.occ_q[23]``
     - -4,449.4
     - 174
   * - ``u_rename.ds_slot[545]``
     - ``u_mem_sched.occ_q[5]``
     - -4,447.7
     - 173
   * - ``u_rename.ds_slot[545]``
     - ``u_mem_sched.occ_q[17]``
     - -4,447.7
     - 173
   * - ``u_rename.ds_slot[51]``
     - ``u_mem_sched.port_occ_q[4]``
     - -4,384.3
     - 174
   * - ``u_rename.ds_slot[51]``
     - ``u_mem_sched.port_occ_q[10]``
     - -4,376.4
     - 175
   * - ``u_rename.ds_slot[545]``
     - ``u_mem_sched.occ_q[16]``
     - -4,224.1
     - 166
   * - ``u_rename.ds_slot[545]``
     - ``u_mem_sched.occ_q[22]``
     - -4,221.4
     - 166

All ten are the occupancy recount of the memory queue. The queue recounts
``occ_q`` and ``port_occ_q`` from its next-state valid and port bits, which
lie behind the dispatch write of the DS group, so the count of 40 entries is
a chain behind the whole dispatch path.

.. list-table:: Watched paths, product build (``make synth``)
   :header-rows: 1

   * - path
     - start point
     - end point
     - slack (ps)
     - levels
   * - wakeup-select, integer queues
     - ``u_mem_sched.u_replay.cancel_q[2]``
     - ``u_int_sched_b.u_core.ready_q[93]``
     - -1,643.9
     - 43
   * - wakeup-select, FP queue
     - ``u_mem_sched.u_replay.cancel_q[2]``
     - ``u_fp_sched.u_core.ready_q[0]``
     - -1,639.6
     - 43
   * - wakeup-select, memory queue
     - ``u_mem_sched.valid_q[1]``
     - ``u_mem_sched.src_ready_q[79]``
     - -3,265.7
     - 93
   * - CAM lookup, integer map
     - ``u_rename.u_int_cam.entry_name[1183]``
     - ``u_rename.rn2_int_tag[146]``
     - +1,328.1
     - 19
   * - CAM lookup, FP map
     - ``u_rename.u_fp_cam.entry_name[1263]``
     - ``u_rename.rn2_fp_tag[43]``
     - +1,457.1
     - 15

.. list-table:: Worst path into each unit, product build (``make synth``)
   :header-rows: 1

   * - unit
     - start point
     - end point
     - slack (ps)
     - levels
   * - ``u_checkpoint_store``
     - ``u_ctrl_apb.mode_in_force[1]``
     - ``u_checkpoint_store.u_state_ram.mem[0][25]``
     - -3,242.1
     - 111
   * - ``u_ctrl_apb``
     - ``rst_n``
     - ``u_ctrl_apb.cap_int_reg[2]``
     - +634.3
     - 17
   * - ``u_dispatch``
     - ``u_ctrl_apb.mode_in_force[1]``
     - ``u_dispatch.u_alloc.lq_tail_q[6]``
     - -2,457.3
     - 98
   * - ``u_flush_ctrl``
     - ``wb[688]``
     - ``u_flush_ctrl.free_id_q[5]``
     - -591.5
     - 30
   * - ``u_fp_free_list``
     - ``u_thread_select.key_q[29]``
     - ``u_fp_free_list.queue_q[23]``
     - -3,086.8
     - 82
   * - ``u_fp_sched``
     - ``u_rename.ds_slot[245]``
     - ``u_fp_sched.u_core.occ_q[5]``
     - -4,049.4
     - 144
   * - ``u_int_free_list``
     - ``u_thread_select.source_q[11]``
     - ``u_int_free_list.queue_q[40]``
     - -2,677.3
     - 84
   * - ``u_int_sched_a``
     - ``u_rename.ds_slot[409]``
     - ``u_int_sched_a.u_core.occ_q[11]``
     - -4,132.9
     - 127
   * - ``u_int_sched_b``
     - ``u_rename.ds_slot[656]``
     - ``u_int_sched_b.u_core.occ_q[11]``
     - -3,993.3
     - 149
   * - ``u_mem_sched``
     - ``u_rename.ds_slot[51]``
     - ``u_mem_sched.port_occ_q[11]``
     - -4,494.1
     - 177
   * - ``u_perf_counters``
     - ``u_int_sched_b.u_core.free_count_q[0]``
     - ``u_perf_counters.stall_cycles[1249]``
     - -2,809.6
     - 90
   * - ``u_regread``
     - ``wb[438]``
     - ``u_regread.iss_q[3086]``
     - -845.3
     - 26
   * - ``u_rename``
     - ``u_thread_select.source_q[11]``
     - ``u_rename.rn2_new_tag[53]``
     - +359.8
     - 25
   * - ``u_rob``
     - ``u_ctrl_apb.mode_in_force[1]``
     - ``u_rob.outstanding_q[7]``
     - -2,284.7
     - 91
   * - ``u_thread_select``
     - ``u_ctrl_apb.mode_in_force[1]``
     - ``u_thread_select.u_limits.early_pool_q[227]``
     - -3,397.5
     - 123

In the reduced build the same paths are the worst: the memory queue's
``port_occ_q`` at -2,072.0 ps (121 levels), the integer and FP wakeup-select
loops at -435.5 ps, the memory queue's at -672.4 ps, and the CAM lookups at
+1,498.5 ps (integer) and +1,594.0 ps (FP).

Layout
~~~~~~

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

What the RTL must fix
~~~~~~~~~~~~~~~~~~~~~

The clock is not relaxed for any of these, and none has a timing exception.

- The occupancy and port counts of every queue (``occ_q`` and
  ``port_occ_q`` in ``kv_mem_sched`` and ``kv_sched_core``) are recounted
  each cycle over all entries from their next state, behind the dispatch
  write. They need to count from the registered state plus the changes of
  the cycle, or to be counted a cycle later.
- The memory queue's wakeup-select loop, from ``valid_q`` to
  ``src_ready_q``, is 93 levels deep (-3,265.7 ps). The integer and FP
  loops start at the memory queue's cancel (``u_replay.cancel_q``) and are
  43 levels deep (-1,643.9 ps).
- Thread select's early limits (``u_limits.early_pool_q``), the free lists'
  pre-pick queues, the checkpoint state, the reorder buffer's outstanding
  counts and the load and store tails all start at
  ``u_ctrl_apb.mode_in_force`` or at thread select's group flops and run
  80 to 123 levels. If ``mode_in_force`` changes only while the engine is
  drained, a multicycle path from it is a candidate, with that as its
  reason. It has not been applied.
- The CAM lookups of the rename map meet the clock with more than 1,300 ps
  to spare.
