`timescale 1ns / 1ps

package tb_perf_pkg;
  import kv_pkg::*;
  import tb_isa_pkg::*;
  import tb_fe_pkg::*;
  import tb_units_pkg::*;
  import tb_check_pkg::*;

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

  // KILLED WORK IN FLIGHT
  // Counts kills that meet wrong-path loads on their way to the issue ports, and destination
  // tags of killed micro-ops that a new micro-op is given soon after the kill.
  localparam int unsigned REUSE_WINDOW = 300;
  localparam int unsigned REUSE_SOON = 32;

  class kill_monitor;
    issue_t [NUM_ISSUE_PORTS-1:0] history[3];  // issues of the last three cycles, newest first
    longint reuse_until[2][1<<PTAG_W];
    longint kills_with_loads;
    longint tag_reuses;
    longint tag_reuses_soon;  // within REUSE_SOON cycles of the kill

    function new();
      kills_with_loads = 0;
      tag_reuses = 0;
      tag_reuses_soon = 0;
      for (int c = 0; c < 2; c++) foreach (reuse_until[c][i]) reuse_until[c][i] = -1;
      foreach (history[h]) history[h] = '0;
    endfunction

    function logic wrong_path(input issue_t slot, input kill_t kill);
      return slot.valid && kill.valid && (kill.all || rob_younger(slot.rob, kill.rob));
    endfunction

    function void observe(input port_view_t view);
      issue_t slot;
      logic load_met;

      // New owners of recently killed tags
      for (int p = 0; p < NUM_ISSUE_PORTS; p++) begin
        slot = view.iss[p];
        if (!slot.valid || !slot.dst_valid) continue;
        if (reuse_until[slot.dst_class][slot.dst_tag] >= view.cycle &&
            !wrong_path(slot, view.kill[slot.tid])) begin
          tag_reuses++;
          if (view.cycle + REUSE_WINDOW - reuse_until[slot.dst_class][slot.dst_tag] <= REUSE_SOON) tag_reuses_soon++;
          reuse_until[slot.dst_class][slot.dst_tag] = -1;
        end
      end

      // Mispredict kills and the killed work of the cycles before them
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (!view.kill[t].valid || view.kill[t].all) continue;
        load_met = 1'b0;
        for (int h = 0; h < 3; h++) begin
          for (int p = 0; p < NUM_ISSUE_PORTS; p++) begin
            slot = history[h][p];
            if (slot.tid != tid_t'(t) || !wrong_path(slot, view.kill[t])) continue;
            if (h == 0 && slot.uclass == UC_LOAD) load_met = 1'b1;
            if (slot.dst_valid) reuse_until[slot.dst_class][slot.dst_tag] = view.cycle + REUSE_WINDOW;
          end
        end
        if (load_met) kills_with_loads++;
      end
      for (int h = 2; h > 0; h--) history[h] = history[h-1];
      history[0] = view.iss;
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

  // LIMITS AT THE PORTS
  // What each thread holds of every limited resource, counted from the ports, and with
  // +CHECK_LIMITS a check that no take went past a cap, a mode's split, the reserves of the other
  // threads or the whole resource. Every count is a lower bound of the engine's own. A commit,
  // drain, kill or branch resolution leaves it in the cycle it shows at the ports, which is no
  // later than the engine can see it, and a queue entry counts only when it was taken two cycles
  // before and has not issued, so that it cannot have been selected yet.
  function automatic logic limit_needs(input uop_t uop, input limit_e kind);
    case (kind)
      LIMIT_ROB: return 1'b1;
      LIMIT_LQ: return uop.uclass == UC_LOAD;
      LIMIT_SQ: return uop.uclass == UC_STORE;
      LIMIT_IQ_A: return uop.uclass inside {UC_MUL, UC_I2F};
      LIMIT_IQ_B: return uop.uclass == UC_DIV;
      LIMIT_IQ_MEM: return uop.uclass inside {UC_LOAD, UC_STORE};
      LIMIT_IQ_FP: return uop.uclass inside {UC_FP, UC_FDIV};
      LIMIT_INT: return uop.dst.valid && uop.dst.rclass == RC_INT && uop.dst.areg != 0;
      LIMIT_FP: return uop.dst.valid && uop.dst.rclass == RC_FP;
      default: return uop.needs_ckpt;
    endcase
  endfunction

  function automatic logic [LIMIT_KINDS-1:0] limit_mask(input uop_t uop);
    logic [LIMIT_KINDS-1:0] mask;
    mask = '0;
    mask[LIMIT_ROB] = 1'b1;
    mask[LIMIT_LQ] = uop.uclass == UC_LOAD;
    mask[LIMIT_SQ] = uop.uclass == UC_STORE;
    mask[LIMIT_IQ_A] = uop.uclass inside {UC_MUL, UC_I2F};
    mask[LIMIT_IQ_B] = uop.uclass == UC_DIV;
    mask[LIMIT_IQ_MEM] = mask[LIMIT_LQ] || mask[LIMIT_SQ];
    mask[LIMIT_IQ_FP] = uop.uclass inside {UC_FP, UC_FDIV};
    mask[LIMIT_INT] = uop.dst.valid && uop.dst.rclass == RC_INT && uop.dst.areg != 0;
    mask[LIMIT_FP] = uop.dst.valid && uop.dst.rclass == RC_FP;
    mask[LIMIT_CKPT] = uop.needs_ckpt;
    return mask;
  endfunction

  // The coverage simulator takes name() of a variable, not of a cast
  function automatic string limit_label(input limit_e kind);
    return kind.name();
  endfunction

  function automatic logic limit_queue(input limit_e kind);
    return kind inside {LIMIT_IQ_A, LIMIT_IQ_B, LIMIT_IQ_MEM, LIMIT_IQ_FP};
  endfunction

  class limit_monitor;
    replay_tracker tracker;
    lsu_model lsu;
    int unsigned threads;
    logic checking;
    longint taken_at[NUM_THREADS][65536];  // by the low bits of the fetch sequence
    logic took[3][NUM_THREADS][LIMIT_KINDS];  // this cycle first
    int unsigned held[NUM_THREADS][LIMIT_KINDS];
    int unsigned reserved[NUM_THREADS][LIMIT_KINDS];  // held, with queue entries taken since and checkpoints resolving now
    int unsigned most[LIMIT_KINDS];
    longint checks;
    longint faults;

    function new(input replay_tracker ids, input lsu_model lsu_unit, input int unsigned active);
      tracker = ids;
      lsu = lsu_unit;
      threads = active;
      checking = 1'b0;
      checks = 0;
      faults = 0;
      foreach (most[k]) most[k] = 0;
      foreach (took[h, t, k]) took[h][t][k] = 1'b0;
      foreach (held[t, k]) held[t][k] = 0;
    endfunction

    function void take(input int t, input fe_entry_t taken[$], input longint cycle);
      foreach (taken[i]) begin
        taken_at[t][taken[i].seq[15:0]] = cycle;
        for (int k = 0; k < LIMIT_KINDS; k++) if (limit_needs(taken[i].uop, limit_e'(k))) took[0][t][k] = 1'b1;
      end
    endfunction

    function void count(input longint now);
      logic [LIMIT_KINDS-1:0] needs;
      logic issued;
      logic settled;
      foreach (held[t, k]) held[t][k] = 0;
      foreach (reserved[t, k]) reserved[t][k] = 0;
      for (int t = 0; t < int'(threads); t++) begin
        for (int i = 0; i < tracker.entries[t].size(); i++) begin
          needs = limit_mask(tracker.uop_of[t][tracker.entries[t][i].seq[15:0]]);
          issued = tracker.entries[t][i].issues != 0;
          settled = taken_at[t][tracker.entries[t][i].seq[15:0]] <= now - 2;
          for (int k = 0; k < LIMIT_KINDS; k++) begin
            if (!needs[k]) continue;
            if (!issued || !limit_queue(limit_e'(k)) && k != LIMIT_CKPT ||
                k == LIMIT_CKPT && tracker.entries[t][i].issued_at == now) begin
              reserved[t][k]++;
            end
            if ((limit_queue(limit_e'(k)) || k == LIMIT_CKPT) && issued) continue;
            if (limit_queue(limit_e'(k)) && !settled) continue;
            held[t][k]++;
          end
        end
        held[t][LIMIT_SQ] += lsu.released[t].size();
        reserved[t][LIMIT_SQ] += lsu.released[t].size();
        for (int k = 0; k < LIMIT_KINDS; k++) if (held[t][k] > most[k]) most[k] = held[t][k];
      end
    endfunction

    // The most thread t may hold while the others hold what they do
    function int unsigned limit_for(input int t, input limit_e kind);
      int unsigned others;
      if (limit_split(kind)) return limit_total(kind) / threads;
      others = 0;
      for (int u = 0; u < int'(threads); u++) begin
        if (u != t) others += (held[u][kind] > limit_reserve(kind)) ? held[u][kind] : limit_reserve(kind);
      end
      if (others >= limit_total(kind)) return 0;
      return (limit_cap(kind) < limit_total(kind) - others) ? limit_cap(kind) : limit_total(kind) - others;
    endfunction

    function void fault(input string reason);
      report_capped(faults, reason);
    endfunction

    function void observe(input port_view_t view);
      int unsigned sum;
      int unsigned need;
      int takers;
      int taker;
      int h;
      count(view.cycle);
      if (checking) begin
        checks++;
        for (int k = 0; k < LIMIT_KINDS; k++) begin
          sum = 0;
          for (int t = 0; t < int'(threads); t++) begin
            sum += held[t][k];
            if (limit_split(limit_e'(k)) && held[t][k] > limit_total(limit_e'(k)) / threads) begin
              fault($sformatf("cycle %0d: thread %0d holds %0d of %s, its split of %0d", view.cycle, t, held[t][k],
                              limit_label(limit_e'(k)), limit_total(limit_e'(k)) / threads));
            end
            if (!limit_split(limit_e'(k)) && held[t][k] > limit_cap(limit_e'(k))) begin
              fault($sformatf("cycle %0d: thread %0d holds %0d of %s, past its cap of %0d", view.cycle, t, held[t][k],
                              limit_label(limit_e'(k)), limit_cap(limit_e'(k))));
            end
          end
          if (limit_split(limit_e'(k))) continue;
          if (sum > limit_total(limit_e'(k))) begin
            fault($sformatf("cycle %0d: the threads hold %0d of %s, which has %0d", view.cycle, sum,
                            limit_label(limit_e'(k)), limit_total(limit_e'(k))));
          end

          // Reserves, after a cycle in which one thread alone took the kind
          h = limit_queue(limit_e'(k)) ? 2 : 0;
          takers = 0;
          taker = -1;
          for (int t = 0; t < int'(threads); t++) begin
            if (took[h][t][k]) begin
              takers++;
              taker = t;
            end
          end
          if (takers != 1) continue;
          need = held[taker][k];
          for (int u = 0; u < int'(threads); u++) begin
            if (u != taker) need += (held[u][k] > limit_reserve(limit_e'(k))) ? held[u][k] : limit_reserve(limit_e'(k));
          end
          if (need > limit_total(limit_e'(k))) begin
            fault($sformatf("cycle %0d: thread %0d took %s %0d cycles before and holds %0d, leaving less than the other threads' reserves of %0d",
                            view.cycle, taker, limit_label(limit_e'(k)), h, held[taker][k], limit_total(limit_e'(k))));
          end
        end
      end
      for (int t = 0; t < NUM_THREADS; t++) begin
        for (int k = 0; k < LIMIT_KINDS; k++) begin
          took[2][t][k] = took[1][t][k];
          took[1][t][k] = took[0][t][k];
          took[0][t][k] = 1'b0;
        end
      end
    endfunction

    function void report();
      string line;
      line = "limits: most held by one thread:";
      for (int k = 0; k < LIMIT_KINDS; k++) line = {line, $sformatf(" %s %0d", limit_label(limit_e'(k)), most[k])};
      $display("%s", line);
      if (checking) $display("limits: %0d cycles checked, %0d takes past a limit", checks, faults);
    endfunction
  endclass

  // SCENARIO DRIVER
  // Releases the held fills of the directed scenarios and checks what each one is built for.
  // Rounds of the recovery scenarios line their events up on a target cycle. Each actor's
  // delay from fill to event is measured in every round and used in the next, so the rounds
  // align whatever the engine's pipeline depth, as long as it is repeatable.
  typedef struct {
    int          tid;
    int unsigned offset0;  // data offset of the round-0 load
    int unsigned stride;
    logic        trap;  // the event is a trap record, else the branch's kill
    logic        fill;  // the event is the load's own fill, for an actor that only frees resources
    int          distance;  // from the load to its branch in program order
    int          offset;  // event cycle relative to the round's target
    logic        flexible;  // offset may move to keep a late bus free
    longint      delay;
    logic        measured;
    int          port;  // where the branch issued this round
    int          cls;
    logic        released;
    longint      release_at;
    rob_id_t     load_rob;
    longint      event_at;
  } actor_t;

  localparam int unsigned HELD_REFUSALS = 8;
  localparam int ROUND_WAIT = 0;
  localparam int ROUND_SETTLE = 1;
  localparam int ROUND_LIVE = 2;

  localparam int unsigned REFILL_REFUSED = 8;  // cycles refused in a row that end a refill
  localparam int unsigned LIMIT_SETTLE = 400;
  localparam int DOUBLE_QUIET = 8;  // cycles without an offer of threads 2 and 3 ahead of a double kill
  localparam int DOUBLE_LATE = 4;  // cycles past the target that the quiet may last

  class scenario_driver;
    string name;
    lsu_model lsu;
    replay_tracker tracker;
    int unsigned thread_count;
    logic check_rob_limit;

    // Recovery rounds
    actor_t actors[$];
    int unsigned round;
    int state;
    int settle;
    int settle_cycles;
    longint target;
    longint pair_check_at;
    longint pair_resolved;
    int unsigned inflight_before[NUM_THREADS];
    int unsigned inflight_now[NUM_THREADS];
    longint paired_rounds;
    longint paired_late;

    // Reorder buffer fill
    int unsigned episode[NUM_THREADS];
    int unsigned full_cycles[NUM_THREADS];
    int unsigned idle_cycles[NUM_THREADS];
    int unsigned max_inflight[NUM_THREADS];
    int unsigned full_episodes[NUM_THREADS];
    longint over_limit[NUM_THREADS];

    // Issue timing
    longint take_at[logic [63:0]];
    longint alu_issue_at[logic [63:0]];
    longint load_issue_at[logic [31:0]];
    longint issue_by_rob[int];  // last issue of a thread and id, until it commits
    longint late_by_rob[int];
    longint issue_at[logic [63:0]];  // by pc, on any port, known from the commit
    longint late_at[logic [63:0]];

    // Forced mispredicts, read by the branch unit
    logic force_valid[NUM_THREADS];
    logic [63:0] force_pc[NUM_THREADS];

    // Offer gates, read by the front end
    logic hold_valid[NUM_THREADS];
    logic [63:0] hold_pc[NUM_THREADS];
    int unsigned offer_limit[NUM_THREADS];

    // Correct path taken two cycles after each resolution, and the case each round is built for
    port_view_t last_view;
    longint take_check_at[$];
    int take_check_tid[$];
    longint take_checks;
    longint take_late;
    longint case_rounds;
    int mul_taken;
    int mul_issued;
    int mul_wrong;  // taken behind the mispredicted branch, none issued before the kill
    int unsigned ckpt_taken;
    logic refilling;
    longint refill_from;
    int unsigned refused_run;
    longint double_resolved;  // last resolution of thread 0 or 1 in the double rounds

    // Consumers written around a wakeup
    int unsigned wake_index;
    int wake_state;
    longint wake_gate;
    longint wake_fill_due;
    longint wake_fill;
    longint wake_load_take;
    longint wake_load_issue;
    rob_id_t wake_load_rob;
    longint wake_take;
    longint wake_producer_issue;
    longint wake_issues[$];
    longint wake_since;
    longint wake_offsets[int];
    int wake_exact;
    int wake_bounded;
    int wake_wrong;

    // Every checkpoint held
    int unsigned ckpt_episode;
    int ckpt_state;
    longint ckpt_since;
    int unsigned ckpt_groups;  // new groups renamed after the middle branch resolved
    int unsigned ckpt_restores;

    // Integer destinations held behind a long miss
    int unsigned int_before[NUM_THREADS];
    int unsigned int_now[NUM_THREADS];
    int unsigned int_limit;  // the free pool, or the thread's cap
    int unsigned int_refusals[NUM_THREADS];  // cycles in a row cut short at an integer destination
    int unsigned int_refusals_before[NUM_THREADS];
    int unsigned int_most;  // most integer destinations thread 0 held in R of a round
    longint others_took;  // rounds in which another thread took an integer destination in R or R+1

    // Limit rounds
    limit_monitor limits;
    int unsigned bound;  // threads that run the rounds
    logic limit_last;
    int unsigned limit_before[3][NUM_THREADS][LIMIT_KINDS];  // R first, then R-1 and R-2
    int unsigned wrong_now[$];  // of the round's kind, younger than each actor's branch
    int unsigned wrong_before[$];
    logic limit_seen[$];
    int unsigned limit_cases[LIMIT_KINDS];
    int unsigned full_run;  // cycles in a row with every bound thread refused at its limit
    int unsigned limit_tried[LIMIT_KINDS];
    // Memory queue fill
    int unsigned mem_episode;
    int mem_state;
    longint mem_since;
    int unsigned mem_full_cycles;
    int unsigned mem_most;
    logic mem_refused;

    // Flush with commits in the event cycle
    logic [63:0] last_commits[$];
    longint last_commit_cycle;
    longint flush_exact;
    longint flush_other;

    function new(input string scenario, input lsu_model lsu_unit, input replay_tracker ids,
                 input int unsigned threads);
      name = scenario;
      lsu = lsu_unit;
      tracker = ids;
      thread_count = threads;
      check_rob_limit = 1'b0;
      round = 0;
      state = ROUND_WAIT;
      settle_cycles = 16;
      pair_check_at = -1;
      paired_rounds = 0;
      paired_late = 0;
      last_commit_cycle = -10;
      ckpt_episode = 0;
      ckpt_state = 0;
      ckpt_since = 0;
      ckpt_groups = 0;
      ckpt_restores = 0;
      mem_episode = 0;
      mem_state = 0;
      mem_since = 0;
      mem_full_cycles = 0;
      mem_most = 0;
      mem_refused = 1'b0;
      for (int t = 0; t < NUM_THREADS; t++) begin
        force_valid[t] = 1'b0;
        force_pc[t] = '0;
        hold_valid[t] = 1'b0;
        hold_pc[t] = '0;
        offer_limit[t] = WIDTH;
      end
      last_view = '{default: 0};
      double_resolved = -1000;
      take_checks = 0;
      take_late = 0;
      case_rounds = 0;
      mul_taken = 0;
      mul_issued = 0;
      mul_wrong = 0;
      ckpt_taken = 0;
      refilling = 1'b1;
      refill_from = 0;
      refused_run = 0;
      wake_index = 0;
      wake_exact = 0;
      wake_bounded = 0;
      wake_wrong = 0;
      start_wake_episode();
      flush_exact = 0;
      flush_other = 0;
      for (int t = 0; t < NUM_THREADS; t++) begin
        episode[t] = 0;
        full_cycles[t] = 0;
        idle_cycles[t] = 0;
        max_inflight[t] = 0;
        full_episodes[t] = 0;
        over_limit[t] = 0;
        inflight_before[t] = 0;
        inflight_now[t] = 0;
        int_before[t] = 0;
        int_now[t] = 0;
        int_refusals[t] = 0;
        int_refusals_before[t] = 0;
      end
      int_most = 0;
      int_limit = 0;
      others_took = 0;
      case (name)
        "corner_recoveries": begin
          add_actor(0, 0, 8, 1'b0, 1, 0, 1'b0, 5);
          add_actor(1, 0, 8, 1'b0, 2, 0, 1'b0, 9);
          add_actor(2, 0, 8, 1'b1, 0, 0, 1'b0, 10);
          add_actor(3, 8, 16, 1'b0, 1, 3, 1'b1, 5);  // younger branch, resolves first
          add_actor(3, 0, 16, 1'b0, 1, 4, 1'b1, 5);  // older branch, in the younger one's restore cycle
        end
        "queue_full_recovery": begin
          add_actor(0, 0, 8, 1'b0, 1, 0, 1'b0, 5);
          add_actor(1, 0, 8, 1'b0, 2, 0, 1'b0, 9);
          settle_cycles = 40;
        end
        "queue_share", "queue_share_b": begin
          add_actor(0, 0, 8, 1'b0, 1, 0, 1'b0, 5);
          settle_cycles = 60;
        end
        "regs_held": begin
          add_actor(0, 0, 8, 1'b0, 1, 0, 1'b0, 5);
          add_actor(1, 0, 8, 1'b0, 0, -6, 1'b1, 0);
          actors[1].fill = 1'b1;
          settle_cycles = 150;
        end
        "ckpt_held": begin
          add_actor(0, 0, 8, 1'b0, 1, 0, 1'b0, 5);
          settle_cycles = 80;
        end
        "double_take": begin
          add_actor(0, 0, 8, 1'b0, 1, 0, 1'b0, 5);
          add_actor(1, 0, 8, 1'b0, 2, 0, 1'b0, 9);
          settle_cycles = 40;
        end
        "commit_kill_pair": begin
          add_actor(0, 0, 8, 1'b0, COMMIT_KILL_PAIR_RUN + 1, 0, 1'b0, 5);
          add_actor(1, 0, 8, 1'b0, COMMIT_KILL_PAIR_RUN + 1, 1, 1'b0, 5);

          // Under miss gating threads 2 and 3 take the rename slots until their queues fill,
          // so the rounds wait long enough for the actors' branches to be renamed
          settle_cycles = 80;
        end
        "commit_kill_flush": begin
          // Thread 1 traps at its head while thread 0 commits the run behind its own load
          add_actor(1, 0, 8, 1'b1, 0, 0, 1'b0, 4);
          add_actor(0, 0, 8, 1'b0, COMMIT_KILL_PAIR_RUN + 1, 2, 1'b0, 5);
          settle_cycles = 80;
        end
        "limit_held": begin
          // A second bound thread's branch resolves a cycle after the first one's
          limit_setup();
          bound = plusarg_bound() & ((1 << threads) - 1);
          limit_last = $test$plusargs("LIMIT_LAST");
          for (int t = 0; t < int'(threads); t++) begin
            if (((bound >> t) & 1) == 0) continue;
            add_actor(t, 0, 16, 1'b0, 1, (actors.size() == 0) ? 0 : 1, 1'b0, 5);
            add_actor(t, 8, 16, 1'b0, 0, (actors.size() == 1) ? 4 : 5, 1'b1, 0);
            actors[$].fill = 1'b1;
          end
          foreach (actors[i]) begin
            wrong_now.push_back(0);
            wrong_before.push_back(0);
            limit_seen.push_back(1'b0);
          end
          foreach (limit_cases[k]) begin
            limit_cases[k] = 0;
            limit_tried[k] = 0;
          end
          settle_cycles = 40;
          full_run = 0;
        end
        "pool_held", "cap_held": begin
          // The load that blocks commit is released four cycles after the kill
          add_actor(0, 0, 16, 1'b0, 1, 0, 1'b0, 5);
          add_actor(0, 8, 16, 1'b0, 0, 4, 1'b1, 0);
          actors[1].fill = 1'b1;
          settle_cycles = 80;
          int_limit = INT_PREGS - ARCH_REGS * NUM_THREADS;
          if (name == "cap_held" && !$value$plusargs("CAP_INT_REG=%d", int_limit)) int_limit = INT_PREGS;
        end
        default: ;
      endcase
    endfunction

    // Class and port of the micro-ops that fill a queue share
    function uclass_e fill_class();
      return (name == "queue_share_b") ? UC_DIV : UC_MUL;
    endfunction

    function int unsigned fill_port();
      return (name == "queue_share_b") ? PORT_DIV : PORT_MUL;
    endfunction

    // Recovery scenarios whose rounds are judged at each kill
    function logic judged_scenario();
      return name inside {"queue_share", "queue_share_b", "regs_held", "ckpt_held", "double_take", "pool_held", "cap_held",
                          "limit_held"};
    endfunction

    function logic wake_scenario();
      return name inside {"write_wake", "spec_cancel", "late_wake"};
    endfunction

    function int unsigned int_destinations(input port_view_t view, input int t);
      int unsigned count;
      count = 0;
      for (int s = 0; s < int'(view.take[t]); s++) begin
        if (view.uops[t][s].dst.valid && view.uops[t][s].dst.rclass == RC_INT && view.uops[t][s].dst.areg != 0) count++;
      end
      return count;
    endfunction

    // Thread t offered in the cycle of the view, got nothing, and its first slot was of the class
    function logic refused(input port_view_t view, input int t, input logic branch, input uclass_e uclass);
      if (view.count[t] == 0 || view.take[t] != 0) return 1'b0;
      return branch ? view.uops[t][0].needs_ckpt : view.uops[t][0].uclass == uclass;
    endfunction

    // Thread t offered and was cut short at an integer destination
    function logic int_refused(input port_view_t view, input int t);
      if (view.count[t] <= view.take[t]) return 1'b0;
      return view.uops[t][view.take[t]].dst.valid && view.uops[t][view.take[t]].dst.rclass == RC_INT &&
             view.uops[t][view.take[t]].dst.areg != 0;
    endfunction

    // Integer destinations of each thread taken and neither committed nor killed
    function void count_int_held(input port_view_t view);
      uop_t uop;
      for (int t = 0; t < NUM_THREADS; t++) begin
        int_refusals_before[t] = int_refusals[t];
        int_refusals[t] = int_refused(view, t) ? int_refusals[t] + 1 : 0;
        int_before[t] = int_now[t];
        int_now[t] = 0;
        for (int i = 0; i < tracker.entries[t].size(); i++) begin
          uop = tracker.uop_of[t][tracker.entries[t][i].seq[15:0]];
          if (uop.dst.valid && uop.dst.rclass == RC_INT && uop.dst.areg != 0) int_now[t]++;
        end
      end
    endfunction

    // Some thread was cut short at an integer destination while fewer than six were taken
    function logic integer_short(input port_view_t view);
      int unsigned sum;
      logic cut;
      sum = 0;
      cut = 1'b0;
      for (int t = 0; t < NUM_THREADS; t++) begin
        sum += view.take[t];
        if (view.count[t] > view.take[t] && view.uops[t][view.take[t]].dst.valid &&
            view.uops[t][view.take[t]].dst.rclass == RC_INT) cut = 1'b1;
      end
      return cut && sum < WIDTH;
    endfunction

    // What the round's case needs, judged at the kill of cycle R+1
    function void judge_kill(input port_view_t view, input int i);
      int t;
      int unsigned share;
      logic seen;
      logic quiet;
      t = actors[i].tid;
      // The last renamed branch frees nothing, so its thread may wait past R+2
      if (!(name == "limit_held" && limit_last)) begin
        take_check_at.push_back(view.cycle + 1);
        take_check_tid.push_back(t);
      end
      seen = 1'b0;
      case (name)
        "limit_held": begin
          judge_limit(view, i);
          return;
        end
        "queue_share", "queue_share_b": begin
          share = INT_IQ_ENTRIES - IQ_RESERVE * (thread_count - 1);
          seen = (mul_taken - mul_issued >= int'(INT_IQ_ENTRIES / 2)) && refused(last_view, t, 1'b0, fill_class());
          $display("scenario: round %0d, thread %0d killed in cycle %0d with %0d %s waiting (share %0d), %s",
                   round, t, view.cycle, mul_taken - mul_issued, fill_class().name(), share,
                   refused(last_view, t, 1'b0, fill_class()) ? "one refused in R" : "none refused in R");
          // What the kill leaves are the older ones, which still wait
          mul_taken -= mul_wrong;
          mul_wrong = 0;
        end
        "regs_held": begin
          seen = inflight_before[t] >= 7 * tracker.queue_size / 8 && int_destinations(view, 1) > 0;
          $display("scenario: round %0d, thread %0d killed in cycle %0d with %0d micro-ops in flight in R, %s, thread 1 %0d in flight and %0d integer destinations taken in R+1",
                   round, t, view.cycle, inflight_before[t],
                   integer_short(last_view) ? "integer destinations refused in R" : "none refused in R",
                   inflight_before[1], int_destinations(view, 1));
        end
        "pool_held", "cap_held": begin
          quiet = 1'b1;
          for (int o = 1; o < NUM_THREADS; o++) begin
            if (int_destinations(last_view, o) != 0 || int_destinations(view, o) != 0) quiet = 1'b0;
          end
          if (!quiet) others_took++;
          // The pool or cap is taken as used up when the thread was refused integer destinations for
          // eight cycles up to R with room left in its reorder buffer queue
          seen = int_refusals_before[t] >= HELD_REFUSALS && inflight_before[t] < tracker.queue_size && quiet &&
                 (name != "cap_held" || int_before[t] >= int_limit);
          if (int_before[t] > int_most) int_most = int_before[t];
          $display("scenario: round %0d, thread %0d killed in cycle %0d with %0d integer destinations and %0d micro-ops in flight in R (limit %0d, queue %0d), refused integer destinations for %0d cycles up to R, %s",
                   round, t, view.cycle, int_before[t], inflight_before[t], int_limit, tracker.queue_size,
                   int_refusals_before[t], quiet ? "no other thread took one in R or R+1" : "another thread took one in R or R+1");
        end
        "ckpt_held": begin
          share = CHECKPOINTS - CKPT_RESERVE * (thread_count - 1);
          seen = (ckpt_taken >= share) && refused(last_view, t, 1'b1, UC_BR);
          $display("scenario: round %0d, thread %0d killed in cycle %0d with %0d branches unresolved (share %0d), %s",
                   round, t, view.cycle, ckpt_taken, share,
                   refused(last_view, t, 1'b1, UC_BR) ? "a branch refused in R" : "no branch refused in R");
          ckpt_taken = 0;
        end
        default: ;
      endcase
      if (seen) case_rounds++;
    endfunction

    // The actor's thread held the round's kind at its limit in R and was refused one more, and
    // with +LIMIT_LAST its wrong path held none of it
    // Thread select may see another thread's releases up to two cycles late, so each other
    // thread counts with the most it held in the last three cycles
    function int unsigned thread_limit(input int t, input limit_e kind);
      int unsigned limit;
      int unsigned others;
      int unsigned other;
      if (limit_split(kind)) return limit_total(kind) / thread_count;
      others = 0;
      for (int u = 0; u < int'(thread_count); u++) begin
        if (u == t) continue;
        other = limit_reserve(kind);
        for (int h = 0; h < 3; h++) if (limit_before[h][u][kind] > other) other = limit_before[h][u][kind];
        others += other;
      end
      limit = (others < limit_total(kind)) ? limit_total(kind) - others : 0;
      return (limit_cap(kind) < limit) ? limit_cap(kind) : limit;
    endfunction

    function void judge_limit(input port_view_t view, input int i);
      int t;
      limit_e kind;
      int unsigned limit;
      logic refused_kind;
      t = actors[i].tid;
      kind = limit_of_round(round);
      limit = thread_limit(t, kind);
      refused_kind = last_view.count[t] > last_view.take[t] && limit_needs(last_view.uops[t][last_view.take[t]], kind);
      limit_seen[i] = limit_before[0][t][kind] == limit && refused_kind && (!limit_last || wrong_before[i] == 0);
      $display("scenario: round %0d, thread %0d killed in cycle %0d holding %0d of %s in R (limit %0d), %0d of it on the wrong path, %s",
               round, t, view.cycle, limit_before[0][t][kind], kind.name(), limit, wrong_before[i],
               refused_kind ? "one more refused in R" : "none refused in R");
    endfunction

    // Every bound thread offers, holds its limit of the round's kind and is refused one more, and
    // the late buses are idle
    function void count_full(input port_view_t view);
      limit_e kind;
      logic full;
      kind = limit_of_round(round);
      full = 1'b1;
      for (int t = 0; t < int'(thread_count); t++) begin
        if (((bound >> t) & 1) == 0) continue;
        if (limits.reserved[t][kind] != thread_limit(t, kind) || view.count[t] <= view.take[t] ||
            !limit_needs(view.uops[t][view.take[t]], kind)) begin
          full = 1'b0;
        end
      end
      // Fills released at once must have left the late buses, or they would delay the round's own
      if (lsu.late.waiting[0].size() != 0 || lsu.late.waiting[1].size() != 0) full = 1'b0;
      full_run = full ? full_run + 1 : 0;
    endfunction

    // Of the round's kind, the micro-ops younger than each released branch
    function void count_wrong_path();
      limit_e kind;
      rob_id_t branch;
      int t;
      kind = limit_of_round(round);
      foreach (actors[i]) begin
        wrong_before[i] = wrong_now[i];
        wrong_now[i] = 0;
        if (actors[i].fill || !actors[i].released) continue;
        t = actors[i].tid;
        branch = branch_rob(i);
        foreach (tracker.entries[t][j]) begin
          if (!tb_kill_pkg::bench_younger(tracker.entries[t][j].rob, branch)) continue;
          if (limit_needs(tracker.uop_of[t][tracker.entries[t][j].seq[15:0]], kind)) wrong_now[i]++;
        end
      end
    endfunction

    // Other threads offer one micro-op a cycle between them while rounds run, and loads of the
    // bound threads outside the round's two are filled at once
    function void step_limits(input port_view_t view);
      int free_threads[$];
      for (int t = 0; t < int'(thread_count); t++) begin
        for (int k = 0; k < LIMIT_KINDS; k++) begin
          limit_before[2][t][k] = limit_before[1][t][k];
          limit_before[1][t][k] = limit_before[0][t][k];
          limit_before[0][t][k] = limits.reserved[t][k];
        end
        if (((bound >> t) & 1) == 0) free_threads.push_back(t);
      end
      for (int i = lsu.held.size() - 1; i >= 0; i--) begin
        if (lsu.held[i].addr >= LIMIT_POINTER) lsu.release_fill(i, view.cycle + 1);
      end
      foreach (free_threads[j]) begin
        if (round >= scenario_rounds(name)) offer_limit[free_threads[j]] = WIDTH;
        else offer_limit[free_threads[j]] = ((view.cycle + 1) % free_threads.size() == j) ? 1 : 0;
      end
    endfunction

    // Counts behind the cases, and the take checks due in this cycle
    function void watch_recovery(input port_view_t view);
      for (int i = take_check_at.size() - 1; i >= 0; i--) begin
        if (take_check_at[i] != view.cycle) continue;
        take_checks++;
        if (view.take[take_check_tid[i]] == 0) begin
          take_late++;
          report_error($sformatf("thread %0d: nothing taken in cycle %0d, R+2 of its mispredict resolved in cycle %0d; offers %0d %0d %0d %0d, takes %0d %0d %0d %0d",
                                 take_check_tid[i], view.cycle, view.cycle - 2, view.count[0], view.count[1],
                                 view.count[2], view.count[3], view.take[0], view.take[1], view.take[2], view.take[3]));
        end
        take_check_at.delete(i);
        take_check_tid.delete(i);
      end
      for (int s = 0; s < int'(view.take[0]); s++) begin
        if (view.uops[0][s].uclass == fill_class()) mul_taken++;
        if (view.uops[0][s].uclass == fill_class()) mul_wrong++;
        if (mispredict_at[0].exists(view.uops[0][s].pc)) mul_wrong = 0;
        if (view.uops[0][s].needs_ckpt) begin
          if (mispredict_at[0].exists(view.uops[0][s].pc)) ckpt_taken = 0;
          ckpt_taken++;
        end
      end
      if (view.iss[fill_port()].valid && view.iss[fill_port()].tid == 0 && view.iss[fill_port()].uclass == fill_class()) begin
        mul_issued++;
      end
    endfunction

    // QUEUE SHARE
    // The load under the multiplies (divides) ahead of thread 0's branch is released at the kill,
    // so that none of them issues before R
    function void release_share_load(input port_view_t view);
      if (!view.kill[0].valid || view.kill[0].all) return;
      for (int i = lsu.held.size() - 1; i >= 0; i--) begin
        if (lsu.held[i].fill.wb.tid == 0 && lsu.held[i].addr >= RANDOM_DATA + QUEUE_FILL_OFFSET) begin
          lsu.release_fill(i, view.cycle + 1);
        end
      end
    endfunction

    // Thread 0 still holds multiplies (divides) of earlier rounds, which may issue up to R and free
    // an entry of its share. The round waits until they have committed.
    function logic share_backlog();
      int index;
      rob_id_t load;
      index = lsu.find_held(0, RANDOM_DATA + 64'(QUEUE_FILL_OFFSET + 8 * round));
      if (index < 0) return 1'b1;
      load = lsu.held[index].fill.wb.rob;
      foreach (tracker.entries[0][i]) begin
        if (tracker.uop_of[0][tracker.entries[0][i].seq[15:0]].uclass != fill_class()) continue;
        if (tb_kill_pkg::bench_younger(load, tracker.entries[0][i].rob)) return 1'b1;
      end
      return 1'b0;
    endfunction

    function void add_actor(input int tid, input int unsigned offset0, input int unsigned stride,
                            input logic trap, input int distance, input int offset,
                            input logic flexible, input longint delay);
      actor_t a;
      a = '{default: 0};
      a.tid = tid;
      a.offset0 = offset0;
      a.stride = stride;
      a.trap = trap;
      a.distance = distance;
      a.offset = offset;
      a.flexible = flexible;
      a.delay = delay;
      a.event_at = -1;
      actors.push_back(a);
    endfunction

    function logic [63:0] actor_addr(input int i);
      return RANDOM_DATA + 64'(actors[i].offset0 + actors[i].stride * round);
    endfunction

    function void step(input port_view_t view);
      for (int t = 0; t < NUM_THREADS; t++) begin
        inflight_before[t] = inflight_now[t];
        inflight_now[t] = tracker.entries[t].size();
        if (check_rob_limit && inflight_now[t] > tracker.queue_size) begin
          if (over_limit[t] == 0) begin
            report_error($sformatf("thread %0d: %0d micro-ops in flight in cycle %0d, its reorder buffer queue holds %0d",
                                   t, inflight_now[t], view.cycle, tracker.queue_size));
          end
          over_limit[t]++;
        end
      end
      case (name)
        "corner_recoveries", "queue_full_recovery", "queue_share", "queue_share_b", "regs_held", "ckpt_held",
        "double_take", "commit_kill_pair", "commit_kill_flush": begin
          watch_recovery(view);
          step_rounds(view);
          if (name inside {"regs_held", "ckpt_held"}) pace_refill(view);
          if (name inside {"queue_share", "queue_share_b"}) release_share_load(view);
          if (name == "double_take") pace_double(view);
        end
        "pool_held", "cap_held": begin
          count_int_held(view);
          watch_recovery(view);
          step_rounds(view);
        end
        "limit_held": begin
          count_wrong_path();
          count_full(view);
          watch_recovery(view);
          step_rounds(view);
          step_limits(view);
        end
        "write_wake", "spec_cancel", "late_wake": step_wake(view);
        "rob_fill": step_rob_fill(view);
        "issue_timing": record_timing(view);
        "flush_commit": watch_flush(view);
        "ckpt_full": step_ckpt_full(view);
        "mem_fill": step_mem_fill(view);
        default: ;
      endcase
      last_view = view;
    endfunction

    // EVERY CHECKPOINT HELD
    // Thread 0 fills its checkpoints with branches on held loads. The middle branch resolves
    // first, a new group must then be renamed on its checkpoint, and the oldest branch is forced
    // to mispredict. Every fill is then released until the next episode.
    function logic [63:0] ckpt_load(input int unsigned e, input int unsigned k);
      return RANDOM_DATA + 64'(CKPT_STRIDE * e + 8 * k);
    endfunction

    function void step_ckpt_full(input port_view_t view);
      int index;
      logic all;
      case (ckpt_state)
        0: begin
          if (ckpt_episode >= CKPT_EPISODES) begin
            while (lsu.held.size() > 0) lsu.release_fill(0, view.cycle + 1);
            return;
          end
          all = 1'b1;
          for (int unsigned k = 0; k < CHECKPOINTS; k++) if (lsu.find_held(0, ckpt_load(ckpt_episode, k)) < 0) all = 1'b0;
          if (!all) begin
            ckpt_since = view.cycle;
          end else if (view.cycle - ckpt_since >= 30) begin
            if (lsu.find_held(0, ckpt_load(ckpt_episode, CHECKPOINTS + 1)) >= 0) begin
              report_error($sformatf("episode %0d: a branch group past %0d unresolved branches was renamed",
                                     ckpt_episode, CHECKPOINTS));
            end
            lsu.release_fill(lsu.find_held(0, ckpt_load(ckpt_episode, CKPT_MIDDLE)), view.cycle + 1);
            $display("scenario: episode %0d, every checkpoint held in cycle %0d, branch %0d released", ckpt_episode,
                     view.cycle, CKPT_MIDDLE);
            ckpt_state = 1;
            ckpt_since = view.cycle;
          end
        end
        1: begin
          if (lsu.find_held(0, ckpt_load(ckpt_episode, CHECKPOINTS + 1)) >= 0) begin
            ckpt_groups++;
            index = lsu.find_held(0, ckpt_load(ckpt_episode, 0));
            if (index < 0) begin
              report_error($sformatf("episode %0d: the oldest branch's load is gone", ckpt_episode));
              ckpt_state = 3;
              return;
            end
            $display("scenario: episode %0d, new group renamed by cycle %0d, oldest branch released", ckpt_episode,
                     view.cycle);
            force_valid[0] = 1'b1;
            force_pc[0] = ckpt_first_branch[ckpt_episode];
            lsu.release_fill(index, view.cycle + 1);
            ckpt_state = 2;
            ckpt_since = view.cycle;
          end else if (view.cycle - ckpt_since > 200) begin
            report_error($sformatf("episode %0d: no branch group renamed on the freed checkpoint", ckpt_episode));
            ckpt_state = 3;
          end
        end
        2: begin
          if (view.kill[0].valid && !view.kill[0].all) begin
            ckpt_restores++;
            force_valid[0] = 1'b0;
            $display("scenario: episode %0d, oldest branch restored in cycle %0d", ckpt_episode, view.cycle);
            ckpt_state = 3;
          end else if (view.cycle - ckpt_since > 200) begin
            report_error($sformatf("episode %0d: the oldest branch never restored", ckpt_episode));
            force_valid[0] = 1'b0;
            ckpt_state = 3;
          end
        end
        default: begin
          // Everything of this episode resolves, up to the next episode's first load
          for (int i = lsu.held.size() - 1; i >= 0; i--) begin
            if (ckpt_episode + 1 < CKPT_EPISODES &&
                lsu.held[i].addr >= ckpt_load(ckpt_episode + 1, 0)) continue;
            lsu.release_fill(i, view.cycle + 1);
          end
          if (ckpt_episode + 1 >= CKPT_EPISODES || lsu.find_held(0, ckpt_load(ckpt_episode + 1, 0)) >= 0) begin
            ckpt_episode++;
            ckpt_state = 0;
            ckpt_since = view.cycle;
          end
        end
      endcase
    endfunction

    // MEMORY QUEUE FILL
    // Thread 0's loads and stores wait on one held load per episode. Those taken and not yet
    // issued are in the memory queue once no take or issue of them has come for a few cycles.
    // The load is released when they have held the thread's share for eight cycles with one
    // refused, or after 400 cycles. Every other held fill is released at once, because a late
    // load of the last episode would keep that episode's stores from committing.
    function int unsigned memory_waiting(input int t);
      int unsigned count;
      count = 0;
      foreach (tracker.entries[t][i]) begin
        if (tracker.entries[t][i].issues != 0) continue;
        if (tracker.uop_of[t][tracker.entries[t][i].seq[15:0]].uclass inside {UC_LOAD, UC_STORE}) count++;
      end
      return count;
    endfunction

    function logic [63:0] mem_fill_load(input int unsigned e);
      return RANDOM_DATA + 64'(8 * e);
    endfunction

    function void step_mem_fill(input port_view_t view);
      int unsigned share;
      int unsigned waiting;
      int index;
      logic moved;
      logic [63:0] kept;
      share = MEM_IQ_ENTRIES - IQ_RESERVE * (thread_count - 1);
      waiting = memory_waiting(0);
      moved = view.take[0] != 0;
      for (int p = PORT_LD0; p <= PORT_ST; p++) if (view.iss[p].valid && view.iss[p].tid == 0) moved = 1'b1;
      kept = mem_fill_load(mem_episode + mem_state);
      for (int i = lsu.held.size() - 1; i >= 0; i--) begin
        if (lsu.held[i].fill.wb.tid == 0 && lsu.held[i].addr == kept && mem_episode + mem_state < MEM_FILL_EPISODES) continue;
        lsu.release_fill(i, view.cycle + 1);
      end
      case (mem_state)
        0: begin
          if (mem_episode >= MEM_FILL_EPISODES) return;
          index = lsu.find_held(0, mem_fill_load(mem_episode));
          if (index < 0) begin
            mem_since = view.cycle;
            return;
          end
          if (waiting > mem_most) mem_most = waiting;
          mem_full_cycles = (!moved && waiting >= share) ? mem_full_cycles + 1 : 0;
          if (mem_full_cycles >= 8 && !moved && waiting > share) begin
            report_error($sformatf("episode %0d: %0d loads and stores of thread 0 waiting in cycle %0d, more than its share of %0d memory queue entries",
                                   mem_episode, waiting, view.cycle, share));
          end
          mem_refused = refused(view, 0, 1'b0, UC_LOAD) || refused(view, 0, 1'b0, UC_STORE);
          if ((mem_full_cycles >= 8 && mem_refused) || view.cycle - mem_since >= 400) begin
            $display("scenario: episode %0d, %0d loads and stores waiting in cycle %0d (share %0d), %s",
                     mem_episode, waiting, view.cycle, share, mem_refused ? "one refused" : "none refused");
            if (mem_full_cycles >= 8 && mem_refused) case_rounds++;
            lsu.release_fill(index, view.cycle + 1);
            mem_state = 1;
          end
        end
        default: begin
          if (mem_episode + 1 >= MEM_FILL_EPISODES || lsu.find_held(0, mem_fill_load(mem_episode + 1)) >= 0) begin
            mem_episode++;
            mem_full_cycles = 0;
            mem_since = view.cycle;
            mem_state = 0;
          end
        end
      endcase
    endfunction

    // RECOVERY ROUNDS
    // Thread 1 offers one micro-op a cycle while thread 0 refills behind its next held load, from
    // R+5 of thread 0's recovery until thread 0 has been refused for several cycles in a row or
    // the round is planned. Under miss gating thread 0 comes second, and thread 1 would otherwise
    // take the registers, queue entries and checkpoints that the case needs thread 0 to hold.
    // Thread 1 offers in full from R+1 to R+4, where the recovery is judged.
    function void pace_refill(input port_view_t view);
      if (view.kill[0].valid && !view.kill[0].all) begin
        refilling = 1'b1;
        refill_from = view.cycle + 3;
        refused_run = 0;
      end else if (refilling && view.cycle >= refill_from) begin
        refused_run = (view.count[0] != 0 && view.take[0] == 0) ? refused_run + 1 : 0;
        if (refused_run >= REFILL_REFUSED || state == ROUND_LIVE) refilling = 1'b0;
      end
      offer_limit[1] = (refilling && view.cycle >= refill_from) ? 1 : WIDTH;
    endfunction

    // DOUBLE TAKE
    // Threads 2 and 3 stay quiet ahead of the planned kill so that the pre-picked tags refill
    // for their six-tag take in R+1. They offer again from the kill cycle, so that their lost
    // rename cycles in R+1 to R+4 are still checked.
    function void pace_double(input port_view_t view);
      logic quiet;
      for (int b = 0; b < NUM_WB; b++) begin
        if (view.wb[b].valid && view.wb[b].br_valid && view.wb[b].br_mispredict && view.wb[b].tid < 2) double_resolved = view.cycle;
      end
      quiet = state == ROUND_LIVE && view.cycle + 1 + DOUBLE_QUIET >= target && view.cycle + 1 <= target + DOUBLE_LATE &&
              double_resolved + DOUBLE_QUIET < target;
      for (int t = 2; t < NUM_THREADS; t++) offer_limit[t] = quiet ? 0 : WIDTH;
    endfunction

    function void plan(input longint now);
      longint latest;
      logic clash;
      int index;
      latest = 0;
      // Thread 1's fill lands 4, 12 or 14 cycles ahead of thread 0's kill, so that the pool is
      // still empty in R and thread 1 takes what little its first commits free in R+1
      if (name == "regs_held") actors[1].offset = (round % 3 == 0) ? -4 : (round % 3 == 1) ? -12 : -14;
      // The two kills a cycle apart, each thread first in turn
      if (name == "commit_kill_pair") begin
        actors[0].offset = round % 2;
        actors[1].offset = 1 - round % 2;
      end
      foreach (actors[i]) begin
        index = lsu.find_held(actors[i].tid, actor_addr(i));
        actors[i].cls = (index >= 0) ? lsu.held[index].cls : 0;
        if (actors[i].delay - actors[i].offset > latest) latest = actors[i].delay - actors[i].offset;
      end
      target = now + 2 + latest;
      // Round robin turns with the cycle, so the double rounds start one cycle later in turn to
      // meet the resolutions in every rotation of the order
      if (name == "double_take") target += round % NUM_THREADS;
      for (int shift = 0; shift < 16; shift++) begin
        foreach (actors[i]) actors[i].release_at = target + actors[i].offset - actors[i].delay;
        clash = 1'b0;
        foreach (actors[i]) begin
          foreach (actors[j]) begin
            if (j > i && actors[i].cls == actors[j].cls && actors[i].release_at == actors[j].release_at) clash = 1'b1;
          end
        end
        if (!clash) break;
        foreach (actors[i]) if (actors[i].flexible) actors[i].offset++;
      end
      state = ROUND_LIVE;
    endfunction

    function void finish_round(input longint now);
      string line;
      longint flexible_delay;
      flexible_delay = -1;
      line = $sformatf("scenario: round %0d, target cycle %0d:", round, target);
      foreach (actors[i]) begin
        if (actors[i].event_at >= 0) begin
          line = {line, $sformatf(" thread %0d %s at %0d (released %0d, %0d cycles);", actors[i].tid,
                                  actors[i].trap ? "trap" : actors[i].fill ? "fill" : "kill", actors[i].event_at, actors[i].release_at,
                                  actors[i].event_at - actors[i].release_at)};
          // A branch that lost its port to another actor's comes a cycle late, so keep the
          // shortest delay seen
          if (!actors[i].measured || actors[i].event_at - actors[i].release_at < actors[i].delay) begin
            actors[i].delay = actors[i].event_at - actors[i].release_at;
          end
          actors[i].measured = 1'b1;
          if (actors[i].flexible) flexible_delay = actors[i].delay;
          if (!actors[i].trap && !actors[i].fill) line = {line.substr(0, line.len() - 2), $sformatf(", port %0d;", actors[i].port)};
        end else begin
          line = {line, $sformatf(" thread %0d no %s;", actors[i].tid, actors[i].trap ? "trap" : "kill")};
        end
      end
      $display("%s", line);
      if (name == "limit_held") finish_limit_round();
      foreach (actors[i]) begin
        if (actors[i].flexible && !actors[i].measured && flexible_delay >= 0) actors[i].delay = flexible_delay;
        actors[i].released = 1'b0;
        actors[i].event_at = -1;
      end
      round++;
      state = ROUND_WAIT;
    endfunction

    // A round counts when every bound thread was at its limit, and two bound threads were killed
    // in adjacent cycles
    function void finish_limit_round();
      logic all;
      longint kills[$];
      limit_e kind;
      kind = limit_of_round(round);
      all = 1'b1;
      foreach (actors[i]) begin
        if (actors[i].fill) continue;
        if (!limit_seen[i] || actors[i].event_at < 0) all = 1'b0;
        kills.push_back(actors[i].event_at);
        limit_seen[i] = 1'b0;
      end
      if (kills.size() == 2 && kills[1] - kills[0] != 1 && kills[0] - kills[1] != 1) all = 1'b0;
      limit_tried[kind]++;
      if (all) limit_cases[kind]++;
      if (kills.size() == 2) begin
        $display("scenario: round %0d, %s, kills in cycles %0d and %0d, %s", round, kind.name(), kills[0], kills[1],
                 all ? "both at their limits in adjacent cycles" : "case not built");
      end
    endfunction

    function rob_id_t branch_rob(input int i);
      rob_id_t rob;
      int distance;
      rob = actors[i].load_rob;
      distance = actors[i].distance;
      if (name == "limit_held" && limit_last) begin
        distance += limit_static(limit_of_round(round), thread_count) - limit_own_use(limit_of_round(round));
      end
      repeat (distance) rob = tracker.increment(actors[i].tid, rob);
      return rob;
    endfunction

    function void step_rounds(input port_view_t view);
      int index;
      logic all;
      longint first;

      // Paired recoveries take their first correct-path micro-ops two cycles after resolving
      if (view.cycle == pair_check_at) begin
        foreach (actors[i]) begin
          if (view.take[actors[i].tid] == 0) begin
            paired_late++;
            report_error($sformatf("thread %0d: no micro-op taken in cycle %0d, R+2 of the recoveries resolved in cycle %0d together; %0d and %0d micro-ops of threads %0d and %0d were in flight before the kill",
                                   actors[i].tid, view.cycle, pair_resolved, inflight_before[actors[0].tid],
                                   inflight_before[actors[1].tid], actors[0].tid, actors[1].tid));
          end
        end
      end

      if (round >= scenario_rounds(name)) return;
      case (state)
        ROUND_WAIT: begin
          all = 1'b1;
          foreach (actors[i]) if (lsu.find_held(actors[i].tid, actor_addr(i)) < 0) all = 1'b0;
          if (name inside {"queue_share", "queue_share_b"} && share_backlog()) all = 1'b0;
          if (all) begin
            state = ROUND_SETTLE;
            settle = settle_cycles;
          end
        end
        ROUND_SETTLE: begin
          // Limit rounds also wait until the bound threads have been refused at their limits
          // for a few cycles, or for LIMIT_SETTLE cycles at most
          settle--;
          if (name != "limit_held" && settle == 0) plan(view.cycle);
          if (name == "limit_held" && settle <= 0 && (full_run >= HELD_REFUSALS || settle <= -int'(LIMIT_SETTLE))) begin
            plan(view.cycle);
          end
        end
        default: begin
          all = 1'b1;
          foreach (actors[i]) begin
            for (int p = 0; p < 4; p++) begin
              if (actors[i].released && view.iss[p].valid && view.iss[p].tid == actors[i].tid &&
                  view.iss[p].rob == branch_rob(i)) actors[i].port = p;
            end
            if (actors[i].released && actors[i].event_at < 0) begin
              if (actors[i].fill) begin
                for (int b = WB_LATE_INT; b <= WB_LATE_FP; b++) begin
                  if (view.wb[b].valid && view.wb[b].tid == tid_t'(actors[i].tid) && view.wb[b].rob == actors[i].load_rob) begin
                    actors[i].event_at = view.cycle;
                  end
                end
              end else if (actors[i].trap) begin
                if (view.trap[actors[i].tid].valid && !view.trap[actors[i].tid].is_irq) actors[i].event_at = view.cycle;
              end else if (view.kill[actors[i].tid].valid && !view.kill[actors[i].tid].all &&
                           view.kill[actors[i].tid].rob == branch_rob(i)) begin
                actors[i].event_at = view.cycle;
                if (judged_scenario()) judge_kill(view, i);
              end
            end
            if (actors[i].event_at < 0) all = 1'b0;
          end
          if (name == "double_take" && all && actors[0].event_at == view.cycle && actors[1].event_at == view.cycle) begin
            paired_rounds++;
            $display("scenario: round %0d, threads 0 and 1 killed in cycle %0d, threads 2 and 3 took %0d and %0d integer destinations in it (offers %0d %0d, takes in R %0d %0d %0d %0d)",
                     round, view.cycle, int_destinations(view, 2), int_destinations(view, 3), view.count[2], view.count[3],
                     last_view.take[0], last_view.take[1], last_view.take[2], last_view.take[3]);
            if (int_destinations(view, 2) + int_destinations(view, 3) == WIDTH) case_rounds++;
          end
          if (name == "queue_full_recovery" && all) begin
            paired_rounds += (actors[0].event_at == actors[1].event_at);
            if (actors[0].event_at == actors[1].event_at) begin
              pair_check_at = view.cycle + 1;
              pair_resolved = view.cycle - 1;
              $display("scenario: round %0d, both threads killed in cycle %0d with %0d and %0d micro-ops in flight before",
                       round, view.cycle, inflight_before[actors[0].tid], inflight_before[actors[1].tid]);
            end
          end
          if (all || view.cycle > target + 300) finish_round(view.cycle);
        end
      endcase

      // Fills due in the coming cycle
      if (state != ROUND_LIVE) return;
      foreach (actors[i]) begin
        if (actors[i].released || actors[i].release_at != view.cycle + 1) continue;
        actors[i].released = 1'b1;
        index = lsu.find_held(actors[i].tid, actor_addr(i));
        if (index < 0) begin
          $display("scenario: round %0d, thread %0d load at %h gone before its release", round,
                   actors[i].tid, actor_addr(i));
          actors[i].release_at = -1000;
          continue;
        end
        actors[i].load_rob = lsu.held[index].fill.wb.rob;
        lsu.release_fill(index, view.cycle + 1);
      end
    endfunction

    // REORDER BUFFER FILL
    // Each thread's episode load is held until the thread's queue has been full for eight
    // cycles, or the thread has had nothing taken for 100 cycles while offering.
    function void step_rob_fill(input port_view_t view);
      int index;
      for (int t = 0; t < int'(thread_count); t++) begin
        if (episode[t] >= ROB_FILL_EPISODES) continue;
        index = lsu.find_held(t, RANDOM_DATA + 64'(8 * episode[t]));
        if (index < 0) continue;
        if (inflight_now[t] > max_inflight[t]) max_inflight[t] = inflight_now[t];
        full_cycles[t] = (inflight_now[t] >= tracker.queue_size) ? full_cycles[t] + 1 : 0;
        idle_cycles[t] = (view.take[t] == 0 && view.count[t] != 0) ? idle_cycles[t] + 1 : 0;
        if (full_cycles[t] < 8 && idle_cycles[t] < 100) continue;
        $display("scenario: thread %0d episode %0d, load released in cycle %0d with %0d micro-ops in flight (queue of %0d)",
                 t, episode[t], view.cycle + 1, inflight_now[t], tracker.queue_size);
        if (full_cycles[t] >= 8) full_episodes[t]++;
        lsu.release_fill(index, view.cycle + 1);
        episode[t]++;
        full_cycles[t] = 0;
        idle_cycles[t] = 0;
      end
    endfunction

    // ISSUE TIMING
    function void record_timing(input port_view_t view);
      for (int t = 0; t < NUM_THREADS; t++) begin
        for (int s = 0; s < int'(view.take[t]); s++) begin
          if (!take_at.exists(view.uops[t][s].pc)) take_at[view.uops[t][s].pc] = view.cycle;
        end
      end
      for (int p = 0; p < 4; p++) begin
        if (view.iss[p].valid) alu_issue_at[view.iss[p].pc] = view.cycle;
      end
      for (int p = PORT_LD0; p < PORT_LD0 + NUM_LOAD_PORTS; p++) begin
        if (view.iss[p].valid && view.iss[p].uclass == UC_LOAD) load_issue_at[view.iss[p].imm] = view.cycle;
      end

      // Ports 4 to 8 and the late buses carry no pc, so their micro-ops are named by
      // thread and id and matched to a pc when they commit
      foreach (issue_by_rob[key]) begin
        if (tb_kill_pkg::bench_killed(view.kill[key / 1024], rob_id_t'(key % 1024))) issue_by_rob.delete(key);
      end
      foreach (late_by_rob[key]) begin
        if (tb_kill_pkg::bench_killed(view.kill[key / 1024], rob_id_t'(key % 1024))) late_by_rob.delete(key);
      end
      for (int p = 0; p < NUM_ISSUE_PORTS; p++) begin
        if (view.iss[p].valid) issue_by_rob[1024 * int'(view.iss[p].tid) + int'(view.iss[p].rob)] = view.cycle;
      end
      for (int b = WB_LATE_INT; b <= WB_LATE_FP; b++) begin
        if (view.wb[b].valid) late_by_rob[1024 * int'(view.wb[b].tid) + int'(view.wb[b].rob)] = view.cycle;
      end
      for (int i = 0; i < WIDTH; i++) begin
        int key;
        if (!view.cm[i].valid) continue;
        key = 1024 * int'(view.cm[i].tid) + int'(view.cm[i].rob);
        if (issue_by_rob.exists(key)) issue_at[view.cm[i].pc] = issue_by_rob[key];
        if (late_by_rob.exists(key)) late_at[view.cm[i].pc] = late_by_rob[key];
        issue_by_rob.delete(key);
        late_by_rob.delete(key);
      end
    endfunction

    // Consumer issued exactly gap cycles after its producer, when it had been taken early
    // enough to wait in its queue (taken in c, selectable from c + 4, on its port from c + 6)
    function void check_gap(input string what, input longint producer, input logic [63:0] consumer_pc,
                            input longint consumer, input int gap, ref int checked, ref int skipped,
                            ref int wrong);
      if (producer < 0 || consumer < 0 || !take_at.exists(consumer_pc)) begin
        wrong++;
        report_error($sformatf("%s at %h: not issued", what, consumer_pc));
        return;
      end
      if (take_at[consumer_pc] + 6 > producer + gap) begin
        skipped++;
        return;
      end
      checked++;
      if (consumer - producer != gap) begin
        wrong++;
        if (wrong <= 8) begin
          report_error($sformatf("%s at %h issued in cycle %0d, %0d after its producer (expected %0d), taken in cycle %0d",
                                 what, consumer_pc, consumer, consumer - producer, gap, take_at[consumer_pc]));
        end
      end
    endfunction

    function longint alu_issue(input logic [63:0] pc);
      return alu_issue_at.exists(pc) ? alu_issue_at[pc] : -1;
    endfunction

    function longint any_issue(input logic [63:0] pc);
      return issue_at.exists(pc) ? issue_at[pc] : -1;
    endfunction

    function longint late_result(input logic [63:0] pc);
      return late_at.exists(pc) ? late_at[pc] : -1;
    endfunction

    // Multiply, integer to FP, FP and late-bus producers, and a dependent of a dependent
    // across queues (integer to FP, FP, FP to integer, ALU)
    function void check_timing_more(ref int skipped, ref int wrong);
      int checked_mul, checked_i2f, checked_fp, checked_late, checked_alu;
      logic [63:0] pc;
      checked_mul = 0;
      checked_i2f = 0;
      checked_fp = 0;
      checked_late = 0;
      checked_alu = 0;

      // Multiplies
      check_gap("multiply after an ALU producer", any_issue(timing_mul_first - 4), timing_mul_first,
                any_issue(timing_mul_first), 1, checked_alu, skipped, wrong);
      for (int i = 0; i < TIMING_MUL_CHAIN; i++) begin
        pc = timing_mul_first + 64'(4 * i);
        check_gap("multiply dependent", any_issue(pc), pc + 4, any_issue(pc + 4), 3, checked_mul, skipped, wrong);
      end

      // Integer to FP, FP, FP to integer, ALU
      for (int k = 0; k < TIMING_CROSS_ROUNDS; k++) begin
        pc = timing_cross_first + 64'(16 * k);
        check_gap("integer-to-FP after an ALU producer", any_issue(pc - 4), pc, any_issue(pc), 1,
                  checked_alu, skipped, wrong);
        check_gap("integer-to-FP dependent", any_issue(pc), pc + 4, any_issue(pc + 4), 4,
                  checked_i2f, skipped, wrong);
        check_gap("FP dependent", any_issue(pc + 4), pc + 8, any_issue(pc + 8), 4, checked_fp, skipped, wrong);
        check_gap("ALU dependent of an FP-to-integer move", any_issue(pc + 8), pc + 12,
                  any_issue(pc + 12), 4, checked_fp, skipped, wrong);
      end

      // Divides
      for (int k = 0; k < TIMING_DIV_ROUNDS; k++) begin
        pc = timing_div_first + 64'(8 * k);
        check_gap("divide after an ALU producer", any_issue(pc - 4), pc, any_issue(pc), 1, checked_alu, skipped, wrong);
        check_gap("divide dependent", late_result(pc), pc + 4, any_issue(pc + 4), 4, checked_late, skipped, wrong);
      end

      // FP divides
      pc = timing_fdiv_first - 4;
      check_gap("integer-to-FP after an ALU producer", any_issue(pc - 4), pc, any_issue(pc), 1, checked_alu, skipped, wrong);
      for (int k = 0; k < TIMING_FDIV_ROUNDS; k++) begin
        pc = timing_fdiv_first + 64'(8 * k);
        if (k == 0) begin
          check_gap("FP divide after an integer-to-FP producer", any_issue(pc - 4), pc, any_issue(pc), 4,
                    checked_i2f, skipped, wrong);
        end else begin
          check_gap("FP divide after an FP producer", any_issue(pc - 4), pc, any_issue(pc), 4,
                    checked_fp, skipped, wrong);
        end
        check_gap("FP divide dependent", late_result(pc), pc + 4, any_issue(pc + 4), 4, checked_late, skipped, wrong);
      end

      $display("timing: %0d multiply, %0d integer-to-FP, %0d FP, %0d late-bus and %0d more ALU producer gaps checked",
               checked_mul, checked_i2f, checked_fp, checked_late, checked_alu);
      if (checked_mul < TIMING_MUL_CHAIN / 2 || checked_i2f < TIMING_CROSS_ROUNDS / 2 ||
          checked_fp < TIMING_CROSS_ROUNDS || checked_late < (TIMING_DIV_ROUNDS + TIMING_FDIV_ROUNDS) / 2) begin
        report_error("issue timing: too few multiply, FP or late-bus pairs could be checked");
      end
    endfunction

    function void check_timing();
      int checked_alu, checked_load, skipped, wrong;
      logic [63:0] pc;
      longint load;
      checked_alu = 0;
      checked_load = 0;
      skipped = 0;
      wrong = 0;
      for (int i = 0; i + 1 < TIMING_ALU_CHAIN; i++) begin
        pc = timing_alu_first + 64'(4 * i);
        check_gap("ALU dependent", alu_issue(pc), pc + 4, alu_issue(pc + 4), 1, checked_alu, skipped, wrong);
      end
      for (int k = 0; k < TIMING_LOAD_CHAIN; k++) begin
        pc = timing_load_first + 64'(16 * k);
        load = load_issue_at.exists(32'(8 * k)) ? load_issue_at[32'(8 * k)] : -1;
        check_gap("load dependent", load, pc + 4, alu_issue(pc + 4), 4, checked_load, skipped, wrong);
        check_gap("ALU dependent", alu_issue(pc + 4), pc + 8, alu_issue(pc + 8), 1, checked_alu, skipped, wrong);
        check_gap("ALU dependent", alu_issue(pc + 8), pc + 12, alu_issue(pc + 12), 1, checked_alu, skipped, wrong);
        if (k + 1 < TIMING_LOAD_CHAIN) begin
          check_gap("load after an ALU producer", alu_issue(pc + 12), pc + 16,
                    load_issue_at.exists(32'(8 * (k + 1))) ? load_issue_at[32'(8 * (k + 1))] : -1, 1,
                    checked_alu, skipped, wrong);
        end
      end
      check_timing_more(skipped, wrong);
      $display("timing: %0d ALU producer gaps and %0d load producer gaps checked, %0d consumers taken too late to check, %0d wrong",
               checked_alu, checked_load, skipped, wrong);
      if (checked_alu < 40 || checked_load < 16) report_error("issue timing: too few dependent pairs could be checked");
    endfunction

    // FLUSH WITH COMMITS
    function void watch_flush(input port_view_t view);
      logic [63:0] pcs[$];
      int t;
      logic exact;
      t = 2;
      if (flush_addi_pc[t].size() == 0) return;
      for (int i = 0; i < WIDTH; i++) begin
        if (view.cm[i].valid && view.cm[i].tid == t) pcs.push_back(view.cm[i].pc);
      end
      if (view.trap[t].valid && !view.trap[t].is_irq) begin
        exact = 1'b0;
        foreach (flush_addi_pc[t][k]) begin
          // The ECALL is the oldest micro-op in the cycle after the addi commit, and traps in the next
          if (view.trap[t].pc == flush_addi_pc[t][k] + 64'd8 && view.cycle - last_commit_cycle <= 2 &&
              last_commits.size() >= 2 && last_commits[$] == flush_addi_pc[t][k] + 64'd4 &&
              last_commits[$-1] == flush_addi_pc[t][k]) begin
            exact = 1'b1;
          end
        end
        if (exact) flush_exact++;
        else flush_other++;
      end
      if (pcs.size() > 0) begin
        last_commits = pcs;
        last_commit_cycle = view.cycle;
      end
    endfunction

    function void finish();
      logic reported[LIMIT_KINDS];
      foreach (reported[k]) reported[k] = 1'b0;
      case (name)
        "corner_recoveries", "queue_full_recovery": begin
          $display("scenario: %0d of %0d rounds run", round, SCENARIO_ROUNDS);
          if (round < SCENARIO_ROUNDS) report_error($sformatf("scenario stopped in round %0d", round));
          if (name == "queue_full_recovery") begin
            $display("scenario: %0d rounds with both recoveries in one cycle, %0d threads without a take in R+2",
                     paired_rounds, paired_late);
            if (paired_rounds == 0) report_error("no round recovered both threads in one cycle");
          end
        end
        "mem_fill": begin
          $display("scenario: %0d of %0d episodes, %0d with the memory queue share held and a load or store refused, at most %0d waiting",
                   mem_episode, MEM_FILL_EPISODES, case_rounds, mem_most);
          if (mem_episode < MEM_FILL_EPISODES) report_error($sformatf("scenario stopped in episode %0d", mem_episode));
          if (case_rounds < required_cases()) begin
            report_error($sformatf("%s: the case occurred in %0d episodes, at least %0d required", name, case_rounds,
                                   required_cases()));
          end
        end
        "rob_fill": begin
          for (int t = 0; t < int'(thread_count); t++) begin
            $display("scenario: thread %0d, %0d of %0d episodes with the queue full, at most %0d in flight, %0d cycles over the queue size",
                     t, full_episodes[t], episode[t], max_inflight[t], over_limit[t]);
            if (full_episodes[t] == 0) report_error($sformatf("thread %0d never filled its reorder buffer queue", t));
          end
        end
        "queue_share", "queue_share_b", "regs_held", "ckpt_held", "double_take": begin
          $display("scenario: %0d of %0d rounds run, %0d with the case built for, %0d takes checked two cycles after a resolution, %0d missed",
                   round, scenario_rounds(name), case_rounds, take_checks, take_late);
          if (round < scenario_rounds(name)) report_error($sformatf("scenario stopped in round %0d", round));
          if (name == "double_take" && paired_rounds == 0) report_error("no round recovered both threads in one cycle");
          if (case_rounds < required_cases()) begin
            report_error($sformatf("%s: the case occurred in %0d rounds, at least %0d required", name, case_rounds,
                                   required_cases()));
          end
        end
        "pool_held", "cap_held": begin
          $display("scenario: %0d of %0d rounds run, %0d with the case built for, %0d takes checked two cycles after a resolution, %0d missed, %0d rounds with an integer destination taken by another thread, at most %0d integer destinations held in R (limit %0d)",
                   round, scenario_rounds(name), case_rounds, take_checks, take_late, others_took, int_most, int_limit);
          if (round < scenario_rounds(name)) report_error($sformatf("scenario stopped in round %0d", round));
          if (case_rounds < required_cases()) begin
            report_error($sformatf("%s: the case occurred in %0d rounds, at least %0d required", name, case_rounds,
                                   required_cases()));
          end
        end
        "limit_held": begin
          $display("scenario: %0d of %0d rounds run, %0d takes checked two cycles after a resolution, %0d missed",
                   round, scenario_rounds(name), take_checks, take_late);
          if (round < scenario_rounds(name)) report_error($sformatf("scenario stopped in round %0d", round));
          foreach (limit_order[j]) begin
            if (reported[limit_order[j]]) continue;
            reported[limit_order[j]] = 1'b1;
            $display("scenario: %s at its limit in %0d of %0d rounds", limit_order[j].name(),
                     limit_cases[limit_order[j]], limit_tried[limit_order[j]]);
            if (limit_cases[limit_order[j]] < required_cases()) begin
              report_error($sformatf("limit_held: the case of %s occurred in %0d rounds, at least %0d required",
                                     limit_order[j].name(), limit_cases[limit_order[j]], required_cases()));
            end
          end
        end
        "write_wake", "spec_cancel", "late_wake": finish_wake();
        "issue_timing": check_timing();
        "ckpt_full": begin
          $display("scenario: %0d of %0d episodes, %0d groups renamed on a freed checkpoint, %0d restores of the oldest branch",
                   ckpt_episode, CKPT_EPISODES, ckpt_groups, ckpt_restores);
          if (ckpt_groups != CKPT_EPISODES || ckpt_restores != CKPT_EPISODES) report_error("checkpoint episodes incomplete");
        end
        "commit_kill_pair", "commit_kill_flush": begin
          $display("scenario: %0d of %0d rounds run", round, SCENARIO_ROUNDS);
          if (round < SCENARIO_ROUNDS) report_error($sformatf("scenario stopped in round %0d", round));
        end
        "flush_commit": begin
          $display("scenario: %0d traps within two cycles of the two addi committing, %0d other traps", flush_exact, flush_other);
          if (flush_exact == 0) report_error("no trap right after its two older addi committed");
        end
        default: ;
      endcase
    endfunction

    function int unsigned required_cases();
      int unsigned needed;
      if (!$value$plusargs("REQUIRE_CASES=%d", needed)) needed = 0;
      return needed;
    endfunction

    // CONSUMERS WRITTEN AROUND A WAKEUP
    // Each episode holds a load's fill and gates the consumer in the front end. The fill and the
    // opening of the gate are placed so that the consumer's DS cycle, three cycles after its
    // take, sweeps across the wakeup cycle under test. The offset actually reached is measured
    // from the ports: an ALU producer wakes in its own select cycle, two cycles before its
    // issue, and a load is selected two cycles before its issue.
    function void start_wake_episode();
      wake_state = 0;
      wake_gate = -1;
      wake_fill_due = -1;
      wake_fill = -1;
      wake_load_take = -1;
      wake_load_issue = -1;
      wake_load_rob = '0;
      wake_take = -1;
      wake_producer_issue = -1;
      wake_issues.delete();
      wake_since = -1;
      if (!wake_scenario() || wake_index >= WAKE_EPISODES) begin
        hold_valid[0] = 1'b0;
        return;
      end
      hold_valid[0] = 1'b1;
      hold_pc[0] = wake_consumer_pc[wake_index];
    endfunction

    function void step_wake(input port_view_t view);
      int index;
      logic [63:0] load_pc;
      if (wake_index >= WAKE_EPISODES) return;
      load_pc = wake_producer_pc[wake_index] - 64'd4;

      // Ports
      for (int s = 0; s < int'(view.take[0]); s++) begin
        if (view.uops[0][s].pc == load_pc && wake_load_take < 0) wake_load_take = view.cycle;
        if (view.uops[0][s].pc == wake_consumer_pc[wake_index]) wake_take = view.cycle;
      end
      for (int p = PORT_LD0; p < PORT_LD0 + NUM_LOAD_PORTS; p++) begin
        if (view.iss[p].valid && view.iss[p].tid == 0 && view.iss[p].uclass == UC_LOAD &&
            view.iss[p].imm == 32'(8 * wake_index) && wake_load_issue < 0) begin
          wake_load_issue = view.cycle;
          wake_load_rob = view.iss[p].rob;
        end
      end
      for (int p = 0; p < 4; p++) begin
        if (!view.iss[p].valid || view.iss[p].tid != 0) continue;
        if (name == "write_wake" && view.iss[p].pc == wake_producer_pc[wake_index]) wake_producer_issue = view.cycle;
        if (view.iss[p].pc == wake_consumer_pc[wake_index]) wake_issues.push_back(view.cycle);
      end
      if (wake_load_issue >= 0 && view.wb[WB_LATE_INT].valid && view.wb[WB_LATE_INT].tid == 0 &&
          view.wb[WB_LATE_INT].rob == wake_load_rob) begin
        wake_fill = view.cycle;
      end

      case (wake_state)
        0: begin
          index = lsu.find_held(0, RANDOM_DATA + 64'(8 * wake_index));
          if (name == "spec_cancel") begin
            // DS of the consumer at S+3 of the load needs a take in S, so the gate opens one to
            // five cycles after the load's take
            if (wake_load_take >= 0) begin
              wake_gate = wake_load_take + 1 + longint'(wake_index % 5);
              if (wake_gate < view.cycle) wake_gate = view.cycle;
              wake_state = 1;
            end
          end else if (index >= 0) begin
            wake_fill_due = view.cycle + 6;
            if (name == "write_wake") wake_gate = wake_fill_due - 2 + longint'(wake_index % 5) - 1;
            else wake_gate = wake_fill_due - 4 + longint'(wake_index % 5);
            lsu.release_fill(index, wake_fill_due);
            wake_state = 1;
          end
        end
        1: begin
          if (view.cycle >= wake_gate) begin
            // The next episode's load waits for this consumer's commit
            if (wake_index + 1 < WAKE_EPISODES) begin
              hold_pc[0] = wake_producer_pc[wake_index + 1] - 64'd4;
            end else begin
              hold_valid[0] = 1'b0;
            end
            wake_since = view.cycle;
            wake_state = 2;
          end
        end
        default: begin
          if (name == "spec_cancel" && wake_fill_due < 0 && wake_take >= 0) begin
            index = lsu.find_held(0, RANDOM_DATA + 64'(8 * wake_index));
            if (index >= 0) begin
              wake_fill_due = view.cycle + 8;
              lsu.release_fill(index, wake_fill_due);
            end
          end
          for (int i = 0; i < WIDTH; i++) begin
            if (view.cm[i].valid && view.cm[i].tid == 0 && view.cm[i].pc == wake_consumer_pc[wake_index]) begin
              judge_wake();
              wake_index++;
              start_wake_episode();
              return;
            end
          end
          if (view.cycle - wake_since == 400) begin
            report_error($sformatf("episode %0d: consumer at %h not committed 400 cycles after its gate opened in cycle %0d (taken in %0d, %0d issues, last in %0d, load issued in %0d, fill in %0d)",
                                   wake_index, wake_consumer_pc[wake_index], wake_since, wake_take,
                                   wake_issues.size(), (wake_issues.size() > 0) ? wake_issues[$] : -1,
                                   wake_load_issue, wake_fill));
          end
        end
      endcase
    endfunction

    // The consumer's last issue against the producer's result: exactly in D + gap when it was
    // taken at least six cycles before that, otherwise between D + gap and six cycles after its take
    function void judge_issue(input string what, input longint producer, input int gap);
      longint earliest;
      longint issue;
      issue = (wake_issues.size() > 0) ? wake_issues[$] : -1;
      earliest = producer + gap;
      if (producer < 0 || issue < 0 || wake_take < 0) begin
        wake_wrong++;
        report_error($sformatf("episode %0d: %s not seen (producer %0d, consumer taken %0d, issued %0d)", wake_index,
                               what, producer, wake_take, issue));
        return;
      end
      if (wake_take + 6 <= earliest) begin
        wake_exact++;
        if (issue == earliest) return;
      end else begin
        wake_bounded++;
        if (issue >= earliest && issue <= wake_take + 6) return;
      end
      wake_wrong++;
      if (wake_wrong <= 8) begin
        report_error($sformatf("episode %0d: consumer at %h issued in cycle %0d, %0d after its producer's %s in cycle %0d (expected %0d), taken in cycle %0d",
                               wake_index, wake_consumer_pc[wake_index], issue, issue - producer, what, producer, gap,
                               wake_take));
      end
    endfunction

    function void judge_wake();
      int offset;
      case (name)
        "write_wake": begin
          offset = int'(wake_take + 3 - (wake_producer_issue - 2));
          if (wake_producer_issue != wake_fill + 4) begin
            wake_wrong++;
            report_error($sformatf("episode %0d: producer issued in cycle %0d, fill in cycle %0d (expected X+4)",
                                   wake_index, wake_producer_issue, wake_fill));
          end
          judge_issue("issue", wake_producer_issue, 1);
        end
        "spec_cancel": begin
          offset = int'(wake_take - (wake_load_issue - 2));
          foreach (wake_issues[i]) begin
            if (wake_issues[i] > wake_load_issue + 4 && wake_issues[i] < wake_fill + 4) begin
              wake_wrong++;
              report_error($sformatf("episode %0d: consumer issued in cycle %0d, after its load's hit slot %0d and before the fill's X+4 %0d",
                                     wake_index, wake_issues[i], wake_load_issue + 4, wake_fill + 4));
            end
          end
          judge_issue("fill", wake_fill, 4);
        end
        default: begin
          offset = int'(wake_take + 3 - wake_fill);
          judge_issue("fill", wake_fill, 4);
        end
      endcase
      if (wake_offsets.exists(offset)) wake_offsets[offset]++;
      else wake_offsets[offset] = 1;
    endfunction

    function void finish_wake();
      string line;
      int wanted[$];
      line = $sformatf("scenario: %0d of %0d episodes; consumers by offset of DS from the wakeup:", wake_index,
                       WAKE_EPISODES);
      foreach (wake_offsets[offset]) line = {line, $sformatf(" %0d:%0d", offset, wake_offsets[offset])};
      $display("%s", line);
      $display("scenario: %0d issues checked against the producer's timing, %0d against the take, %0d wrong",
               wake_exact, wake_bounded, wake_wrong);
      if (wake_index < WAKE_EPISODES) report_error($sformatf("scenario stopped in episode %0d", wake_index));
      case (name)
        "write_wake": wanted = '{0, 1, 2};
        "spec_cancel": wanted = '{0};
        default: wanted = '{1, 2, 3};
      endcase
      foreach (wanted[i]) begin
        if (!wake_offsets.exists(wanted[i]) || wake_offsets[wanted[i]] < required_cases()) begin
          report_error($sformatf("%s: %0d consumers at offset %0d, at least %0d required", name,
                                 wake_offsets.exists(wanted[i]) ? wake_offsets[wanted[i]] : 0, wanted[i],
                                 required_cases()));
        end
      end
    endfunction
  endclass

  // CHECKPOINT OWNERS
  // Two branches that are both unresolved must carry different checkpoints. A branch lives from
  // its take to its resolution or kill, and the check allows OWNER_MARGIN cycles at each end for
  // the rename stages, so that a checkpoint freed by a resolution may go to a group taken just
  // before it shows at the ports. A branch's checkpoint is known from its first issue.
  localparam int OWNER_MARGIN = 4;

  typedef struct {
    int      tid;
    rob_id_t rob;
    longint  taken_at;
    longint  ended_at;
    int      ckpt;  // -1 until the branch issues
  } branch_life_t;

  class checkpoint_owners;
    branch_life_t lives[$];
    longint checks;
    longint faults;

    function new();
      checks = 0;
      faults = 0;
    endfunction

    function void take(input int t, input rob_id_t rob, input longint cycle);
      lives.push_back('{tid: t, rob: rob, taken_at: cycle, ended_at: NEVER, ckpt: -1});
    endfunction

    function int find_live(input int t, input rob_id_t rob);
      foreach (lives[i]) begin
        if (lives[i].tid == t && lives[i].rob == rob && lives[i].ended_at == NEVER) return i;
      end
      return -1;
    endfunction

    function logic overlap(input branch_life_t a, input branch_life_t b);
      return b.taken_at + OWNER_MARGIN < a.ended_at && a.taken_at + OWNER_MARGIN < b.ended_at;
    endfunction

    function void compare(input int i, input longint cycle);
      foreach (lives[j]) begin
        if (j == i || lives[j].ckpt != lives[i].ckpt) continue;
        checks++;
        if (!overlap(lives[i], lives[j])) continue;
        report_capped(faults, $sformatf("cycle %0d: checkpoint %0d carried by thread %0d's branch %h (taken in cycle %0d, %s) and thread %0d's branch %h (taken in cycle %0d, %s)",
                                        cycle, lives[i].ckpt, lives[j].tid, lives[j].rob, lives[j].taken_at,
                                        (lives[j].ended_at == NEVER) ? "unresolved" : $sformatf("resolved or killed in cycle %0d", lives[j].ended_at),
                                        lives[i].tid, lives[i].rob, lives[i].taken_at,
                                        (lives[i].ended_at == NEVER) ? "unresolved" : $sformatf("resolved or killed in cycle %0d", lives[i].ended_at)));
      end
    endfunction

    function void observe(input port_view_t view);
      kill_t kills[NUM_THREADS];
      int i;
      longint oldest;
      for (int t = 0; t < NUM_THREADS; t++) kills[t] = view.kill[t];

      // Checkpoints seen at issue
      for (int p = 0; p < NUM_ISSUE_PORTS; p++) begin
        if (!view.iss[p].valid || view.iss[p].uclass != UC_BR || !view.iss[p].ckpt_valid) continue;
        i = find_live(view.iss[p].tid, view.iss[p].rob);
        if (i < 0 || lives[i].ckpt >= 0) continue;
        lives[i].ckpt = view.iss[p].ckpt;
        compare(i, view.cycle);
      end

      // Resolutions and kills end a life
      for (int b = 0; b < NUM_WB; b++) begin
        if (!view.wb[b].valid || !view.wb[b].br_valid || !view.wb[b].ckpt_valid) continue;
        i = find_live(view.wb[b].tid, view.wb[b].rob);
        if (i >= 0) lives[i].ended_at = view.cycle;
      end
      foreach (lives[j]) begin
        if (lives[j].ended_at == NEVER && killed_by(kills, lives[j].tid, lives[j].rob)) lives[j].ended_at = view.cycle;
      end

      // Lives that no live branch can overlap any more
      oldest = NEVER;
      foreach (lives[j]) if (lives[j].ended_at == NEVER && lives[j].taken_at < oldest) oldest = lives[j].taken_at;
      for (int j = lives.size() - 1; j >= 0; j--) begin
        if (lives[j].ended_at == NEVER) continue;
        if (lives[j].ckpt < 0 || lives[j].ended_at <= oldest + OWNER_MARGIN) lives.delete(j);
      end
    endfunction
  endclass

  // SHARING SCENARIOS
  // In ckpt_owner, M's fill follows Y's take and H's fill comes OWNER_HOLD cycles after Y's
  // kill, so that a checkpoint freed too early can be granted to another branch meanwhile.
  localparam int OWNER_HOLD = 40;
  localparam int RESERVE_SETTLE = 250;
  localparam int RESERVE_WINDOW = 600;
  localparam int RESERVE_GAP = 40;  // longest run of offers without a take
  localparam int RESERVE_MIN_TAKES = 30;
  localparam int SOLE_ROOM_MARGIN = 12;  // free entries of a thread that has room
  localparam int SOLE_ROOM_QUEUED = 16;  // queue entries that leave every queue room
  localparam int SOLE_ROOM_QUIET = 3;  // cycles without a commit report or kill

  class sharing_driver extends scenario_driver;
    checkpoint_owners owners;
    longint first_cycle;

    // Checkpoint rounds
    int unsigned owner_round;
    int owner_state;
    longint owner_at;
    rob_id_t owner_rob;
    int unsigned whole_groups;

    // Reserve window
    string kind;
    longint window_from;
    longint asked;
    int unsigned offer_run;
    int unsigned longest_run;
    int unsigned stalled_held;
    int unsigned total;

    // Rename positions
    longint report_at[NUM_THREADS];
    longint kill_at[NUM_THREADS];
    longint full_at[NUM_THREADS];
    longint sole_checks;
    longint sole_missed;
    longint sole_faults;

    function new(input string scenario, input lsu_model lsu_unit, input replay_tracker ids,
                 input int unsigned threads);
      super.new(scenario, lsu_unit, ids, threads);
      owners = new();
      first_cycle = -1;
      owner_round = 0;
      owner_state = 0;
      whole_groups = 0;
      kind = reserve_kind();
      asked = 0;
      offer_run = 0;
      longest_run = 0;
      stalled_held = 0;
      case (kind)
        "mem": total = MEM_IQ_ENTRIES;
        "fp": total = FP_IQ_ENTRIES;
        "ckpt": total = CHECKPOINTS;
        default: total = 2 * INT_IQ_ENTRIES;
      endcase
      sole_checks = 0;
      sole_missed = 0;
      sole_faults = 0;
      for (int t = 0; t < NUM_THREADS; t++) begin
        report_at[t] = -10;
        kill_at[t] = -10;
        full_at[t] = -10;
      end
    endfunction

    static function logic handles(input string scenario);
      return scenario inside {"ckpt_owner", "reserve_share", "sole_room"};
    endfunction

    // Called after the takes of the cycle have reached the tracker
    function void watch(input port_view_t view);
      if (first_cycle < 0) first_cycle = view.cycle;
      owners.observe(view);
      for (int t = 0; t < NUM_THREADS; t++) begin
        for (int s = 0; s < int'(view.take[t]); s++) begin
          if (view.uops[t][s].needs_ckpt) owners.take(t, rob_id_t'(rob_of_take(t, s, view)), view.cycle);
        end
      end
      case (name)
        "ckpt_owner": step_owner(view);
        "reserve_share": step_reserve(view);
        "sole_room": step_sole_room(view);
        default: ;
      endcase
    endfunction

    // The index is formed outside the queue subscript. Inside one, Verilator reads the packed
    // take of thread t without its mask, so the takes of the higher threads move the index.
    function int rob_of_take(input int t, input int s, input port_view_t view);
      int index;
      index = tracker.entries[t].size() - int'(view.take[t]) + s;
      return tracker.entries[t][index].rob;
    endfunction

    function void step_owner(input port_view_t view);
      int index;
      if (owner_round >= OWNER_ROUNDS) return;
      for (int s = 0; s < int'(view.take[0]); s++) begin
        if (view.uops[0][s].pc == owner_group_pc[owner_round] && s == 0 && view.take[0] == 5) whole_groups++;
      end
      case (owner_state)
        0: begin
          for (int s = 0; s < int'(view.take[0]); s++) begin
            if (view.uops[0][s].pc != owner_younger_pc[owner_round]) continue;
            owner_rob = rob_id_t'(rob_of_take(0, s, view));
            owner_at = view.cycle;
            owner_state = 1;
          end
        end
        1: begin
          index = lsu.find_held(0, RANDOM_DATA + 64'(16 * owner_round + 8));
          if (view.cycle >= owner_at + 4 && index >= 0) begin
            lsu.release_fill(index, view.cycle + 1);
            owner_state = 2;
          end
        end
        2: begin
          if (view.kill[0].valid && !view.kill[0].all && view.kill[0].rob == owner_rob) begin
            owner_at = view.cycle;
            owner_state = 3;
          end
        end
        default: begin
          index = lsu.find_held(0, RANDOM_DATA + 64'(16 * owner_round));
          if (view.cycle >= owner_at + OWNER_HOLD && index >= 0) begin
            lsu.release_fill(index, view.cycle + 1);
            owner_round++;
            owner_state = 0;
          end
        end
      endcase
    endfunction

    // Micro-ops of the kind that the stalled threads keep waiting
    function int unsigned stalled_count();
      int unsigned count;
      uop_t uop;
      count = 0;
      for (int t = 0; t < 3; t++) begin
        foreach (tracker.entries[t][i]) begin
          if (tracker.entries[t][i].issues != 0) continue;
          uop = tracker.uop_of[t][tracker.entries[t][i].seq[15:0]];
          case (kind)
            "mem": count += (uop.uclass == UC_LOAD);
            "fp": count += (uop.uclass == UC_FP);
            "ckpt": count += uop.needs_ckpt;
            default: count += (uop.uclass == UC_ALU);
          endcase
        end
      end
      return count;
    endfunction

    function void step_reserve(input port_view_t view);
      window_from = first_cycle + RESERVE_SETTLE + 1;
      hold_valid[3] = view.cycle < window_from - 1;
      hold_pc[3] = reserve_stream_pc;
      if (view.cycle == window_from) stalled_held = stalled_count();
      if (view.cycle >= window_from && view.cycle < window_from + RESERVE_WINDOW) begin
        offer_limit[3] = 2 + view.cycle % 2;
        asked += view.take[3];
        if (view.count[3] != 0 && view.take[3] == 0) offer_run++;
        else offer_run = 0;
        if (offer_run > longest_run) longest_run = offer_run;
      end else if (view.cycle >= window_from + RESERVE_WINDOW) begin
        offer_limit[3] = WIDTH;
        while (lsu.held.size() > 0) lsu.release_fill(0, view.cycle + 1);
      end
    endfunction

    // Room for the thread's first offer by its own limits: 1 has room, 0 has none, -1 unknown.
    // The tracker holds this cycle's takes already, and a thread that commits nothing has
    // exactly the entries that the tracker counts.
    function int room(input port_view_t view, input int t);
      int unsigned held;
      int unsigned queued;
      int unsigned destinations;
      uop_t uop;
      uop_t first;
      if (view.kill[t].valid || view.redirect[t].valid || kill_at[t] > view.cycle - SOLE_ROOM_QUIET) return -1;
      held = tracker.entries[t].size() - view.take[t];
      if (held >= tracker.queue_size) begin
        full_at[t] = view.cycle;
        return (report_at[t] <= view.cycle - SOLE_ROOM_QUIET) ? 0 : -1;
      end
      // The specification does not say in which cycle an entry freed by a commit can be taken
      // again, so room that the last commits opened is not judged until the quiet time has passed.
      if (full_at[t] > view.cycle - SOLE_ROOM_QUIET) return -1;
      first = view.uops[t][0];
      if (first.exc_valid || first.needs_ckpt) return -1;
      if (first.uclass == UC_NONE && !first.dst.valid) return 1;
      if (first.uclass != UC_ALU || held + SOLE_ROOM_MARGIN > tracker.queue_size) return -1;
      queued = 0;
      destinations = 0;
      for (int u = 0; u < NUM_THREADS; u++) begin
        foreach (tracker.entries[u][i]) begin
          uop = tracker.uop_of[u][tracker.entries[u][i].seq[15:0]];
          if (tracker.entries[u][i].issues == 0 && uop.uclass != UC_NONE && !uop.exc_valid) queued++;
          if (uop.dst.valid && uop.dst.rclass == RC_INT && uop.dst.areg != 0) destinations++;
        end
      end
      if (queued > SOLE_ROOM_QUEUED) return -1;
      if (destinations + (REG_RESERVE + WIDTH) * NUM_THREADS > INT_PREGS - ARCH_REGS * NUM_THREADS) return -1;
      return 1;
    endfunction

    // With at most two offering threads that have room and none unknown, each of them takes a
    // position, unless the other one took all six slots
    function void step_sole_room(input port_view_t view);
      int state;
      int unknown;
      int unsigned slots;
      int roomy[$];
      // Thread 0 offers two a cycle to keep its micro-ops between take and issue below
      // SOLE_ROOM_QUEUED. At four a cycle about 24 are on their way and almost no cycle is judged.
      offer_limit[0] = 2;
      for (int i = 0; i < WIDTH; i++) if (view.cm[i].valid) report_at[view.cm[i].tid] = view.cycle;
      for (int t = 0; t < NUM_THREADS; t++) if (view.kill[t].valid) kill_at[t] = view.cycle;
      unknown = 0;
      slots = 0;
      for (int t = 0; t < int'(thread_count); t++) begin
        slots += view.take[t];
        if (view.count[t] == 0) continue;
        state = room(view, t);
        if (state < 0) unknown++;
        if (state == 1) roomy.push_back(t);
      end
      if (unknown != 0 || roomy.size() == 0 || roomy.size() > 2) return;
      sole_checks++;
      foreach (roomy[i]) begin
        if (view.take[roomy[i]] != 0 || slots == WIDTH) continue;
        sole_missed++;
        report_capped(sole_faults, $sformatf("cycle %0d: thread %0d has room for its offer, %0d of the offering threads have room, and nothing of it is taken",
                                             view.cycle, roomy[i], roomy.size()));
      end
    endfunction

    function void report();
      int unsigned needed;
      $display("checkpoints: %0d pairs of branches on one checkpoint compared, %0d carried by two live branches",
               owners.checks, owners.faults);
      case (name)
        "ckpt_owner": begin
          $display("scenario: %0d of %0d rounds run, %0d with A1 to B taken as one group", owner_round, OWNER_ROUNDS,
                   whole_groups);
          if (owner_round < OWNER_ROUNDS) report_error($sformatf("scenario stopped in round %0d", owner_round));
          if (whole_groups < OWNER_ROUNDS / 2) report_error($sformatf("A1 to B taken as one group in %0d rounds, at least %0d required", whole_groups, OWNER_ROUNDS / 2));
        end
        "reserve_share": begin
          $display("scenario: %s, the stalled threads keep %0d of %0d waiting when thread 3 asks; thread 3 renamed %0d micro-ops in %0d cycles, at most %0d cycles in a row offering without a take",
                   kind, stalled_held, total, asked, RESERVE_WINDOW, longest_run);
          if (stalled_held + 4 * IQ_RESERVE < total) report_error($sformatf("the stalled threads keep only %0d of %0d waiting", stalled_held, total));
          if (asked < RESERVE_MIN_TAKES) report_error($sformatf("thread 3 renamed %0d micro-ops in %0d cycles beside the stalled threads, at least %0d required",
                                                              asked, RESERVE_WINDOW, RESERVE_MIN_TAKES));
          if (longest_run > RESERVE_GAP) report_error($sformatf("thread 3 offered for %0d cycles in a row without a take, at most %0d allowed",
                                                              longest_run, RESERVE_GAP));
        end
        "sole_room": begin
          if (!$value$plusargs("REQUIRE_CASES=%d", needed)) needed = 0;
          $display("scenario: %0d cycles with one or two offering threads that have room and the others none, %0d takes missing",
                   sole_checks, sole_missed);
          if (sole_checks < needed) report_error($sformatf("%0d cycles with one or two threads with room, at least %0d required", sole_checks, needed));
        end
        default: ;
      endcase
    endfunction
  endclass

endpackage
