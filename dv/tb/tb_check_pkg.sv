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
    longint commits[NUM_THREADS];
    longint interrupts[NUM_THREADS];
    logic irq_ok[NUM_THREADS];
    logic resume;  // exceptions other than ECALL return to the next instruction
    logic fe_tval;  // compare tval of front-end exceptions too
    longint resumed[NUM_THREADS];
    string log_prefix;
    int log_fd[NUM_THREADS];
    int errors;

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
      end
    endfunction

    function void add_thread(input int t, input rv_model model);
      reference[t] = model;
      active[t] = 1'b1;
    endfunction

    function void reset();
      for (int t = 0; t < NUM_THREADS; t++) begin
        done[t] = 1'b0;
        commits[t] = 0;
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
      // An interrupt returns to the head, so the reference does not step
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

    function void observe(input port_view_t view);
      wb_t wb;

      // Commits see the values written before this cycle
      for (int i = 0; i < WIDTH; i++) begin
        if (view.cm[i].valid) check_commit(view.cm[i]);
      end
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (view.trap[t].valid) check_trap(t, view.trap[t]);
      end

      // Writeback monitor
      for (int b = 0; b < NUM_WB; b++) begin
        wb = view.wb[b];
        if (!wb.valid || !wb.dst_valid || wb.exc_valid) continue;
        if (tb_units_pkg::uop_killed(view.kill[wb.tid], wb.rob)) continue;
        written[wb.dst_class][wb.dst_tag] = wb.data;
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
  typedef struct {
    longint  seq;
    rob_id_t rob;
    longint  producer[3];
    logic    hit_replay;  // load with a miss or bank conflict
    int      issues;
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

    function new();
      replays = 0;
      unexplained = 0;
      mismatches = 0;
      grandchild_near_cancel = 0;
      queue_size = ROB_ENTRIES;
      reset();
    endfunction

    function void reset();
      for (int t = 0; t < NUM_THREADS; t++) begin
        entries[t].delete();
        next_rob[t] = '0;
      end
    endfunction

    function void set_mode(input mode_e mode);
      queue_size = ROB_ENTRIES >> mode_shift(mode);
      for (int t = 0; t < NUM_THREADS; t++) begin
        next_rob[t] = '0;
        next_rob[t][ROB_IDX_W-1:0] = ROB_IDX_W'(t * queue_size);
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

    function void observe(input port_view_t view);
      int index;
      int t;

      // Commits
      for (int i = 0; i < WIDTH; i++) begin
        if (!view.cm[i].valid) continue;
        t = view.cm[i].tid;
        if (entries[t].size() == 0) continue;
        if (entries[t][0].rob != view.cm[i].rob) begin
          // Renumber from the committed id, so that one mode switch costs one mismatch
          mismatches++;
          entries[t][0].rob = view.cm[i].rob;
          for (int k = 1; k < entries[t].size(); k++) begin
            entries[t][k].rob = increment(t, entries[t][k-1].rob);
          end
          next_rob[t] = increment(t, entries[t][$].rob);
        end
        void'(entries[t].pop_front());
      end

      // Issues
      for (int p = 0; p < NUM_ISSUE_PORTS; p++) begin
        if (!view.iss[p].valid) continue;
        t = view.iss[p].tid;
        index = find_rob(t, view.iss[p].rob);
        if (index < 0) continue;
        entries[t][index].issues++;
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
          if (has_grandchild(t, index)) grandchild_near_cancel++;
        end
      end

      // Kill
      for (t = 0; t < NUM_THREADS; t++) begin
        if (!view.kill[t].valid) continue;
        if (view.kill[t].all) begin
          if (entries[t].size() > 0) next_rob[t] = entries[t][0].rob;
          entries[t].delete();
        end else begin
          while (entries[t].size() > 0 && tb_units_pkg::rob_after(entries[t][$].rob, view.kill[t].rob)) begin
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
        next_rob[t] = increment(t, next_rob[t]);
      end
    endfunction

  endclass

endpackage
