`timescale 1ns / 1ps

package tb_perf_pkg;
  import kv_pkg::*;
  import tb_isa_pkg::*;
  import tb_fe_pkg::*;

  localparam int unsigned HISTORY = 8;

  typedef struct {
    int     tid;
    longint resolve;
  } recovery_t;

  // PORT MEASUREMENTS
  // Everything the counter registers count, measured again from the ports, and the figures
  // of the targets.
  class perf_monitor;
    logic counting;
    longint counting_from;
    tmask_t active;

    // Counter mirrors
    longint taken[NUM_THREADS];
    longint issued[NUM_THREADS];
    longint committed[NUM_THREADS];
    longint miss_status[NUM_THREADS];
    longint bank_status[NUM_THREADS];
    longint short_offer[NUM_THREADS];
    longint cycles;
    longint issue_used;
    longint horizontal;
    longint vertical;
    longint cycles_at[longint];
    longint horizontal_at[longint];
    longint vertical_at[longint];

    // Rename rate window
    longint window_first;
    longint window_last;
    longint window_takes;
    longint window_branches;
    longint window_cycles;

    // Commit rate while every active thread runs
    longint all_running_cycles;
    longint all_running_commits;
    longint first_done;
    logic running[NUM_THREADS];

    // Commit gaps
    longint last_commit[NUM_THREADS];
    longint max_gap[NUM_THREADS];
    longint max_gap_at[NUM_THREADS];

    // Take history for the recovery loss of other threads
    int unsigned take_history[HISTORY][NUM_THREADS];
    int unsigned count_history[HISTORY][NUM_THREADS];
    logic redirect_history[HISTORY][NUM_THREADS];
    recovery_t pending[$];
    longint loss_events;
    int unsigned loss_max;
    longint loss_histogram[4];
    longint loss_worst_cycle;
    int loss_worst_tid;

    // Simultaneous events
    longint double_recoveries;
    longint double_late;
    longint double_late_cycle;
    longint triple_events;
    longint triple_late;
    longint overtaken_restores;
    logic [ROB_ID_W-1:0] last_kill_rob[NUM_THREADS];
    longint last_kill_cycle[NUM_THREADS];
    longint late_checks[$];
    tmask_t late_masks[$];
    logic late_triple[$];

    // Takes while a drain holds rename
    longint drain_takes;
    longint take_sum_at[longint];

    function new();
      counting = 1'b0;
      counting_from = -1;
      active = '0;
      for (int t = 0; t < NUM_THREADS; t++) begin
        running[t] = 1'b0;
        last_kill_cycle[t] = -10;
      end
      clear();
      window_first = -1;
      window_last = -1;
      window_takes = 0;
      window_branches = 0;
      window_cycles = 0;
      all_running_cycles = 0;
      all_running_commits = 0;
      first_done = -1;
      loss_events = 0;
      loss_max = 0;
      loss_worst_cycle = -1;
      loss_worst_tid = -1;
      foreach (loss_histogram[i]) loss_histogram[i] = 0;
      double_recoveries = 0;
      double_late = 0;
      double_late_cycle = -1;
      triple_events = 0;
      triple_late = 0;
      overtaken_restores = 0;
      drain_takes = 0;
    endfunction

    // Counter clear, seen in the first cycle that the registers count
    function void clear();
      for (int t = 0; t < NUM_THREADS; t++) begin
        taken[t] = 0;
        issued[t] = 0;
        committed[t] = 0;
        miss_status[t] = 0;
        bank_status[t] = 0;
        short_offer[t] = 0;
      end
      cycles = 0;
      issue_used = 0;
      horizontal = 0;
      vertical = 0;
      cycles_at.delete();
      horizontal_at.delete();
      vertical_at.delete();
    endfunction

    function void start_threads(input longint cycle);
      for (int t = 0; t < NUM_THREADS; t++) begin
        running[t] = active[t];
        last_commit[t] = cycle;
        max_gap[t] = 0;
        max_gap_at[t] = cycle;
      end
    endfunction

    function logic all_running();
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (active[t] && !running[t]) return 1'b0;
      end
      return 1'b1;
    endfunction

    function void observe(input port_view_t view, input logic traffic);
      int unsigned issues;
      int unsigned take_sum;
      int unsigned recovered;
      tmask_t recovered_mask;
      int t;
      int slot;

      // Counter mirrors
      issues = 0;
      take_sum = 0;
      for (int p = 0; p < NUM_ISSUE_PORTS; p++) begin
        if (!view.iss[p].valid) continue;
        issues++;
        if (counting) issued[view.iss[p].tid]++;
      end
      for (t = 0; t < NUM_THREADS; t++) begin
        take_sum += view.take[t];
      end
      take_sum_at[view.cycle] = take_sum;
      if (view.cycle == counting_from) begin
        clear();
        counting = 1'b1;
      end
      if (counting) begin
        cycles++;
        issue_used += issues;
        if (issues == 0) vertical++;
        else horizontal += NUM_ISSUE_PORTS - issues;
        for (t = 0; t < NUM_THREADS; t++) begin
          taken[t] += view.take[t];
          if (view.count[t] != 0 && view.take[t] < view.count[t] && active[t]) short_offer[t]++;
        end
        for (int i = 0; i < WIDTH; i++) begin
          if (view.cm[i].valid) committed[view.cm[i].tid]++;
        end
        for (int l = 0; l < NUM_LOAD_PORTS; l++) begin
          if (!view.ld_status[l].valid) continue;
          if (view.ld_status[l].status == LD_MISS) miss_status[view.ld_status[l].tid]++;
          if (view.ld_status[l].status == LD_BANK) bank_status[view.ld_status[l].tid]++;
        end
        cycles_at[view.cycle] = cycles;
        horizontal_at[view.cycle] = horizontal;
        vertical_at[view.cycle] = vertical;
      end

      // Rename window
      if (view.cycle >= window_first && view.cycle <= window_last) begin
        window_cycles++;
        window_takes += take_sum;
        for (t = 0; t < NUM_THREADS; t++) begin
          for (slot = 0; slot < int'(view.take[t]); slot++) begin
            if (view.uops[t][slot].needs_ckpt) window_branches++;
          end
        end
      end

      // Commits and gaps
      if (traffic) begin
        for (int i = 0; i < WIDTH; i++) begin
          if (!view.cm[i].valid) continue;
          t = view.cm[i].tid;
          last_commit[t] = view.cycle;
        end
        if (all_running()) begin
          all_running_cycles++;
          for (int i = 0; i < WIDTH; i++) all_running_commits += view.cm[i].valid;
        end
        for (t = 0; t < NUM_THREADS; t++) begin
          if (!running[t]) continue;
          if (view.cycle - last_commit[t] > max_gap[t]) begin
            max_gap[t] = view.cycle - last_commit[t];
            max_gap_at[t] = view.cycle;
          end
          if (view.trap[t].valid && !view.trap[t].is_irq) begin
            running[t] = 1'b0;
            if (first_done < 0) first_done = view.cycle;
          end
        end
      end

      // Restores of one thread in consecutive cycles, the later one older
      for (t = 0; t < NUM_THREADS; t++) begin
        if (!view.kill[t].valid) continue;
        if (!view.kill[t].all && last_kill_cycle[t] == view.cycle - 1 &&
            rob_younger(last_kill_rob[t], view.kill[t].rob)) begin
          overtaken_restores++;
        end
        last_kill_rob[t] = view.kill[t].rob;
        last_kill_cycle[t] = view.kill[t].all ? -10 : view.cycle;
      end

      // Simultaneous recoveries get slots two cycles after their resolutions
      for (int i = late_checks.size() - 1; i >= 0; i--) begin
        if (late_checks[i] != view.cycle) continue;
        for (t = 0; t < NUM_THREADS; t++) begin
          if (late_masks[i][t] && view.take[t] == 0 && !view.redirect[t].valid) begin
            $display("events: cycle %0d, thread %0d of recovered threads %b has no slots, offers %0d %0d %0d %0d, takes %0d %0d %0d %0d",
                     view.cycle, t, late_masks[i], view.count[0], view.count[1], view.count[2], view.count[3],
                     view.take[0], view.take[1], view.take[2], view.take[3]);
            double_late++;
            if (late_triple[i]) triple_late++;
            if (double_late_cycle < 0) double_late_cycle = view.cycle;
          end
        end
        late_checks.delete(i);
        late_masks.delete(i);
        late_triple.delete(i);
      end
      recovered = 0;
      recovered_mask = '0;
      for (t = 0; t < NUM_THREADS; t++) begin
        if (view.redirect[t].valid && view.redirect[t].cause == RD_MISPREDICT) begin
          recovered++;
          recovered_mask[t] = 1'b1;
        end
      end
      if (recovered >= 2) begin
        double_recoveries++;
        late_checks.push_back(view.cycle + 1);
        late_masks.push_back(recovered_mask);
        late_triple.push_back(1'b0);
        for (t = 0; t < NUM_THREADS; t++) begin
          if (!recovered_mask[t] && view.trap[t].valid && !view.trap[t].is_irq) begin
            triple_events++;
            late_triple[$] = 1'b1;
          end
        end
      end

      // Take history, newest in entry 0
      for (int h = HISTORY - 1; h > 0; h--) begin
        take_history[h] = take_history[h-1];
        count_history[h] = count_history[h-1];
        redirect_history[h] = redirect_history[h-1];
      end
      for (t = 0; t < NUM_THREADS; t++) begin
        take_history[0][t] = view.take[t];
        count_history[0][t] = view.count[t];
        redirect_history[0][t] = view.redirect[t].valid;
        if (view.redirect[t].valid && view.redirect[t].cause == RD_MISPREDICT) begin
          pending.push_back('{tid: t, resolve: view.cycle - 1});
        end
      end
      for (int i = pending.size() - 1; i >= 0; i--) begin
        if (view.cycle == pending[i].resolve + 4) begin
          evaluate_loss(pending[i]);
          pending.delete(i);
        end
      end
    endfunction

    // Rename cycles that another thread lost in R+1 to R+4: it offered, got nothing, and
    // fewer than two threads or six micro-ops were taken. A thread with a redirect of its own
    // in R-2 to R+4 is left out.
    function void evaluate_loss(input recovery_t event_);
      int unsigned lost;
      int unsigned sum;
      int unsigned threads;
      logic own;
      int h;
      for (int u = 0; u < NUM_THREADS; u++) begin
        if (u == event_.tid || !active[u]) continue;
        own = 1'b0;
        for (h = 0; h < HISTORY - 1; h++) own |= redirect_history[h][u];
        if (own) continue;
        lost = 0;
        // R+4 is history entry 0, R+1 entry 3
        for (h = 0; h <= 3; h++) begin
          sum = 0;
          threads = 0;
          for (int v = 0; v < NUM_THREADS; v++) begin
            sum += take_history[h][v];
            if (take_history[h][v] != 0) threads++;
          end
          if (count_history[h][u] != 0 && take_history[h][u] == 0 && threads < 2 && sum < WIDTH) lost++;
        end
        loss_events++;
        loss_histogram[(lost > 3) ? 3 : lost]++;
        if (lost > loss_max) begin
          loss_max = lost;
          loss_worst_cycle = event_.resolve;
          loss_worst_tid = u;
        end
      end
    endfunction

    // Running count of kind 0 cycles, 1 horizontal waste, 2 vertical waste at the end of a cycle
    function longint count_at(input int kind, input longint cycle);
      case (kind)
        0: return cycles_at.exists(cycle) ? cycles_at[cycle] : -1;
        1: return horizontal_at.exists(cycle) ? horizontal_at[cycle] : -1;
        default: return vertical_at.exists(cycle) ? vertical_at[cycle] : -1;
      endcase
    endfunction

    function void start_window(input longint first, input longint length);
      window_first = first;
      window_last = first + length - 1;
    endfunction

    function real branch_share();
      return (window_takes > 0) ? real'(window_branches) / real'(window_takes) : 0.0;
    endfunction
  endclass

  // Best mean take of two threads a cycle when each micro-op ends its thread's take with
  // probability p, for streams that never stall.
  function automatic real ideal_take(input real p);
    real q, total, rest, run;
    total = 0.0;
    for (int k = 1; k <= 5; k++) begin
      rest = 0.0;
      for (int j = 1; j < 64; j++) begin
        run = (j < WIDTH - k) ? j : WIDTH - k;
        rest += run * ((1.0 - p) ** (j - 1)) * p;
      end
      total += ((1.0 - p) ** (k - 1)) * p * (k + rest);
    end
    q = (1.0 - p) ** 5;
    return total + q * WIDTH;
  endfunction

endpackage
