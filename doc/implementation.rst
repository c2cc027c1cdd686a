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

``syn/kv_engine.sdc`` holds one clock, ``core_clk`` on ``clk``, with a
period of 2,778 ps and 100 ps of uncertainty. Delays are given against
``core_clk``. There are no timing exceptions.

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

Synthesis of the product configuration (``make synth``) and of the reduced
configuration (``make pnr-synth``) ran once each on the RTL as landed. Both
miss the clock by far. The layout of the reduced build had reached detailed
routing when this note was written and had not finished, so no routed
figures, corner slacks, DRC counts or equivalence results exist yet.

.. list-table:: Synthesis at the slow corner, 2,778 ps
   :header-rows: 1

   * - figure
     - product (``make synth``)
     - reduced (``make pnr-synth``)
   * - cells
     - 1,672,049
     - 768,711
   * - registers
     - 149,042
     - 71,823
   * - area (um2)
     - 224,084
     - 103,244
   * - worst setup slack (ps)
     - -4,873
     - -2,072
   * - total negative slack (ps)
     - -49,379,217
     - -5,995,553

Synthesis reported that the clock is out of reach and aimed at what it
could meet, so paths other than the worst may miss by as much as it does.

.. list-table:: Worst paths of the product build (``make synth``)
   :header-rows: 1

   * - slack (ps)
     - levels
     - start
     - end
   * - -4,873
     - 192
     - ``u_rename.ds_slot`` (DS group flops)
     - ``u_mem_sched.port_occ_q`` (bound-entry counts)
   * - -4,815
     - 176
     - ``u_rename.ds_slot``
     - ``u_mem_sched.occ_q`` (per-thread occupancy)
   * - -4,546
     - 133
     - ``u_rob.fault_event_q``
     - ``u_thread_select.u_limits.early_pool_q``
   * - -4,410
     - 154
     - ``u_int_sched_a.u_core.tid_q``
     - ``u_int_sched_a.u_core.occ_q``
   * - -4,087
     - 111
     - ``u_rob.fault_event_q``
     - ``u_checkpoint_store.u_state_ram``
   * - -3,866
     - 99
     - ``u_mem_sched.valid_q`` (select loop)
     - ``u_mem_sched.src_ready_q``
   * - -3,487
     - 90
     - ``u_thread_select.source_q``
     - ``u_int_free_list.queue_q`` (pre-pick refill)
   * - -3,157
     - 96
     - ``u_rob.fault_event_q``
     - ``u_dispatch.u_alloc.lq_tail_q``
   * - +1,268
     - 21
     - ``u_rename.u_int_cam.entry_name`` (CAM lookup)
     - ``u_rename.rn2_int_tag``

The CAM lookup meets the clock with 1,268 ps to spare. The worst paths run
through the occupancy and bound-entry counts that the queues recompute from
their next-state valid bits in one cycle, through thread select's early
limits fed from the commit path, through the pre-pick refill, and through
the memory queue's wakeup-select loop. Each needs its logic split over
cycles in the RTL, and the clock is not relaxed for any of them.

