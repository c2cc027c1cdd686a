# Core clock, 360 MHz
set clock_period 2778
set uncertainty 100
set hold_uncertainty 30
create_clock -name core_clk -period $clock_period [get_ports clk]
set_clock_uncertainty -setup $uncertainty [get_clocks core_clk]

# Hold inside a unit gets less uncertainty than setup. Clock jitter does not
# enter a check between launch and capture on the same edge, and after clock
# tree synthesis the skew is in the propagated clock.
set_clock_uncertainty -hold $hold_uncertainty [get_clocks core_clk]

# Hold at the ports keeps the full setup uncertainty, because the unit at the
# other end has its own clock tree. Every minimum port delay below is lowered
# by the difference, so the port checks add up as they would with 100 ps.
set port_hold_extra [expr {$uncertainty - $hold_uncertainty}]

# ENGINE PORTS
# The delays of kv_engine.sdc, first match wins: pattern, max, min (ps)
set engine_input_delays {
  {wb*       1700 50}
  {fe_uop*    300 50}
  {fe_count*  300 50}
  {*          500 50}
}
set engine_output_delays {
  {*          700 -50}
}

# BUDGET BETWEEN UNITS
# A path between units is split once. The driving unit's output has settled
# at its share after the clock, the wire allowance follows, and the loading
# unit has the rest of the cycle. The port is the driving unit's port, and
# the first entry that matches driver, port and load wins. A path that
# passes through a unit without a register takes an earlier entry on its
# way in and a later one on its way out, and the shares are set from the
# synthesis of the reduced build (make pnr-budget) so that the difference
# covers the logic in between.
#   driver              port                     load                share  wire (ps)
set budget {
  {u_checkpoint_store  ckpt.free_count         *                     250   150}
  {u_checkpoint_store  ckpt.free_id            *                     600   150}
  {u_checkpoint_store  ckpt.restore_state      *                     920   150}
  {u_checkpoint_store  ckpt.restore_valid      *                    1000   150}
  {u_checkpoint_store  ckpt.used               *                     290   150}
  {u_checkpoint_store  map.fp_restore_mask     *                    2160   150}
  {u_checkpoint_store  map.fp_restore_value    *                    2240   150}
  {u_checkpoint_store  map.int_restore_mask    *                    2170   150}
  {u_checkpoint_store  map.int_restore_value   *                    2230   150}
  {u_commit_stage      release_out.cm          *                     310   150}
  {u_commit_stage      release_out.count       *                     240   150}
  {u_commit_stage      release_out.old_tag     *                     310   150}
  {u_ctrl_apb          cfg.active              *                     290   150}
  {u_ctrl_apb          cfg.cap_ckpt            *                     290   150}
  {u_ctrl_apb          cfg.cap_fp_reg          *                     330   150}
  {u_ctrl_apb          cfg.cap_int_reg         *                     330   150}
  {u_ctrl_apb          cfg.cap_iq              *                     230   150}
  {u_ctrl_apb          cfg.drain               *                     300   150}
  {u_ctrl_apb          cfg.part                *                     430   150}
  {u_ctrl_apb          cfg.policy              *                     550   150}
  {u_ctrl_apb          cfg.repartition         *                     590   150}
  {u_ctrl_apb          perf.clear              *                     540   150}
  {u_ctrl_apb          perf.rd_addr            *                     800   150}
  {u_dispatch          credit.fp_alloc         *                    2190   150}
  {u_dispatch          credit.fp_inflight      *                    1580   150}
  {u_dispatch          credit.int_alloc        *                    2210   150}
  {u_dispatch          credit.int_inflight     *                    1530   150}
  {u_dispatch          credit.lq_free          *                    2200   150}
  {u_dispatch          credit.lq_tail          *                    2210   150}
  {u_dispatch          credit.rob_free         *                    2170   150}
  {u_dispatch          credit.rob_tail         *                    1750   150}
  {u_dispatch          credit.sq_free          *                    2230   150}
  {u_dispatch          credit.sq_tail          *                    2210   150}
  {u_dispatch          iq_a.wr_entry           *                    2170   150}
  {u_dispatch          iq_a.wr_valid           *                    1350   150}
  {u_dispatch          iq_b.wr_entry           *                    2200   150}
  {u_dispatch          iq_b.wr_valid           *                    1520   150}
  {u_dispatch          iq_fp.wr_entry          *                    2220   150}
  {u_dispatch          iq_fp.wr_valid          *                    1530   150}
  {u_dispatch          iq_mem.wr_entry         *                    2200   150}
  {u_dispatch          iq_mem.wr_valid         *                    1320   150}
  {u_flush_ctrl        flush.ckpt              *                     270   150}
  {u_flush_ctrl        flush.ckpt_free         *                     250   150}
  {u_flush_ctrl        flush.ckpt_free_id      *                     250   150}
  {u_flush_ctrl        flush.kill              *                     540   150}
  {u_flush_ctrl        flush.restore_ckpt      *                     260   150}
  {u_fp_free_list      fl.free_count           *                     240   150}
  {u_fp_free_list      fl.prepick_count        *                     270   150}
  {u_fp_free_list      fl.prepick_tag          *                     610   150}
  {u_fp_sched          iq.free_count           *                     260   150}
  {u_fp_sched          iq.occ                  *                     270   150}
  {u_fp_sched          iq.port_occ             *                     240   150}
  {u_fp_sched          sel.uop                 *                    2040   150}
  {u_fp_sched          wake_out                *                    1320   150}
  {u_int_free_list     fl.free_count           *                     230   150}
  {u_int_free_list     fl.prepick_count        *                     250   150}
  {u_int_free_list     fl.prepick_tag          *                     620   150}
  {u_int_sched_a       iq.free_count           *                     250   150}
  {u_int_sched_a       iq.occ                  *                     260   150}
  {u_int_sched_a       iq.port_occ             *                     230   150}
  {u_int_sched_a       sel.uop                 *                    2100   150}
  {u_int_sched_a       wake_out                *                    1340   150}
  {u_int_sched_b       iq.free_count           *                     260   150}
  {u_int_sched_b       iq.occ                  *                     270   150}
  {u_int_sched_b       iq.port_occ             *                     230   150}
  {u_int_sched_b       sel.uop                 *                    2100   150}
  {u_int_sched_b       wake_out                *                    1360   150}
  {u_mem_sched         cancel_mask             *                     260   150}
  {u_mem_sched         close_mask              *                     760   150}
  {u_mem_sched         iq.free_count           *                     250   150}
  {u_mem_sched         iq.occ                  *                     260   150}
  {u_mem_sched         iq.port_occ             *                     240   150}
  {u_mem_sched         perf.replay_bank        *                     230   150}
  {u_mem_sched         perf.replay_miss        *                     230   150}
  {u_mem_sched         sel.uop                 *                    2340   150}
  {u_mem_sched         wake_out                *                    1540   150}
  {u_perf_counters     perf.rd_data            *                    2350   150}
  {u_perf_counters     perf.rd_hit             *                    1550   150}
  {u_regread           perf.issued             *                    1670   150}
  {u_regread           perf.issued_tid         *                     410   150}
  {u_regread           wake_late               *                    1360   150}
  {u_rename            ckpt.snap_id            *                    1800   150}
  {u_rename            ckpt.snap_tid           *                    1800   150}
  {u_rename            ckpt.snap_valid         *                    1730   150}
  {u_rename            ds_out.slot             *                     270   150}
  {u_rename            fp_fl.pop_count         *                    1940   150}
  {u_rename            fp_fl.pop_rob           *                    1930   150}
  {u_rename            fp_fl.pop_tid           *                    1900   150}
  {u_rename            int_fl.pop_count        *                    1960   150}
  {u_rename            int_fl.pop_rob          *                    1910   150}
  {u_rename            int_fl.pop_tid          *                    1910   150}
  {u_rename            map.fp_owner            *                     620   150}
  {u_rename            map.fp_valid            *                     620   150}
  {u_rename            map.int_owner           *                     610   150}
  {u_rename            map.int_valid           *                     620   150}
  {u_rob               commit.cm               *                    2350   150}
  {u_rob               commit.count            *                    2270   150}
  {u_rob               commit.fp_count         *                    2290   150}
  {u_rob               commit.head_cause       *                    1820   150}
  {u_rob               commit.head_exc         *                    1680   150}
  {u_rob               commit.head_irq         *                    1720   150}
  {u_rob               commit.head_pc          *                    1220   150}
  {u_rob               commit.head_refetch     *                    1820   150}
  {u_rob               commit.head_rob         *                     760   150}
  {u_rob               commit.head_tval        *                    1820   150}
  {u_rob               commit.int_count        *                    2290   150}
  {u_rob               commit.load_count       *                    2320   150}
  {u_rob               commit.old_tag          *                    2370   150}
  {u_rob               commit.store_count      *                    2320   150}
  {u_rob               idle                    *                    1240   150}
  {u_thread_select     ckpt.alloc_id           *                    2190   150}
  {u_thread_select     ckpt.alloc_rob          *                    2210   150}
  {u_thread_select     ckpt.alloc_state        *                    1600   150}
  {u_thread_select     ckpt.alloc_state_id     *                     590   150}
  {u_thread_select     ckpt.alloc_state_valid  *                    1490   150}
  {u_thread_select     ckpt.alloc_tid          *                    1910   150}
  {u_thread_select     ckpt.alloc_valid        *                    2230   150}
  {u_thread_select     credit.grant_fp         *                    2370   150}
  {u_thread_select     credit.grant_int        *                    2370   150}
  {u_thread_select     credit.grant_lq         *                    2370   150}
  {u_thread_select     credit.grant_rob        *                    2370   150}
  {u_thread_select     credit.grant_sq         *                    2370   150}
  {u_thread_select     perf.renamed            *                    2330   150}
  {u_thread_select     perf.stall              *                    1140   150}
  {u_thread_select     ts_out.slot             *                    1010   150}
  {*                   *                       *                    1200   150}
}

# An output must not change before hold_share after its clock, and the
# loading unit counts on that. The check at the output adds the clock
# uncertainty to its delay, so the output's delay leaves it out, and the
# uncertainty is counted once on each side.
set hold_share 100

proc budget_entry {driver port load} {
  foreach entry $::budget {
    lassign $entry driver_pattern port_pattern load_pattern share wire
    if {[string match $driver_pattern $driver] && [string match $port_pattern $port]
        && [string match $load_pattern $load]} {
      return [list $share $wire]
    }
  }
  error "kv_unit.sdc: no budget for $driver $port to $load"
}

proc engine_delay {table port} {
  foreach entry $table {
    lassign $entry pattern max min
    if {[string match $pattern $port]} { return [list $max $min] }
  }
  error "kv_unit.sdc: no engine delay for $port"
}

# Every entry leaves a wire allowance and fits the cycle.
foreach entry $budget {
  lassign $entry driver_pattern port_pattern load_pattern share wire
  if {$wire <= 0 || $share < 0 || $share + $wire > $clock_period} {
    error "kv_unit.sdc: budget entry {$entry} does not fit $clock_period ps"
  }
}

# PORT TABLE
# One line per port of the unit: name, direction, then the engine ports and
# unit ports at the other end (engine:NAME, unit:INSTANCE:PORT). It is
# written from the synthesized engine into UNIT_PORTS.
set unit $::env(UNIT)
set table_file [open $::env(UNIT_PORTS) r]
set port_lines [split [read $table_file] \n]
close $table_file

# Port delays count from the clock's arrival at one of the unit's registers,
# which is the tree's latency at each corner once the tree is built.
set reference [lindex [all_registers -clock_pins] 0]
if {$reference eq ""} { error "kv_unit.sdc: $unit has no register" }

set ported 0
foreach line $port_lines {
  if {[llength $line] == 0} { continue }
  set peers [lassign $line name direction]
  set ports [get_ports -quiet $name]
  if {[llength $ports] == 0} { error "kv_unit.sdc: no port $name in $unit" }
  if {$name eq "clk"} { continue }

  # A port with no other end in the engine (a constant or an open output)
  # takes the last entry of the budget.
  if {[llength $peers] == 0} { set peers [list unit:*:*] }

  set max 0
  set min {}
  foreach peer $peers {
    lassign [split $peer :] kind other other_port
    if {$direction eq "input"} {
      if {$kind eq "engine"} {
        lassign [engine_delay $engine_input_delays $other] peer_max peer_min
      } else {
        lassign [budget_entry $other $other_port $unit] share wire
        set peer_max [expr {$share + $wire}]
        set peer_min $hold_share
      }
    } else {
      if {$kind eq "engine"} {
        lassign [engine_delay $engine_output_delays $other] peer_max peer_min
      } else {
        lassign [budget_entry $unit $name $other] share wire
        set peer_max [expr {$clock_period - $share}]
        set peer_min [expr {$uncertainty - $hold_share}]
      }
    }
    set max [expr {max($max, $peer_max)}]
    set min [expr {$min eq {} ? $peer_min : min($min, $peer_min)}]
  }
  set min [expr {$min - $port_hold_extra}]

  if {$direction eq "input"} {
    set_input_delay -clock core_clk -reference_pin $reference -max $max $ports
    set_input_delay -clock core_clk -reference_pin $reference -min $min $ports
  } else {
    set_output_delay -clock core_clk -reference_pin $reference -max $max $ports
    set_output_delay -clock core_clk -reference_pin $reference -min $min $ports
    set_load 2 $ports
  }
  incr ported
}
if {$ported == 0} { error "kv_unit.sdc: no port of $unit in $::env(UNIT_PORTS)" }
