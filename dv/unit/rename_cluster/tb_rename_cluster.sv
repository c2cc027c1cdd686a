// Unit testbench of the rename cluster: map restore, regain and kills at the cluster's ports.
module tb_rename_cluster;
  import kv_pkg::*;

  localparam int NT = NUM_THREADS;
  localparam int WATCHDOG_CYCLES = 20000;
  localparam int CLASSES = 2;
  localparam int FREE_INT = INT_PREGS - NT * ARCH_REGS;  // free after reset
  localparam int FREE_FP = FP_PREGS - NT * ARCH_REGS;
  localparam int CAP_TAGS = 24;  // integer cap of the cap case
  localparam int STALL_CYCLES = 4;  // takes of zero that count as held
  localparam int WAIT_CYCLES = 400;  // longest wait for a case to set up
  localparam logic [XLEN-1:0] GOOD_PC = 64'h0000_1000;
  localparam logic [XLEN-1:0] WRONG_PC = 64'h8000_0000;

  // CLOCK, RESET AND WATCHDOG
  logic clk;
  logic rst_n;
  int   cycle;
  int   errors;
  int   cases;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  // DUT
  // Dispatch is the real unit, because thread select's register and
  // reorder buffer checks read its allocation counts and regains.
  kv_cfg_if u_cfg_if ();
  kv_flush_if u_flush_if ();
  kv_wb_if u_wb_if ();
  kv_credit_if u_credit_if ();
  kv_iq_if u_iq_a_if ();
  kv_iq_if u_iq_b_if ();
  kv_iq_if u_iq_mem_if ();
  kv_iq_if u_iq_fp_if ();
  kv_ckpt_if u_ckpt_if ();
  kv_commit_if u_release_if ();
  kv_ds_if u_ds_if ();
  kv_perf_if u_perf_if ();

  uop_t [NT-1:0][ WIDTH-1:0] fe_uop;
  logic [NT-1:0][TAKE_W-1:0] fe_count;
  logic [NT-1:0][TAKE_W-1:0] fe_take;

  assign u_cfg_if.part = mode_partition(u_cfg_if.mode);

  kv_rename_cluster u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .fe_uop(fe_uop),
      .fe_count(fe_count),
      .fe_take(fe_take),
      .cfg(u_cfg_if.unit),
      .flush(u_flush_if.unit),
      .wbus(u_wb_if.unit),
      .credit(u_credit_if.ts),
      .iq_a(u_iq_a_if.ts),
      .iq_b(u_iq_b_if.ts),
      .iq_mem(u_iq_mem_if.ts),
      .iq_fp(u_iq_fp_if.ts),
      .ckpt_state(u_ckpt_if.state),
      .commit(u_release_if.unit),
      .ds_out(u_ds_if.rn),
      .perf(u_perf_if.ts)
  );

  kv_dispatch u_dispatch (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(u_cfg_if.unit),
      .flush(u_flush_if.unit),
      .credit(u_credit_if.ds),
      .ckpt(u_ckpt_if.ds),
      .commit(u_release_if.unit),
      .wbus(u_wb_if.unit)
  );

  // FRONT END
  // One queue of micro-ops per thread. A redirect replaces the queue.
  uop_t fe_queue[NT][$];
  uop_t redirect_queue[NT][$];  // correct path offered after a kill
  int pc_count[NT];

  function automatic areg_ref_t reg_ref(input rclass_e rclass, input int areg);
    areg_ref_t ref_out;
    ref_out.valid  = 1'b1;
    ref_out.rclass = rclass;
    ref_out.areg   = areg_t'(areg);
    return ref_out;
  endfunction

  function automatic uop_t new_uop(input int t, input logic wrong);
    uop_t uop;
    uop = '0;
    uop.pc = (wrong ? WRONG_PC : GOOD_PC) + XLEN'(t) * 64'h0100_0000 + XLEN'(4 * pc_count[t]);
    pc_count[t]++;
    return uop;
  endfunction

  function automatic uop_t int_uop(input int t, input logic wrong);
    uop_t uop;
    uop = new_uop(t, wrong);
    uop.uclass = UC_ALU;
    uop.src1 = reg_ref(RC_INT, $urandom_range(ARCH_REGS - 1));
    if ($urandom_range(1)) uop.src2 = reg_ref(RC_INT, $urandom_range(ARCH_REGS - 1));
    uop.dst = reg_ref(RC_INT, $urandom_range(ARCH_REGS - 1, 1));
    return uop;
  endfunction

  function automatic uop_t fp_uop(input int t, input logic wrong);
    uop_t uop;
    uop = new_uop(t, wrong);
    uop.uclass = UC_FP;
    uop.src1 = reg_ref(RC_FP, $urandom_range(ARCH_REGS - 1));
    uop.src2 = reg_ref(RC_FP, $urandom_range(ARCH_REGS - 1));
    if ($urandom_range(3) == 0) uop.src3 = reg_ref(RC_FP, $urandom_range(ARCH_REGS - 1));
    uop.dst = reg_ref(RC_FP, $urandom_range(ARCH_REGS - 1));
    return uop;
  endfunction

  function automatic uop_t branch_uop(input int t, input logic wrong);
    uop_t uop;
    uop = new_uop(t, wrong);
    uop.uclass = UC_BR;
    uop.src1 = reg_ref(RC_INT, $urandom_range(ARCH_REGS - 1));
    uop.src2 = reg_ref(RC_INT, $urandom_range(ARCH_REGS - 1));
    uop.needs_ckpt = 1'b1;
    return uop;
  endfunction

  function automatic uop_t mixed_uop(input int t, input logic wrong);
    return $urandom_range(1) ? int_uop(t, wrong) : fp_uop(t, wrong);
  endfunction

  function automatic logic is_wrong(input uop_t uop);
    return uop.pc >= WRONG_PC;
  endfunction

  // MAP MODEL
  // Thread t's architectural register a of class c maps to model_map[t][c][a],
  // moved by every renamed destination seen on the dispatch interface.
  // Every checkpoint keeps the map and the live tag counts of its thread
  // after its branch. A tag is live from its rename until a restore
  // discards it, because nothing commits here.
  int model_map[NT][CLASSES][ARCH_REGS];
  int snap_map[CHECKPOINTS][CLASSES][ARCH_REGS];
  int live[NT][CLASSES];
  int snap_live[CHECKPOINTS][CLASSES];
  int killed_at[NT];  // last kill cycle of each thread
  logic branch_seen[NT];  // the branch that will mispredict is in DS
  int branch_ckpt[NT];
  rob_id_t branch_rob[NT];
  logic [XLEN-1:0] branch_pc[NT];

  function automatic logic renamed(input areg_ref_t ref_in);
    return ref_in.valid && !(ref_in.rclass == RC_INT && ref_in.areg == '0);
  endfunction

  task automatic fail(input string what);
    $error("cycle %0d: %s", cycle, what);
    errors++;
  endtask

  task automatic model_reset();
    for (int t = 0; t < NT; t++) begin
      for (int c = 0; c < CLASSES; c++) begin
        for (int a = 0; a < ARCH_REGS; a++) model_map[t][c][a] = t * ARCH_REGS + a;
        live[t][c] = 0;
      end
      killed_at[t] = -1;
      branch_seen[t] = 1'b0;
      pc_count[t] = 0;
      fe_queue[t].delete();
      redirect_queue[t].delete();
    end
  endtask

  task automatic check_source(input int s, input int t, input int n, input areg_ref_t src,
                              input ptag_t tag);
    int expected;
    if (!renamed(src)) return;
    expected = model_map[t][src.rclass][src.areg];
    if (int'(tag) != expected) begin
      fail($sformatf("slot %0d source %0d tag %0d, expected %0d", s, n, tag, expected));
    end
  endtask

  // Groups leaving RN2, in slot order
  task automatic take_dispatch();
    for (int s = 0; s < WIDTH; s++) begin
      rn_slot_t slot;
      int t;
      int rclass;
      int areg;
      slot = u_ds_if.slot[s];
      if (!slot.valid) continue;
      t = int'(slot.tid);
      if (is_wrong(slot.uop) && killed_at[t] >= 0 && cycle > killed_at[t]) begin
        fail($sformatf("killed pc %h of thread %0d left rename", slot.uop.pc, t));
        continue;
      end
      check_source(s, t, 1, slot.uop.src1, slot.psrc1);
      check_source(s, t, 2, slot.uop.src2, slot.psrc2);
      check_source(s, t, 3, slot.uop.src3, slot.psrc3);
      if (renamed(slot.uop.dst)) begin
        rclass = slot.uop.dst.rclass;
        areg   = slot.uop.dst.areg;
        if (int'(slot.pdst_old) != model_map[t][rclass][areg]) begin
          fail($sformatf(
               "slot %0d old tag %0d, expected %0d", s, slot.pdst_old, model_map[t][rclass][areg]));
        end
        model_map[t][rclass][areg] = int'(slot.pdst);
        live[t][rclass]++;
      end
      if (slot.ckpt_valid) begin
        snap_map[slot.ckpt]  = model_map[t];
        snap_live[slot.ckpt] = live[t];
        if (slot.uop.pc == branch_pc[t]) begin
          branch_seen[t] = 1'b1;
          branch_ckpt[t] = int'(slot.ckpt);
          branch_rob[t]  = slot.rob;
        end
      end
    end
  endtask

  // The map holds exactly one valid entry for every pair of thread and
  // register, and it is the model's.
  task automatic check_map();
    int found[NT][CLASSES][ARCH_REGS];
    int got;
    int want;
    for (int t = 0; t < NT; t++) begin
      for (int c = 0; c < CLASSES; c++) begin
        for (int a = 0; a < ARCH_REGS; a++) found[t][c][a] = -1;
      end
    end
    for (int p = 0; p < INT_PREGS; p++) begin
      if (u_dut.u_map_if.int_valid[p]) begin
        int t;
        int a;
        t = int'(u_dut.u_map_if.int_owner[p]);
        a = int'(u_dut.u_rename.u_int_cam.entry_name[p]);
        if (found[t][RC_INT][a] >= 0) begin
          fail($sformatf("thread %0d x%0d in tags %0d and %0d", t, a, found[t][RC_INT][a], p));
        end
        found[t][RC_INT][a] = p;
      end
    end
    for (int p = 0; p < FP_PREGS; p++) begin
      if (u_dut.u_map_if.fp_valid[p]) begin
        int t;
        int a;
        t = int'(u_dut.u_map_if.fp_owner[p]);
        a = int'(u_dut.u_rename.u_fp_cam.entry_name[p]);
        if (found[t][RC_FP][a] >= 0) begin
          fail($sformatf("thread %0d f%0d in tags %0d and %0d", t, a, found[t][RC_FP][a], p));
        end
        found[t][RC_FP][a] = p;
      end
    end
    for (int t = 0; t < NT; t++) begin
      for (int c = 0; c < CLASSES; c++) begin
        for (int a = 0; a < ARCH_REGS; a++) begin
          if (found[t][c][a] != model_map[t][c][a]) begin
            got  = found[t][c][a];
            want = model_map[t][c][a];
            fail($sformatf("thread %0d reg %0d.%0d at %0d, not %0d", t, c, a, got, want));
          end
        end
      end
    end
  endtask

  // CYCLE
  // Inputs change just after the clock edge, and outputs are sampled at the
  // falling edge. A kill requested for this cycle restores the model after
  // the groups of the cycle are taken in, and redirects the front end.
  int kill_thread;  // -1 for none
  int take_seen[NT];
  logic take_branch[NT];  // the take of the last cycle held a branch
  logic take_wrong[NT];  // and a wrong-path micro-op

  task automatic drive();
    u_flush_if.kill = '0;
    u_flush_if.restore_ckpt = '0;
    u_flush_if.ckpt = '0;
    if (kill_thread >= 0) begin
      u_flush_if.kill[kill_thread].valid = 1'b1;
      u_flush_if.kill[kill_thread].all = 1'b0;
      u_flush_if.kill[kill_thread].rob = branch_rob[kill_thread];
      u_flush_if.restore_ckpt[kill_thread] = 1'b1;
      u_flush_if.ckpt[kill_thread] = ckpt_id_t'(branch_ckpt[kill_thread]);
    end
    fe_uop = '0;
    for (int t = 0; t < NT; t++) begin
      int count;
      count = (fe_queue[t].size() < WIDTH) ? fe_queue[t].size() : WIDTH;
      fe_count[t] = TAKE_W'(count);
      for (int s = 0; s < count; s++) fe_uop[t][s] = fe_queue[t][s];
    end
  endtask

  task automatic observe();
    take_dispatch();
    check_map();
    for (int t = 0; t < NT; t++) begin
      take_seen[t]   = int'(fe_take[t]);
      take_branch[t] = 1'b0;
      take_wrong[t]  = 1'b0;
      if (take_seen[t] > int'(fe_count[t])) begin
        fail($sformatf("thread %0d take %0d above its offer %0d", t, take_seen[t], fe_count[t]));
        take_seen[t] = int'(fe_count[t]);
      end
      for (int s = 0; s < take_seen[t]; s++) begin
        if (fe_queue[t][0].needs_ckpt) take_branch[t] = 1'b1;
        if (is_wrong(fe_queue[t][0])) take_wrong[t] = 1'b1;
        void'(fe_queue[t].pop_front());
      end
    end
    if (kill_thread >= 0) begin
      int t;
      t = kill_thread;
      if (take_seen[t] != 0)
        fail($sformatf("thread %0d took %0d in its kill cycle", t, take_seen[t]));
      model_map[t] = snap_map[branch_ckpt[t]];
      live[t] = snap_live[branch_ckpt[t]];
      killed_at[t] = cycle;
      fe_queue[t] = redirect_queue[t];
    end
  endtask

  task automatic run_cycle();
    @(posedge clk);
    #1;
    drive();
    @(negedge clk);
    observe();
    kill_thread = -1;
  endtask

  // SETUP
  task automatic do_reset(input mode_e mode, input int cap_int);
    @(posedge clk);
    #1;
    rst_n = 1'b0;
    u_cfg_if.mode = MODE_SMT1;
    u_cfg_if.active = mode_active(MODE_SMT1);
    u_cfg_if.policy = POLICY_RR;
    u_cfg_if.cap_int_reg = PCOUNT_W'(cap_int);
    u_cfg_if.cap_fp_reg = PCOUNT_W'(FREE_FP);
    u_cfg_if.cap_iq[IQ_A] = IQ_COUNT_W'(INT_IQ_ENTRIES);
    u_cfg_if.cap_iq[IQ_B] = IQ_COUNT_W'(INT_IQ_ENTRIES);
    u_cfg_if.cap_iq[IQ_MEM] = IQ_COUNT_W'(MEM_IQ_ENTRIES);
    u_cfg_if.cap_iq[IQ_FP] = IQ_COUNT_W'(FP_IQ_ENTRIES);
    u_cfg_if.cap_ckpt = CKPT_COUNT_W'(CHECKPOINTS);
    u_cfg_if.drain = 1'b0;
    u_cfg_if.repartition = 1'b0;
    u_cfg_if.idle = 1'b0;
    u_flush_if.kill = '0;
    u_flush_if.restore_ckpt = '0;
    u_flush_if.ckpt = '0;
    u_flush_if.ckpt_free = '0;
    u_flush_if.ckpt_free_id = '0;
    u_wb_if.wb = '0;
    u_wb_if.ld_status = '0;
    u_wb_if.st_done = '0;
    u_wb_if.order_viol = '0;
    u_wb_if.st_drained = '0;
    u_wb_if.miss_pending = '0;
    u_iq_a_if.occ = '0;
    u_iq_b_if.occ = '0;
    u_iq_mem_if.occ = '0;
    u_iq_fp_if.occ = '0;
    u_iq_a_if.free_count = IQ_COUNT_W'(INT_IQ_ENTRIES);
    u_iq_b_if.free_count = IQ_COUNT_W'(INT_IQ_ENTRIES);
    u_iq_mem_if.free_count = IQ_COUNT_W'(MEM_IQ_ENTRIES);
    u_iq_fp_if.free_count = IQ_COUNT_W'(FP_IQ_ENTRIES);
    u_iq_a_if.regain = '0;
    u_iq_b_if.regain = '0;
    u_iq_mem_if.regain = '0;
    u_iq_fp_if.regain = '0;
    u_release_if.cm = '0;
    u_release_if.old_tag = '0;
    u_release_if.count = '0;
    u_release_if.int_count = '0;
    u_release_if.fp_count = '0;
    u_release_if.load_count = '0;
    u_release_if.store_count = '0;
    u_release_if.head_exc = '0;
    u_release_if.head_refetch = '0;
    u_release_if.head_irq = '0;
    u_release_if.head_cause = '0;
    u_release_if.head_tval = '0;
    u_release_if.head_pc = '0;
    u_release_if.head_rob = '0;
    fe_count = '0;
    fe_uop = '0;
    kill_thread = -1;
    model_reset();
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;

    // Reset puts one-thread mode in force, as the register block does, so
    // another mode is entered through a repartition
    if (mode != MODE_SMT1) begin
      u_cfg_if.repartition = 1'b1;
      @(posedge clk);
      #1;
      u_cfg_if.repartition = 1'b0;
      u_cfg_if.mode = mode;
      u_cfg_if.active = mode_active(mode);
      repeat (2) @(posedge clk);
      #1;
    end
  endtask

  // Idle cycles, then every tag that no live micro-op holds is free again
  // and every checkpoint is back in the pool.
  task automatic check_pools(input string name);
    int int_live;
    int fp_live;
    int int_free;
    int fp_free;
    for (int t = 0; t < NT; t++) fe_queue[t].delete();
    repeat (12) run_cycle();
    int_live = 0;
    fp_live  = 0;
    for (int t = 0; t < NT; t++) begin
      int_live += live[t][RC_INT];
      fp_live += live[t][RC_FP];
    end
    int_free = int'(u_dut.u_int_fl_if.free_count);
    fp_free  = int'(u_dut.u_fp_fl_if.free_count);
    if (int_free != FREE_INT - int_live) begin
      fail($sformatf("%s: %0d integer tags free, not %0d", name, int_free, FREE_INT - int_live));
    end
    if (fp_free != FREE_FP - fp_live) begin
      fail($sformatf("%s: %0d FP tags free, not %0d", name, fp_free, FREE_FP - fp_live));
    end
    if (int'(u_dut.u_ckpt_if.free_count) != CHECKPOINTS) begin
      fail($sformatf("%s: %0d checkpoints free", name, u_dut.u_ckpt_if.free_count));
    end
    for (int t = 0; t < NT; t++) begin
      if (u_dut.u_ckpt_if.used[t] != '0) begin
        fail($sformatf("%s: thread %0d holds %0d checkpoints", name, t, u_dut.u_ckpt_if.used[t]));
      end
    end
  endtask

  // Runs thread 0 down its wrong path and kills it at its branch, either
  // while a branch group of the wrong path is in RN1 (held_tags zero) or
  // once its takes have stopped for want of tags.
  // Thread 0 must take at R+2, the cycle after the kill.
  task automatic mispredict(input string name, input int held_tags);
    int waited;
    int stalled;
    int wrong_takes;
    stalled = 0;
    wrong_takes = 0;
    for (waited = 0; waited < WAIT_CYCLES; waited++) begin
      run_cycle();
      if (take_wrong[0]) wrong_takes++;
      if (fe_queue[0].size() != 0 && is_wrong(fe_queue[0][0]) && take_seen[0] == 0) begin
        stalled++;
      end else begin
        stalled = 0;
      end
      if (!branch_seen[0] || wrong_takes == 0) continue;
      if (held_tags == 0 && wrong_takes >= 6 && take_seen[0] != 0 && take_branch[0]) break;
      if (held_tags != 0 && stalled >= STALL_CYCLES) break;
    end
    if (waited == WAIT_CYCLES) begin
      fail($sformatf("%s: the case did not set up in %0d cycles", name, WAIT_CYCLES));
      return;
    end
    if (held_tags != 0 && live[0][RC_INT] < held_tags) begin
      fail($sformatf("%s: %0d tags held, expected %0d", name, live[0][RC_INT], held_tags));
    end
    for (int t = 1; t < NT; t++) begin
      if (!u_cfg_if.active[t]) continue;
      for (int k = 0; k < 2 * WIDTH; k++) fe_queue[t].push_back(fp_uop(t, 1'b0));
    end
    kill_thread = 0;
    run_cycle();
    run_cycle();
    if (take_seen[0] == 0) begin
      fail($sformatf("%s: thread 0 took nothing at R+2 with %0d offered", name, fe_count[0]));
    end
    cases++;
  endtask

  // CASES
  // Restore: thread 0 runs down a wrong path of branch groups behind its
  // branch while every other thread renames. The kill falls on a branch
  // group of thread 0 in RN1, so its tags and its checkpoint reservation
  // must come to nothing.
  task automatic restore_case();
    do_reset((NT == 4) ? MODE_SMT4 : MODE_SMT2, FREE_INT);
    repeat (2) run_cycle();
    for (int t = 0; t < NT; t++) begin
      int count;
      count = (t == 0) ? 16 : 40;
      for (int k = 0; k < count; k++) fe_queue[t].push_back(mixed_uop(t, 1'b0));
    end
    fe_queue[0].push_back(branch_uop(0, 1'b0));
    branch_pc[0] = fe_queue[0][$].pc;
    for (int k = 0; k < 20; k++) begin
      fe_queue[0].push_back(int_uop(0, 1'b1));
      fe_queue[0].push_back(fp_uop(0, 1'b1));
      fe_queue[0].push_back(branch_uop(0, 1'b1));
    end
    for (int k = 0; k < 20; k++) redirect_queue[0].push_back(mixed_uop(0, 1'b0));
    mispredict("restore", 0);
    repeat (30) run_cycle();
    check_pools("restore");
  endtask

  // Regain: thread 0 takes every free integer tag (one-thread mode) or its
  // cap behind its branch, and stops. The restore frees them, and the first
  // correct-path micro-op, which needs a tag, is taken at R+2. In the cap
  // case thread 0 also has a load miss outstanding under miss gating, so it
  // fills once the other threads have run out of micro-ops. They offer again
  // from the kill cycle, and thread 0 must still go first at R+2.
  task automatic regain_case(input string name, input mode_e mode, input int cap_int,
                             input logic gated);
    int held_tags;
    do_reset(mode, cap_int);
    if (gated) begin
      u_cfg_if.policy = POLICY_ICOUNT_GATE;
      u_wb_if.miss_pending[0] = 1'b1;
    end
    repeat (2) run_cycle();
    held_tags = (cap_int < FREE_INT) ? cap_int : FREE_INT;
    fe_queue[0].push_back(branch_uop(0, 1'b0));
    branch_pc[0] = fe_queue[0][$].pc;
    for (int k = 0; k < FREE_INT + 2 * WIDTH; k++) fe_queue[0].push_back(int_uop(0, 1'b1));
    for (int t = 1; t < NT; t++) begin
      if (!u_cfg_if.active[t]) continue;
      for (int k = 0; k < 30; k++) fe_queue[t].push_back(fp_uop(t, 1'b0));
    end
    for (int k = 0; k < 12; k++) redirect_queue[0].push_back(int_uop(0, 1'b0));
    mispredict(name, held_tags);
    repeat (20) run_cycle();
    check_pools(name);
  endtask

  // MAIN
  initial begin
    string test;
    errors = 0;
    cases  = 0;
    cycle  = 0;
    rst_n  = 1'b0;
    if (!$value$plusargs("TEST=%s", test)) test = "all";
    if (test == "all" || test == "restore") begin
      repeat (3) restore_case();
    end
    if (test == "all" || test == "regain") begin
      regain_case("regain pool", MODE_SMT1, FREE_INT, 1'b0);
      regain_case("regain cap", (NT == 4) ? MODE_SMT4 : MODE_SMT2, CAP_TAGS, 1'b1);
    end
    if (cases == 0) fail("no case ran");
    if (errors != 0) $fatal(1, "tb_rename_cluster: %0d errors", errors);
    $display("TEST PASSED tb_rename_cluster (%0d cases)", cases);
    $finish;
  end

endmodule
