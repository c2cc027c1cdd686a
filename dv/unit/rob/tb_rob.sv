module tb_rob;
  import kv_pkg::*;
  import rob_model_pkg::*;

  localparam int unsigned MAX_CYCLES = 200000;
  localparam int unsigned MAX_ERRORS = 20;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  // DUT
  kv_cfg_if cfg_if ();
  assign cfg_if.part = mode_partition(cfg_if.mode);
  kv_flush_if flush_if ();
  kv_ds_if ds_if ();
  kv_wb_if wb_if ();
  kv_commit_if commit_if ();

  tmask_t                              irq;
  commit_t     [            WIDTH-1:0] cm_report;
  st_release_t [NUM_STORE_RELEASE-1:0] st_release;
  logic                                idle;

  kv_rob u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg_if.unit),
      .flush(flush_if.unit),
      .ds_in(ds_if.ds),
      .wbus(wb_if.unit),
      .irq(irq),
      .commit(commit_if.rob),
      .cm_report(cm_report),
      .st_release(st_release),
      .idle(idle)
  );

  // TEST STATE
  rob_model model;
  string test_name;
  string report_name;
  int errors;
  int cycles;
  mode_e mode;

  kill_t [NUM_THREADS-1:0] kill_next;
  tmask_t irq_level;
  logic repartition_now;
  logic [XLEN-1:0] pc_next[NUM_THREADS];
  int first_count[NUM_THREADS];
  int killed_completions;

  // Stimulus staged for the next cycle
  rn_slot_t ds_stage[$];
  wb_t [NUM_WB-1:0] wb_stage;
  st_done_t st_done_stage;
  order_viol_t viol_stage;

  // Knobs
  bit verbose;
  bit random_on;
  bit auto_flush;
  bit drain_on;
  int ds_rate;  // percent of cycles with a group
  int complete_rate;  // percent per ready micro-op and cycle
  int exc_rate;  // per mille of completions
  int ds_exc_rate;  // per mille of slots
  int mispredict_rate;  // percent of branches
  int viol_rate;  // per mille of cycles
  int irq_rate;  // per mille of cycles and threads

  // WATCHDOG
  initial begin
    repeat (MAX_CYCLES) @(posedge clk);
    $error("watchdog: %0d cycles", MAX_CYCLES);
    $fatal(1, "TEST FAILED %s", report_name);
  end

  // DRIVE
  task automatic drive(input cycle_in_t in);
    cfg_if.mode = mode;
    cfg_if.active = in.active;
    cfg_if.policy = POLICY_RR;
    cfg_if.cap_int_reg = '0;
    cfg_if.cap_fp_reg = '0;
    cfg_if.cap_iq = '0;
    cfg_if.cap_ckpt = '0;
    cfg_if.drain = 1'b0;
    cfg_if.repartition = in.repartition;
    flush_if.kill = in.kill;
    flush_if.restore_ckpt = '0;
    flush_if.ckpt = '0;
    flush_if.ckpt_free = '0;
    flush_if.ckpt_free_id = '0;
    ds_if.slot = in.slot;
    wb_if.wb = in.wb;
    wb_if.ld_status = '0;
    wb_if.st_done = in.st_done;
    wb_if.order_viol = in.order_viol;
    wb_if.st_drained = in.st_drained;
    wb_if.miss_pending = '0;
    irq = in.irq;
  endtask

  function automatic logic [255:0] noise();
    return {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
  endfunction

  task automatic drive_noise();
    cycle_in_t         in;
    logic      [255:0] raw;
    in = '{default: '0};
    for (int t = 0; t < NUM_THREADS; t++) begin
      raw = noise();
      in.kill[t] = raw[$bits(kill_t)-1:0];
    end
    raw = noise();
    in.irq = raw[NUM_THREADS-1:0];
    in.active = raw[2*NUM_THREADS-1:NUM_THREADS];
    for (int i = 0; i < WIDTH; i++) begin
      raw = noise();
      in.slot[i] = raw[$bits(rn_slot_t)-1:0];
    end
    for (int b = 0; b < NUM_WB; b++) begin
      raw = noise();
      in.wb[b] = raw[$bits(wb_t)-1:0];
    end
    raw = noise();
    in.st_done = raw[$bits(st_done_t)-1:0];
    in.order_viol = raw[$bits(st_done_t)+$bits(order_viol_t)-1:$bits(st_done_t)];
    in.st_drained = '1;
    drive(in);
  endtask

  // CHECK
  function automatic void fail(input string what);
    errors++;
    $error("cycle %0d: %s", cycles, what);
    if (errors >= MAX_ERRORS) $fatal(1, "TEST FAILED %s", report_name);
  endfunction

  // The commit report and the store releases leave one cycle after the commit.
  commit_t     [            WIDTH-1:0] last_cm;
  st_release_t [NUM_STORE_RELEASE-1:0] last_release;
  logic                                 last_idle;  // idle leaves through a register

  function automatic void check(input cycle_out_t exp);
    for (int i = 0; i < WIDTH; i++) begin
      if (commit_if.cm[i] !== exp.cm[i]) begin
        fail($sformatf("cm[%0d] is %p, expected %p", i, commit_if.cm[i], exp.cm[i]));
      end
      if (cm_report[i] !== last_cm[i]) fail($sformatf("cm_report[%0d] differs", i));
      if (commit_if.old_tag[i] !== exp.old_tag[i]) begin
        fail($sformatf("old_tag[%0d] is %0d, expected %0d", i, commit_if.old_tag[i], exp.old_tag[i]
             ));
      end
    end
    if (commit_if.count !== exp.count) fail("commit count");
    if (commit_if.int_count !== exp.int_count) fail("integer destination count");
    if (commit_if.fp_count !== exp.fp_count) fail("FP destination count");
    if (commit_if.load_count !== exp.load_count) fail("load count");
    if (commit_if.store_count !== exp.store_count) fail("store count");
    if (commit_if.head_exc !== exp.head_exc) begin
      fail($sformatf("head_exc is %b, expected %b", commit_if.head_exc, exp.head_exc));
    end
    if (commit_if.head_refetch !== exp.head_refetch) begin
      fail($sformatf("head_refetch is %b, expected %b", commit_if.head_refetch, exp.head_refetch));
    end
    if (commit_if.head_irq !== exp.head_irq) begin
      fail($sformatf("head_irq is %b, expected %b", commit_if.head_irq, exp.head_irq));
    end
    if (commit_if.head_cause !== exp.head_cause) fail("head cause");
    if (commit_if.head_tval !== exp.head_tval) fail("head tval");
    if (commit_if.head_pc !== exp.head_pc) fail("head pc");
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (model.q[t].size() != 0 && commit_if.head_rob[t] !== model.q[t][0].id) begin
        fail($sformatf("head_rob[%0d] is %h, expected %h", t, commit_if.head_rob[t],
                       model.q[t][0].id));
      end
    end
    if (st_release !== last_release) begin
      fail($sformatf("st_release is %p, expected %p", st_release, last_release));
    end
    if (idle !== last_idle) fail($sformatf("idle is %b, expected %b", idle, last_idle));
    last_cm = exp.cm;
    last_release = exp.st_release;
    last_idle = exp.idle;
    check_counts();
  endfunction

  // Counts of the unit against a recount of the model's entries
  function automatic void check_counts();
    int released;
    released = 0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      released += model.released[t];
      if (int'(u_dut.occupancy[t]) != model.q[t].size()) begin
        fail($sformatf("thread %0d holds %0d entries, model %0d", t, u_dut.occupancy[t],
                       model.q[t].size()));
      end
    end
    if (int'(u_dut.outstanding_d) != released) begin
      fail($sformatf("%0d stores released and not drained, model %0d", u_dut.outstanding_d,
                     released));
    end
  endfunction

  // STIMULUS HELPERS
  function automatic rn_slot_t make_slot(input int t, input uclass_e uclass, input bit exc = 0,
                                         input logic [CAUSE_W-1:0] cause = '0);
    rn_slot_t         s;
    logic     [255:0] raw;
    raw = noise();
    s = raw[$bits(rn_slot_t)-1:0];
    s.valid = 1'b1;
    s.tid = tid_t'(t);
    s.uop.pc = pc_next[t];
    pc_next[t] += 4;
    s.uop.uclass = uclass;
    s.uop.exc_valid = exc;
    s.uop.exc_cause = exc ? cause : '0;
    if (exc || uclass inside {UC_NONE, UC_STORE, UC_BR}) begin
      s.uop.dst.valid = 1'b0;
    end
    s.uop.dst.rclass = (uclass inside {UC_FP, UC_FDIV, UC_I2F}) ? RC_FP : s.uop.dst.rclass;
    return s;
  endfunction

  function automatic void stage(input int t, input uclass_e uclass, input bit exc = 0,
                                input logic [CAUSE_W-1:0] cause = '0);
    ds_stage.push_back(make_slot(t, uclass, exc, cause));
  endfunction

  function automatic bit present(input int t, input int k);
    if (k < model.q[t].size()) return 1;
    fail($sformatf("test script names entry %0d of thread %0d, which is not in flight", k, t));
    return 0;
  endfunction

  function automatic rob_id_t id_of(input int t, input int k);
    if (!present(t, k)) return '0;
    return model.q[t][k].id;
  endfunction

  // A writeback of entry k of thread t on a bus.
  function automatic void stage_wb(input int bus, input int t, input int k, input bit exc = 0,
                                   input bit mispredict = 0,
                                   input logic [CAUSE_W-1:0] cause = 6'd5);
    wb_t          w;
    logic [255:0] raw;
    if (!present(t, k)) return;
    if (wb_stage[bus].valid) fail($sformatf("test script uses bus %0d twice", bus));
    raw = noise();
    w = raw[$bits(wb_t)-1:0];
    w.valid = 1'b1;
    w.tid = tid_t'(t);
    w.rob = model.q[t][k].id;
    w.exc_valid = exc;
    w.exc_cause = exc ? cause : '0;
    w.exc_tval = exc ? xdata_t'({$urandom, $urandom}) : '0;
    w.br_valid = model.q[t][k].slot.uop.uclass == UC_BR;
    w.br_mispredict = w.br_valid && mispredict;
    wb_stage[bus] = w;
    model.q[t][k].sent = 1;
  endfunction

  function automatic void stage_st_done(input int t, input int k, input bit exc = 0,
                                        input logic [CAUSE_W-1:0] cause = 6'd7);
    if (!present(t, k)) return;
    st_done_stage.valid = 1'b1;
    st_done_stage.tid = tid_t'(t);
    st_done_stage.rob = model.q[t][k].id;
    st_done_stage.exc_valid = exc;
    st_done_stage.exc_cause = exc ? cause : '0;
    st_done_stage.exc_tval = exc ? xdata_t'({$urandom, $urandom}) : '0;
    model.q[t][k].sent = 1;
  endfunction

  function automatic void stage_viol(input int t, input int k);
    if (!present(t, k)) return;
    viol_stage.valid = 1'b1;
    viol_stage.tid   = tid_t'(t);
    viol_stage.rob   = model.q[t][k].id;
  endfunction

  // Completion of entry k on a bus its class can use.
  function automatic bit stage_any(input int t, input int k, input bit exc, input bit mispredict);
    uclass_e uclass;
    int      choices[$];
    if (!present(t, k)) return 0;
    uclass = model.q[t][k].slot.uop.uclass;
    if (uclass == UC_STORE) begin
      if (st_done_stage.valid) return 0;
      stage_st_done(t, k, exc);
      return 1;
    end
    case (uclass)
      UC_BR: choices = '{WB_P0, WB_P2};
      UC_LOAD: choices = '{WB_LD0, WB_LD1, WB_LATE_INT, WB_LATE_FP};
      UC_MUL, UC_I2F: choices = '{WB_P1};
      UC_DIV: choices = '{WB_LATE_INT};
      UC_FP: choices = '{WB_FP0, WB_FP1};
      UC_FDIV: choices = '{WB_LATE_FP};
      default: choices = '{WB_P0, WB_P1, WB_P2, WB_P3};
    endcase
    choices.shuffle();
    foreach (choices[i]) begin
      if (!wb_stage[choices[i]].valid) begin
        stage_wb(choices[i], t, k, exc, mispredict, CAUSE_W'($urandom_range(0, 23)));
        return 1;
      end
    end
    return 0;
  endfunction

  // RANDOM STIMULUS
  function automatic uclass_e random_class();
    int pick;
    pick = $urandom_range(0, 99);
    if (pick < 34) return UC_ALU;
    if (pick < 46) return UC_BR;
    if (pick < 64) return UC_LOAD;
    if (pick < 76) return UC_STORE;
    if (pick < 81) return UC_MUL;
    if (pick < 88) return UC_FP;
    if (pick < 90) return UC_DIV;
    if (pick < 92) return UC_FDIV;
    if (pick < 95) return UC_I2F;
    return UC_NONE;
  endfunction

  function automatic void random_stimulus();
    tmask_t active;
    int     threads[$];
    active = mode_active(mode);

    // dispatch
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (active[t]) threads.push_back(t);
    end
    threads.shuffle();
    if (ds_stage.size() == 0 && $urandom_range(0, 99) < ds_rate) begin
      int room;
      room = WIDTH;
      for (int j = 0; j < 2 && j < threads.size(); j++) begin
        int t;
        int n;
        t = threads[j];
        n = $urandom_range(0, room);
        if (n > model.free_space(t)) n = model.free_space(t);
        for (int i = 0; i < n; i++) begin
          bit exc;
          exc = $urandom_range(0, 999) < ds_exc_rate;
          stage(t, random_class(), exc, CAUSE_W'($urandom_range(0, 15)));
        end
        room -= n;
      end
    end

    // memory-order violation, for a load with an older store not yet complete
    if ($urandom_range(0, 999) < viol_rate) begin
      int t;
      t = threads[0];
      for (int k = 0; k < model.q[t].size(); k++) begin
        if (model.q[t][k].slot.uop.uclass == UC_STORE && !model.q[t][k].sent) begin
          for (int j = k + 1; j < model.q[t].size(); j++) begin
            if (rob_model::is_load(model.q[t][j].slot) && !model.q[t][j].viol) begin
              stage_viol(t, j);
              break;
            end
          end
          break;
        end
      end
    end

    // completions
    begin
      int candidates[$];
      for (int t = 0; t < NUM_THREADS; t++) begin
        for (int k = 0; k < model.q[t].size(); k++) begin
          if (!model.q[t][k].sent) candidates.push_back(t * 1024 + k);
        end
      end
      candidates.shuffle();
      foreach (candidates[c]) begin
        int t;
        int k;
        bit exc;
        bit mispredict;
        t = candidates[c] / 1024;
        k = candidates[c] % 1024;
        if ($urandom_range(0, 99) >= complete_rate) continue;
        exc = $urandom_range(0, 999) < exc_rate;
        mispredict = $urandom_range(0, 99) < mispredict_rate;
        void'(stage_any(t, k, exc, mispredict));
      end
    end

    // interrupts
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (active[t] && !irq_level[t] && $urandom_range(0, 999) < irq_rate) irq_level[t] = 1'b1;
    end
  endfunction

  // FLUSH CONTROLLER STAND-IN
  // A head event kills the whole thread in the next cycle, otherwise the
  // oldest mispredict of the cycle that is not itself killed.
  function automatic void plan_kills(input cycle_in_t in, input cycle_out_t exp);
    for (int t = 0; t < NUM_THREADS; t++) begin
      kill_next[t] = '0;
      if (exp.head_exc[t] || exp.head_refetch[t] || exp.irq_taken[t]) begin
        kill_next[t].valid = 1'b1;
        kill_next[t].all   = 1'b1;
      end else begin
        for (int b = 0; b < NUM_WB; b++) begin
          if ((b == WB_P0 || b == WB_P2) && in.wb[b].valid && in.wb[b].tid == tid_t'(t)
              && in.wb[b].br_valid && in.wb[b].br_mispredict
              && !model.killed(
                  in.kill[t], in.wb[b].rob
              ) && (!kill_next[t].valid || model.younger(
                  kill_next[t].rob, in.wb[b].rob
              ))) begin
            kill_next[t].valid = 1'b1;
            kill_next[t].rob   = in.wb[b].rob;
          end
        end
      end
      if (exp.irq_taken[t]) irq_level[t] = 1'b0;
    end
  endfunction

  // ONE CYCLE
  task automatic step();
    cycle_in_t  in;
    cycle_out_t exp;
    int         ahead[NUM_THREADS];

    @(negedge clk);
    in = '{default: '0};
    in.kill = kill_next;
    kill_next = '0;
    in.irq = irq_level;
    in.active = mode_active(mode);
    in.repartition = repartition_now;
    if (random_on) random_stimulus();

    foreach (ahead[t]) ahead[t] = 0;
    for (int i = 0; i < WIDTH && ds_stage.size() != 0; i++) begin
      rn_slot_t s;
      s = ds_stage.pop_front();
      s.rob = model.advance(int'(s.tid), model.tail[s.tid], ahead[s.tid]);
      ahead[s.tid]++;
      in.slot[i] = s;
    end
    ds_stage.delete();

    in.wb = wb_stage;
    in.st_done = st_done_stage;
    in.order_viol = viol_stage;
    wb_stage = '0;
    st_done_stage = '0;
    viol_stage = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      int n;
      n = drain_on ? $urandom_range(0, 2) : 0;
      if (n > model.released[t]) n = model.released[t];
      in.st_drained[t] = 2'(n);
    end
    for (int b = 0; b < NUM_WB; b++) begin
      if (in.wb[b].valid && model.killed(in.kill[in.wb[b].tid], in.wb[b].rob)) begin
        killed_completions++;
      end
    end

    drive(in);
    #1;
    if (verbose) begin
      $display("cycle %0d kill %p irq %b slots %0d/%0d/%0d/%0d/%0d/%0d", cycles, in.kill, in.irq,
               in.slot[0].valid, in.slot[1].valid, in.slot[2].valid, in.slot[3].valid,
               in.slot[4].valid, in.slot[5].valid);
      for (int t = 0; t < NUM_THREADS; t++) begin
        $display("  thread %0d model %0d entries head %h tail %h, unit occupancy %0d", t,
                 model.q[t].size(), model.head[t], model.tail[t], u_dut.occupancy[t]);
      end
    end
    model.evaluate(in, exp);
    check(exp);
    if (exp.cm[0].valid) first_count[exp.cm[0].tid]++;
    if (auto_flush) plan_kills(in, exp);
    model.update(in, exp);
    cycles++;
  endtask

  task automatic run(input int n);
    repeat (n) step();
  endtask

  // Completes everything in flight and waits until the engine is idle.
  task automatic settle(input int limit = 2000);
    bit saved;
    int waited;
    saved = random_on;
    random_on = 0;
    waited = 0;
    while (!model.empty()) begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        for (int k = 0; k < model.q[t].size(); k++) begin
          if (!model.q[t][k].sent) void'(stage_any(t, k, 0, 0));
        end
      end
      step();
      waited++;
      if (waited > limit) begin
        fail("engine did not drain");
        break;
      end
    end
    random_on = saved;
  endtask

  task automatic change_mode(input mode_e next);
    bit saved;
    settle();
    saved = random_on;
    random_on = 0;
    repartition_now = 1'b1;
    step();
    repartition_now = 1'b0;
    mode = next;
    model.mode = next;
    model.repoint();
    // Dispatch writes nothing while the partition decode settles, as in the
    // engine, where the first group after a drain is written later still.
    run(2);
    random_on = saved;
  endtask

  task automatic do_reset(input int length);
    rst_n = 1'b0;
    repeat (length) begin
      @(negedge clk);
      drive_noise();
    end
    @(negedge clk);
    mode = MODE_SMT1;
    begin
      cycle_in_t in;
      in = '{default: '0};
      drive(in);
    end
    rst_n = 1'b1;
    model.mode = MODE_SMT1;
    model.reset();
    last_cm = '0;
    last_release = '0;
    last_idle = 1'b1;
    kill_next = '0;
    irq_level = '0;
    ds_stage.delete();
    wb_stage = '0;
    st_done_stage = '0;
    viol_stage = '0;
  endtask

  function automatic void expect_seen(input string what, input int count);
    if (count == 0) fail($sformatf("scenario not reached: %s", what));
  endfunction

  function automatic mode_e wide_mode();
    return (NUM_THREADS >= 4) ? MODE_SMT4 : MODE_SMT2;
  endfunction

  function automatic void quiet();
    random_on = 0;
    auto_flush = 1;
    drain_on = 1;
    ds_rate = 0;
    complete_rate = 0;
    exc_rate = 0;
    ds_exc_rate = 0;
    mispredict_rate = 0;
    viol_rate = 0;
    irq_rate = 0;
  endfunction

  function automatic void busy();
    random_on = 1;
    ds_rate = 80;
    complete_rate = 30;
    exc_rate = 4;
    ds_exc_rate = 3;
    mispredict_rate = 8;
    viol_rate = 20;
    irq_rate = 2;
  endfunction

  // TESTS
  // Width and thread pick: full groups in every thread, completed in random
  // order, then mixed traffic with most micro-ops completing early.
  task automatic test_pick();
    change_mode(wide_mode());
    for (int round = 0; round < 40; round++) begin
      tmask_t active;
      active = mode_active(mode);
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (active[t]) begin
          for (int i = 0; i < WIDTH; i++) stage(t, (i == 3) ? UC_STORE : UC_ALU);
          step();
        end
      end
      random_on = 1;
      ds_rate = 0;
      complete_rate = 60;
      run(6);
      random_on = 0;
    end
    settle();
    busy();
    exc_rate = 0;
    ds_exc_rate = 0;
    mispredict_rate = 2;
    viol_rate = 0;
    irq_rate = 0;
    complete_rate = 70;
    ds_rate = 100;
    run(3000);
    settle();
    expect_seen("six commits in one cycle", model.cov_six);
    expect_seen("two threads in one cycle", model.cov_two_threads);
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (mode_active(mode) [t]) expect_seen($sformatf("thread %0d first", t), first_count[t]);
    end
  endtask

  // Stop rules, each with older micro-ops committing in the same cycle.
  task automatic test_stops();
    quiet();
    change_mode(MODE_SMT1);

    // exception reported by a writeback, third in a six-wide window
    for (int i = 0; i < WIDTH; i++) stage(0, (i == 2) ? UC_LOAD : UC_ALU);
    step();
    stage_wb(WB_LD0, 0, 2, 1, 0, 6'd5);
    step();
    for (int k = 0; k < WIDTH; k++) if (k != 2) void'(stage_any(0, k, 0, 0));
    run(6);
    settle();

    // exception found at dispatch
    stage(0, UC_ALU);
    stage(0, UC_ALU);
    stage(0, UC_ALU, 1, 6'd2);
    stage(0, UC_ALU);
    step();
    for (int k = 0; k < 4; k++) if (k != 2) void'(stage_any(0, k, 0, 0));
    run(6);
    settle();

    // micro-op not done in the middle
    for (int i = 0; i < WIDTH; i++) stage(0, UC_ALU);
    step();
    for (int k = 0; k < WIDTH; k++) if (k != 3) void'(stage_any(0, k, 0, 0));
    run(3);
    void'(stage_any(0, 0, 0, 0));
    run(3);
    settle();

    // memory-order violation of a load behind a store
    stage(0, UC_ALU);
    stage(0, UC_STORE);
    stage(0, UC_LOAD);
    stage(0, UC_ALU);
    step();
    stage_viol(0, 2);
    void'(stage_any(0, 0, 0, 0));
    void'(stage_any(0, 3, 0, 0));
    step();
    stage_st_done(0, 1);
    stage_wb(WB_LD1, 0, 2);
    run(6);
    settle();

    // mispredicted branch with done micro-ops behind it and the kill held back
    auto_flush = 0;
    stage(0, UC_ALU);
    stage(0, UC_BR);
    stage(0, UC_ALU);
    stage(0, UC_STORE);
    step();
    begin
      rob_id_t branch;
      branch = id_of(0, 1);
      stage_wb(WB_P2, 0, 1, 0, 1);
      void'(stage_any(0, 0, 0, 0));
      void'(stage_any(0, 2, 0, 0));
      stage_st_done(0, 3);
      step();
      step();
      kill_next[0] = '{valid: 1'b1, all: 1'b0, rob: branch};
      step();
    end
    auto_flush = 1;
    run(4);
    settle();

    // interrupt with done micro-ops at the head, requested while they
    // complete, because the request reaches the take a cycle later
    stage(0, UC_ALU);
    stage(0, UC_ALU);
    step();
    void'(stage_any(0, 0, 0, 0));
    void'(stage_any(0, 1, 0, 0));
    irq_level[0] = 1'b1;
    step();
    run(4);
    settle();

    // interrupt raised while an exception of the head is still in flight
    stage(0, UC_LOAD);
    stage(0, UC_ALU);
    step();
    stage_wb(WB_LD1, 0, 0, 1, 0, 6'd4);
    void'(stage_any(0, 1, 0, 0));
    step();
    irq_level[0] = 1'b1;
    run(4);
    irq_level[0] = 1'b0;
    settle();

    // exception on a store completion, then on a late load
    stage(0, UC_STORE);
    stage(0, UC_ALU);
    step();
    void'(stage_any(0, 1, 0, 0));
    stage_st_done(0, 0, 1, 6'd7);
    run(6);
    settle();
    stage(0, UC_ALU);
    stage(0, UC_LOAD);
    step();
    void'(stage_any(0, 0, 0, 0));
    stage_wb(WB_LATE_FP, 0, 1, 1, 0, 6'd13);
    run(6);
    settle();

    expect_seen("stop at an exception", model.cov_stop[STOP_FAULT]);
    expect_seen("stop at a violation", model.cov_stop[STOP_VIOL]);
    expect_seen("stop at a micro-op not done", model.cov_stop[STOP_NOT_DONE]);
    expect_seen("stop after a mispredict", model.cov_mispredict_done_behind);
    expect_seen("interrupt at a committable head", model.cov_irq_block);
    expect_seen("head exception", model.cov_head_exc);
    expect_seen("head refetch", model.cov_head_refetch);
    expect_seen("head interrupt", model.cov_head_irq);
  endtask

  // Second store of the cycle, within one thread and across two.
  task automatic test_stores();
    quiet();
    change_mode(MODE_SMT2);

    stage(0, UC_STORE);
    stage(0, UC_ALU);
    stage(0, UC_STORE);
    stage(0, UC_ALU);
    stage(0, UC_STORE);
    step();
    for (int k = 0; k < 5; k++) void'(stage_any(0, k, 0, 0));
    run(4);
    settle();

    for (int round = 0; round < 8; round++) begin
      stage(0, UC_STORE);
      stage(0, UC_STORE);
      stage(0, UC_ALU);
      stage(1, UC_ALU);
      stage(1, UC_STORE);
      stage(1, UC_ALU);
      step();
      for (int k = 0; k < 3; k++) begin
        void'(stage_any(0, k, 0, 0));
        void'(stage_any(1, k, 0, 0));
      end
      step();
      for (int k = 0; k < 3; k++) begin
        void'(stage_any(0, k, 0, 0));
        void'(stage_any(1, k, 0, 0));
      end
      run(5);
      settle();
    end

    busy();
    ds_exc_rate = 0;
    exc_rate = 0;
    irq_rate = 0;
    complete_rate = 60;
    run(2000);
    settle();
    expect_seen("stop at the second store", model.cov_stop[STOP_STORE]);
    expect_seen("store limit across threads", model.cov_store_cross);
  endtask

  // A mispredicted branch done at the head in its restore cycle, with done
  // wrong-path micro-ops and a store behind it.
  task automatic test_dr2();
    quiet();
    change_mode(MODE_SMT2);
    for (int round = 0; round < 6; round++) begin
      stage(0, UC_LOAD);
      stage(0, UC_BR);
      stage(0, UC_ALU);
      stage(0, UC_STORE);
      stage(0, UC_ALU);
      stage(1, UC_ALU);
      step();
      stage_wb(WB_LATE_INT, 0, 0);
      void'(stage_any(1, 0, 0, 0));
      step();
      void'(stage_any(0, 2, 0, 0));
      void'(stage_any(0, 3, 0, 0));
      void'(stage_any(0, 4, 0, 0));
      run(3);
      stage_wb((round % 2 == 0) ? WB_P0 : WB_P2, 0, 0, 0, 1);
      run(4);
      settle();
    end
    expect_seen("commit held in a restore cycle", model.cov_restore_block);
  endtask

  // Completions in the killed range during the kill cycle, then new
  // micro-ops dispatched into the same entries.
  task automatic test_dr3();
    quiet();
    change_mode(wide_mode());
    for (int round = 0; round < 6; round++) begin
      int t;
      t = round % 2;
      stage(t, UC_BR);
      stage(t, UC_ALU);
      stage(t, UC_LOAD);
      stage(t, UC_STORE);
      stage(t, UC_ALU);
      stage(t, UC_BR);
      step();
      stage_wb(WB_P0, t, 0, 0, 1);
      step();
      stage_wb(WB_P1, t, 1);
      stage_wb(WB_LD0, t, 2, 1, 0, 6'd13);
      stage_st_done(t, 3, 1, 6'd6);
      stage_viol(t, 2);
      stage_wb(WB_P2, t, 5, 0, 1);
      stage(t, UC_ALU);
      step();
      stage(t, UC_ALU);
      stage(t, UC_LOAD, 1, 6'd2);
      stage(t, UC_STORE);
      step();
      run(6);
      void'(stage_any(t, 0, 0, 0));
      run(4);
      settle();
    end
    expect_seen("completion of a killed entry in the kill cycle", killed_completions);
    expect_seen("head exception", model.cov_head_exc);
  endtask

  // Random traffic in every mode, with repartitions between them.
  task automatic test_modes();
    mode_e order[$];
    if (NUM_THREADS >= 4) order = '{MODE_SMT4, MODE_SMT2, MODE_SMT1, MODE_SMT4, MODE_SMT1};
    else order = '{MODE_SMT2, MODE_SMT1, MODE_SMT2};
    foreach (order[i]) begin
      int earlier[NUM_THREADS];
      quiet();
      change_mode(order[i]);
      foreach (earlier[t]) earlier[t] = first_count[t];
      busy();
      run(1500);
      settle();
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (mode_active(order[i]) [t]) begin
          expect_seen($sformatf("mode %s thread %0d commits", order[i].name(), t),
                      first_count[t] - earlier[t]);
        end
      end
    end
  endtask

  // Long random traffic with every event, and a reset in the middle of it.
  task automatic test_random();
    quiet();
    change_mode(wide_mode());
    busy();
    run(4000);
    do_reset(3);
    quiet();
    change_mode(wide_mode());
    busy();
    run(4000);
    settle();
    expect_seen("head exception", model.cov_head_exc);
    expect_seen("head refetch", model.cov_head_refetch);
    expect_seen("head interrupt", model.cov_head_irq);
    expect_seen("six commits in one cycle", model.cov_six);
  endtask

  // Interrupts raised often while exceptions are reported, so that an
  // interrupt meets a head whose exception is still in the event flops.
  task automatic test_irq_pending();
    quiet();
    change_mode(wide_mode());
    busy();
    exc_rate = 30;
    irq_rate = 300;
    run(4000);
    settle();
    expect_seen("interrupt held by a reported exception", model.cov_irq_pending);
    expect_seen("head interrupt", model.cov_head_irq);
  endtask

  // MAIN
  initial begin
    model = new();
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "rob_random";
    if (!$value$plusargs("NAME=%s", report_name)) report_name = test_name;
    verbose = $test$plusargs("VERBOSE");
    errors = 0;
    cycles = 0;
    killed_completions = 0;
    repartition_now = 1'b0;
    foreach (pc_next[t]) pc_next[t] = XLEN'(64'h8000_0000 + 64'h0100_0000 * t);
    foreach (first_count[t]) first_count[t] = 0;
    quiet();
    do_reset(5);

    case (test_name)
      "rob_pick": test_pick();
      "rob_stops": test_stops();
      "rob_stores": test_stores();
      "rob_dr2": test_dr2();
      "rob_dr3": test_dr3();
      "rob_modes": test_modes();
      "rob_random": test_random();
      "rob_irq_pending": test_irq_pending();
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    if (errors == 0) begin
      $display("TEST PASSED %s", report_name);
      $finish;
    end
    $fatal(1, "TEST FAILED %s", report_name);
  end

endmodule
