`timescale 1ns / 1ps

package tb_check_pkg;
  import kv_pkg::*;
  import tb_isa_pkg::*;
  import tb_fe_pkg::*;

  localparam int unsigned TAGS = 1 << PTAG_W;

  // SCOREBOARD
  class scoreboard;
    rv_model reference[NUM_THREADS];
    logic active[NUM_THREADS];
    logic done[NUM_THREADS];
    logic [63:0] written[2][TAGS];
    logic writer_known[2][TAGS];  // last writeback of each tag, by thread and id
    tid_t writer_tid[2][TAGS];
    rob_id_t writer_rob[2][TAGS];
    longint stale_values;  // commits whose tag was last written by another micro-op
    longint commits[NUM_THREADS];
    longint interrupts[NUM_THREADS];
    logic irq_ok[NUM_THREADS];
    logic resume;  // exceptions other than ECALL return to the next instruction
    logic fe_tval;  // compare tval of front-end exceptions too
    longint resumed[NUM_THREADS];
    string log_prefix;
    int log_fd[NUM_THREADS];
    int errors;

    // Report timing around kills and traps
    longint last_report[NUM_THREADS];  // cycle of the thread's latest cm report
    longint kill_at[NUM_THREADS];
    longint branch_kills[NUM_THREADS][$];  // recent restore cycles of branch kills
    longint exc_at[NUM_THREADS][rob_id_t];  // exception results by reorder buffer id
    longint fe_exc_take[NUM_THREADS][logic [63:0]];  // front-end exceptions by pc
    logic [63:0] injected[NUM_THREADS][$];
    longint kill_reports[NUM_THREADS];  // older micro-ops reported in their thread's kill cycle
    longint exact_traps;
    longint late_checks;
    longint delayed_traps;  // after the cycle that an exception result allows
    longint quiet_fails[4];
    longint flush_after_report;  // exception traps in the cycle after a commit report
    longint irq_with_report;  // interrupts whose kill cycle reports older micro-ops
    longint irq_after_report;  // interrupts in the cycle after a commit report

    function new(input string prefix);
      log_prefix = prefix;
      errors = 0;
      resume = 1'b0;
      fe_tval = 1'b0;
      for (int t = 0; t < NUM_THREADS; t++) begin
        reference[t] = null;
        active[t] = 1'b0;
        log_fd[t] = 0;
        irq_ok[t] = 1'b0;
        interrupts[t] = 0;
        resumed[t] = 0;
        kill_reports[t] = 0;
      end
      exact_traps = 0;
      late_checks = 0;
      delayed_traps = 0;
      foreach (quiet_fails[i]) quiet_fails[i] = 0;
      flush_after_report = 0;
      irq_with_report = 0;
      irq_after_report = 0;
      stale_values = 0;
      foreach (writer_known[c, i]) writer_known[c][i] = 1'b0;
    endfunction

    function void add_thread(input int t, input rv_model model);
      reference[t] = model;
      active[t] = 1'b1;
    endfunction

    function void reset();
      for (int t = 0; t < NUM_THREADS; t++) begin
        done[t] = 1'b0;
        commits[t] = 0;
        last_report[t] = -10;
        kill_at[t] = -10;
        branch_kills[t].delete();
        exc_at[t].delete();
        fe_exc_take[t].delete();
        injected[t].delete();
        if (reference[t] != null) reference[t].reset();
        if (log_fd[t] != 0) $fclose(log_fd[t]);
        log_fd[t] = 0;
      end
    endfunction

    function logic all_done();
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (active[t] && !done[t]) return 1'b0;
      end
      return 1'b1;
    endfunction

    function void fail(input string reason);
      errors++;
      report_error(reason);
    endfunction

    // The report checks can fire every cycle, so each prints its first eight failures only
    function void fail_quiet(input int kind, input string reason);
      errors++;
      quiet_fails[kind]++;
      if (quiet_fails[kind] <= 8) report_error(reason);
      else error_count++;
    endfunction

    function void write_log(input int t, input string line);
      if (log_prefix == "") return;
      if (log_fd[t] == 0) log_fd[t] = $fopen($sformatf("%s%0d.log", log_prefix, t), "w");
      $fdisplay(log_fd[t], "%s", line);
    endfunction

    function string step_line(input step_t s);
      if (s.exc) return $sformatf("%h trap %0d", s.pc, s.cause);
      if (!s.rd_valid) return $sformatf("%h", s.pc);
      return $sformatf("%h %s%0d=%h", s.pc, s.rd_class ? "f" : "x", s.rd, s.value);
    endfunction

    function void check_commit(input commit_t cm);
      int t;
      step_t s;
      logic [63:0] value;
      t = cm.tid;
      if (!active[t] || done[t]) begin
        fail($sformatf("thread %0d: commit of %h after its program ended", t, cm.pc));
        return;
      end
      s = reference[t].step();
      commits[t]++;
      if (s.exc) begin
        fail($sformatf("thread %0d: commit of %h where the reference traps with cause %0d", t,
                       cm.pc, s.cause));
        done[t] = 1'b1;
        return;
      end
      if (cm.pc != s.pc) begin
        fail($sformatf("thread %0d: commit %0d at pc %h, reference at %h", t, commits[t], cm.pc,
                       s.pc));
        return;
      end
      if (cm.is_load != (s.uop.uclass == UC_LOAD) || cm.is_store != (s.uop.uclass == UC_STORE)) begin
        fail($sformatf("thread %0d: commit at %h has is_load %0d is_store %0d", t, cm.pc,
                       cm.is_load, cm.is_store));
      end
      if (s.rd_valid) begin
        value = written[s.rd_class][cm.dst_tag];
        if (!cm.dst_valid || cm.dst_class != s.rd_class || cm.dst_areg != s.rd) begin
          fail($sformatf("thread %0d: commit at %h writes %s%0d valid %0d, reference writes %s%0d",
                         t, cm.pc, cm.dst_class ? "f" : "x", cm.dst_areg, cm.dst_valid,
                         s.rd_class ? "f" : "x", s.rd));
        end else if (value !== s.value) begin
          fail($sformatf("thread %0d: commit at %h %s%0d = %h, reference %h", t, cm.pc,
                         s.rd_class ? "f" : "x", s.rd, value, s.value));
        end else if (!writer_known[s.rd_class][cm.dst_tag] || writer_tid[s.rd_class][cm.dst_tag] != cm.tid ||
                     writer_rob[s.rd_class][cm.dst_tag] != cm.rob) begin
          // The value can match by chance, so its writer is checked as well
          stale_values++;
          fail($sformatf("thread %0d: commit at %h (id %h) reads tag %0d last written by %s", t, cm.pc, cm.rob,
                         cm.dst_tag, writer_known[s.rd_class][cm.dst_tag] ?
                         $sformatf("thread %0d id %h", writer_tid[s.rd_class][cm.dst_tag],
                                   writer_rob[s.rd_class][cm.dst_tag]) : "no writeback"));
        end
      end
      write_log(t, step_line(s));
    endfunction

    function void check_trap(input int t, input trap_t trap);
      step_t s;
      if (!active[t] || done[t]) begin
        fail($sformatf("thread %0d: trap at %h after its program ended", t, trap.pc));
        return;
      end
      // An interrupt or an injected fault returns to the head, so the reference does not step
      if (!trap.is_irq && trap.cause == INJECT_CAUSE) begin
        for (int i = 0; i < injected[t].size(); i++) begin
          if (injected[t][i] == trap.pc) begin
            injected[t].delete(i);
            if (trap.pc != reference[t].pc) begin
              fail($sformatf("thread %0d: injected fault trapped at %h, head at %h", t, trap.pc, reference[t].pc));
            end
            return;
          end
        end
        fail($sformatf("thread %0d: trap cause %0d at %h, no fault injected there", t, trap.cause, trap.pc));
        return;
      end
      if (trap.is_irq) begin
        if (!irq_ok[t]) begin
          fail($sformatf("thread %0d: interrupt trap without a request", t));
        end else if (trap.pc != reference[t].pc || trap.cause != 0) begin
          fail($sformatf("thread %0d: interrupt at %h cause %0d, head at %h", t, trap.pc, trap.cause,
                         reference[t].pc));
        end
        interrupts[t]++;
        return;
      end
      s = reference[t].step();
      if (!s.exc || s.pc != trap.pc || s.cause != trap.cause) begin
        fail($sformatf("thread %0d: trap cause %0d at %h, reference %s cause %0d at %h", t,
                       trap.cause, trap.pc, s.exc ? "traps with" : "does not trap,", s.cause, s.pc));
      end else if ((!s.uop.exc_valid || fe_tval) && trap.tval != s.tval) begin
        // Front-end values are compared only where a test asks, while the engine reports zero
        fail($sformatf("thread %0d: trap at %h tval %h, reference %h", t, trap.pc, trap.tval, s.tval));
      end
      write_log(t, step_line(s));
      if (resume && s.exc && resumes(s.cause, reference[t].xreg[17])) begin
        reference[t].pc = s.pc + 64'd4;
        resumed[t]++;
        return;
      end
      done[t] = 1'b1;
      if (log_fd[t] != 0) $fflush(log_fd[t]);
    endfunction

    // A kill's cycle may report older micro-ops of its thread, the cycle after it nothing
    function void check_reports(input port_view_t view);
      int t;
      for (int i = 0; i < WIDTH; i++) begin
        if (!view.cm[i].valid) continue;
        t = view.cm[i].tid;
        if (view.kill[t].valid) begin
          if (rob_younger(view.kill[t].rob, view.cm[i].rob)) kill_reports[t]++;
          else fail_quiet(0, $sformatf("cycle %0d: thread %0d commit of %h (id %h) reported in its kill cycle, not older than the kill's id %h",
                              view.cycle, t, view.cm[i].pc, view.cm[i].rob, view.kill[t].rob));
        end
        if (kill_at[t] == view.cycle - 1) begin
          fail_quiet(1, $sformatf("cycle %0d: thread %0d commit of %h reported in the cycle after its kill", view.cycle, t,
                         view.cm[i].pc));
        end
      end
      for (int i = 0; i < NUM_STORE_RELEASE; i++) begin
        if (!view.st_release[i].valid) continue;
        t = view.st_release[i].tid;
        if (view.kill[t].valid && !rob_younger(view.kill[t].rob, view.st_release[i].rob)) begin
          fail_quiet(2, $sformatf("cycle %0d: thread %0d store %h released in its kill cycle, not older than the kill's id %h",
                         view.cycle, t, view.st_release[i].rob, view.kill[t].rob));
        end
        if (kill_at[t] == view.cycle - 1) begin
          fail_quiet(3, $sformatf("cycle %0d: thread %0d store %h released in the cycle after its kill", view.cycle, t,
                         view.st_release[i].rob));
        end
      end
    endfunction

    // A trap comes with the thread's full-flush kill and redirect, in the cycle after cm reports
    // the last micro-op older than it when the exception was known early enough, and no earlier
    // than three cycles after an exception result that arrived later.
    function void check_trap_cycle(input port_view_t view, input int t);
      trap_t trap;
      longint expected;
      longint earliest;
      longint taken_at;
      trap = view.trap[t];
      if (!view.kill[t].valid || !view.kill[t].all || !view.redirect[t].valid) begin
        fail($sformatf("cycle %0d: thread %0d trap record without a full-flush kill and a redirect", view.cycle, t));
        return;
      end
      if (trap.is_irq) begin
        for (int i = 0; i < WIDTH; i++) begin
          if (view.cm[i].valid && view.cm[i].tid == t) begin
            irq_with_report++;
            return;
          end
        end
        if (last_report[t] == view.cycle - 1) irq_after_report++;
        return;
      end
      if (last_report[t] == view.cycle - 1) flush_after_report++;
      for (int i = 0; i < WIDTH; i++) begin
        if (view.cm[i].valid && view.cm[i].tid == t) begin
          fail($sformatf("cycle %0d: thread %0d trap at %h in a cycle that reports an older commit", view.cycle, t,
                         trap.pc));
          return;
        end
      end
      // An exception result that arrives after the head is reached bounds the trap from below only
      expected = -1;
      if (exc_at[t].exists(view.kill[t].rob)) begin
        earliest = exc_at[t][view.kill[t].rob] + 3;
        if (earliest <= last_report[t] + 1) begin
          expected = last_report[t] + 1;
        end else begin
          late_checks++;
          if (view.cycle == earliest) exact_traps++;
          else if (view.cycle < earliest) begin
            fail($sformatf("cycle %0d: thread %0d trap at %h before cycle %0d, three cycles after its exception result",
                           view.cycle, t, trap.pc, earliest));
          end else begin
            delayed_traps++;
          end
          return;
        end
      end else if (fe_exc_take[t].exists(trap.pc)) begin
        taken_at = fe_exc_take[t][trap.pc];
        if (taken_at <= last_report[t] - 8) expected = last_report[t] + 1;
      end
      if (expected < 0) return;

      // A restore of the thread in the cycle its head event is due holds the event back a cycle
      foreach (branch_kills[t][k]) begin
        if (branch_kills[t][k] == expected - 1) expected++;
      end
      late_checks++;
      if (view.cycle == expected) exact_traps++;
      else fail($sformatf("cycle %0d: thread %0d trap at %h, expected in cycle %0d (last older report in %0d)",
                          view.cycle, t, trap.pc, expected, last_report[t]));
    endfunction

    function void observe(input port_view_t view);
      wb_t wb;
      int t;
      rob_id_t killed[$];
      rob_id_t rob;

      // Commits see the values written before this cycle
      check_reports(view);
      for (t = 0; t < NUM_THREADS; t++) begin
        if (view.trap[t].valid && active[t] && !done[t]) check_trap_cycle(view, t);
      end
      for (int i = 0; i < WIDTH; i++) begin
        if (view.cm[i].valid) check_commit(view.cm[i]);
      end
      for (t = 0; t < NUM_THREADS; t++) begin
        if (view.trap[t].valid) check_trap(t, view.trap[t]);
      end

      // Report and exception times
      for (int i = 0; i < WIDTH; i++) begin
        if (!view.cm[i].valid) continue;
        last_report[view.cm[i].tid] = view.cycle;
        exc_at[view.cm[i].tid].delete(view.cm[i].rob);
      end
      for (t = 0; t < NUM_THREADS; t++) begin
        for (int s = 0; s < int'(view.take[t]) && s < WIDTH; s++) begin
          if (view.uops[t][s].exc_valid) fe_exc_take[t][view.uops[t][s].pc] = view.cycle;
        end
        if (!view.kill[t].valid) continue;
        kill_at[t] = view.cycle;
        if (!view.kill[t].all) begin
          branch_kills[t].push_back(view.cycle);
          if (branch_kills[t].size() > 8) void'(branch_kills[t].pop_front());
        end
        if (view.kill[t].all) begin
          exc_at[t].delete();
        end else begin
          killed.delete();
          if (exc_at[t].first(rob)) begin
            do begin
              if (rob_younger(rob, view.kill[t].rob)) killed.push_back(rob);
            end while (exc_at[t].next(rob));
          end
          foreach (killed[i]) exc_at[t].delete(killed[i]);
        end
      end
      for (int b = 0; b < NUM_WB; b++) begin
        wb = view.wb[b];
        if (wb.valid && wb.exc_valid && !(view.kill[wb.tid].valid && (view.kill[wb.tid].all ||
            rob_younger(wb.rob, view.kill[wb.tid].rob)))) begin
          exc_at[wb.tid][wb.rob] = view.cycle;
        end
      end

      // Writeback monitor
      for (int b = 0; b < NUM_WB; b++) begin
        wb = view.wb[b];
        if (!wb.valid || !wb.dst_valid || wb.exc_valid) continue;
        if (tb_kill_pkg::bench_killed(view.kill[wb.tid], wb.rob)) continue;
        written[wb.dst_class][wb.dst_tag] = wb.data;
        writer_known[wb.dst_class][wb.dst_tag] = 1'b1;
        writer_tid[wb.dst_class][wb.dst_tag] = wb.tid;
        writer_rob[wb.dst_class][wb.dst_tag] = wb.rob;
      end
    endfunction

    // Runs the reference alone to its trap, for the comparison with the emulator
    function void run_alone(input int t, input longint limit);
      step_t s;
      for (longint n = 0; n < limit; n++) begin
        s = reference[t].step();
        write_log(t, step_line(s));
        if (s.exc) break;
      end
      if (log_fd[t] != 0) $fclose(log_fd[t]);
      log_fd[t] = 0;
    endfunction
  endclass

  // REPLAY ACCOUNTING
  // Mirrors the reorder buffer ids of taken micro-ops, so that a repeated issue can be traced to a
  // missing or conflicting load. Ids are assumed to count up through the thread's own slice of the
  // buffer, and a commit that disagrees is counted as a mismatch.
  localparam longint NEVER = 64'h7FFF_FFFF_FFFF_FFFF;

  typedef struct {
    longint  seq;
    rob_id_t rob;
    longint  producer[3];
    logic    hit_replay;  // load with a miss or bank conflict
    int      issues;
    longint  issued_at;  // last issue
    longint  wake_at;  // first cycle a dependent can issue, by the interface's timing
    logic    dst_seen;
    ptag_t   dst_tag;
    rclass_e dst_class;
  } tracked_t;

  class replay_tracker;
    tracked_t entries[NUM_THREADS][$];
    rob_id_t next_rob[NUM_THREADS];
    int unsigned queue_size;
    longint replays;
    longint unexplained;
    longint mismatches;
    longint grandchild_near_cancel;  // cancels with a dependent's dependent in flight
    uop_t uop_of[NUM_THREADS][65536];

    // Issues checked against the mirror, and the killed loads that each kill meets
    logic check_ids;  // off where a mode switch may renumber the ids
    logic resync[NUM_THREADS];  // ids not checked until the thread's next commit aligns the mirror
    logic taken_any;
    logic stale[NUM_ISSUE_PORTS];  // this cycle's issue is of no micro-op in flight
    longint stale_issues;
    longint kills;
    longint kills_load_issued;  // a killed load issued in the cycle before the kill
    longint kills_load_due[3];  // a killed load due for select in the kill cycle, one or two before
    longint loads_due_in_kill;

    // With +MEASURE_SELECT, loads that the timing rule puts at select in a cycle, against their issue
    logic measure_select;
    longint due_seq[NUM_THREADS][$];
    longint due_cycle[NUM_THREADS][$];
    longint due_loads;
    longint due_issued;  // issued two cycles after the cycle the rule gives
    longint due_killed;

    function new();
      replays = 0;
      unexplained = 0;
      mismatches = 0;
      grandchild_near_cancel = 0;
      check_ids = 1'b0;
      stale_issues = 0;
      kills = 0;
      kills_load_issued = 0;
      foreach (kills_load_due[i]) kills_load_due[i] = 0;
      loads_due_in_kill = 0;
      measure_select = 1'b0;
      due_loads = 0;
      due_issued = 0;
      due_killed = 0;
      foreach (stale[p]) stale[p] = 1'b0;
      queue_size = ROB_ENTRIES;
      reset();
    endfunction

    function void reset();
      for (int t = 0; t < NUM_THREADS; t++) begin
        entries[t].delete();
        next_rob[t] = '0;
        resync[t] = 1'b0;
      end
      taken_any = 1'b0;
    endfunction

    // The specification does not say where a thread's ids start after a mode change, so a change
    // in mid-traffic leaves the mirror to the next commit of each thread
    function void set_mode(input mode_e mode);
      queue_size = ROB_ENTRIES >> mode_shift(mode);
      for (int t = 0; t < NUM_THREADS; t++) begin
        next_rob[t] = '0;
        next_rob[t][ROB_IDX_W-1:0] = ROB_IDX_W'(t * queue_size);
        if (taken_any) resync[t] = 1'b1;
      end
    endfunction

    // Thread t's queue holds indices t x size to t x size + size - 1
    function rob_id_t increment(input int t, input rob_id_t rob);
      rob_id_t next;
      next = rob;
      if (rob[ROB_IDX_W-1:0] == ROB_IDX_W'((t + 1) * queue_size - 1)) begin
        next[ROB_IDX_W-1:0] = ROB_IDX_W'(t * queue_size);
        next[ROB_IDX_W] = ~rob[ROB_IDX_W];
      end else begin
        next[ROB_IDX_W-1:0] = rob[ROB_IDX_W-1:0] + 1'b1;
      end
      return next;
    endfunction

    function int find_rob(input int t, input rob_id_t rob);
      for (int i = entries[t].size() - 1; i >= 0; i--) begin
        if (entries[t][i].rob == rob) return i;
      end
      return -1;
    endfunction

    function int find_seq(input int t, input longint seq);
      for (int i = entries[t].size() - 1; i >= 0; i--) begin
        if (entries[t][i].seq == seq) return i;
      end
      return -1;
    endfunction

    function logic in_chain(input int t, input int index, input int depth);
      int p;
      if (entries[t][index].hit_replay) return 1'b1;
      if (depth > 64) return 1'b0;
      for (int k = 0; k < 3; k++) begin
        if (entries[t][index].producer[k] < 0) continue;
        p = find_seq(t, entries[t][index].producer[k]);
        if (p >= 0 && in_chain(t, p, depth + 1)) return 1'b1;
      end
      return 1'b0;
    endfunction

    // A single-cycle dependent of the load with a dependent of its own behind it
    function logic has_grandchild(input int t, input int index);
      longint children[$];
      uop_t uop;
      for (int i = index + 1; i < entries[t].size(); i++) begin
        for (int k = 0; k < 3; k++) begin
          if (entries[t][i].producer[k] == entries[t][index].seq) begin
            uop = uop_of[t][entries[t][i].seq[15:0]];
            if (uop.uclass == UC_ALU) children.push_back(entries[t][i].seq);
          end
          foreach (children[c]) begin
            if (entries[t][i].producer[k] == children[c]) return 1'b1;
          end
        end
      end
      return 1'b0;
    endfunction

    // Cycle from which a dependent of this micro-op can issue after its issue in cycle D. A load
    // wakes its dependents as if it hits, and the late buses set the time of the others.
    function longint wake_after(input uclass_e uclass, input longint issue);
      case (uclass)
        UC_MUL: return issue + 3;
        UC_I2F, UC_FP, UC_LOAD: return issue + 4;
        UC_DIV, UC_FDIV: return NEVER;
        default: return issue + 1;
      endcase
    endfunction

    // Select cycle of a load that the issues of its producers in flight give, or NEVER when one
    // of them has not woken it yet or none is in flight
    function longint select_due(input int t, input int index);
      longint latest;
      int p;
      latest = -1;
      for (int k = 0; k < 3; k++) begin
        if (entries[t][index].producer[k] < 0) continue;
        p = find_seq(t, entries[t][index].producer[k]);
        if (p < 0) continue;
        if (entries[t][p].wake_at == NEVER) return NEVER;
        if (entries[t][p].wake_at > latest) latest = entries[t][p].wake_at;
      end
      if (latest < 0 || entries[t][index].issued_at >= latest) return NEVER;
      return latest - 2;
    endfunction

    // Killed loads around the kill: issued the cycle before, or due for select in the kill cycle
    // or in one of the two before it, and so inside the engine's issue pipeline when it comes
    function void count_killed_loads(input int t, input kill_t kill, input longint cycle);
      logic issued_before;
      logic due[3];
      longint when;
      issued_before = 1'b0;
      foreach (due[i]) due[i] = 1'b0;
      for (int i = 0; i < entries[t].size(); i++) begin
        if (!tb_kill_pkg::bench_killed(kill, entries[t][i].rob)) continue;
        if (uop_of[t][entries[t][i].seq[15:0]].uclass != UC_LOAD) continue;
        if (entries[t][i].issued_at == cycle - 1) issued_before = 1'b1;
        when = select_due(t, i);
        if (when == NEVER || when > cycle || when < cycle - 2) continue;
        due[cycle-when] = 1'b1;
        if (when == cycle) loads_due_in_kill++;
      end
      kills++;
      if (issued_before) kills_load_issued++;
      for (int i = 0; i < 3; i++) if (due[i]) kills_load_due[i]++;
    endfunction

    // An issue must name a micro-op in flight, with the class, function and immediate it was
    // taken with and the destination tag of its earlier issues
    function void check_issue(input port_view_t view, input int p, input int t, input int index);
      issue_t slot;
      uop_t uop;
      slot = view.iss[p];
      if (index < 0) begin
        stale[p] = 1'b1;
        stale_issues++;
        if (stale_issues <= 8) begin
          report_error($sformatf("cycle %0d: port %0d issues id %h of thread %0d, which is not in flight (killed or never taken)",
                                 view.cycle, p, slot.rob, t));
        end else begin
          error_count++;
        end
        return;
      end
      uop = uop_of[t][entries[t][index].seq[15:0]];
      if (slot.uclass != uop.uclass || slot.func != uop.func || slot.imm != uop.imm) begin
        stale[p] = 1'b1;
        stale_issues++;
        report_error($sformatf("cycle %0d: port %0d issues id %h of thread %0d as class %0d function %h immediate %h, taken as class %0d function %h immediate %h",
                               view.cycle, p, slot.rob, t, slot.uclass, slot.func, slot.imm, uop.uclass, uop.func,
                               uop.imm));
      end
      if (entries[t][index].dst_seen && slot.dst_valid &&
          (slot.dst_tag != entries[t][index].dst_tag || slot.dst_class != entries[t][index].dst_class)) begin
        stale[p] = 1'b1;
        stale_issues++;
        report_error($sformatf("cycle %0d: port %0d issues id %h of thread %0d with destination tag %0d, issued before with tag %0d",
                               view.cycle, p, slot.rob, t, slot.dst_tag, entries[t][index].dst_tag));
      end
    endfunction

    // Each load due for select in this cycle is looked for on the load ports two cycles later,
    // once the issues of that cycle are in
    function void measure_due(input port_view_t view);
      int index;
      for (int t = 0; t < NUM_THREADS; t++) begin
        while (due_cycle[t].size() > 0 && due_cycle[t][0] <= view.cycle - 3) begin
          index = find_seq(t, due_seq[t][0]);
          if (index < 0) due_killed++;
          else if (entries[t][index].issued_at == due_cycle[t][0] + 2) due_issued++;
          void'(due_seq[t].pop_front());
          void'(due_cycle[t].pop_front());
        end
        for (int i = 0; i < entries[t].size(); i++) begin
          if (uop_of[t][entries[t][i].seq[15:0]].uclass != UC_LOAD || select_due(t, i) != view.cycle) continue;
          due_loads++;
          due_seq[t].push_back(entries[t][i].seq);
          due_cycle[t].push_back(view.cycle);
        end
      end
    endfunction

    function void observe(input port_view_t view);
      int index;
      int t;

      // Commits
      for (int i = 0; i < WIDTH; i++) begin
        if (!view.cm[i].valid) continue;
        t = view.cm[i].tid;
        if (entries[t].size() == 0) continue;
        if (entries[t][0].rob != view.cm[i].rob) begin
          // Renumber from the committed id, so that one mode switch costs one mismatch. The issues
          // seen before were matched by the old numbers, so their tags are forgotten.
          mismatches++;
          entries[t][0].rob = view.cm[i].rob;
          entries[t][0].dst_seen = 1'b0;
          for (int k = 1; k < entries[t].size(); k++) begin
            entries[t][k].rob = increment(t, entries[t][k-1].rob);
            entries[t][k].dst_seen = 1'b0;
          end
          next_rob[t] = increment(t, entries[t][$].rob);
        end
        void'(entries[t].pop_front());
        resync[t] = 1'b0;
      end

      // Kills of this cycle against the killed loads' select times, before this cycle's issues
      // and status move them
      for (t = 0; t < NUM_THREADS; t++) begin
        if (view.kill[t].valid) count_killed_loads(t, view.kill[t], view.cycle);
      end
      if (measure_select) measure_due(view);

      // Issues
      for (int p = 0; p < NUM_ISSUE_PORTS; p++) begin
        stale[p] = 1'b0;
        if (!view.iss[p].valid) continue;
        t = view.iss[p].tid;
        index = find_rob(t, view.iss[p].rob);
        if (check_ids && !resync[t]) check_issue(view, p, t, index);
        if (index < 0) continue;
        entries[t][index].issues++;
        entries[t][index].issued_at = view.cycle;
        entries[t][index].wake_at = wake_after(view.iss[p].uclass, view.cycle);
        if (view.iss[p].dst_valid && !entries[t][index].dst_seen) begin
          entries[t][index].dst_seen = 1'b1;
          entries[t][index].dst_tag = view.iss[p].dst_tag;
          entries[t][index].dst_class = rclass_e'(view.iss[p].dst_class);
        end
        if (entries[t][index].issues > 1) begin
          replays++;
          if (!in_chain(t, index, 0)) unexplained++;
        end
      end

      // Load status
      for (int l = 0; l < NUM_LOAD_PORTS; l++) begin
        if (!view.ld_status[l].valid || view.ld_status[l].status == LD_HIT) continue;
        t = view.ld_status[l].tid;
        index = find_rob(t, view.ld_status[l].rob);
        if (index >= 0) begin
          entries[t][index].hit_replay = 1'b1;
          entries[t][index].wake_at = NEVER;
          if (has_grandchild(t, index)) grandchild_near_cancel++;
        end
      end

      // Late results wake their dependents four cycles later
      for (int b = WB_LATE_INT; b <= WB_LATE_FP; b++) begin
        if (!view.wb[b].valid) continue;
        t = view.wb[b].tid;
        index = find_rob(t, view.wb[b].rob);
        if (index >= 0) entries[t][index].wake_at = view.cycle + 4;
      end

      // Kill
      for (t = 0; t < NUM_THREADS; t++) begin
        if (!view.kill[t].valid) continue;
        if (view.kill[t].all) begin
          if (entries[t].size() > 0) next_rob[t] = entries[t][0].rob;
          entries[t].delete();
        end else begin
          while (entries[t].size() > 0 && tb_kill_pkg::bench_younger(entries[t][$].rob, view.kill[t].rob)) begin
            void'(entries[t].pop_back());
          end
          next_rob[t] = increment(t, view.kill[t].rob);
        end
      end

    endfunction

    // Takes, producers found among the micro-ops still in flight
    function void take(input int t, input fe_entry_t taken[$]);
      tracked_t e;
      areg_ref_t src[3];
      uop_t uop;
      uop_t older;
      foreach (taken[i]) begin
        uop = taken[i].uop;
        src[0] = uop.src1;
        src[1] = uop.src2;
        src[2] = uop.src3;
        e.seq = taken[i].seq;
        e.rob = next_rob[t];
        e.hit_replay = 1'b0;
        e.issues = 0;
        e.issued_at = -1;
        e.wake_at = (uop.uclass == UC_NONE || uop.exc_valid) ? 0 : NEVER;
        e.dst_seen = 1'b0;
        e.dst_tag = '0;
        e.dst_class = RC_INT;
        for (int k = 0; k < 3; k++) begin
          e.producer[k] = -1;
          if (!src[k].valid || (src[k].rclass == RC_INT && src[k].areg == 0)) continue;
          for (int j = entries[t].size() - 1; j >= 0; j--) begin
            older = uop_of[t][entries[t][j].seq[15:0]];
            if (older.dst.valid && older.dst == src[k]) begin
              e.producer[k] = entries[t][j].seq;
              break;
            end
          end
        end
        uop_of[t][e.seq[15:0]] = uop;
        entries[t].push_back(e);
        taken_any = 1'b1;
        next_rob[t] = increment(t, next_rob[t]);
      end
    endfunction

  endclass

  // COMMITS AROUND KILLS
  // Completion of every micro-op in flight, followed at the ports, against the commits of each
  // kill cycle and the cycles after it. A micro-op counts as ready at the head only from two
  // cycles after its completion, because the specification gives no earlier commit cycle.
  typedef enum int {KILL_BRANCH, KILL_TRAP, KILL_IRQ, KILL_REFETCH} kill_kind_e;

  class commit_monitor;
    replay_tracker tracker;
    longint done_at[NUM_THREADS][int];
    logic faulted[NUM_THREADS][int];
    longint take_at[NUM_THREADS][longint];  // by fetch sequence

    // Older micro-ops that must be the thread's next commits after a branch kill, then the
    // redirect target that the first commit after them must carry
    rob_id_t owed[NUM_THREADS][$];
    logic [63:0] owed_target[NUM_THREADS];
    logic target_open[NUM_THREADS];

    // The cycle before
    logic killed_before[NUM_THREADS];
    kill_kind_e kind_before[NUM_THREADS];
    logic ready_before[NUM_THREADS];

    int unsigned faults;

    // Cases
    longint branch_kills;
    longint older_ready;  // branch kills with an older micro-op ready at the head
    longint older_ready_after_six;  // of them, after a cycle that committed six with the thread among them
    longint older_held;  // of them, with the thread's commits reported after a quiet cycle
    longint other_six[4];  // kills of one thread while another commits six, by kill kind
    longint adjacent;  // branch kills of two threads in adjacent cycles, both with a ready head
    longint due_in_kill[5];  // killed micro-ops due on a port in their kill cycle: ALU, load, store, port 1, FP
    longint kills_with_due;
    longint owed_checked;
    longint targets_checked;

    function new(input replay_tracker ids);
      tracker = ids;
      faults = 0;
      branch_kills = 0;
      older_ready = 0;
      older_ready_after_six = 0;
      older_held = 0;
      foreach (other_six[i]) other_six[i] = 0;
      adjacent = 0;
      foreach (due_in_kill[i]) due_in_kill[i] = 0;
      kills_with_due = 0;
      owed_checked = 0;
      targets_checked = 0;
      reset();
    endfunction

    function void reset();
      for (int t = 0; t < NUM_THREADS; t++) begin
        done_at[t].delete();
        faulted[t].delete();
        take_at[t].delete();
        owed[t].delete();
        target_open[t] = 1'b0;
        killed_before[t] = 1'b0;
        ready_before[t] = 1'b0;
      end
    endfunction

    function void fault(input string reason);
      report_capped(faults, reason);
    endfunction

    function logic ready_head(input int t, input longint cycle);
      int key;
      if (tracker.entries[t].size() == 0) return 1'b0;
      key = int'(tracker.entries[t][0].rob);
      if (!done_at[t].exists(key) || faulted[t].exists(key)) return 1'b0;
      return done_at[t][key] <= cycle - 2;
    endfunction

    // Issue cycle that the issues of a micro-op's producers in flight give, or NEVER
    function longint issue_due(input int t, input int index);
      longint latest;
      int p;
      latest = -1;
      for (int k = 0; k < 3; k++) begin
        if (tracker.entries[t][index].producer[k] < 0) continue;
        p = tracker.find_seq(t, tracker.entries[t][index].producer[k]);
        if (p < 0) continue;
        if (tracker.entries[t][p].wake_at == NEVER) return NEVER;
        if (tracker.entries[t][p].wake_at > latest) latest = tracker.entries[t][p].wake_at;
      end
      if (latest < 0 || tracker.entries[t][index].issued_at >= 0) return NEVER;
      if (!take_at[t].exists(tracker.entries[t][index].seq) || take_at[t][tracker.entries[t][index].seq] + 6 > latest) return NEVER;
      return latest;
    endfunction

    function int port_group(input uclass_e uclass);
      case (uclass)
        UC_ALU, UC_BR: return 0;
        UC_LOAD: return 1;
        UC_STORE: return 2;
        UC_MUL, UC_I2F: return 3;
        UC_FP: return 4;
        default: return -1;
      endcase
    endfunction

    function kill_kind_e kind_of(input port_view_t view, input int t);
      if (!view.kill[t].all) return KILL_BRANCH;
      if (view.trap[t].valid && view.trap[t].is_irq) return KILL_IRQ;
      if (view.trap[t].valid) return KILL_TRAP;
      return KILL_REFETCH;
    endfunction

    // Ahead of the tracker, which still holds the ids that this cycle's reports and kills remove
    function void check_ports(input port_view_t view);
      int tids[$];
      int count[NUM_THREADS];
      int index;
      int group;
      int t;
      logic ended;
      logic due_seen;
      rob_id_t expected;

      // The report is packed from slot 0, from at most two threads, each in one run of slots
      ended = 1'b0;
      foreach (count[i]) count[i] = 0;
      for (int i = 0; i < WIDTH; i++) begin
        if (view.cm[i].valid !== 1'b1) begin
          ended = 1'b1;
          continue;
        end
        t = view.cm[i].tid;
        if (ended) fault($sformatf("cycle %0d: commit slot %0d valid after an empty slot", view.cycle, i));
        if (tids.size() == 0 || tids[$] != t) begin
          foreach (tids[k]) begin
            if (tids[k] == t) fault($sformatf("cycle %0d: thread %0d reported in two runs of commit slots", view.cycle, t));
          end
          tids.push_back(t);
        end

        // Each thread's commits name its oldest micro-ops in flight, in order
        if (count[t] < tracker.entries[t].size() && !tracker.resync[t]) begin
          expected = tracker.entries[t][count[t]].rob;
          if (view.cm[i].rob != expected) begin
            fault($sformatf("cycle %0d: thread %0d commits id %h in slot %0d, its oldest micro-op still in flight is %h",
                            view.cycle, t, view.cm[i].rob, i, expected));
          end
        end
        count[t]++;

        // After a branch kill, the older micro-ops first and then the redirect target
        if (owed[t].size() > 0) begin
          owed_checked++;
          if (view.cm[i].rob != owed[t][0]) begin
            fault($sformatf("cycle %0d: thread %0d commits id %h, the micro-op %h older than its killed branch is due first",
                            view.cycle, t, view.cm[i].rob, owed[t][0]));
          end
          void'(owed[t].pop_front());
        end else if (target_open[t]) begin
          targets_checked++;
          if (view.cm[i].pc != owed_target[t]) begin
            fault($sformatf("cycle %0d: thread %0d commits pc %h right after its mispredicted branch, the redirect named %h",
                            view.cycle, t, view.cm[i].pc, owed_target[t]));
          end
          target_open[t] = 1'b0;
        end
        done_at[t].delete(int'(view.cm[i].rob));
        faulted[t].delete(int'(view.cm[i].rob));
      end
      if (tids.size() > 2) fault($sformatf("cycle %0d: commits of %0d threads reported", view.cycle, tids.size()));

      // A kill of the cycle before while another thread committed six
      for (t = 0; t < NUM_THREADS; t++) begin
        if (!killed_before[t]) continue;
        for (int u = 0; u < NUM_THREADS; u++) begin
          if (u != t && count[u] == WIDTH) other_six[kind_before[t]]++;
        end
        if (kind_before[t] == KILL_BRANCH && ready_before[t] && count[t] == 0) older_held++;
      end

      // No issue of a micro-op that the kill of its own cycle names
      for (int p = 0; p < NUM_ISSUE_PORTS; p++) begin
        if (view.iss[p].valid !== 1'b1) continue;
        t = view.iss[p].tid;
        if (tb_kill_pkg::bench_killed(view.kill[t], view.iss[p].rob)) begin
          fault($sformatf("cycle %0d: port %0d drives id %h of thread %0d, which the kill of the same cycle names (all %b, id %h)",
                          view.cycle, p, view.iss[p].rob, t, view.kill[t].all, view.kill[t].rob));
        end
      end

      // Killed micro-ops that the issue timing puts on a port in the kill cycle
      for (t = 0; t < NUM_THREADS; t++) begin
        if (view.kill[t].valid !== 1'b1) continue;
        due_seen = 1'b0;
        for (int i = 0; i < tracker.entries[t].size(); i++) begin
          if (!tb_kill_pkg::bench_killed(view.kill[t], tracker.entries[t][i].rob)) continue;
          group = port_group(tracker.uop_of[t][tracker.entries[t][i].seq[15:0]].uclass);
          if (group < 0 || issue_due(t, i) != view.cycle) continue;
          due_in_kill[group]++;
          due_seen = 1'b1;
        end
        if (due_seen) kills_with_due++;
      end
    endfunction

    // Behind the tracker, whose head is now the oldest micro-op that can commit in this cycle
    function void follow(input port_view_t view);
      int key;
      int killed[$];
      logic ready_now[NUM_THREADS];
      logic six_before;
      int t;

      // Completions, those in the killed range of this cycle ignored
      for (int b = 0; b < NUM_WB; b++) begin
        if (view.wb[b].valid !== 1'b1) continue;
        t = view.wb[b].tid;
        if (tb_kill_pkg::bench_killed(view.kill[t], view.wb[b].rob)) continue;
        key = int'(view.wb[b].rob);
        if (!done_at[t].exists(key)) done_at[t][key] = view.cycle;
        if (view.wb[b].exc_valid) faulted[t][key] = 1'b1;
      end
      if (view.st_done.valid === 1'b1) begin
        t = view.st_done.tid;
        if (!tb_kill_pkg::bench_killed(view.kill[t], view.st_done.rob)) begin
          key = int'(view.st_done.rob);
          if (!done_at[t].exists(key)) done_at[t][key] = view.cycle;
          if (view.st_done.exc_valid) faulted[t][key] = 1'b1;
        end
      end

      // Killed ids forget their completion, since a later micro-op reuses them
      for (t = 0; t < NUM_THREADS; t++) begin
        if (view.kill[t].valid !== 1'b1) continue;
        if (view.kill[t].all) begin
          done_at[t].delete();
          faulted[t].delete();
        end else begin
          killed.delete();
          foreach (done_at[t][k]) begin
            if (tb_kill_pkg::bench_younger(rob_id_t'(k), view.kill[t].rob)) killed.push_back(k);
          end
          foreach (killed[i]) begin
            done_at[t].delete(killed[i]);
            faulted[t].delete(killed[i]);
          end
        end
      end

      six_before = 1'b1;
      for (int i = 0; i < WIDTH; i++) if (view.cm[i].valid !== 1'b1) six_before = 1'b0;
      for (t = 0; t < NUM_THREADS; t++) ready_now[t] = ready_head(t, view.cycle);

      for (t = 0; t < NUM_THREADS; t++) begin
        if (view.kill[t].valid !== 1'b1) continue;
        owed[t].delete();
        target_open[t] = 1'b0;
        if (view.kill[t].all) continue;

        // Everything still in flight is older than the branch or the branch itself
        branch_kills++;
        foreach (tracker.entries[t][i]) owed[t].push_back(tracker.entries[t][i].rob);
        owed_target[t] = view.redirect[t].pc;
        target_open[t] = 1'b1;
        if (ready_now[t]) begin
          older_ready++;
          for (int i = 0; i < WIDTH; i++) begin
            if (six_before && view.cm[i].valid && view.cm[i].tid == t) begin
              older_ready_after_six++;
              break;
            end
          end
        end
        for (int u = 0; u < NUM_THREADS; u++) begin
          if (u != t && killed_before[u] && kind_before[u] == KILL_BRANCH && ready_before[u] && ready_now[t]) adjacent++;
        end
      end

      for (t = 0; t < NUM_THREADS; t++) begin
        killed_before[t] = (view.kill[t].valid === 1'b1);
        kind_before[t] = killed_before[t] ? kind_of(view, t) : KILL_BRANCH;
        ready_before[t] = ready_now[t];
      end
    endfunction

    // Micro-ops done at dispatch, and the take cycle that bounds every issue
    function void taken(input int t, input int unsigned count, input longint cycle);
      int first;
      uop_t uop;
      first = tracker.entries[t].size() - int'(count);
      for (int i = (first < 0) ? 0 : first; i < tracker.entries[t].size(); i++) begin
        take_at[t][tracker.entries[t][i].seq] = cycle;
        uop = tracker.uop_of[t][tracker.entries[t][i].seq[15:0]];
        if (uop.uclass == UC_NONE || uop.exc_valid) done_at[t][int'(tracker.entries[t][i].rob)] = cycle + 4;
        if (uop.exc_valid) faulted[t][int'(tracker.entries[t][i].rob)] = 1'b1;
      end
    endfunction
  endclass

endpackage
