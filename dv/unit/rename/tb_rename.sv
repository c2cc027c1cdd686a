// Unit testbench of kv_rename against the transaction-level map model.
module tb_rename;
  import kv_pkg::*;
  import tb_rename_pkg::*;

  localparam int WATCHDOG_CYCLES = 200000;
  localparam int MAX_ERRORS = 20;

  // TEST KNOBS
  string test_name;
  int    run_cycles;
  int    idle_pct;  // cycles with no group
  int    two_thread_pct;  // groups of two threads
  int    full_group_pct;  // groups of six slots
  int    hot_pct;  // names drawn from the hot set
  int    hot_size;
  int    branch_end_pct;  // thread groups ending at a checkpointed branch
  int    no_regs_pct;  // exceptions and UC_NONE
  int    alu_pct;  // integer ALU micro-ops with a destination
  int    fp_op_pct;  // FP micro-ops with an FP destination
  int    resolve_pct;  // correct resolution of a ready branch, per cycle
  int    mispredict_pct;  // per thread and cycle
  int    full_flush_pct;  // per thread and cycle
  int    commit_pct;  // per thread and cycle
  int    stall_pct;  // start of a long commit stall, per thread and cycle
  int    stall_cycles;
  int    shuffle_pct;
  int    x_pct;  // unknown payload on idle inputs
  int    mid_reset;  // cycle of the reset under traffic, or -1
  int    num_threads_used;

  // CLOCK AND RESET
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // DESIGN UNDER TEST
  kv_cfg_if cfg_if ();
  kv_flush_if flush_if ();
  kv_ts_if ts_if ();
  kv_fl_if int_fl_if ();
  kv_fl_if fp_fl_if ();
  kv_ckpt_if ckpt_if ();
  kv_map_if map_if ();
  kv_ds_if ds_if ();

  kv_rename dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg_if.unit),
      .flush(flush_if.unit),
      .ts_in(ts_if.rn),
      .int_fl(int_fl_if.rn),
      .fp_fl(fp_fl_if.rn),
      .ckpt(ckpt_if.rn),
      .map(map_if.map),
      .ds_out(ds_if.rn)
  );

  // MODEL AND EXPECTED OUTPUTS
  rename_model model;
  rn_slot_t    exp_rn1                [      WIDTH];
  rn_slot_t    exp_rn2                [      WIDTH];
  rn_slot_t    exp_ds                 [      WIDTH];
  int          exp_take               [NUM_CLASSES];
  tid_t        exp_pop_tid            [NUM_CLASSES] [    WIDTH];
  rob_id_t     exp_pop_rob            [NUM_CLASSES] [    WIDTH];
  int          last_take              [NUM_CLASSES];
  tid_t        last_pop_tid           [NUM_CLASSES] [    WIDTH];
  rob_id_t     last_pop_rob           [NUM_CLASSES] [    WIDTH];

  int          cycle;
  int          errors;
  bit          killed_now             [NUM_THREADS];
  bit          killed_last            [NUM_THREADS];
  int          stall_left             [NUM_THREADS];

  // Map state before a recovery edge, for the isolation check
  bit          iso_pending;
  bit          iso_valid              [NUM_CLASSES] [MAX_PREGS];
  int          iso_owner              [NUM_CLASSES] [MAX_PREGS];
  int          iso_name               [NUM_CLASSES] [MAX_PREGS];
  bit          iso_check              [NUM_CLASSES] [MAX_PREGS];

  // COUNTS
  int          stat_groups;
  int          stat_slots;
  int          stat_dropped;
  int          stat_mispredicts;
  int          stat_full_flushes;
  int          stat_multi_kill;
  int          stat_most_kills;
  int          stat_back_to_back;
  int          stat_kill_beside_alloc;
  int          stat_in_group_bypass;
  int          stat_prev_group_bypass;
  int          stat_snapshots;
  int          stat_commits;
  int          stat_starved;
  int          stat_no_tag;
  int          stat_min_pool          [NUM_CLASSES];

  // ERRORS
  function automatic void fail(string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
    if (errors >= MAX_ERRORS) begin
      $fatal(1, "too many errors");
    end
  endfunction

  // MAP STATE ACCESS
  function automatic logic dut_valid(int cls, int p);
    return (cls == int'(RC_INT)) ? map_if.int_valid[p] : map_if.fp_valid[p];
  endfunction

  function automatic logic [TID_W-1:0] dut_owner(int cls, int p);
    return (cls == int'(RC_INT)) ? map_if.int_owner[p] : map_if.fp_owner[p];
  endfunction

  function automatic areg_t dut_name(int cls, int p);
    return (cls == int'(RC_INT)) ? dut.u_int_cam.entry_name[p] : dut.u_fp_cam.entry_name[p];
  endfunction

  // KNOBS
  task automatic set_knobs();
    if (!$value$plusargs("TEST=%s", test_name)) begin
      test_name = "rename_random";
    end
    run_cycles = 20000;
    idle_pct = 8;
    two_thread_pct = 50;
    full_group_pct = 50;
    hot_pct = 50;
    hot_size = 4;
    branch_end_pct = 25;
    no_regs_pct = 4;
    alu_pct = 0;
    fp_op_pct = 0;
    resolve_pct = 15;
    mispredict_pct = 3;
    full_flush_pct = 1;
    commit_pct = 70;
    stall_pct = 0;
    stall_cycles = 0;
    shuffle_pct = 10;
    x_pct = 30;
    mid_reset = -1;
    num_threads_used = NUM_THREADS;

    case (test_name)
      "rename_random": begin
        mid_reset = 9000 + $urandom_range(2000);
      end
      "rename_dep_chain": begin
        idle_pct = 0;
        two_thread_pct = 30;
        full_group_pct = 90;
        hot_pct = 90;
        hot_size = 3;
        branch_end_pct = 10;
        mispredict_pct = 0;
        full_flush_pct = 0;
        commit_pct = 90;
        num_threads_used = (NUM_THREADS > 1) ? 2 : 1;
      end
      "rename_recovery": begin
        branch_end_pct = 60;
        resolve_pct = 5;
        mispredict_pct = 20;
        full_flush_pct = 4;
        hot_size = 6;
      end
      "rename_pressure": begin
        idle_pct = 2;
        full_group_pct = 80;
        hot_pct = 20;
        commit_pct = 30;
        alu_pct = 92;
        fp_op_pct = 70;
        stall_pct = 3;
        stall_cycles = 400;
        mispredict_pct = 1;
        full_flush_pct = 0;
      end
      default: begin
        $fatal(1, "unknown test %s", test_name);
      end
    endcase
    void'($value$plusargs("CYCLES=%d", run_cycles));
    if (run_cycles + 100 > WATCHDOG_CYCLES) begin
      run_cycles = WATCHDOG_CYCLES - 100;
    end
  endtask

  // STIMULUS
  function automatic bit chance(int pct);
    return $urandom_range(99) < pct;
  endfunction

  function automatic areg_t pick_areg();
    if (chance(hot_pct)) begin
      return areg_t'($urandom_range(hot_size - 1));
    end
    return areg_t'($urandom_range(ARCH_REGS - 1));
  endfunction

  function automatic areg_ref_t make_ref(bit valid, rclass_e rclass);
    areg_ref_t reg_ref;
    reg_ref.valid  = valid;
    reg_ref.rclass = rclass;
    reg_ref.areg   = pick_areg();
    return reg_ref;
  endfunction

  // An unused reference carries a random payload with valid clear.
  function automatic areg_ref_t unused_ref();
    areg_ref_t reg_ref;
    reg_ref = areg_ref_t'($urandom);
    reg_ref.valid = 1'b0;
    return reg_ref;
  endfunction

  function automatic rclass_e any_class();
    return chance(50) ? RC_INT : RC_FP;
  endfunction

  function automatic uop_t make_uop(bit branch_end);
    uop_t uop;
    int   pick;

    uop.pc = {$urandom, $urandom};
    uop.fe_tag = FE_TAG_W'($urandom);
    uop.func = FUNC_W'($urandom);
    uop.imm = IMM_W'($urandom);
    uop.src1 = unused_ref();
    uop.src2 = unused_ref();
    uop.src3 = unused_ref();
    uop.dst = unused_ref();
    uop.needs_ckpt = 1'b0;
    uop.exc_valid = 1'b0;
    uop.exc_cause = '0;

    if (branch_end) begin
      uop.uclass = UC_BR;
      uop.needs_ckpt = 1'b1;
      uop.src1 = make_ref(chance(90), RC_INT);
      uop.src2 = make_ref(chance(60), RC_INT);
      uop.dst = make_ref(chance(20), RC_INT);
      return uop;
    end

    pick = $urandom_range(99);
    if (chance(alu_pct)) begin
      uop.uclass = UC_ALU;
      uop.src1 = make_ref(1'b1, RC_INT);
      uop.src2 = make_ref(chance(50), RC_INT);
      uop.dst = make_ref(1'b1, RC_INT);
    end else if (chance(fp_op_pct)) begin
      uop.uclass = UC_FP;
      uop.src1 = make_ref(1'b1, RC_FP);
      uop.src2 = make_ref(chance(50), RC_FP);
      uop.src3 = make_ref(chance(20), RC_FP);
      uop.dst = make_ref(1'b1, RC_FP);
    end else if (pick < 30) begin
      uop.uclass = UC_ALU;
      uop.src1 = make_ref(chance(95), RC_INT);
      uop.src2 = make_ref(chance(60), RC_INT);
      uop.dst = make_ref(chance(95), RC_INT);
    end else if (pick < 36) begin
      uop.uclass = chance(50) ? UC_MUL : UC_DIV;
      uop.src1 = make_ref(1'b1, RC_INT);
      uop.src2 = make_ref(1'b1, RC_INT);
      uop.dst = make_ref(1'b1, RC_INT);
    end else if (pick < 40) begin
      uop.uclass = UC_BR;
      uop.src1 = make_ref(chance(80), RC_INT);
      uop.src2 = make_ref(chance(50), RC_INT);
      uop.dst = make_ref(chance(50), RC_INT);
    end else if (pick < 44) begin
      uop.uclass = UC_I2F;
      uop.src1 = make_ref(1'b1, RC_INT);
      uop.dst = make_ref(1'b1, RC_FP);
    end else if (pick < 56) begin
      uop.uclass = UC_LOAD;
      uop.src1 = make_ref(1'b1, RC_INT);
      uop.dst = make_ref(1'b1, any_class());
    end else if (pick < 64) begin
      uop.uclass = UC_STORE;
      uop.src1   = make_ref(1'b1, RC_INT);
      uop.src2   = make_ref(1'b1, any_class());
    end else if (pick < 88) begin
      uop.uclass = UC_FP;
      uop.src1 = make_ref(1'b1, RC_FP);
      uop.src2 = make_ref(chance(80), RC_FP);
      uop.src3 = make_ref(chance(30), RC_FP);
      uop.dst = make_ref(1'b1, chance(80) ? RC_FP : RC_INT);
    end else if (pick < 92) begin
      uop.uclass = UC_FDIV;
      uop.src1 = make_ref(1'b1, RC_FP);
      uop.src2 = make_ref(chance(70), RC_FP);
      uop.dst = make_ref(1'b1, RC_FP);
    end else begin
      uop.uclass = UC_ALU;
      uop.src1 = make_ref(chance(50), any_class());
      uop.src2 = make_ref(chance(50), any_class());
      uop.dst = make_ref(chance(80), any_class());
    end

    // Exceptions and UC_NONE carry references that rename must clear.
    if (chance(no_regs_pct)) begin
      if (chance(50)) begin
        uop.exc_valid = 1'b1;
        uop.exc_cause = CAUSE_W'($urandom);
      end else begin
        uop.uclass = UC_NONE;
      end
      uop.src3 = make_ref(chance(50), RC_FP);
      uop.dst  = make_ref(chance(80), any_class());
    end
    return uop;
  endfunction

  // Random slot payload with valid clear, sometimes unknown.
  function automatic ts_slot_t idle_slot();
    ts_slot_t slot;
    if (chance(x_pct)) begin
      slot = 'x;
    end else begin
      for (int w = 0; w < $bits(ts_slot_t); w += 32) begin
        slot = ts_slot_t'({slot, $urandom});
      end
    end
    slot.valid = 1'b0;
    return slot;
  endfunction

  // IDS
  // Every thread has its own queue of ids, one quarter of each array. An id
  // holds its index and a wrap bit above it.
  function automatic int id_plus(int id, int idx_w, int size, int thread, int n);
    int offset;
    int wrap;
    wrap = (id >> idx_w) & 1;
    offset = (id & ((1 << idx_w) - 1)) - thread * size + n;
    if (offset >= size) begin
      offset -= size;
      wrap ^= 1;
    end
    return (wrap << idx_w) | (thread * size + offset);
  endfunction

  function automatic int random_id(int idx_w, int size, int thread);
    return (int'($urandom_range(1, 0)) << idx_w) | (thread * size + int'($urandom_range(size - 1, 0)));
  endfunction

  task automatic drive_partition();
    cfg_if.mode = MODE_SMT4;
    cfg_if.part = 'x;
    cfg_if.part.rob_size = ROB_COUNT_W'(ROB_SIZE);
    cfg_if.part.lq_size = LQ_ID_W'(LQ_SIZE);
    cfg_if.part.sq_size = SQ_ID_W'(SQ_SIZE);
    for (int t = 0; t < NUM_THREADS; t++) begin
      cfg_if.part.rob_end[t] = ROB_COUNT_W'((t + 1) * ROB_SIZE);
      cfg_if.part.lq_end[t] = LQ_ID_W'((t + 1) * LQ_SIZE);
      cfg_if.part.sq_end[t] = SQ_ID_W'((t + 1) * SQ_SIZE);
    end
  endtask

  // GROUP
  // Builds one group for RN1 within the thread's queue room and the
  // pre-picked tags, and renames its surviving slots in the model.
  function automatic void make_group(output ts_slot_t slots[WIDTH]);
    int threads[2];
    int thread_count;
    int slot_count[2];
    int total;
    int budget[NUM_CLASSES];
    int eligible[$];
    int next;

    for (int i = 0; i < WIDTH; i++) begin
      slots[i]   = idle_slot();
      exp_rn1[i] = '0;
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      ts_if.rob_base[t] = rob_id_t'(random_id(ROB_IDX_W, ROB_SIZE, t));
      ts_if.lq_base[t]  = lq_id_t'(random_id(LQ_IDX_W, LQ_SIZE, t));
      ts_if.sq_base[t]  = sq_id_t'(random_id(SQ_IDX_W, SQ_SIZE, t));
    end
    for (int c = 0; c < NUM_CLASSES; c++) begin
      exp_take[c] = 0;
      budget[c]   = model.prepick_count(c);
      if (model.pool[c].size() < stat_min_pool[c]) begin
        stat_min_pool[c] = model.pool[c].size();
      end
      for (int k = 0; k < WIDTH; k++) begin
        exp_pop_tid[c][k] = '0;
        exp_pop_rob[c][k] = '0;
      end
    end

    if (chance(idle_pct)) begin
      return;
    end

    // Thread select takes nothing from a thread in its restore cycle.
    for (int t = 0; t < num_threads_used; t++) begin
      if (!killed_last[t]) begin
        eligible.push_back(t);
      end
    end
    if (eligible.size() == 0) begin
      return;
    end
    eligible.shuffle();
    thread_count = (eligible.size() > 1 && chance(two_thread_pct)) ? 2 : 1;
    threads[0] = eligible[0];
    threads[1] = (thread_count > 1) ? eligible[1] : 0;

    total = chance(full_group_pct) ? WIDTH : $urandom_range(WIDTH, 1);
    if (thread_count == 2) begin
      slot_count[0] = (total > 1) ? $urandom_range(total - 1, 1) : 1;
      slot_count[1] = total - slot_count[0];
      if (slot_count[1] == 0) begin
        thread_count = 1;
      end
    end else begin
      slot_count[0] = total;
      slot_count[1] = 0;
    end

    next = 0;
    for (int g = 0; g < thread_count; g++) begin
      int tid;
      int room;
      bit dropped;
      int loads;
      int stores;
      tid = threads[g];
      dropped = killed_now[tid];
      room = model.rob_room(tid);
      loads = 0;
      stores = 0;
      ts_if.rob_base[tid] = model.rob_of(tid, model.next_seq[tid]);
      if (!dropped && slot_count[g] > room) begin
        slot_count[g] = room;
        if (slot_count[g] == 0) begin
          stat_starved++;
        end
      end

      for (int n = 0; n < slot_count[g]; n++) begin
        ts_slot_t slot;
        bit       last;
        bit       branch_end;
        int       ckpt;
        int       need;
        rob_id_t  rob;
        lq_id_t   lq_id;
        sq_id_t   sq_id;

        last = (n == slot_count[g] - 1);
        branch_end = last && chance(branch_end_pct);
        ckpt = -1;
        if (branch_end && !dropped) begin
          ckpt = model.take_ckpt();
          if (ckpt < 0) begin
            branch_end = 1'b0;
          end
        end

        slot.valid = 1'b1;
        slot.tid = tid_t'(tid);
        slot.uop = make_uop(branch_end);
        rob = model.rob_of(tid, model.next_seq[tid] + (dropped ? n : 0));
        slot.index = SLOT_W'(n);
        slot.loads = TAKE_W'(loads);
        slot.stores = TAKE_W'(stores);
        lq_id = '0;
        sq_id = '0;
        if (!slot.uop.exc_valid && slot.uop.uclass == UC_LOAD) begin
          lq_id = lq_id_t'(id_plus(int'(ts_if.lq_base[tid]), LQ_IDX_W, LQ_SIZE, tid, loads));
          loads++;
        end
        if (!slot.uop.exc_valid && slot.uop.uclass == UC_STORE) begin
          sq_id = sq_id_t'(id_plus(int'(ts_if.sq_base[tid]), SQ_IDX_W, SQ_SIZE, tid, stores));
          stores++;
        end
        slot.iq = 2'($urandom);
        slot.ckpt_valid = branch_end;
        slot.ckpt = branch_end ? ckpt_id_t'(ckpt) : ckpt_id_t'($urandom);
        slot.last = last;
        if (dropped && branch_end) begin
          slot.ckpt = ckpt_id_t'($urandom);
        end

        // An exception or UC_NONE at the end of a group can need a checkpoint
        // and still get none.
        if (last && !branch_end && (slot.uop.exc_valid || slot.uop.uclass == UC_NONE)) begin
          slot.uop.needs_ckpt = chance(50);
        end

        // Without a pre-picked tag the destination is dropped, as thread
        // select would hold the micro-op back.
        need = -1;
        if (slot.uop.dst.valid && !slot.uop.exc_valid && slot.uop.uclass != UC_NONE
            && !(slot.uop.dst.rclass == RC_INT && slot.uop.dst.areg == 0)) begin
          need = int'(slot.uop.dst.rclass);
        end
        if (need >= 0 && !dropped) begin
          if (budget[need] == 0) begin
            slot.uop.dst.valid = 1'b0;
            stat_no_tag++;
          end else begin
            budget[need]--;
          end
        end

        slots[next] = slot;
        if (dropped) begin
          stat_dropped++;
        end else begin
          rn_slot_t result;
          int       c;
          model.rename_slot(slot, rob, lq_id, sq_id, cycle, result);
          exp_rn1[next] = result;
          if (result.uop.dst.valid) begin
            c = int'(result.uop.dst.rclass);
            exp_pop_tid[c][exp_take[c]] = slot.tid;
            exp_pop_rob[c][exp_take[c]] = rob;
            exp_take[c]++;
          end
        end
        stat_slots++;
        next++;
      end
    end
    if (next > 0) begin
      stat_groups++;
    end
  endfunction

  // RECOVERY
  task automatic plan_kills();
    kill_t [NUM_THREADS-1:0] kill;
    logic [NUM_THREADS-1:0] restore_ckpt;
    ckpt_id_t [NUM_THREADS-1:0] ckpt;
    int kills;

    kill = '0;
    restore_ckpt = '0;
    ckpt = '0;
    kills = 0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      killed_now[t] = 1'b0;
    end

    for (int t = 0; t < num_threads_used; t++) begin
      int candidates[$];
      for (int n = 0; n < model.rob_q[t].size(); n++) begin
        if (model.rob_q[t][n].holds_ckpt && !model.rob_q[t][n].resolved
            && model.rob_q[t][n].ready_cycle <= cycle) begin
          candidates.push_back(n);
        end
      end

      // The reorder buffer raises no head event in a restore cycle.
      if (!killed_last[t] && chance(full_flush_pct)) begin
        kill[t].valid = 1'b1;
        kill[t].all   = 1'b1;
        kill[t].rob   = model.rob_of(t, model.committed_seq[t]);
        model.kill(t, 1'b1, 0);
        stat_full_flushes++;
      end else if (candidates.size() > 0 && chance(mispredict_pct)) begin
        int n;
        n = candidates[$urandom_range(candidates.size()-1)];
        kill[t].valid = 1'b1;
        kill[t].all = 1'b0;
        kill[t].rob = model.rob_q[t][n].rob;
        restore_ckpt[t] = 1'b1;
        ckpt[t] = ckpt_id_t'(model.rob_q[t][n].ckpt);
        model.kill(t, 1'b0, model.rob_q[t][n].seq);
        stat_mispredicts++;
      end
      if (kill[t].valid) begin
        killed_now[t] = 1'b1;
        if (killed_last[t]) begin
          stat_back_to_back++;
        end
        kills++;
        for (int i = 0; i < WIDTH; i++) begin
          if (exp_rn2[i].valid && int'(exp_rn2[i].tid) == t) begin
            exp_rn2[i].valid = 1'b0;
          end
        end
      end
    end
    if (kills > 1) begin
      stat_multi_kill++;
    end
    if (kills > stat_most_kills) begin
      stat_most_kills = kills;
    end

    flush_if.kill = kill;
    flush_if.restore_ckpt = restore_ckpt;
    flush_if.ckpt = ckpt;
    flush_if.ckpt_free = '0;
    flush_if.ckpt_free_id = '0;
  endtask

  // DRIVE
  task automatic drive_free_pool();
    for (int k = 0; k < PREPICK_DEPTH; k++) begin
      int_fl_if.prepick_tag[k] = (k < model.prepick_count(INT_CLASS)) ?
          ptag_t'(model.pool[RC_INT][k]) : (chance(x_pct) ? ptag_t'('x) : ptag_t'($urandom));
      fp_fl_if.prepick_tag[k] = (k < model.prepick_count(FP_CLASS)) ?
          ptag_t'(model.pool[RC_FP][k]) : (chance(x_pct) ? ptag_t'('x) : ptag_t'($urandom));
    end
    int_fl_if.prepick_count = ($clog2(PREPICK_DEPTH + 1))'(model.prepick_count(INT_CLASS));
    fp_fl_if.prepick_count = ($clog2(PREPICK_DEPTH + 1))'(model.prepick_count(FP_CLASS));
    int_fl_if.free_count = PCOUNT_W'(model.pool[RC_INT].size());
    fp_fl_if.free_count = PCOUNT_W'(model.pool[RC_FP].size());
  endtask

  task automatic drive_restore();
    bit unknown;
    unknown = chance(x_pct);
    for (int p = 0; p < INT_PREGS; p++) begin
      map_if.int_restore_mask[p] = model.restore_mask[RC_INT][p];
      map_if.int_restore_value[p] = model.restore_mask[RC_INT][p] ?
          model.restore_value[RC_INT][p] : (unknown ? 1'bx : 1'($urandom));
    end
    for (int p = 0; p < FP_PREGS; p++) begin
      map_if.fp_restore_mask[p] = model.restore_mask[RC_FP][p];
      map_if.fp_restore_value[p] = model.restore_mask[RC_FP][p] ?
          model.restore_value[RC_FP][p] : (unknown ? 1'bx : 1'($urandom));
    end
  endtask

  task automatic drive_idle();
    for (int i = 0; i < WIDTH; i++) begin
      ts_if.slot[i] = idle_slot();
    end
    flush_if.kill = '0;
    flush_if.restore_ckpt = '0;
    flush_if.ckpt = '0;
    flush_if.ckpt_free = '0;
    flush_if.ckpt_free_id = '0;
    map_if.int_restore_mask = '0;
    map_if.fp_restore_mask = '0;
    map_if.int_restore_value = 'x;
    map_if.fp_restore_value = 'x;
    int_fl_if.prepick_tag = 'x;
    fp_fl_if.prepick_tag = 'x;
    int_fl_if.prepick_count = '0;
    fp_fl_if.prepick_count = '0;
    int_fl_if.free_count = '0;
    fp_fl_if.free_count = '0;
  endtask

  // OUTPUT CHECKS
  // The owner and id of each tag taken in the cycle before
  task automatic check_take();
    tid_t [WIDTH-1:0] taken_tid[NUM_CLASSES];
    rob_id_t [WIDTH-1:0] taken_rob[NUM_CLASSES];
    taken_tid[RC_INT] = int_fl_if.taken_tid;
    taken_tid[RC_FP] = fp_fl_if.taken_tid;
    taken_rob[RC_INT] = int_fl_if.taken_rob;
    taken_rob[RC_FP] = fp_fl_if.taken_rob;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      for (int k = 0; k < last_take[c]; k++) begin
        if (taken_tid[c][k] !== last_pop_tid[c][k] || taken_rob[c][k] !== last_pop_rob[c][k]) begin
          fail($sformatf(
               "class %0d tag %0d goes to thread %0d rob %0h, expected %0d rob %0h",
               c,
               k,
               taken_tid[c][k],
               taken_rob[c][k],
               last_pop_tid[c][k],
               last_pop_rob[c][k]
               ));
        end
      end
    end
  endtask

  task automatic check_snapshots();
    logic [1:0] exp_valid;
    ckpt_id_t exp_id[2];
    tid_t exp_tid[2];
    int port;
    exp_valid = '0;
    exp_id[0] = '0;
    exp_id[1] = '0;
    exp_tid[0] = '0;
    exp_tid[1] = '0;
    port = 0;
    for (int i = 0; i < WIDTH; i++) begin
      if (exp_rn2[i].valid && exp_rn2[i].ckpt_valid) begin
        if (port > 1) begin
          fail("model: more than two checkpoints in one group");
        end else begin
          exp_valid[port] = 1'b1;
          exp_id[port] = exp_rn2[i].ckpt;
          exp_tid[port] = exp_rn2[i].tid;
          port++;
        end
      end
    end
    for (int q = 0; q < 2; q++) begin
      if (ckpt_if.snap_valid[q] !== exp_valid[q]) begin
        fail($sformatf(
             "snapshot port %0d valid %b, expected %b", q, ckpt_if.snap_valid[q], exp_valid[q]));
      end else if (exp_valid[q]) begin
        stat_snapshots++;
        if (ckpt_if.snap_id[q] !== exp_id[q] || ckpt_if.snap_tid[q] !== exp_tid[q]) begin
          fail($sformatf(
               "snapshot port %0d is checkpoint %0d of thread %0d, expected %0d of %0d",
               q,
               ckpt_if.snap_id[q],
               ckpt_if.snap_tid[q],
               exp_id[q],
               exp_tid[q]
               ));
        end
      end
    end
  endtask

  function automatic void check_tag(int slot, string field, logic use_tag, ptag_t got, ptag_t want);
    if (use_tag && got !== want) begin
      fail($sformatf("DS slot %0d %s is %0d, expected %0d", slot, field, got, want));
    end
  endfunction

  task automatic check_ds();
    for (int i = 0; i < WIDTH; i++) begin
      rn_slot_t got;
      rn_slot_t want;
      got  = ds_if.slot[i];
      want = exp_ds[i];
      if (got.valid !== want.valid) begin
        fail($sformatf("DS slot %0d valid %b, expected %b", i, got.valid, want.valid));
      end else if (want.valid) begin
        if (got.tid !== want.tid || got.uop !== want.uop || got.rob !== want.rob
            || got.lq_id !== want.lq_id || got.sq_id !== want.sq_id || got.iq !== want.iq
            || got.ckpt_valid !== want.ckpt_valid || got.ckpt !== want.ckpt) begin
          fail($sformatf("DS slot %0d payload differs: got %p expected %p", i, got, want));
        end
        check_tag(i, "psrc1", want.uop.src1.valid, got.psrc1, want.psrc1);
        check_tag(i, "psrc2", want.uop.src2.valid, got.psrc2, want.psrc2);
        check_tag(i, "psrc3", want.uop.src3.valid, got.psrc3, want.psrc3);
        check_tag(i, "pdst", want.uop.dst.valid, got.pdst, want.pdst);
        check_tag(i, "pdst_old", want.uop.dst.valid, got.pdst_old, want.pdst_old);
      end
    end
  endtask

  // Counts bypass cases in the group now in RN2 against the one before.
  rn_slot_t last_rn2[WIDTH];

  function automatic void count_bypass();
    for (int j = 0; j < WIDTH; j++) begin
      areg_ref_t refs[NUM_SRCS+1];
      if (!exp_rn2[j].valid) begin
        continue;
      end
      refs[0] = exp_rn2[j].uop.src1;
      refs[1] = exp_rn2[j].uop.src2;
      refs[2] = exp_rn2[j].uop.src3;
      refs[3] = exp_rn2[j].uop.dst;
      for (int r = 0; r <= NUM_SRCS; r++) begin
        if (!refs[r].valid) begin
          continue;
        end
        for (int i = 0; i < j; i++) begin
          if (exp_rn2[i].valid && exp_rn2[i].tid == exp_rn2[j].tid && exp_rn2[i].uop.dst.valid
              && exp_rn2[i].uop.dst.rclass == refs[r].rclass
              && exp_rn2[i].uop.dst.areg == refs[r].areg) begin
            stat_in_group_bypass++;
          end
        end
        for (int i = 0; i < WIDTH; i++) begin
          if (last_rn2[i].valid && last_rn2[i].tid == exp_rn2[j].tid
              && last_rn2[i].uop.dst.valid && last_rn2[i].uop.dst.rclass == refs[r].rclass
              && last_rn2[i].uop.dst.areg == refs[r].areg) begin
            stat_prev_group_bypass++;
          end
        end
      end
    end
  endfunction

  // STATE CHECKS
  // The registered map must equal the model's registered map, and every
  // thread and name must have exactly one valid entry.
  task automatic check_state();
    int count[NUM_CLASSES][NUM_THREADS][ARCH_REGS];
    for (int c = 0; c < NUM_CLASSES; c++) begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        for (int a = 0; a < ARCH_REGS; a++) begin
          count[c][t][a] = 0;
        end
      end
      for (int p = 0; p < class_regs(c); p++) begin
        logic valid;
        int   owner;
        int   name;
        valid = dut_valid(c, p);
        if ($isunknown({valid, dut_owner(c, p), dut_name(c, p)})) begin
          fail($sformatf("class %0d entry %0d is unknown", c, p));
          continue;
        end
        owner = int'(dut_owner(c, p));
        name  = int'(dut_name(c, p));
        if (valid !== model.map_valid[c][p]) begin
          fail($sformatf(
               "class %0d entry %0d valid %b, model %b", c, p, valid, model.map_valid[c][p]));
        end
        if (model.map_owner[c][p] != NO_OWNER
            && (owner != model.map_owner[c][p] || name != model.map_name[c][p])) begin
          fail($sformatf(
               "class %0d entry %0d is thread %0d name %0d, model %0d name %0d",
               c,
               p,
               owner,
               name,
               model.map_owner[c][p],
               model.map_name[c][p]
               ));
        end
        if (valid) begin
          count[c][owner][name]++;
        end
      end
      for (int t = 0; t < NUM_THREADS; t++) begin
        for (int a = 0; a < ARCH_REGS; a++) begin
          if (count[c][t][a] != 1) begin
            fail($sformatf(
                 "class %0d thread %0d register %0d has %0d valid entries", c, t, a, count[c][t][a]
                 ));
          end
        end
      end
    end

    // A recovery leaves every entry of the other threads as it was, but
    // for this cycle's allocation writes.
    if (iso_pending) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        for (int p = 0; p < class_regs(c); p++) begin
          logic valid;
          int   owner;
          int   name;
          valid = dut_valid(c, p);
          owner = int'(dut_owner(c, p));
          name  = int'(dut_name(c, p));
          if (iso_check[c][p]
              && (valid != iso_valid[c][p] || owner != iso_owner[c][p]
                  || name != iso_name[c][p])) begin
            fail($sformatf(
                 "recovery changed class %0d entry %0d of thread %0d", c, p, iso_owner[c][p]));
          end
        end
      end
      iso_pending = 1'b0;
    end

    if (model.check_partition() != 0) begin
      fail("model partition broken");
    end
  endtask

  task automatic capture_isolation();
    bit any_kill;
    any_kill = 1'b0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      any_kill = any_kill || killed_now[t];
    end
    iso_pending = any_kill;
    if (!any_kill) begin
      return;
    end
    for (int c = 0; c < NUM_CLASSES; c++) begin
      for (int p = 0; p < class_regs(c); p++) begin
        iso_valid[c][p] = dut_valid(c, p);
        iso_owner[c][p] = int'(dut_owner(c, p));
        iso_name[c][p]  = int'(dut_name(c, p));
        iso_check[c][p] = !killed_now[iso_owner[c][p]];
      end
    end
    foreach (model.rn2_writes[w]) begin
      iso_check[model.rn2_writes[w].cls][model.rn2_writes[w].new_tag] = 1'b0;
      iso_check[model.rn2_writes[w].cls][model.rn2_writes[w].old_tag] = 1'b0;
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (killed_now[t]) begin
          stat_kill_beside_alloc++;
          break;
        end
      end
    end
  endtask

  // COMMIT AND RESOLUTION
  function automatic void retire();
    int budget;
    int order  [$];
    budget = WIDTH;
    for (int t = 0; t < num_threads_used; t++) begin
      order.push_back(t);
    end
    order.shuffle();
    foreach (order[o]) begin
      int t;
      t = order[o];
      if (stall_left[t] > 0) begin
        stall_left[t]--;
      end else if (chance(stall_pct)) begin
        stall_left[t] = $urandom_range(stall_cycles, stall_cycles / 2);
      end
      for (int n = 0; n < model.rob_q[t].size(); n++) begin
        if (model.rob_q[t][n].holds_ckpt && !model.rob_q[t][n].resolved
            && model.rob_q[t][n].ready_cycle <= cycle && chance(
                resolve_pct
            )) begin
          model.resolve(t, n);
        end
      end
      if (stall_left[t] == 0 && !killed_now[t] && budget > 0 && chance(commit_pct)) begin
        int done;
        done = model.commit(t, $urandom_range(budget, 1), cycle);
        budget -= done;
        stat_commits += done;
      end
    end
  endfunction

  // RESET
  task automatic apply_reset(int cycles);
    rst_n = 1'b0;
    for (int n = 0; n < cycles; n++) begin
      @(negedge clk);
      drive_idle();
      @(posedge clk);
    end
    model.reset();
    for (int i = 0; i < WIDTH; i++) begin
      exp_rn1[i]  = '0;
      exp_rn2[i]  = '0;
      exp_ds[i]   = '0;
      last_rn2[i] = '0;
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      killed_now[t]  = 1'b0;
      killed_last[t] = 1'b0;
      stall_left[t]  = 0;
    end
    iso_pending = 1'b0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      last_take[c] = 0;
    end
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // WATCHDOG
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: %0d cycles", WATCHDOG_CYCLES);
  end

  // MAIN
  initial begin
    ts_slot_t slots[WIDTH];

    errors = 0;
    cycle  = 0;
    model  = new();
    set_knobs();
    stat_min_pool[RC_INT] = INT_PREGS;
    stat_min_pool[RC_FP] = FP_PREGS;
    rst_n = 1'b0;
    drive_partition();
    drive_idle();
    apply_reset(3);

    // The first group arrives in the first cycle after reset.
    for (cycle = 0; cycle < run_cycles; cycle++) begin
      if (cycle == mid_reset) begin
        apply_reset($urandom_range(4, 1));
      end else if (cycle > 0) begin
        @(negedge clk);
      end

      check_state();
      plan_kills();
      make_group(slots);
      for (int i = 0; i < WIDTH; i++) begin
        ts_if.slot[i] = slots[i];
      end
      drive_free_pool();
      drive_restore();
      capture_isolation();
      count_bypass();
      #1;
      check_take();
      check_snapshots();
      check_ds();

      @(posedge clk);
      model.clock_edge(chance(shuffle_pct));
      last_rn2 = exp_rn2;
      exp_ds   = exp_rn2;
      exp_rn2  = exp_rn1;
      last_take = exp_take;
      last_pop_tid = exp_pop_tid;
      last_pop_rob = exp_pop_rob;
      for (int t = 0; t < NUM_THREADS; t++) begin
        killed_last[t] = killed_now[t];
      end
      retire();
    end
    @(negedge clk);
    check_state();

    $display("groups %0d slots %0d dropped %0d commits %0d starved %0d", stat_groups, stat_slots,
             stat_dropped, stat_commits, stat_starved);
    $display("destinations without a tag %0d smallest pool %0d integer %0d FP", stat_no_tag,
             stat_min_pool[RC_INT], stat_min_pool[RC_FP]);
    $display("mispredicts %0d full flushes %0d multi-thread kills %0d (most %0d) repeated %0d",
             stat_mispredicts, stat_full_flushes, stat_multi_kill, stat_most_kills,
             stat_back_to_back);
    $display("kills beside RN2 writes %0d", stat_kill_beside_alloc);
    $display("restore bits under another thread's allocation %0d", model.stat_restore_beaten);
    $display("bypass in group %0d from previous group %0d snapshots %0d", stat_in_group_bypass,
             stat_prev_group_bypass, stat_snapshots);

    if (errors != 0) begin
      $fatal(1, "TEST FAILED %s: %0d errors", test_name, errors);
    end
    $display("TEST PASSED %s", test_name);
    $finish;
  end

endmodule
