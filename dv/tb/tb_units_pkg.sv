`timescale 1ns / 1ps

package tb_units_pkg;
  import kv_pkg::*;
  import tb_isa_pkg::*;
  import tb_fe_pkg::*;
  import tb_kill_pkg::*;

  typedef struct {
    longint due;
    int     bus;
    wb_t    wb;
  } result_t;

  // KILL RULE
  // The testbench's own rule (tb_kill_pkg), kept apart from the design's
  // functions so that a fault there shows. Released stores are committed, so
  // the store model keeps them out itself.
  function automatic bit killed_by(input kill_t kill[NUM_THREADS], input tid_t tid,
                                   input rob_id_t rob);
    return bench_killed(kill[tid], rob);
  endfunction

  // Result of an ALU or branch micro-op, on its bus in its issue cycle.
  function automatic wb_t alu_writeback(input issue_t iss);
    wb_t wb;
    logic [63:0] next;
    wb = '0;
    if (!iss.valid || (iss.uclass != UC_ALU && iss.uclass != UC_BR)) return wb;
    wb.valid = 1'b1;
    wb.tid = iss.tid;
    wb.rob = iss.rob;
    wb.dst_valid = iss.dst_valid;
    wb.dst_class = iss.dst_class;
    wb.dst_tag = iss.dst_tag;
    wb.ckpt_valid = iss.ckpt_valid;
    wb.ckpt = iss.ckpt;
    if (iss.uclass == UC_ALU) begin
      wb.data = alu_result(iss.func, iss.opnd_a, iss.opnd_b, iss.imm, iss.pc);
    end else begin
      next = branch_next(iss.func, iss.opnd_a, iss.opnd_b, iss.imm, iss.pc);
      wb.data = iss.pc + 64'd4;
      wb.br_valid = 1'b1;
      wb.br_target = next;
      wb.br_mispredict = (next != predicted_next[iss.tid][iss.fe_tag]);
    end
    return wb;
  endfunction

  // LATE BUSES
  // Divides and load fills share a bus per class, oldest ready first.
  class late_arbiter;
    result_t waiting[2][$];

    function void push(input int cls, input result_t r);
      waiting[cls].push_back(r);
    endfunction

    function void drop(input kill_t kill[NUM_THREADS]);
      for (int c = 0; c < 2; c++) begin
        for (int i = waiting[c].size() - 1; i >= 0; i--) begin
          if (killed_by(kill, waiting[c][i].wb.tid, waiting[c][i].wb.rob)) waiting[c].delete(i);
        end
      end
    endfunction

    function wb_t pick(input int cls, input longint cycle, output logic picked, output logic fill);
      int best;
      wb_t wb;
      best = -1;
      for (int i = 0; i < waiting[cls].size(); i++) begin
        if (waiting[cls][i].due <= cycle && (best < 0 || waiting[cls][i].due < waiting[cls][best].due)) begin
          best = i;
        end
      end
      picked = (best >= 0);
      fill = 1'b0;
      if (best < 0) return '0;
      fill = (waiting[cls][best].bus < 0);
      wb = waiting[cls][best].wb;
      waiting[cls].delete(best);
      return wb;
    endfunction

    function void reset();
      waiting[0].delete();
      waiting[1].delete();
    endfunction
  endclass

  // EXECUTION UNITS
  class exec_model;
    late_arbiter late;
    result_t pending[$];
    logic divider_busy[2];
    tid_t divider_tid[2];
    rob_id_t divider_rob[2];
    int unsigned div_cycles;  // fixed divide latency, or zero for a random one

    function new(input late_arbiter arbiter);
      late = arbiter;
      div_cycles = 0;
      reset();
    endfunction

    function void reset();
      pending.delete();
      divider_busy[0] = 1'b0;
      divider_busy[1] = 1'b0;
    endfunction

    function void check_port(input int p, input uclass_e uclass);
      logic legal;
      case (uclass)
        UC_ALU: legal = (p <= 3);
        UC_BR: legal = (p == 0 || p == 2);
        UC_MUL, UC_I2F: legal = (p == 1);
        UC_DIV: legal = (p == 3);
        UC_LOAD: legal = (p == 4 || p == 5);
        UC_STORE: legal = (p == 6);
        UC_FP, UC_FDIV: legal = (p == 7 || p == 8);
        default: legal = 1'b0;
      endcase
      if (!legal) report_error($sformatf("class %0d issued on port %0d", uclass, p));
    endfunction

    function wb_t result_wb(input issue_t iss, input logic [63:0] data);
      wb_t wb;
      wb = '0;
      wb.valid = 1'b1;
      wb.tid = iss.tid;
      wb.rob = iss.rob;
      wb.dst_valid = iss.dst_valid;
      wb.dst_class = iss.dst_class;
      wb.dst_tag = iss.dst_tag;
      wb.data = data;
      wb.ckpt_valid = iss.ckpt_valid;
      wb.ckpt = iss.ckpt;
      return wb;
    endfunction

    function void observe(input port_view_t view, input kill_t kill[NUM_THREADS]);
      issue_t iss;
      result_t r;
      int cls;

      // Kill
      for (int i = pending.size() - 1; i >= 0; i--) begin
        if (killed_by(kill, pending[i].wb.tid, pending[i].wb.rob)) pending.delete(i);
      end
      for (int c = 0; c < 2; c++) begin
        if (divider_busy[c] && killed_by(kill, divider_tid[c], divider_rob[c])) begin
          divider_busy[c] = 1'b0;
        end
      end

      // Issue
      for (int p = 0; p < NUM_ISSUE_PORTS; p++) begin
        iss = view.iss[p];
        if (!iss.valid) continue;
        check_port(p, iss.uclass);
        if (killed_by(kill, iss.tid, iss.rob)) report_error($sformatf("killed micro-op issued on port %0d", p));
        case (iss.uclass)
          UC_MUL: pending.push_back('{due: view.cycle + 2, bus: WB_P1,
                                      wb: result_wb(iss, mul_result(iss.func, iss.opnd_a, iss.opnd_b))});
          UC_I2F: pending.push_back('{due: view.cycle + 3, bus: WB_P1,
                                      wb: result_wb(iss, i2f_result(iss.func, iss.opnd_a))});
          UC_FP: pending.push_back('{due: view.cycle + 3, bus: (p == PORT_FP0) ? WB_FP0 : WB_FP1,
                                     wb: result_wb(iss, fp_result(iss.func, iss.opnd_a, iss.opnd_b))});
          UC_DIV, UC_FDIV: begin
            cls = (iss.uclass == UC_FDIV) ? 1 : 0;
            if (divider_busy[cls]) report_error($sformatf("divide issued while the divider is busy"));
            divider_busy[cls] = 1'b1;
            divider_tid[cls] = iss.tid;
            divider_rob[cls] = iss.rob;
            if (div_cycles != 0) r.due = view.cycle + div_cycles - 1;
            else r.due = view.cycle + $urandom_range(DIV_MAX_CYCLES - 1, DIV_MIN_CYCLES - 1);
            r.bus = cls ? WB_LATE_FP : WB_LATE_INT;
            r.wb = result_wb(iss, cls ? fp_result(iss.func, iss.opnd_a, iss.opnd_b) :
                                        div_result(iss.func, iss.opnd_a, iss.opnd_b));
            late.push(cls, r);
          end
          default: ;
        endcase
      end
    endfunction

    // Results on buses 1, 3, 6 and 7 for the coming cycle
    function void drive(input longint cycle, ref wb_t buses[NUM_WB]);
      for (int i = pending.size() - 1; i >= 0; i--) begin
        if (pending[i].due == cycle) begin
          if (buses[pending[i].bus].valid) report_error($sformatf("two results due on bus %0d", pending[i].bus));
          buses[pending[i].bus] = pending[i].wb;
          pending.delete(i);
        end
      end
    endfunction

    // Called when a late result leaves, to free its divider
    function void late_sent(input int cls, input wb_t wb);
      if (divider_busy[cls] && divider_tid[cls] == wb.tid && divider_rob[cls] == wb.rob) begin
        divider_busy[cls] = 1'b0;
      end
    endfunction
  endclass

  // LOAD-STORE UNIT
  typedef struct {
    logic        valid;
    logic        issued;
    logic        released;
    rob_id_t     rob;
    sq_id_t      sq_id;
    op_e         op;
    logic [63:0] addr;
    logic [63:0] data;
  } store_t;

  typedef struct {
    rob_id_t     rob;
    logic [63:0] addr;
    logic [63:0] mask;
  } load_t;

  typedef struct {
    longint      due;
    int          port;
    ld_status_t  status;
  } status_item_t;

  typedef struct {
    longint      due;
    st_done_t    done;
    logic        viol_valid;
    rob_id_t     viol_rob;
  } done_item_t;

  typedef struct {
    result_t     fill;
    int          cls;
    logic [63:0] addr;
  } held_t;

  typedef struct {
    longint cycle;
    kill_t  kill;
  } recent_kill_t;

  class lsu_model;
    late_arbiter late;
    tb_memory memory[NUM_THREADS];
    tb_memory image[NUM_THREADS];
    int unsigned miss_pct;
    int unsigned bank_pct;
    int unsigned drain_stall_pct;
    int unsigned miss_latency;
    logic [NUM_THREADS-1:0] miss_threads;

    store_t stores[NUM_THREADS][1<<SQ_ID_W];
    sq_id_t released[NUM_THREADS][$];
    load_t loads[NUM_THREADS][$];
    status_item_t statuses[$];
    result_t hits[$];
    done_item_t dones[$];
    int misses_out[NUM_THREADS];
    longint misses;
    longint bank_conflicts;
    longint forwards;
    longint violations;
    longint released_kill_all;  // released stores waiting to drain when their thread is flushed
    longint released_kill_younger;  // the same under a branch kill whose id they compare younger to
    logic [NUM_THREADS-1:0] hold_fills;  // every load of these threads that does not fault misses, and its fill waits for release()
    bit bank_once[NUM_THREADS][logic [63:0]];  // addresses whose next load gets a bank conflict
    held_t held[$];
    recent_kill_t recent_kills[NUM_THREADS][$];
    longint released_in_kill;  // stores released in their thread's kill cycle
    longint released_in_refetch;
    longint released_near_refetch;
    longint last_release[NUM_THREADS];
    longint killed_issues;
    longint unreleased_flushes;
    logic stale_port[NUM_ISSUE_PORTS];  // set by the id mirror, which reports the error itself

    function new(input late_arbiter arbiter, input int unsigned miss, input int unsigned bank,
                 input int unsigned drain_stall);
      late = arbiter;
      miss_pct = miss;
      bank_pct = bank;
      drain_stall_pct = drain_stall;
      miss_latency = MISS_CYCLES;
      miss_threads = '1;
      hold_fills = '0;
      released_kill_all = 0;
      released_kill_younger = 0;
      released_in_kill = 0;
      released_in_refetch = 0;
      released_near_refetch = 0;
      killed_issues = 0;
      unreleased_flushes = 0;
      foreach (stale_port[p]) stale_port[p] = 1'b0;
      misses = 0;
      bank_conflicts = 0;
      forwards = 0;
      violations = 0;
      for (int t = 0; t < NUM_THREADS; t++) begin
        memory[t] = new();
        image[t] = null;
      end
    endfunction

    function void reset();
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (image[t] != null) memory[t].copy_from(image[t]);
        for (int i = 0; i < (1 << SQ_ID_W); i++) stores[t][i].valid = 1'b0;
        released[t].delete();
        loads[t].delete();
        recent_kills[t].delete();
        last_release[t] = -10;
        misses_out[t] = 0;
      end
      statuses.delete();
      hits.delete();
      dones.delete();
      held.delete();
    endfunction

    function int find_held(input tid_t tid, input logic [63:0] addr);
      foreach (held[i]) begin
        if (held[i].fill.wb.tid == tid && held[i].addr == addr) return i;
      end
      return -1;
    endfunction

    // The fill goes to the late arbiter, due in the given cycle
    function void release_fill(input int index, input longint due);
      result_t r;
      r = held[index].fill;
      r.due = due;
      late.push(held[index].cls, r);
      held.delete(index);
    endfunction

    // A micro-op issued up to three cycles after its kill cannot be a new one with the same id,
    // because the thread's correct path is renamed no earlier than two cycles after the kill
    function logic killed_recently(input tid_t tid, input rob_id_t rob);
      kill_t kills[NUM_THREADS];
      for (int i = 0; i < recent_kills[tid].size(); i++) begin
        for (int t = 0; t < NUM_THREADS; t++) kills[t] = '0;
        kills[tid] = recent_kills[tid][i].kill;
        if (killed_by(kills, tid, rob)) return 1'b1;
      end
      return 1'b0;
    endfunction

    function logic idle(input int t);
      return released[t].size() == 0;
    endfunction

    // Store data older than a load, applied in program order over memory
    function logic [63:0] load_word(input tid_t tid, input rob_id_t rob, input logic [63:0] addr);
      logic [63:0] word;
      store_t older[$];
      store_t s;
      int j;
      word = memory[tid].read64(addr);
      for (int i = 0; i < released[tid].size(); i++) begin
        s = stores[tid][released[tid][i]];
        if (s.addr[63:3] == addr[63:3]) word = store_merge(s.op, s.addr, s.data, word);
      end
      for (int i = 0; i < (1 << SQ_ID_W); i++) begin
        s = stores[tid][i];
        if (s.valid && s.issued && !s.released && rob_younger(rob, s.rob) &&
            s.addr[63:3] == addr[63:3]) begin
          j = older.size();
          while (j > 0 && rob_younger(older[j-1].rob, s.rob)) j--;
          older.insert(j, s);
        end
      end
      foreach (older[i]) word = store_merge(older[i].op, older[i].addr, older[i].data, word);
      if (older.size() > 0) forwards++;
      return word;
    endfunction

    function void observe(input port_view_t view, input kill_t kill[NUM_THREADS]);
      issue_t iss;
      logic [63:0] addr;
      logic [5:0] fault;
      op_e op;
      wb_t wb;
      ld_status_t status;
      result_t r;
      done_item_t done;
      int oldest;
      int draw;
      st_release_t release_slot;
      store_t entry;

      // Releases of the cycle, ahead of its kill
      for (int i = 0; i < NUM_STORE_RELEASE; i++) begin
        release_slot = view.st_release[i];
        if (!release_slot.valid) continue;
        entry = stores[release_slot.tid][release_slot.sq_id];
        if (!entry.valid || !entry.issued || entry.released || entry.rob != release_slot.rob) begin
          report_error($sformatf("thread %0d: release of store id %0d that is not an issued store", release_slot.tid,
                 release_slot.sq_id));
          continue;
        end
        if (kill[release_slot.tid].valid && !rob_younger(kill[release_slot.tid].rob, release_slot.rob)) begin
          report_error($sformatf("cycle %0d: thread %0d releases store %h in its kill cycle, not older than the kill's id %h",
                                 view.cycle, release_slot.tid, release_slot.rob, kill[release_slot.tid].rob));
        end
        if (kill[release_slot.tid].valid) released_in_kill++;
        if (kill[release_slot.tid].valid && view.redirect[release_slot.tid].valid &&
            view.redirect[release_slot.tid].cause == RD_REFETCH) begin
          released_in_refetch++;
        end
        last_release[release_slot.tid] = view.cycle;
        stores[release_slot.tid][release_slot.sq_id].released = 1'b1;
        released[release_slot.tid].push_back(release_slot.sq_id);
      end

      for (int t = 0; t < NUM_THREADS; t++) begin
        if (view.redirect[t].valid && view.redirect[t].cause == RD_REFETCH && last_release[t] < view.cycle &&
            last_release[t] >= view.cycle - 2) begin
          released_near_refetch++;
        end
      end

      // Stores older than a full flush's recovery point are committed, so released by now
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (!kill[t].valid || !kill[t].all) continue;
        for (int i = 0; i < (1 << SQ_ID_W); i++) begin
          if (stores[t][i].valid && !stores[t][i].released && rob_younger(kill[t].rob, stores[t][i].rob)) begin
            unreleased_flushes++;
            if (unreleased_flushes <= 8) begin
              report_error($sformatf("cycle %0d: thread %0d store %h is not released and is older than the recovery point %h that the full flush names",
                                     view.cycle, t, stores[t][i].rob, kill[t].rob));
            end else begin
              error_count++;
            end
          end
        end
      end

      // Issue of a micro-op killed in this cycle or in the three before it
      for (int t = 0; t < NUM_THREADS; t++) begin
        while (recent_kills[t].size() > 0 && recent_kills[t][0].cycle < view.cycle - 3) void'(recent_kills[t].pop_front());
        if (kill[t].valid) recent_kills[t].push_back('{cycle: view.cycle, kill: kill[t]});
      end
      for (int p = PORT_LD0; p <= PORT_ST; p++) begin
        if (view.iss[p].valid && killed_recently(view.iss[p].tid, view.iss[p].rob)) begin
          report_error($sformatf("cycle %0d: port %0d issues killed micro-op %h of thread %0d", view.cycle, p,
                                 view.iss[p].rob, view.iss[p].tid));
          killed_issues++;
        end else if (view.iss[p].valid && stale_port[p]) begin
          killed_issues++;
        end
      end

      // Kill, released stores exempt
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (!kill[t].valid) continue;
        for (int i = 0; i < (1 << SQ_ID_W); i++) begin
          if (stores[t][i].valid && !stores[t][i].released && bench_killed(kill[t], stores[t][i].rob)) begin
            stores[t][i].valid = 1'b0;
          end
        end
        foreach (released[t][i]) begin
          if (kill[t].all) released_kill_all++;
          else if (rob_younger(stores[t][released[t][i]].rob, kill[t].rob)) released_kill_younger++;
        end
        for (int i = loads[t].size() - 1; i >= 0; i--) begin
          if (bench_killed(kill[t], loads[t][i].rob)) loads[t].delete(i);
        end
      end
      for (int i = statuses.size() - 1; i >= 0; i--) begin
        if (killed_by(kill, statuses[i].status.tid, statuses[i].status.rob)) statuses.delete(i);
      end
      for (int i = hits.size() - 1; i >= 0; i--) begin
        if (killed_by(kill, hits[i].wb.tid, hits[i].wb.rob)) hits.delete(i);
      end
      for (int i = dones.size() - 1; i >= 0; i--) begin
        if (dones[i].viol_valid && killed_by(kill, dones[i].done.tid, dones[i].viol_rob)) begin
          dones[i].viol_valid = 1'b0;
        end
        if (killed_by(kill, dones[i].done.tid, dones[i].done.rob)) dones.delete(i);
      end
      for (int i = held.size() - 1; i >= 0; i--) begin
        if (killed_by(kill, held[i].fill.wb.tid, held[i].fill.wb.rob)) begin
          misses_out[held[i].fill.wb.tid]--;
          held.delete(i);
        end
      end
      for (int c = 0; c < 2; c++) begin
        for (int i = late.waiting[c].size() - 1; i >= 0; i--) begin
          if (late.waiting[c][i].bus < 0 &&
              killed_by(kill, late.waiting[c][i].wb.tid, late.waiting[c][i].wb.rob)) begin
            misses_out[late.waiting[c][i].wb.tid]--;
          end
        end
      end

      // Commits retire loads from the violation window
      for (int i = 0; i < WIDTH; i++) begin
        if (view.cm[i].valid && view.cm[i].is_load) begin
          for (int j = 0; j < loads[view.cm[i].tid].size(); j++) begin
            if (loads[view.cm[i].tid][j].rob == view.cm[i].rob) begin
              loads[view.cm[i].tid].delete(j);
              break;
            end
          end
        end
      end

      // Loads
      for (int l = 0; l < NUM_LOAD_PORTS; l++) begin
        iss = view.iss[PORT_LD0+l];
        if (!iss.valid || iss.uclass != UC_LOAD || killed_recently(iss.tid, iss.rob)) continue;
        op = op_e'(iss.func[7:0]);
        addr = iss.opnd_a + sext32(iss.imm);
        fault = access_fault(addr, op, 1'b0);
        status = '0;
        status.valid = 1'b1;
        status.tid = iss.tid;
        status.rob = iss.rob;
        wb = '0;
        wb.valid = 1'b1;
        wb.tid = iss.tid;
        wb.rob = iss.rob;
        wb.dst_valid = iss.dst_valid;
        wb.dst_class = iss.dst_class;
        wb.dst_tag = iss.dst_tag;
        draw = $urandom_range(99);
        if (fault != 0) begin
          status.status = LD_HIT;
          wb.exc_valid = 1'b1;
          wb.exc_cause = fault;
          wb.exc_tval = addr;
          hits.push_back('{due: view.cycle + 3, bus: WB_LD0 + l, wb: wb});
        end else if (draw < bank_pct || bank_once[iss.tid].exists(addr)) begin
          status.status = LD_BANK;
          bank_conflicts++;
          if (bank_once[iss.tid].exists(addr)) bank_once[iss.tid].delete(addr);
        end else begin
          wb.data = load_extract(op, addr, load_word(iss.tid, iss.rob, addr));
          for (int j = loads[iss.tid].size() - 1; j >= 0; j--) begin
            if (loads[iss.tid][j].rob == iss.rob) loads[iss.tid].delete(j);
          end
          loads[iss.tid].push_back('{rob: iss.rob, addr: addr, mask: byte_mask(op, addr)});
          if (hold_fills[iss.tid] || (miss_threads[iss.tid] && $urandom_range(99) < miss_pct)) begin
            status.status = LD_MISS;
            misses++;
            misses_out[iss.tid]++;
            // A negative bus marks a fill, so that a kill can release miss_pending
            r.due = view.cycle + miss_latency - 1;
            r.bus = -1;
            r.wb = wb;
            if (hold_fills[iss.tid]) held.push_back('{fill: r, cls: (iss.dst_valid && iss.dst_class == RC_FP) ? 1 : 0, addr: addr});
            else late.push((iss.dst_valid && iss.dst_class == RC_FP) ? 1 : 0, r);
          end else begin
            status.status = LD_HIT;
            hits.push_back('{due: view.cycle + 3, bus: WB_LD0 + l, wb: wb});
          end
        end
        statuses.push_back('{due: view.cycle + 2, port: l, status: status});
      end

      // Stores
      iss = view.iss[PORT_ST];
      if (iss.valid && iss.uclass == UC_STORE && !killed_recently(iss.tid, iss.rob)) begin
        op = op_e'(iss.func[7:0]);
        addr = iss.opnd_a + sext32(iss.imm);
        fault = access_fault(addr, op, 1'b1);
        done = '{default: '0};
        done.due = view.cycle + $urandom_range(2);
        done.done.valid = 1'b1;
        done.done.tid = iss.tid;
        done.done.rob = iss.rob;
        if (fault != 0) begin
          done.done.exc_valid = 1'b1;
          done.done.exc_cause = fault;
          done.done.exc_tval = addr;
        end else begin
          stores[iss.tid][iss.sq_id] = '{valid: 1'b1, issued: 1'b1, released: 1'b0, rob: iss.rob,
                                         sq_id: iss.sq_id, op: op, addr: addr, data: iss.opnd_b};
          // Younger loads that already read these bytes
          oldest = -1;
          for (int j = 0; j < loads[iss.tid].size(); j++) begin
            if (rob_younger(loads[iss.tid][j].rob, iss.rob) &&
                loads[iss.tid][j].addr[63:3] == addr[63:3] &&
                (loads[iss.tid][j].mask & byte_mask(op, addr)) != 0 &&
                (oldest < 0 || rob_younger(loads[iss.tid][oldest].rob, loads[iss.tid][j].rob))) begin
              oldest = j;
            end
          end
          if (oldest >= 0) begin
            done.viol_valid = 1'b1;
            done.viol_rob = loads[iss.tid][oldest].rob;
            violations++;
          end
        end
        // Keep reports in order, one a cycle
        if (dones.size() > 0 && dones[$].due >= done.due) done.due = dones[$].due + 1;
        dones.push_back(done);
      end
    endfunction

    function void drive(input longint cycle, ref wb_t buses[NUM_WB], ref ld_status_t status[NUM_LOAD_PORTS],
                        ref st_done_t done, ref order_viol_t viol,
                        ref logic [1:0] drained[NUM_THREADS], ref logic miss_pending[NUM_THREADS]);
      sq_id_t id;
      store_t s;
      status[0] = '0;
      status[1] = '0;
      done = '0;
      viol = '0;
      for (int i = statuses.size() - 1; i >= 0; i--) begin
        if (statuses[i].due == cycle) begin
          status[statuses[i].port] = statuses[i].status;
          statuses.delete(i);
        end
      end
      for (int i = hits.size() - 1; i >= 0; i--) begin
        if (hits[i].due == cycle) begin
          buses[hits[i].bus] = hits[i].wb;
          hits.delete(i);
        end
      end
      if (dones.size() > 0 && dones[0].due <= cycle) begin
        done = dones[0].done;
        if (dones[0].viol_valid) begin
          viol.valid = 1'b1;
          viol.tid = dones[0].done.tid;
          viol.rob = dones[0].viol_rob;
        end
        void'(dones.pop_front());
      end

      // Drain released stores in order
      for (int t = 0; t < NUM_THREADS; t++) begin
        drained[t] = 2'd0;
        for (int k = 0; k < 2; k++) begin
          if (released[t].size() == 0 || $urandom_range(99) < drain_stall_pct) break;
          id = released[t].pop_front();
          s = stores[t][id];
          memory[t].write64(s.addr, store_merge(s.op, s.addr, s.data, memory[t].read64(s.addr)));
          stores[t][id].valid = 1'b0;
          drained[t]++;
        end
        miss_pending[t] = (misses_out[t] > 0);
      end
    endfunction

    function void fill_sent(input wb_t wb);
      if (misses_out[wb.tid] > 0) misses_out[wb.tid]--;
    endfunction
  endclass

endpackage
