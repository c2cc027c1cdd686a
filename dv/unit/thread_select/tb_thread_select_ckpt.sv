// Unit testbench of thread select with the checkpoint store, for checkpoint ids and RN1 ids.
module tb_thread_select_ckpt;
  import kv_pkg::*;

  localparam int NT = NUM_THREADS;
  localparam int WATCHDOG_CYCLES = 20000;

  `define TB_THREAD_SELECT
  `define TB_CHECKPOINT_STORE
  `include "tb_rename_path_units.svh"
  `undef TB_THREAD_SELECT
  `undef TB_CHECKPOINT_STORE

  int errors;

  // FREE LIST LEVEL AND REGAIN
  // The level follows the driven pre-pick counts, and no recovery frees tags.
  always_comb begin
    for (int x = 1; x <= PREPICK_DEPTH; x++) begin
      u_int_fl_if.prepick_level[x] = int'(u_int_fl_if.prepick_count) >= x;
      u_fp_fl_if.prepick_level[x]  = int'(u_fp_fl_if.prepick_count) >= x;
    end
    u_int_fl_if.regain_option = '0;
    u_fp_fl_if.regain_option  = '0;
  end

  // RN2 STAND-IN
  // A group in RN1 commands its snapshot in the next cycle, as rename does.
  // The map vectors change every cycle, so every snapshot differs.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      u_ckpt_if.snap_valid <= '0;
      u_ckpt_if.snap_id <= '0;
      u_ckpt_if.snap_tid <= '0;
    end else begin
      u_ckpt_if.snap_valid <= '0;
      for (int s = 0; s < WIDTH; s++) begin
        if (u_ts_if.slot[s].valid && u_ts_if.slot[s].ckpt_valid) begin
          u_ckpt_if.snap_valid[0] <= 1'b1;
          u_ckpt_if.snap_id[0] <= u_ts_if.slot[s].ckpt;
          u_ckpt_if.snap_tid[0] <= u_ts_if.slot[s].tid;
        end
      end
    end
  end

  // DISPATCH STAND-IN
  // Dispatch keeps the allocation state of each checkpoint as thread select
  // sends it.
  alloc_state_t state_copy[CHECKPOINTS];

  always_ff @(posedge clk) begin
    for (int k = 0; k < 2; k++) begin
      if (u_ckpt_if.alloc_state_valid[k] && !u_flush_if.kill[u_ckpt_if.alloc_state_tid[k]].valid) begin
        state_copy[u_ckpt_if.alloc_state_id[k]] <= u_ckpt_if.alloc_state[k];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < INT_PREGS; p++) u_map_if.int_valid[p] <= 1'($urandom);
    for (int p = 0; p < FP_PREGS; p++) u_map_if.fp_valid[p] <= 1'($urandom);
  end

  // STIMULUS
  task automatic drive_quiet(input mode_e mode);
    u_cfg_if.mode = mode;
    u_cfg_if.active = mode_active(mode);
    u_cfg_if.policy = POLICY_RR;
    u_cfg_if.cap_int_reg = PCOUNT_W'(INT_PREGS - NUM_THREADS * ARCH_REGS);
    u_cfg_if.cap_fp_reg = PCOUNT_W'(FP_PREGS - NUM_THREADS * ARCH_REGS);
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
    u_int_fl_if.free_count = PCOUNT_W'(INT_PREGS - NUM_THREADS * ARCH_REGS);
    u_fp_fl_if.free_count = PCOUNT_W'(FP_PREGS - NUM_THREADS * ARCH_REGS);
    u_int_fl_if.prepick_count = 4'(PREPICK_DEPTH);
    u_fp_fl_if.prepick_count = 4'(PREPICK_DEPTH);
    for (int t = 0; t < NT; t++) begin
      u_credit_if.rob_tail[t] = rob_id_t'(u_cfg_if.part.rob_base[t]);
      u_credit_if.rob_free[t] = u_cfg_if.part.rob_size;
      u_credit_if.lq_tail[t] = lq_id_t'(u_cfg_if.part.lq_base[t]);
      u_credit_if.lq_free[t] = u_cfg_if.part.lq_size;
      u_credit_if.sq_tail[t] = sq_id_t'(u_cfg_if.part.sq_base[t]);
      u_credit_if.sq_free[t] = u_cfg_if.part.sq_size;
      u_credit_if.int_inflight[t] = '0;
      u_credit_if.fp_inflight[t] = '0;
      u_credit_if.int_alloc[t] = '0;
      u_credit_if.fp_alloc[t] = '0;
      u_credit_if.regain_rob[t] = '0;
      u_credit_if.regain_lq[t] = '0;
      u_credit_if.regain_sq[t] = '0;
      u_credit_if.regain_int[t] = '0;
      u_credit_if.regain_fp[t] = '0;
    end
    u_iq_a_if.regain = '0;
    u_iq_b_if.regain = '0;
    u_iq_mem_if.regain = '0;
    u_iq_fp_if.regain = '0;
    u_iq_a_if.occ = '0;
    u_iq_b_if.occ = '0;
    u_iq_mem_if.occ = '0;
    u_iq_fp_if.occ = '0;
    u_iq_a_if.free_count = IQ_COUNT_W'(INT_IQ_ENTRIES);
    u_iq_b_if.free_count = IQ_COUNT_W'(INT_IQ_ENTRIES);
    u_iq_mem_if.free_count = IQ_COUNT_W'(MEM_IQ_ENTRIES);
    u_iq_fp_if.free_count = IQ_COUNT_W'(FP_IQ_ENTRIES);
    u_commit_if.cm = '0;
    u_commit_if.old_tag = '0;
    u_commit_if.count = '0;
    u_commit_if.int_count = '0;
    u_commit_if.fp_count = '0;
    u_commit_if.load_count = '0;
    u_commit_if.store_count = '0;
    u_commit_if.head_exc = '0;
    u_commit_if.head_refetch = '0;
    u_commit_if.head_irq = '0;
    u_commit_if.head_cause = '0;
    u_commit_if.head_tval = '0;
    u_commit_if.head_pc = '0;
    for (int p = 0; p < INT_PREGS; p++) u_map_if.int_owner[p] = '0;
    for (int p = 0; p < FP_PREGS; p++) u_map_if.fp_owner[p] = '0;
    fe_count = '0;
    fe_uop = '0;
  endtask

  function automatic uop_t branch_uop();
    uop_t uop;
    uop = '0;
    uop.uclass = UC_BR;
    uop.src1 = '{valid: 1'b1, rclass: RC_INT, areg: areg_t'(5)};
    uop.needs_ckpt = 1'b1;
    return uop;
  endfunction

  task automatic step();
    @(posedge clk);
    #1;
  endtask

  task automatic do_reset(input mode_e mode);
    drive_quiet(mode);
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
  endtask

  task automatic fail(input string what);
    $error("cycle %0d: %s", cycle, what);
    errors++;
  endtask

  // CHECKPOINT IDS (TR-4)
  // One thread takes every checkpoint, one branch group a cycle. A checkpoint
  // in the middle of its allocation order then resolves correctly, and the
  // next branch group must get exactly that id, leaving every other live
  // snapshot and allocation state as it was.
  localparam int FREED = CHECKPOINTS / 2 - 3;

  task automatic checkpoint_case();
    int order[$];
    logic [INT_PREGS+FP_PREGS-1:0] snap_before[CHECKPOINTS];
    logic [$bits(alloc_state_t)-1:0] state_before[CHECKPOINTS];
    int granted;
    int freed_at;

    do_reset(MODE_SMT1);
    fe_count[0] = TAKE_W'(1);
    fe_uop[0][0] = branch_uop();
    for (int k = 0; k < 4 * CHECKPOINTS && order.size() < CHECKPOINTS; k++) begin
      #1;
      if (u_ckpt_if.alloc_valid[0]) order.push_back(int'(u_ckpt_if.alloc_id[0]));
      step();
    end
    if (order.size() != CHECKPOINTS) begin
      fail($sformatf("one thread took %0d of %0d checkpoints", order.size(), CHECKPOINTS));
      return;
    end
    for (int a = 0; a < CHECKPOINTS; a++) begin
      for (int b = a + 1; b < CHECKPOINTS; b++) begin
        if (order[a] == order[b]) fail($sformatf("checkpoint %0d granted twice", order[a]));
      end
    end

    // The pool is empty: nothing more is granted
    repeat (6) begin
      #1;
      if (u_ckpt_if.alloc_valid != '0 || fe_take[0] != '0) begin
        fail("branch group taken with every checkpoint held");
      end
      step();
    end
    if (int'(u_ckpt_if.free_count) != 0 || int'(u_ckpt_if.used[0]) != CHECKPOINTS) begin
      fail($sformatf("free %0d used %0d with every checkpoint held", u_ckpt_if.free_count,
                     u_ckpt_if.used[0]));
    end
    for (int c = 0; c < CHECKPOINTS; c++) begin
      snap_before[c]  = u_checkpoint_store.u_snap_ram.mem[c];
      state_before[c] = state_copy[c];
    end

    // Correct resolution of a middle branch
    u_flush_if.ckpt_free[0] = 1'b1;
    u_flush_if.ckpt_free_id[0] = ckpt_id_t'(order[FREED]);
    freed_at = cycle;
    step();
    u_flush_if.ckpt_free = '0;

    granted = 0;
    for (int k = 0; k < 6; k++) begin
      #1;
      if (u_ckpt_if.alloc_valid[0]) begin
        granted++;
        if (int'(u_ckpt_if.alloc_id[0]) != order[FREED]) begin
          fail($sformatf("branch group granted checkpoint %0d, freed one is %0d",
                         u_ckpt_if.alloc_id[0], order[FREED]));
        end
      end
      for (int s = 0; s < WIDTH; s++) begin
        if (u_ts_if.slot[s].valid && u_ts_if.slot[s].ckpt_valid
            && int'(u_ts_if.slot[s].ckpt) != order[FREED]) begin
          fail($sformatf("RN1 slot %0d carries checkpoint %0d, freed one is %0d", s,
                         u_ts_if.slot[s].ckpt, order[FREED]));
        end
      end
      step();
    end
    if (granted != 1) begin
      fail($sformatf("%0d branch groups granted after one checkpoint was freed", granted));
    end

    // Snapshot and state writes have landed; only the freed entry changed
    fe_count = '0;
    repeat (4) step();
    for (int c = 0; c < CHECKPOINTS; c++) begin
      if (c == order[FREED]) continue;
      if (u_checkpoint_store.u_snap_ram.mem[c] !== snap_before[c]) begin
        fail($sformatf("live snapshot %0d overwritten", c));
      end
      if (state_copy[c] !== state_before[c]) begin
        fail($sformatf("allocation state of live checkpoint %0d overwritten", c));
      end
    end
    if (u_checkpoint_store.u_snap_ram.mem[order[FREED]] === snap_before[order[FREED]]) begin
      fail($sformatf("snapshot %0d not written for the new branch group", order[FREED]));
    end
    $display("checkpoint case: %0d checkpoints held, %0d freed at cycle %0d and granted again",
             CHECKPOINTS, order[FREED], freed_at);
  endtask

  // RN1 IDS ACROSS A PARTITION WRAP
  // A thread whose tails sit just below the end of its queues takes five
  // loads and a branch. RN1 must wrap every id to the start of the thread's
  // queue with the wrap bit flipped, and the checkpoint state must hold the
  // tails after the whole group.
  function automatic int wrapped(input int base, input int size, input int idx_w, input int tail_wrap,
                                 input int offset, input int n);
    int index;
    int wrap;
    index = offset + n;
    wrap = tail_wrap;
    if (index >= size) begin
      index -= size;
      wrap ^= 1;
    end
    return (wrap << idx_w) | (base + index);
  endfunction

  task automatic wrap_case(input int thread, input int tail_wrap);
    int rob_base;
    int rob_size;
    int lq_base;
    int lq_size;
    int rob_offset;
    int lq_offset;
    int ckpt_id;
    int seen;
    alloc_state_t expected;

    do_reset(MODE_SMT4);
    rob_base = int'(u_cfg_if.part.rob_base[thread]);
    rob_size = int'(u_cfg_if.part.rob_size);
    lq_base = int'(u_cfg_if.part.lq_base[thread]);
    lq_size = int'(u_cfg_if.part.lq_size);
    rob_offset = rob_size - 3;
    lq_offset = lq_size - 2;
    u_credit_if.rob_tail[thread] = rob_id_t'((tail_wrap << ROB_IDX_W) | (rob_base + rob_offset));
    u_credit_if.lq_tail[thread] = lq_id_t'((tail_wrap << LQ_IDX_W) | (lq_base + lq_offset));
    u_credit_if.int_alloc[thread] = PCOUNT_W'((1 << PCOUNT_W) - 2);
    fe_count[thread] = TAKE_W'(WIDTH);
    for (int i = 0; i < WIDTH - 1; i++) begin
      fe_uop[thread][i] = '0;
      fe_uop[thread][i].uclass = UC_LOAD;
      fe_uop[thread][i].src1 = '{valid: 1'b1, rclass: RC_INT, areg: areg_t'(2)};
      fe_uop[thread][i].dst = '{valid: 1'b1, rclass: RC_INT, areg: areg_t'(i + 10)};
    end
    fe_uop[thread][WIDTH-1] = branch_uop();
    #1;
    if (int'(fe_take[thread]) != WIDTH) begin
      fail($sformatf("thread %0d took %0d of a full group", thread, fe_take[thread]));
      return;
    end
    step();

    // The tails move on in the RN1 cycle; RN1 must use the flopped ones. The
    // checkpoint reservation leaves thread select in this cycle.
    fe_count = '0;
    u_credit_if.rob_tail[thread] = '0;
    u_credit_if.lq_tail[thread] = '0;
    u_credit_if.int_alloc[thread] = '0;
    #1;
    if (!u_ckpt_if.alloc_valid[0]) begin
      fail($sformatf("thread %0d group reserved no checkpoint", thread));
      return;
    end
    ckpt_id = int'(u_ckpt_if.alloc_id[0]);
    seen = 0;
    for (int s = 0; s < WIDTH; s++) begin
      int rob_exp;
      int lq_exp;
      if (!u_ts_if.slot[s].valid) continue;
      seen++;
      // Rename adds the bases to these counts, and every slot but the
      // branch is a load.
      rob_exp = wrapped(rob_base, rob_size, ROB_IDX_W, tail_wrap, rob_offset, 0);
      lq_exp = wrapped(lq_base, lq_size, LQ_IDX_W, tail_wrap, lq_offset, 0);
      if (int'(u_ts_if.rob_base[thread]) != rob_exp || int'(u_ts_if.lq_base[thread]) != lq_exp
          || int'(u_ts_if.slot[s].index) != s || int'(u_ts_if.slot[s].loads) != s
          || u_ts_if.slot[s].stores != '0) begin
        fail($sformatf(
             "thread %0d slot %0d bases rob %0d lq %0d counts %0d %0d %0d, expected bases rob %0d lq %0d",
             thread, s, u_ts_if.rob_base[thread], u_ts_if.lq_base[thread], u_ts_if.slot[s].index,
             u_ts_if.slot[s].loads, u_ts_if.slot[s].stores, rob_exp, lq_exp));
      end
    end
    if (seen != WIDTH) fail($sformatf("%0d slots in RN1, expected %0d", seen, WIDTH));

    expected = '0;
    expected.rob_tail = rob_id_t'(wrapped(rob_base, rob_size, ROB_IDX_W, tail_wrap, rob_offset,
                                          WIDTH));
    expected.lq_tail = lq_id_t'(wrapped(lq_base, lq_size, LQ_IDX_W, tail_wrap, lq_offset,
                                        WIDTH - 1));
    expected.sq_tail = sq_id_t'(u_cfg_if.part.sq_base[thread]);
    expected.int_alloc = PCOUNT_W'((1 << PCOUNT_W) - 2 + WIDTH - 1);
    expected.fp_alloc = '0;

    // The allocation state follows a cycle after the reservation
    step();
    #1;
    if (!u_ckpt_if.alloc_state_valid[0] || int'(u_ckpt_if.alloc_state_id[0]) != ckpt_id
        || u_ckpt_if.alloc_state[0] !== expected) begin
      fail($sformatf("checkpoint state %p of checkpoint %0d, expected %p of %0d",
                     u_ckpt_if.alloc_state[0], u_ckpt_if.alloc_state_id[0], expected, ckpt_id));
    end
    repeat (2) step();
    if (state_copy[ckpt_id] !== expected) begin
      fail($sformatf("stored state of checkpoint %0d differs from the RN1 state", ckpt_id));
    end
  endtask

  // CHECKPOINT HELD ACROSS A LAP
  // Thread 0 takes three ALU micro-ops, a load and a branch as one group. A
  // second branch sits almost a lap later, its index three below the first
  // branch's with the other wrap bit, as when the group's older micro-ops
  // have committed and the queue has filled behind the branch. The second
  // branch's restore must leave the first branch's checkpoint held, thread 1
  // must not be granted it meanwhile, and the first branch must still hold
  // it at its own restore.
  localparam int LAP_OFFSET = 10;
  localparam int LAP_GROUP = 5;

  function automatic rob_id_t lap_rob(input int wrap, input int offset);
    return rob_id_t'((wrap << ROB_IDX_W) | (int'(u_cfg_if.part.rob_base[0]) + offset));
  endfunction

  task automatic lap_case();
    rob_id_t first_rob;
    rob_id_t branch_rob;
    rob_id_t young_rob;
    int held;
    int young;
    int granted;

    do_reset(MODE_SMT4);
    first_rob = lap_rob(0, LAP_OFFSET);
    branch_rob = lap_rob(0, LAP_OFFSET + LAP_GROUP - 1);
    young_rob = lap_rob(1, LAP_OFFSET + LAP_GROUP - 1 - 3);

    // Group ending in the first branch
    u_credit_if.rob_tail[0] = first_rob;
    fe_count[0] = TAKE_W'(LAP_GROUP);
    for (int i = 0; i < 3; i++) begin
      fe_uop[0][i] = '0;
      fe_uop[0][i].uclass = UC_ALU;
      fe_uop[0][i].src1 = '{valid: 1'b1, rclass: RC_INT, areg: areg_t'(1)};
      fe_uop[0][i].dst = '{valid: 1'b1, rclass: RC_INT, areg: areg_t'(i + 10)};
    end
    fe_uop[0][3] = '0;
    fe_uop[0][3].uclass = UC_LOAD;
    fe_uop[0][3].src1 = '{valid: 1'b1, rclass: RC_INT, areg: areg_t'(2)};
    fe_uop[0][3].dst = '{valid: 1'b1, rclass: RC_INT, areg: areg_t'(5)};
    fe_uop[0][4] = branch_uop();
    #1;
    if (int'(fe_take[0]) != LAP_GROUP) begin
      fail($sformatf("thread 0 took %0d of the branch group", fe_take[0]));
      return;
    end
    step();
    fe_count = '0;
    u_credit_if.rob_tail[0] = lap_rob(0, LAP_OFFSET + LAP_GROUP);
    #1;
    if (!u_ckpt_if.alloc_valid[0]) begin
      fail("branch group reserved no checkpoint");
      return;
    end
    held = int'(u_ckpt_if.alloc_id[0]);
    if (u_ckpt_if.alloc_rob[0] != branch_rob) begin
      fail($sformatf("reservation of checkpoint %0d names index %0h, branch is at %0h", held,
                     u_ckpt_if.alloc_rob[0], branch_rob));
    end
    repeat (4) step();

    // Second branch, a lap on
    u_credit_if.rob_tail[0] = young_rob;
    fe_count[0] = TAKE_W'(1);
    fe_uop[0] = '0;
    fe_uop[0][0] = branch_uop();
    #1;
    if (int'(fe_take[0]) != 1) begin
      fail($sformatf("thread 0 took %0d of the second branch", fe_take[0]));
      return;
    end
    step();
    fe_count = '0;
    #1;
    if (!u_ckpt_if.alloc_valid[0]) begin
      fail("second branch reserved no checkpoint");
      return;
    end
    young = int'(u_ckpt_if.alloc_id[0]);
    repeat (4) step();

    // Restore of the second branch
    u_flush_if.kill[0] = '{valid: 1'b1, all: 1'b0, rob: young_rob};
    u_flush_if.restore_ckpt[0] = 1'b1;
    u_flush_if.ckpt[0] = ckpt_id_t'(young);
    step();
    u_flush_if.kill = '0;
    u_flush_if.restore_ckpt = '0;
    u_flush_if.ckpt = '0;

    // Thread 1 takes a branch a cycle while the first branch waits
    fe_count[1] = TAKE_W'(1);
    fe_uop[1][0] = branch_uop();
    granted = 0;
    for (int k = 0; k < 2 * CHECKPOINTS; k++) begin
      #1;
      if (!u_checkpoint_store.used_q[held] || u_checkpoint_store.ckpt_tid_q[held] != tid_t'(0)) begin
        fail($sformatf("checkpoint %0d of the waiting branch released by the later restore", held));
        return;
      end
      for (int j = 0; j < int'(u_ckpt_if.offer_count); j++) begin
        if (int'(u_ckpt_if.free_id[j]) == held) begin
          fail($sformatf("checkpoint %0d of the waiting branch offered", held));
          return;
        end
      end
      for (int p = 0; p < 2; p++) begin
        if (u_ckpt_if.alloc_valid[p]) begin
          granted++;
          if (int'(u_ckpt_if.alloc_id[p]) == held) begin
            fail($sformatf("checkpoint %0d of the waiting branch granted to thread %0d", held,
                           u_ckpt_if.alloc_tid[p]));
            return;
          end
        end
      end
      step();
    end
    fe_count = '0;
    repeat (3) step();
    if (int'(u_ckpt_if.used[0]) != 1) begin
      fail($sformatf("thread 0 holds %0d checkpoints after the later restore, expected 1",
                     u_ckpt_if.used[0]));
    end
    if (granted < CHECKPOINTS / 2) begin
      fail($sformatf("thread 1 was granted only %0d checkpoints", granted));
    end

    // Restore of the first branch
    #1;
    if (!u_checkpoint_store.used_q[held] || u_checkpoint_store.ckpt_tid_q[held] != tid_t'(0)) begin
      fail($sformatf("thread 0 restores checkpoint %0d that it no longer holds", held));
    end
    u_flush_if.kill[0] = '{valid: 1'b1, all: 1'b0, rob: branch_rob};
    u_flush_if.restore_ckpt[0] = 1'b1;
    u_flush_if.ckpt[0] = ckpt_id_t'(held);
    step();
    u_flush_if.kill = '0;
    u_flush_if.restore_ckpt = '0;
    u_flush_if.ckpt = '0;
    step();
    if (int'(u_ckpt_if.used[0]) != 0) begin
      fail($sformatf("thread 0 holds %0d checkpoints after its last restore", u_ckpt_if.used[0]));
    end
    $display("lap case: checkpoint %0d held across the restore of checkpoint %0d, %0d granted to thread 1",
             held, young, granted);
  endtask

  // MAIN
  initial begin
    string test;
    errors = 0;
    rst_n = 1'b0;
    drive_quiet(MODE_SMT4);
    if (!$value$plusargs("TEST=%s", test)) test = "all";
    if (test == "all" || test == "tr4") checkpoint_case();
    if (test == "all" || test == "wrap") begin
      for (int t = 0; t < NT; t++) begin
        wrap_case(t, 0);
        wrap_case(t, 1);
      end
    end
    if (test == "all" || test == "lap") lap_case();
    if (errors != 0) $fatal(1, "tb_thread_select_ckpt: %0d errors", errors);
    $display("TEST PASSED tb_thread_select_ckpt");
    $finish;
  end

endmodule
