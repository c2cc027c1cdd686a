// Unit testbench of the flush and trap controller.
module tb_flush_ctrl;
  import kv_pkg::*;
  import tb_kill_pkg::*;

  localparam int unsigned MAX_CYCLES = 100000;
  localparam int unsigned RANDOM_CYCLES = 40000;
  localparam int unsigned BRANCH_BUS[NUM_BRANCH_PORTS] = '{WB_P0, WB_P2};

  typedef logic [XLEN-1:0] pc_t;

  // CLOCK, RESET AND WATCHDOG
  logic clk = 1'b0;
  logic rst_n;
  int unsigned cycle = 0;
  int unsigned errors = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MAX_CYCLES) begin
      $fatal(1, "watchdog: %0d cycles", cycle);
    end
  end

  // DUT
  kv_cfg_if cfg_if ();
  assign cfg_if.part = mode_partition(cfg_if.mode);
  kv_wb_if wb_if ();
  kv_commit_if commit_if ();
  kv_flush_if flush_if ();

  pc_t       [NUM_THREADS-1:0] trap_vector;
  tmask_t                      irq;
  redirect_t [NUM_THREADS-1:0] redirect;
  trap_t     [NUM_THREADS-1:0] trap;

  kv_flush_ctrl u_flush_ctrl (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg_if.unit),
      .wbus(wb_if.unit),
      .commit(commit_if.unit),
      .trap_vector(trap_vector),
      .irq(irq),
      .flush(flush_if.ctrl),
      .redirect(redirect),
      .trap(trap)
  );

  task automatic check(input logic ok, input string what);
    if (!ok) begin
      errors++;
      $error("cycle %0d: %s", cycle, what);
    end
  endtask

  // REFERENCE MODEL
  // Holds what the controller must show in the current cycle.
  kill_t       [     NUM_THREADS-1:0] m_kill;
  logic        [     NUM_THREADS-1:0] m_restore;
  ckpt_id_t    [     NUM_THREADS-1:0] m_ckpt;
  redirect_t   [     NUM_THREADS-1:0] m_redirect;
  trap_t       [     NUM_THREADS-1:0] m_trap;
  logic        [NUM_BRANCH_PORTS-1:0] m_free;
  ckpt_id_t    [NUM_BRANCH_PORTS-1:0] m_free_id;
  int unsigned                        m_kills = 0;
  int unsigned                        m_restores = 0;
  int unsigned                        m_masked_heads = 0;  // head events in a restore cycle
  int unsigned                        m_frees = 0;
  int unsigned                        m_dropped = 0;

  task automatic model_reset();
    m_kill = '0;
    m_restore = '0;
    m_ckpt = '0;
    m_redirect = '0;
    m_trap = '0;
    m_free = '0;
    m_free_id = '0;
  endtask

  task automatic model_compare();
    check(!$isunknown(
          {
            flush_if.kill,
            flush_if.restore_ckpt,
            flush_if.ckpt,
            flush_if.ckpt_free,
            flush_if.ckpt_free_id,
            redirect,
            trap
          }
          ), "output unknown");
    for (int t = 0; t < NUM_THREADS; t++) begin
      check(flush_if.kill[t] === m_kill[t], $sformatf(
            "kill[%0d] %p, expected %p", t, flush_if.kill[t], m_kill[t]));
      check(flush_if.restore_ckpt[t] === m_restore[t], $sformatf(
            "restore_ckpt[%0d] %b, expected %b", t, flush_if.restore_ckpt[t], m_restore[t]));
      if (m_restore[t]) begin
        check(flush_if.ckpt[t] === m_ckpt[t], $sformatf(
              "ckpt[%0d] %0d, expected %0d", t, flush_if.ckpt[t], m_ckpt[t]));
      end
      check(redirect[t] === m_redirect[t], $sformatf(
            "redirect[%0d] %p, expected %p", t, redirect[t], m_redirect[t]));
      check(trap[t].valid === m_trap[t].valid, $sformatf(
            "trap[%0d].valid %b, expected %b", t, trap[t].valid, m_trap[t].valid));
      if (m_trap[t].valid) begin
        check(trap[t] === m_trap[t], $sformatf("trap[%0d] %p, expected %p", t, trap[t], m_trap[t]));
      end
    end
    for (int i = 0; i < NUM_BRANCH_PORTS; i++) begin
      check(flush_if.ckpt_free[i] === m_free[i], $sformatf(
            "ckpt_free[%0d] %b, expected %b", i, flush_if.ckpt_free[i], m_free[i]));
      if (m_free[i]) begin
        check(flush_if.ckpt_free_id[i] === m_free_id[i], $sformatf(
              "ckpt_free_id[%0d] %0d, expected %0d", i, flush_if.ckpt_free_id[i], m_free_id[i]));
      end
    end
  endtask

  // Decision on the events of one cycle, against the broadcast of that cycle.
  task automatic model_step();
    wb_t res[NUM_BRANCH_PORTS];
    logic res_taken[NUM_BRANCH_PORTS];
    logic head[NUM_THREADS];
    logic branch[NUM_THREADS];
    wb_t oldest[NUM_THREADS];

    for (int i = 0; i < NUM_BRANCH_PORTS; i++) begin
      logic present;
      res[i] = wb_if.wb[BRANCH_BUS[i]];
      present = res[i].valid && res[i].br_valid && cfg_if.active[res[i].tid];
      res_taken[i] = present && !bench_killed(m_kill[res[i].tid], res[i].rob);
      if (present && !res_taken[i]) m_dropped++;
    end

    // The reorder buffer offers an interrupt, and the irq input takes it.
    for (int t = 0; t < NUM_THREADS; t++) begin
      logic taken_irq;
      taken_irq = commit_if.head_irq[t] && irq[t];
      head[t] = cfg_if.active[t] && !m_kill[t].valid
                && (commit_if.head_exc[t] || commit_if.head_refetch[t] || taken_irq);
      if (cfg_if.active[t] && m_kill[t].valid && (commit_if.head_exc[t]
          || commit_if.head_refetch[t] || taken_irq)) begin
        m_masked_heads++;
      end
      branch[t] = 1'b0;
      oldest[t] = '0;
      for (int i = 0; i < NUM_BRANCH_PORTS; i++) begin
        if (res_taken[i] && res[i].br_mispredict && res[i].tid == tid_t'(t)) begin
          if (!branch[t] || bench_younger(oldest[t].rob, res[i].rob)) begin
            oldest[t] = res[i];
          end
          branch[t] = 1'b1;
        end
      end
    end

    for (int i = 0; i < NUM_BRANCH_PORTS; i++) begin
      int t;
      t = int'(res[i].tid);
      m_free[i] = res_taken[i] && !res[i].br_mispredict && res[i].ckpt_valid && !head[t]
                  && !(branch[t] && bench_younger(res[i].rob, oldest[t].rob));
      m_free_id[i] = res[i].ckpt;
      if (m_free[i]) m_frees++;
    end

    for (int t = 0; t < NUM_THREADS; t++) begin
      m_kill[t] = '0;
      m_restore[t] = 1'b0;
      m_ckpt[t] = '0;
      m_redirect[t] = '0;
      m_trap[t] = '0;
      if (head[t]) begin
        m_kill[t] = '{valid: 1'b1, all: 1'b1, rob: commit_if.head_rob[t]};
        m_redirect[t].valid = 1'b1;
        m_trap[t].cause = commit_if.head_cause[t];
        m_trap[t].pc = commit_if.head_pc[t];
        m_trap[t].tval = commit_if.head_tval[t];
        if (commit_if.head_exc[t]) begin
          m_redirect[t].cause = RD_TRAP;
          m_redirect[t].pc = trap_vector[t];
          m_trap[t].valid = 1'b1;
        end else if (commit_if.head_refetch[t]) begin
          m_redirect[t].cause = RD_REFETCH;
          m_redirect[t].pc = commit_if.head_pc[t];
        end else begin
          m_redirect[t].cause = RD_INTERRUPT;
          m_redirect[t].pc = trap_vector[t];
          m_trap[t].valid = 1'b1;
          m_trap[t].is_irq = 1'b1;
        end
        m_kills++;
      end else if (branch[t]) begin
        m_kill[t] = '{valid: 1'b1, all: 1'b0, rob: oldest[t].rob};
        m_restore[t] = 1'b1;
        m_ckpt[t] = oldest[t].ckpt;
        m_redirect[t] = '{valid: 1'b1, cause: RD_MISPREDICT, pc: oldest[t].br_target};
        m_kills++;
        m_restores++;
      end
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      model_reset();
    end else begin
      model_compare();
      model_step();
    end
  end

  // STIMULUS
  // Inputs change at the falling edge; registered outputs are read there too.
  task automatic clear_inputs();
    wb_if.wb = '0;
    for (int b = 0; b < NUM_WB; b++) begin
      // Buses other than the branch ports carry noise that must be ignored.
      if (b != WB_P0 && b != WB_P2) begin
        wb_if.wb[b] = wb_t'({
          $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
        });
      end
    end
    commit_if.head_exc = '0;
    commit_if.head_refetch = '0;
    commit_if.head_irq = '0;
    irq = '1;
    for (int t = 0; t < NUM_THREADS; t++) begin
      commit_if.head_cause[t] = CAUSE_W'($urandom);
      commit_if.head_tval[t] = {$urandom, $urandom};
      commit_if.head_pc[t] = {$urandom, $urandom};
      commit_if.head_rob[t] = rob_id_t'($urandom);
    end
  endtask

  function automatic wb_t resolution(input int tid, input int rob, input logic mispredict,
                                     input pc_t target, input logic ckpt_valid, input int ckpt);
    wb_t r;
    r = '0;
    r.valid = 1'b1;
    r.tid = tid_t'(tid);
    r.rob = rob_id_t'(rob);
    r.data = {$urandom, $urandom};
    r.br_valid = 1'b1;
    r.br_mispredict = mispredict;
    r.br_target = target;
    r.ckpt_valid = ckpt_valid;
    r.ckpt = ckpt_id_t'(ckpt);
    return r;
  endfunction

  task automatic next_cycle();
    @(negedge clk);
    clear_inputs();
  endtask

  // Directed checks of the current cycle's broadcast.
  task automatic expect_kill(input int t, input logic valid, input logic all, input int rob);
    check(flush_if.kill[t].valid == valid, $sformatf("directed: kill[%0d].valid", t));
    if (valid) begin
      check(flush_if.kill[t].all == all, $sformatf("directed: kill[%0d].all", t));
      if (!all) begin
        check(flush_if.kill[t].rob == rob_id_t'(rob), $sformatf(
              "directed: kill[%0d].rob %0d", t, flush_if.kill[t].rob));
      end
    end
  endtask

  task automatic expect_restore(input int t, input logic valid, input int ckpt);
    check(flush_if.restore_ckpt[t] == valid, $sformatf("directed: restore_ckpt[%0d]", t));
    if (valid) begin
      check(flush_if.ckpt[t] == ckpt_id_t'(ckpt), $sformatf("directed: ckpt[%0d]", t));
    end
  endtask

  task automatic expect_redirect(input int t, input logic valid, input redirect_e cause,
                                 input pc_t pc);
    check(redirect[t].valid == valid, $sformatf("directed: redirect[%0d].valid", t));
    if (valid) begin
      check(redirect[t].cause == cause && redirect[t].pc == pc, $sformatf(
            "directed: redirect[%0d] %p", t, redirect[t]));
    end
  endtask

  task automatic expect_trap(input int t, input logic valid, input logic is_irq, input int cause,
                             input pc_t pc, input xdata_t tval);
    check(trap[t].valid == valid, $sformatf("directed: trap[%0d].valid", t));
    if (valid) begin
      check(
          trap[t].is_irq == is_irq && trap[t].cause == CAUSE_W'(cause) && trap[t].pc == pc
            && trap[t].tval == tval,
          $sformatf("directed: trap[%0d] %p", t, trap[t]));
    end
  endtask

  task automatic expect_free(input int i, input logic valid, input int ckpt);
    check(flush_if.ckpt_free[i] == valid, $sformatf("directed: ckpt_free[%0d]", i));
    if (valid) begin
      check(flush_if.ckpt_free_id[i] == ckpt_id_t'(ckpt), $sformatf(
            "directed: ckpt_free_id[%0d] %0d", i, flush_if.ckpt_free_id[i]));
    end
  endtask

  task automatic expect_quiet();
    check(flush_if.kill == '0 && flush_if.restore_ckpt == '0 && flush_if.ckpt_free == '0,
          "directed: broadcast not quiet");
    for (int t = 0; t < NUM_THREADS; t++) begin
      check(!redirect[t].valid && !trap[t].valid, "directed: redirect or trap not quiet");
    end
  endtask

  // DIRECTED CASES
  task automatic case_mispredict();
    pc_t target;
    target = 64'h0000_0000_8000_1000;
    wb_if.wb[WB_P0] = resolution(0, 10, 1'b1, target, 1'b1, 3);
    check(flush_if.kill == '0, "directed: kill in the resolving cycle");
    next_cycle();
    expect_kill(0, 1'b1, 1'b0, 10);
    expect_restore(0, 1'b1, 3);
    expect_redirect(0, 1'b1, RD_MISPREDICT, target);
    expect_trap(0, 1'b0, 1'b0, 0, '0, '0);
    for (int t = 1; t < NUM_THREADS; t++) begin
      expect_kill(t, 1'b0, 1'b0, 0);
    end
    next_cycle();
    expect_quiet();
  endtask

  // Two mispredicts and an exception in three threads; with two threads the
  // exception shares thread 1 with the second mispredict and wins over it.
  task automatic case_three_threads();
    int exc_thread;
    pc_t exc_pc;
    xdata_t tval;
    exc_thread = (NUM_THREADS >= 3) ? 2 : 1;
    exc_pc = 64'h0000_0000_8000_2004;
    tval = 64'h0000_0000_dead_beef;
    wb_if.wb[WB_P0] = resolution(0, 40, 1'b1, 64'h100, 1'b1, 1);
    wb_if.wb[WB_P2] = resolution(1, 41, 1'b1, 64'h200, 1'b1, 2);
    commit_if.head_exc[exc_thread] = 1'b1;
    commit_if.head_cause[exc_thread] = 6'd13;
    commit_if.head_pc[exc_thread] = exc_pc;
    commit_if.head_tval[exc_thread] = tval;
    next_cycle();
    expect_kill(0, 1'b1, 1'b0, 40);
    expect_restore(0, 1'b1, 1);
    expect_redirect(0, 1'b1, RD_MISPREDICT, 64'h100);
    if (exc_thread == 2) begin
      expect_kill(1, 1'b1, 1'b0, 41);
      expect_restore(1, 1'b1, 2);
      expect_redirect(1, 1'b1, RD_MISPREDICT, 64'h200);
    end
    expect_kill(exc_thread, 1'b1, 1'b1, 0);
    expect_restore(exc_thread, 1'b0, 0);
    expect_redirect(exc_thread, 1'b1, RD_TRAP, trap_vector[exc_thread]);
    expect_trap(exc_thread, 1'b1, 1'b0, 13, exc_pc, tval);
    next_cycle();
    expect_quiet();
  endtask

  // A younger branch's restore overtaken by an older one.
  task automatic case_overtake();
    int t;
    t = NUM_THREADS - 1;
    wb_if.wb[WB_P0] = resolution(t, 20, 1'b1, 64'h300, 1'b1, 5);
    next_cycle();
    expect_kill(t, 1'b1, 1'b0, 20);
    expect_restore(t, 1'b1, 5);

    // Older branch, younger branch and a correct one inside the killed range
    wb_if.wb[WB_P2] = resolution(t, 12, 1'b1, 64'h400, 1'b1, 4);
    wb_if.wb[WB_P0] = resolution(t, 25, 1'b1, 64'h500, 1'b1, 6);
    next_cycle();
    expect_kill(t, 1'b1, 1'b0, 12);
    expect_restore(t, 1'b1, 4);
    expect_redirect(t, 1'b1, RD_MISPREDICT, 64'h400);
    wb_if.wb[WB_P0] = resolution(t, 13, 1'b0, 64'h0, 1'b1, 7);
    wb_if.wb[WB_P2] = resolution(t, 11, 1'b0, 64'h0, 1'b1, 8);
    next_cycle();
    expect_kill(t, 1'b0, 1'b0, 0);
    expect_free(0, 1'b0, 0);
    expect_free(1, 1'b1, 8);
    next_cycle();
    expect_quiet();
  endtask

  // Resolutions of a thread in its full-flush cycle are dropped.
  task automatic case_full_flush_drop();
    commit_if.head_exc[0]   = 1'b1;
    commit_if.head_cause[0] = 6'd2;
    next_cycle();
    expect_kill(0, 1'b1, 1'b1, 0);
    wb_if.wb[WB_P0] = resolution(0, 3, 1'b1, 64'h600, 1'b1, 9);
    wb_if.wb[WB_P2] = resolution(0, 2, 1'b0, 64'h0, 1'b1, 10);
    next_cycle();
    expect_quiet();
  endtask

  // A head event beats a resolution of its thread in the same cycle.
  task automatic case_head_wins();
    int  t;
    pc_t pc;
    t = (NUM_THREADS > 1) ? 1 : 0;
    pc = 64'h0000_0000_8000_3008;
    commit_if.head_refetch[t] = 1'b1;
    commit_if.head_pc[t] = pc;
    wb_if.wb[WB_P0] = resolution(t, 7, 1'b1, 64'h700, 1'b1, 11);
    wb_if.wb[WB_P2] = resolution(t, 6, 1'b0, 64'h0, 1'b1, 12);
    next_cycle();
    expect_kill(t, 1'b1, 1'b1, 0);
    expect_restore(t, 1'b0, 0);
    expect_redirect(t, 1'b1, RD_REFETCH, pc);
    expect_trap(t, 1'b0, 1'b0, 0, '0, '0);
    expect_free(0, 1'b0, 0);
    expect_free(1, 1'b0, 0);
    next_cycle();
    expect_quiet();
  endtask

  // Two mispredicts of one thread are ordered by ROB id across the wrap.
  task automatic case_same_thread_order();
    int wrapped;
    int unwrapped;
    wrapped = (1 << ROB_IDX_W) | 2;
    unwrapped = ROB_ENTRIES - 2;
    wb_if.wb[WB_P0] = resolution(0, wrapped, 1'b1, 64'h800, 1'b1, 1);
    wb_if.wb[WB_P2] = resolution(0, unwrapped, 1'b1, 64'h900, 1'b1, 2);
    next_cycle();
    expect_kill(0, 1'b1, 1'b0, unwrapped);
    expect_restore(0, 1'b1, 2);
    expect_redirect(0, 1'b1, RD_MISPREDICT, 64'h900);
    next_cycle();
    wb_if.wb[WB_P0] = resolution(0, 30, 1'b1, 64'ha00, 1'b1, 3);
    wb_if.wb[WB_P2] = resolution(0, 31, 1'b1, 64'hb00, 1'b1, 4);
    next_cycle();
    expect_kill(0, 1'b1, 1'b0, 30);
    expect_restore(0, 1'b1, 3);
    next_cycle();
    expect_quiet();
  endtask

  // Correct resolutions free their checkpoints on their own port.
  task automatic case_frees();
    int t;
    t = (NUM_THREADS > 1) ? 1 : 0;
    wb_if.wb[WB_P0] = resolution(0, 50, 1'b0, 64'h0, 1'b1, 6);
    wb_if.wb[WB_P2] = resolution(t, 51, 1'b0, 64'h0, 1'b1, 9);
    next_cycle();
    expect_free(0, 1'b1, 6);
    expect_free(1, 1'b1, 9);
    expect_kill(0, 1'b0, 1'b0, 0);

    // No checkpoint, nothing to free
    wb_if.wb[WB_P0] = resolution(0, 52, 1'b0, 64'h0, 1'b0, 1);
    next_cycle();
    expect_quiet();

    // Older correct branch beside a mispredict is freed, younger one is not
    wb_if.wb[WB_P0] = resolution(0, 60, 1'b0, 64'h0, 1'b1, 13);
    wb_if.wb[WB_P2] = resolution(0, 61, 1'b1, 64'hc00, 1'b1, 14);
    next_cycle();
    expect_free(0, 1'b1, 13);
    expect_kill(0, 1'b1, 1'b0, 61);
    next_cycle();
    wb_if.wb[WB_P0] = resolution(0, 71, 1'b0, 64'h0, 1'b1, 13);
    wb_if.wb[WB_P2] = resolution(0, 70, 1'b1, 64'hd00, 1'b1, 14);
    next_cycle();
    expect_free(0, 1'b0, 0);
    expect_kill(0, 1'b1, 1'b0, 70);
    next_cycle();
    expect_quiet();
  endtask

  task automatic case_interrupt();
    int t;
    pc_t pc;
    xdata_t tval;
    t = NUM_THREADS - 1;
    pc = 64'h0000_0000_8000_4000;
    tval = 64'h0;
    commit_if.head_irq[t] = 1'b1;
    commit_if.head_cause[t] = 6'd7;
    commit_if.head_pc[t] = pc;
    commit_if.head_tval[t] = tval;
    irq[t] = 1'b0;
    next_cycle();
    expect_quiet();
    commit_if.head_irq[t] = 1'b1;
    commit_if.head_cause[t] = 6'd7;
    commit_if.head_pc[t] = pc;
    commit_if.head_tval[t] = tval;
    next_cycle();
    expect_kill(t, 1'b1, 1'b1, 0);
    expect_redirect(t, 1'b1, RD_INTERRUPT, trap_vector[t]);
    expect_trap(t, 1'b1, 1'b1, 7, pc, tval);
    next_cycle();
    expect_quiet();
  endtask

  task automatic case_refetch();
    pc_t pc;
    pc = 64'h0000_0000_8000_5010;
    commit_if.head_refetch[0] = 1'b1;
    commit_if.head_pc[0] = pc;
    next_cycle();
    expect_kill(0, 1'b1, 1'b1, 0);
    expect_restore(0, 1'b0, 0);
    expect_redirect(0, 1'b1, RD_REFETCH, pc);
    expect_trap(0, 1'b0, 1'b0, 0, '0, '0);
    next_cycle();
    expect_quiet();
  endtask

  // Events of a thread that the mode leaves inactive are ignored. The checker
  // forbids them, so assertions pause for this one cycle.
  task automatic case_inactive();
    if (NUM_THREADS < 2) return;
    cfg_if.active = tmask_t'(1);
    $assertoff;
    wb_if.wb[WB_P0] = resolution(1, 9, 1'b1, 64'hf00, 1'b1, 3);
    wb_if.wb[WB_P2] = resolution(1, 8, 1'b0, 64'h0, 1'b1, 4);
    commit_if.head_exc[1] = 1'b1;
    next_cycle();
    $asserton;
    expect_quiet();
    cfg_if.active = '1;
    next_cycle();
  endtask

  // Directed access in the first cycle after a reset.
  task automatic case_reset();
    rst_n = 1'b0;
    wb_if.wb[WB_P0] = resolution(0, 5, 1'b1, 64'he00, 1'b1, 2);
    next_cycle();
    next_cycle();
    expect_quiet();
    rst_n = 1'b1;
    wb_if.wb[WB_P0] = resolution(0, 5, 1'b1, 64'he00, 1'b1, 2);
    next_cycle();
    expect_kill(0, 1'b1, 1'b0, 5);
    expect_restore(0, 1'b1, 2);
    next_cycle();
  endtask

  // RANDOM TRAFFIC
  rob_id_t base[NUM_THREADS];

  task automatic drive_random(input int unsigned mispredict_pct, input int unsigned head_pct);
    int unsigned used_ckpt;
    int          t;
    used_ckpt = CHECKPOINTS;
    for (int i = 0; i < NUM_BRANCH_PORTS; i++) begin
      if ($urandom_range(0, 99) < 60) begin
        int unsigned ckpt;
        logic mispredict;
        t = $urandom_range(0, NUM_THREADS - 1);
        if (!cfg_if.active[t]) continue;
        ckpt = $urandom_range(0, CHECKPOINTS - 1);
        if (ckpt == used_ckpt) ckpt = (ckpt + 1) % CHECKPOINTS;
        used_ckpt = ckpt;
        mispredict = $urandom_range(0, 99) < mispredict_pct;
        wb_if.wb[BRANCH_BUS[i]] = resolution(
            t,
            int'(base[t]) + $urandom_range(
                0, 40
            ),
            mispredict,
            {
              $urandom, $urandom
            },
            mispredict || ($urandom_range(
                0, 3
            ) != 0),
            ckpt
        );
        wb_if.wb[BRANCH_BUS[i]].exc_valid = 1'($urandom_range(0, 1));
      end
    end
    for (t = 0; t < NUM_THREADS; t++) begin
      // The reorder buffer reports its head in a restore cycle too, and the
      // controller must ignore it there.
      if (cfg_if.active[t] && $urandom_range(0, 99) < head_pct) begin
        unique case ($urandom_range(
            0, 2
        ))
          0: commit_if.head_exc[t] = 1'b1;
          1: commit_if.head_refetch[t] = 1'b1;
          default: commit_if.head_irq[t] = 1'b1;
        endcase
      end
      irq[t] = $urandom_range(0, 3) != 0;
      base[t] = base[t] + rob_id_t'($urandom_range(0, 3));
    end
  endtask

  task automatic random_phase(input int unsigned cycles);
    for (int n = 0; n < cycles; n++) begin
      if ($urandom_range(0, 999) == 0) begin
        tmask_t mask;
        mask = tmask_t'($urandom) | tmask_t'(1);
        cfg_if.active = mask;
      end
      if ($urandom_range(0, 99) == 0) begin
        for (int t = 0; t < NUM_THREADS; t++) trap_vector[t] = {$urandom, $urandom};
      end
      drive_random(($urandom_range(0, 3) == 0) ? 70 : 25, ($urandom_range(0, 3) == 0) ? 20 : 3);
      rst_n = $urandom_range(0, 2999) != 0;
      next_cycle();
    end
    rst_n = 1'b1;
  endtask

  // MAIN
  initial begin
    rst_n = 1'b0;
    cfg_if.active = '1;
    cfg_if.mode = MODE_SMT4;
    for (int t = 0; t < NUM_THREADS; t++) begin
      trap_vector[t] = 64'h0000_0000_8000_0000 + 64'(t) * 64'h100;
      base[t] = rob_id_t'($urandom);
    end
    wb_if.wb = 'x;
    commit_if.head_exc = 'x;
    commit_if.head_refetch = 'x;
    commit_if.head_irq = 'x;
    irq = 'x;
    @(negedge clk);
    @(negedge clk);
    clear_inputs();
    next_cycle();
    rst_n = 1'b1;
    next_cycle();
    expect_quiet();

    case_mispredict();
    case_three_threads();
    case_overtake();
    case_full_flush_drop();
    case_head_wins();
    case_same_thread_order();
    case_frees();
    case_interrupt();
    case_refetch();
    case_inactive();
    case_reset();
    random_phase(RANDOM_CYCLES);
    next_cycle();

    check(m_restores > 1000 && m_frees > 1000 && m_dropped > 100 && m_kills > 2000
          && m_masked_heads > 100, $sformatf(
          "random traffic too thin: %0d restores, %0d frees, %0d dropped, %0d kills, %0d masked heads",
          m_restores,
          m_frees,
          m_dropped,
          m_kills,
          m_masked_heads
          ));
    if (errors != 0) begin
      $fatal(1, "%0d errors", errors);
    end
    $display("TEST PASSED flush_ctrl");
    $finish;
  end

endmodule
