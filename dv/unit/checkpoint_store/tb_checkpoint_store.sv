module tb_checkpoint_store;
  import kv_pkg::*;

  localparam int PART = ROB_ENTRIES / NUM_THREADS;  // thread queue in the widest mode
  localparam int RESET_MAPPED = NUM_THREADS * ARCH_REGS;
  localparam int WATCHDOG_CYCLES = 200000;
  localparam int SNAP_DELAY = 2;  // TS to the RN2 snapshot command
  localparam int OFFER_W = $clog2(CKPT_OFFERS + 1);

  localparam int KILL_NONE = 0;
  localparam int KILL_CKPT = 1;
  localparam int KILL_FULL = 2;

  `define TB_CHECKPOINT_STORE
  `include "tb_rename_path_units.svh"
  `undef TB_CHECKPOINT_STORE

  // MODEL STATE
  // Map vectors as the map holds them at the start of the cycle
  logic     [INT_PREGS-1:0] int_valid_m;
  tid_t     [INT_PREGS-1:0] int_owner_m;
  logic     [FP_PREGS-1:0]  fp_valid_m;
  tid_t     [FP_PREGS-1:0]  fp_owner_m;
  logic     [INT_PREGS-1:0] int_committed_m;
  logic     [FP_PREGS-1:0]  fp_committed_m;

  // Checkpoints
  bit                       ck_used[CHECKPOINTS];
  int                       ck_tid[CHECKPOINTS];
  int                       ck_seq[CHECKPOINTS];  // program position of the branch

  // Grants of thread select, sent to the store from its flops a cycle later
  int                       grant_id[$];
  int                       grant_tid[$];
  int                       grant_seq[$];
  int                       rn1_id[$];  // grants arriving in this cycle
  int                       rn1_tid[$];
  int                       rn1_seq[$];

  // Offers and regain
  int                       offers_last[$];  // offers seen in the last cycle, in order
  int                       arrived_last[$];  // ids whose reservation arrived in the last cycle
  int                       granted_last;  // grants of the last cycle
  bit                       killed_last[NUM_THREADS];
  int                       freed_last[NUM_THREADS];  // checkpoints a kill of the last cycle freed
  int                       freed_now[NUM_THREADS];
  bit                       restored_last[NUM_THREADS];  // the kill was a checkpoint restore
  int                       late_last;  // freed by a kill compare, offered a cycle later
  bit                       ck_snapped[CHECKPOINTS];
  int                       ck_snap_cycle[CHECKPOINTS];
  logic     [INT_PREGS-1:0] ck_int[CHECKPOINTS];
  logic     [FP_PREGS-1:0]  ck_fp[CHECKPOINTS];

  // Reservations in the rename pipeline
  int                       pend_id[$];
  int                       pend_tid[$];
  int                       pend_cycle[$];

  // A dropped copy must leave its entry as it was, which only the array shows.
  int                       drop_id[$];
  logic     [INT_PREGS+FP_PREGS-1:0] drop_data[$];

  int                       next_seq[NUM_THREADS];
  int                       errors;
  int                       now;

  // Requests for the next cycle
  int                       req_kill[NUM_THREADS];
  int                       req_kill_id[NUM_THREADS];
  int                       req_free[$];
  int                       req_alloc[$];
  int                       req_commits;
  int                       req_churn;
  ptag_t                    req_commit_new[$];  // directed commits, used before random ones
  ptag_t                    req_commit_old[$];
  rclass_e                  req_commit_class[$];

  // Event counts
  int                       n_ckpt_restores;
  int                       n_full_flushes;
  int                       n_dual_restores;
  int                       n_mixed_cycles;
  int                       n_younger_freed;
  int                       n_resolves;
  int                       n_allocs;
  int                       n_dropped_snaps;
  int                       n_dr5_freed;
  int                       n_flush_commits;
  int                       n_dropped_allocs;
  int                       n_regains;
  int                       n_full_regains;

  function automatic void fail(input string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
  endfunction

  function automatic rob_id_t seq_rob(int t, int seq);
    rob_id_t rob;
    rob = rob_id_t'(t * PART + (seq % PART));
    rob[ROB_IDX_W] = ((seq / PART) % 2) != 0;
    return rob;
  endfunction

  function automatic int free_total();
    int n;
    n = 0;
    for (int c = 0; c < CHECKPOINTS; c++) begin
      n += ck_used[c] ? 0 : 1;
    end
    return n;
  endfunction

  function automatic int held(int t);
    int n;
    n = 0;
    for (int c = 0; c < CHECKPOINTS; c++) begin
      n += (ck_used[c] && ck_tid[c] == t) ? 1 : 0;
    end
    return n;
  endfunction

  function automatic int oldest_seq(int t);
    int s;
    s = next_seq[t];
    for (int c = 0; c < CHECKPOINTS; c++) begin
      if (ck_used[c] && ck_tid[c] == t && ck_seq[c] < s) begin
        s = ck_seq[c];
      end
    end
    return s;
  endfunction

  function automatic bit resolvable(int c);
    return ck_used[c] && ck_snapped[c] && ck_snap_cycle[c] < now;
  endfunction

  // RESET
  task automatic drive_idle();
    u_cfg_if.mode = MODE_SMT4;
    u_cfg_if.active = '1;
    u_cfg_if.policy = POLICY_RR;
    u_cfg_if.cap_int_reg = '0;
    u_cfg_if.cap_fp_reg = '0;
    u_cfg_if.cap_iq = '0;
    u_cfg_if.cap_ckpt = '0;
    u_cfg_if.drain = 1'b0;
    u_cfg_if.repartition = 1'b0;
    u_flush_if.kill = '0;
    u_flush_if.restore_ckpt = '0;
    u_flush_if.ckpt = '0;
    u_flush_if.ckpt_free = '0;
    u_flush_if.ckpt_free_id = '0;
    u_ckpt_if.alloc_valid = '0;
    u_ckpt_if.alloc_id = '0;
    u_ckpt_if.alloc_tid = '0;
    u_ckpt_if.alloc_rob = '0;
    u_ckpt_if.snap_valid = '0;
    u_ckpt_if.snap_id = '0;
    u_ckpt_if.snap_tid = '0;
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
  endtask

  task automatic randomize_inputs();
    for (int b = 0; b < $bits(u_flush_if.kill); b++) begin
      u_flush_if.kill[b/$bits(kill_t)][b%$bits(kill_t)] = 1'($urandom);
    end
    u_flush_if.restore_ckpt = NUM_THREADS'($urandom);
    u_flush_if.ckpt = (NUM_THREADS * CKPT_W)'($urandom);
    u_flush_if.ckpt_free = NUM_BRANCH_PORTS'($urandom);
    u_ckpt_if.alloc_valid = 2'($urandom);
    u_ckpt_if.alloc_id = (2 * CKPT_W)'($urandom);
    u_ckpt_if.alloc_tid = (2 * TID_W)'($urandom);
    u_ckpt_if.snap_valid = 2'($urandom);
    u_ckpt_if.snap_id = (2 * CKPT_W)'($urandom);
    for (int b = 0; b < $bits(u_commit_if.cm); b++) begin
      u_commit_if.cm[b/$bits(commit_t)][b%$bits(commit_t)] = 1'($urandom);
    end
    for (int b = 0; b < $bits(u_commit_if.old_tag); b++) begin
      u_commit_if.old_tag[b/PTAG_W][b%PTAG_W] = 1'($urandom);
    end
  endtask

  task automatic model_reset();
    grant_id.delete();
    grant_tid.delete();
    grant_seq.delete();
    offers_last.delete();
    arrived_last.delete();
    granted_last = 0;
    late_last = 0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      killed_last[t] = 1'b0;
      restored_last[t] = 1'b0;
      freed_last[t]  = 0;
    end
    for (int p = 0; p < INT_PREGS; p++) begin
      int_valid_m[p] = p < RESET_MAPPED;
      int_owner_m[p] = (p < RESET_MAPPED) ? tid_t'(p / ARCH_REGS) : tid_t'($urandom);
      int_committed_m[p] = p < RESET_MAPPED;
    end
    for (int p = 0; p < FP_PREGS; p++) begin
      fp_valid_m[p] = p < RESET_MAPPED;
      fp_owner_m[p] = (p < RESET_MAPPED) ? tid_t'(p / ARCH_REGS) : tid_t'($urandom);
      fp_committed_m[p] = p < RESET_MAPPED;
    end
    for (int c = 0; c < CHECKPOINTS; c++) begin
      ck_used[c] = 1'b0;
      ck_snapped[c] = 1'b0;
    end
    pend_id.delete();
    pend_tid.delete();
    pend_cycle.delete();
    drop_id.delete();
    drop_data.delete();
    for (int t = 0; t < NUM_THREADS; t++) begin
      next_seq[t] = $urandom_range(2 * PART - 1, 0);
      req_kill[t] = KILL_NONE;
    end
    req_free.delete();
    req_alloc.delete();
    req_commits = 0;
    req_churn = 0;
    req_commit_new.delete();
    req_commit_old.delete();
    req_commit_class.delete();
  endtask

  // Reset is held for several cycles with random values on every input.
  task automatic reset_dut();
    @(negedge clk);
    rst_n = 1'b0;
    for (int n = 0; n < 4; n++) begin
      randomize_inputs();
      @(negedge clk);
    end
    drive_idle();
    model_reset();
    rst_n = 1'b1;
  endtask

  // REGISTERED OUTPUTS
  // Offers stay in order until their reservation arrives. No more than the
  // free ids are offered, less those freed by a kill compare in the last
  // cycle, and the refill brings at least two more than the kept offers. A restore of the last cycle sets the
  // thread's regain, a regain needs a checkpoint freed by the thread's kill,
  // and each regain of the two threads that thread select can serve has an
  // offer left after the ids granted in the last cycle.
  function automatic bit arriving(int c);
    foreach (grant_id[k]) begin
      if (grant_id[k] == c) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  task automatic check_registered();
    int free_n;
    int count;
    int kept[$];
    int regains;
    free_n = free_total();
    if ($isunknown(u_ckpt_if.free_count) || $isunknown(u_ckpt_if.used) ||
        $isunknown(u_ckpt_if.free_id) || $isunknown(u_ckpt_if.offer_count) ||
        $isunknown(u_ckpt_if.regain)) begin
      fail("unknown value on free_count, used, free_id, offer_count or regain");
      return;
    end
    if (int'(u_ckpt_if.free_count) != free_n) begin
      fail($sformatf("free_count %0d, model %0d", u_ckpt_if.free_count, free_n));
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (int'(u_ckpt_if.used[t]) != held(t)) begin
        fail($sformatf("used[%0d] %0d, model %0d", t, u_ckpt_if.used[t], held(t)));
      end
    end

    count = int'(u_ckpt_if.offer_count);
    for (int j = 0; j < count && j < CKPT_OFFERS; j++) begin
      if (ck_used[u_ckpt_if.free_id[j]]) begin
        fail($sformatf("free_id[%0d] %0d is in use", j, u_ckpt_if.free_id[j]));
      end
      for (int i = 0; i < j; i++) begin
        if (u_ckpt_if.free_id[i] == u_ckpt_if.free_id[j]) begin
          fail($sformatf("free_id[%0d] and free_id[%0d] are both %0d", i, j, u_ckpt_if.free_id[j]));
        end
      end
    end
    foreach (offers_last[j]) begin
      bit gone;
      gone = 1'b0;
      foreach (arrived_last[k]) begin
        gone |= arrived_last[k] == offers_last[j];
      end
      if (!gone) begin
        kept.push_back(offers_last[j]);
      end
    end
    // The table refill brings at least two ids when it has them.
    begin
      int most;
      int least;
      most  = (free_n - late_last < CKPT_OFFERS) ? free_n - late_last : CKPT_OFFERS;
      least = (kept.size() + 2 < most) ? kept.size() + 2 : most;
      if (count > most || count < least) begin
        fail($sformatf("offer_count %0d with %0d free (%0d freed by a kill compare), %0d kept",
                       count, free_n, late_last, kept.size()));
      end
    end
    foreach (kept[j]) begin
      if (j >= count || int'(u_ckpt_if.free_id[j]) != kept[j]) begin
        fail($sformatf("offer %0d of the last cycle is not at position %0d", kept[j], j));
      end
    end
    offers_last.delete();
    for (int j = 0; j < count && j < CKPT_OFFERS; j++) begin
      offers_last.push_back(int'(u_ckpt_if.free_id[j]));
    end

    regains = 0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      if ((restored_last[t] && !u_ckpt_if.regain[t]) ||
          (u_ckpt_if.regain[t] && (!killed_last[t] || freed_last[t] == 0))) begin
        fail($sformatf("regain[%0d] %b, killed %b (restore %b) with %0d checkpoints freed", t,
                       u_ckpt_if.regain[t], killed_last[t], restored_last[t], freed_last[t]));
      end
      if (u_ckpt_if.regain[t]) begin
        regains++;
        n_regains++;
      end
    end
    // Thread select serves two threads a cycle, one checkpoint each.
    if (regains > 2) begin
      regains = 2;
    end
    if (regains > count - granted_last) begin
      fail($sformatf("%0d regains with %0d offers and %0d granted in the last cycle", regains,
                     count, granted_last));
    end
  endtask

  // ONE CYCLE
  task automatic run_cycle();
    logic [NUM_THREADS-1:0]   killed;
    logic [INT_PREGS-1:0]     int_mask_x;
    logic [INT_PREGS-1:0]     int_value_x;
    logic [FP_PREGS-1:0]      fp_mask_x;
    logic [FP_PREGS-1:0]      fp_value_x;
    logic [INT_PREGS-1:0]     int_written;
    logic [FP_PREGS-1:0]      fp_written;
    int                       restores;
    int                       fulls;
    ptag_t                    new_tags[$];
    ptag_t                    old_tags[$];
    rclass_e                  classes[$];

    check_registered();
    while (drop_id.size() > 0) begin
      if (u_checkpoint_store.u_snap_ram.mem[drop_id[0]] !== drop_data[0]) begin
        fail($sformatf("snapshot %0d written by a copy of a killed thread", drop_id[0]));
      end
      void'(drop_id.pop_front());
      void'(drop_data.pop_front());
    end
    drive_idle();
    u_map_if.int_valid = int_valid_m;
    u_map_if.int_owner = int_owner_m;
    u_map_if.fp_valid = fp_valid_m;
    u_map_if.fp_owner = fp_owner_m;

    // Kills
    killed = '0;
    restores = 0;
    fulls = 0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      freed_now[t] = 0;
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (req_kill[t] == KILL_CKPT) begin
        int c;
        c = req_kill_id[t];
        killed[t] = 1'b1;
        restores++;
        u_flush_if.kill[t].valid = 1'b1;
        u_flush_if.kill[t].rob = seq_rob(t, ck_seq[c]);
        u_flush_if.restore_ckpt[t] = 1'b1;
        u_flush_if.ckpt[t] = ckpt_id_t'(c);
      end else if (req_kill[t] == KILL_FULL) begin
        killed[t] = 1'b1;
        fulls++;
        u_flush_if.kill[t].valid = 1'b1;
        u_flush_if.kill[t].all = 1'b1;
        u_flush_if.kill[t].rob = rob_id_t'($urandom);
        u_flush_if.ckpt[t] = ckpt_id_t'($urandom);
      end
    end

    // Correct resolutions
    for (int i = 0; i < req_free.size() && i < NUM_BRANCH_PORTS; i++) begin
      u_flush_if.ckpt_free[i] = 1'b1;
      u_flush_if.ckpt_free_id[i] = ckpt_id_t'(req_free[i]);
    end

    // Reservations granted in the last cycle, from thread select's flops
    rn1_id = grant_id;
    rn1_tid = grant_tid;
    rn1_seq = grant_seq;
    foreach (rn1_id[k]) begin
      u_ckpt_if.alloc_valid[k] = 1'b1;
      u_ckpt_if.alloc_id[k] = ckpt_id_t'(rn1_id[k]);
      u_ckpt_if.alloc_tid[k] = tid_t'(rn1_tid[k]);
      u_ckpt_if.alloc_rob[k] = seq_rob(rn1_tid[k], rn1_seq[k]);
    end

    // Grants in TS on offered ids, skipping those granted in the last cycle
    grant_id.delete();
    grant_tid.delete();
    grant_seq.delete();
    for (int j = 0; j < int'(u_ckpt_if.offer_count) && grant_id.size() < req_alloc.size(); j++)
    begin
      int c;
      bit skip;
      c = int'(u_ckpt_if.free_id[j]);
      skip = 1'b0;
      foreach (rn1_id[k]) begin
        skip |= rn1_id[k] == c;
      end
      if (!skip) begin
        int t;
        t = req_alloc[grant_id.size()];
        grant_id.push_back(c);
        grant_tid.push_back(t);
        grant_seq.push_back(next_seq[t]);
        next_seq[t] += $urandom_range(3, 1);
      end
    end
    if (grant_id.size() != req_alloc.size()) begin
      fail("testbench: fewer offered ids than grants");
    end

    // Snapshot commands from RN2
    begin
      int k;
      k = 0;
      for (int i = 0; i < pend_id.size(); i++) begin
        if (now - pend_cycle[i] == SNAP_DELAY) begin
          u_ckpt_if.snap_valid[k] = 1'b1;
          u_ckpt_if.snap_id[k] = ckpt_id_t'(pend_id[i]);
          u_ckpt_if.snap_tid[k] = tid_t'(pend_tid[i]);
          k++;
        end
      end
    end

    // Commits
    while (req_commit_new.size() > 0 && new_tags.size() < WIDTH) begin
      u_commit_if.cm[new_tags.size()].valid = 1'b1;
      u_commit_if.cm[new_tags.size()].dst_valid = 1'b1;
      u_commit_if.cm[new_tags.size()].dst_class = req_commit_class[0];
      u_commit_if.cm[new_tags.size()].dst_tag = req_commit_new[0];
      u_commit_if.old_tag[new_tags.size()] = req_commit_old[0];
      new_tags.push_back(req_commit_new.pop_front());
      old_tags.push_back(req_commit_old.pop_front());
      classes.push_back(req_commit_class.pop_front());
    end
    for (int i = new_tags.size(); i < req_commits && i < WIDTH; i++) begin
      rclass_e cls;
      int limit;
      ptag_t new_tag;
      ptag_t old_tag;
      bit ok;
      cls = rclass_e'($urandom_range(1, 0));
      limit = (cls == RC_INT) ? INT_PREGS : FP_PREGS;
      ok = 1'b0;
      for (int tries = 0; tries < 20 && !ok; tries++) begin
        new_tag = ptag_t'($urandom_range(limit - 1, 0));
        old_tag = ptag_t'($urandom_range(limit - 1, 0));
        ok = new_tag != old_tag;
        for (int j = 0; j < new_tags.size(); j++) begin
          if (classes[j] == cls && (new_tags[j] == new_tag || old_tags[j] == new_tag ||
                                    old_tags[j] == old_tag)) begin
            ok = 1'b0;
          end
        end
      end
      // Now and then a younger slot releases the tag an older slot committed.
      if (ok && new_tags.size() > 0 && $urandom_range(7, 0) == 0 &&
          classes[new_tags.size()-1] == cls) begin
        old_tag = new_tags[new_tags.size()-1];
        for (int j = 0; j < old_tags.size(); j++) begin
          if (classes[j] == cls && old_tags[j] == old_tag) begin
            ok = 1'b0;
          end
        end
      end
      if (!ok) begin
        continue;
      end
      u_commit_if.cm[new_tags.size()].valid = 1'b1;
      u_commit_if.cm[new_tags.size()].dst_valid = 1'b1;
      u_commit_if.cm[new_tags.size()].dst_class = cls;
      u_commit_if.cm[new_tags.size()].dst_tag = new_tag;
      u_commit_if.old_tag[new_tags.size()] = old_tag;
      new_tags.push_back(new_tag);
      old_tags.push_back(old_tag);
      classes.push_back(cls);
    end
    // A slot without a destination carries tags that must be ignored.
    if (new_tags.size() < WIDTH && $urandom_range(1, 0) == 1) begin
      u_commit_if.cm[new_tags.size()].valid = 1'b1;
      u_commit_if.cm[new_tags.size()].dst_valid = 1'b0;
      u_commit_if.cm[new_tags.size()].dst_tag = ptag_t'($urandom);
      u_commit_if.old_tag[new_tags.size()] = ptag_t'($urandom);
    end

    // Committed vector, slot by slot. The commit interface is the registered
    // one, and a full flush of the same cycle restores the vector after it.
    for (int i = 0; i < new_tags.size(); i++) begin
      if (classes[i] == RC_INT) begin
        int_committed_m[new_tags[i]] = 1'b1;
        int_committed_m[old_tags[i]] = 1'b0;
      end else begin
        fp_committed_m[new_tags[i]] = 1'b1;
        fp_committed_m[old_tags[i]] = 1'b0;
      end
    end

    // Expected restore, from the map at the start of the cycle
    for (int p = 0; p < INT_PREGS; p++) begin
      int t;
      t = int'(int_owner_m[p]);
      int_mask_x[p] = killed[t];
      int_value_x[p] = 1'b0;
      if (req_kill[t] == KILL_CKPT) begin
        int_value_x[p] = ck_int[req_kill_id[t]][p];
      end else if (req_kill[t] == KILL_FULL) begin
        int_value_x[p] = int_committed_m[p];
      end
    end
    for (int p = 0; p < FP_PREGS; p++) begin
      int t;
      t = int'(fp_owner_m[p]);
      fp_mask_x[p] = killed[t];
      fp_value_x[p] = 1'b0;
      if (req_kill[t] == KILL_CKPT) begin
        fp_value_x[p] = ck_fp[req_kill_id[t]][p];
      end else if (req_kill[t] == KILL_FULL) begin
        fp_value_x[p] = fp_committed_m[p];
      end
    end

    #1;
    if (u_map_if.int_restore_mask !== int_mask_x || u_map_if.fp_restore_mask !== fp_mask_x) begin
      fail("restore mask differs from the owners of the killed threads");
    end
    if (((u_map_if.int_restore_value ^ int_value_x) & int_mask_x) != '0 ||
        $isunknown(u_map_if.int_restore_value & int_mask_x)) begin
      fail($sformatf("integer restore value wrong (%0d ckpt restores, %0d full flushes)",
                     restores, fulls));
    end
    if (((u_map_if.fp_restore_value ^ fp_value_x) & fp_mask_x) != '0 ||
        $isunknown(u_map_if.fp_restore_value & fp_mask_x)) begin
      fail($sformatf("FP restore value wrong (%0d ckpt restores, %0d full flushes)", restores,
                     fulls));
    end

    // Snapshot copies of this cycle, dropped for a killed thread
    for (int i = pend_id.size() - 1; i >= 0; i--) begin
      if (now - pend_cycle[i] == SNAP_DELAY + 1) begin
        int c;
        c = pend_id[i];
        if (!killed[pend_tid[i]]) begin
          for (int p = 0; p < INT_PREGS; p++) begin
            ck_int[c][p] = int_valid_m[p] && int'(int_owner_m[p]) == pend_tid[i];
          end
          for (int p = 0; p < FP_PREGS; p++) begin
            ck_fp[c][p] = fp_valid_m[p] && int'(fp_owner_m[p]) == pend_tid[i];
          end
          ck_snapped[c] = 1'b1;
          ck_snap_cycle[c] = now;
        end else begin
          n_dropped_snaps++;
          drop_id.push_back(c);
          drop_data.push_back(u_checkpoint_store.u_snap_ram.mem[c]);
        end
        pend_id.delete(i);
        pend_tid.delete(i);
        pend_cycle.delete(i);
      end
    end

    // Frees
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (req_kill[t] == KILL_CKPT) begin
        int seq;
        seq = ck_seq[req_kill_id[t]];
        for (int c = 0; c < CHECKPOINTS; c++) begin
          if (ck_used[c] && ck_tid[c] == t && ck_seq[c] >= seq) begin
            n_younger_freed += (ck_seq[c] > seq) ? 1 : 0;
            ck_used[c] = 1'b0;
            freed_now[t]++;
          end
        end
        next_seq[t] = seq + 1;
        n_ckpt_restores++;
      end else if (req_kill[t] == KILL_FULL) begin
        for (int c = 0; c < CHECKPOINTS; c++) begin
          if (ck_used[c] && ck_tid[c] == t) begin
            ck_used[c] = 1'b0;
            freed_now[t]++;
          end
        end
        n_full_flushes++;
      end
      if (killed[t]) begin
        for (int i = pend_id.size() - 1; i >= 0; i--) begin
          if (pend_tid[i] == t) begin
            pend_id.delete(i);
            pend_tid.delete(i);
            pend_cycle.delete(i);
          end
        end
      end
    end
    for (int i = 0; i < req_free.size() && i < NUM_BRANCH_PORTS; i++) begin
      ck_used[req_free[i]] = 1'b0;
      n_resolves++;
    end
    if (restores >= 2) begin
      n_dual_restores++;
    end
    if (restores >= 1 && fulls >= 1) begin
      n_mixed_cycles++;
    end

    // Reservations arriving in RN1, dropped when their thread is killed
    arrived_last.delete();
    foreach (rn1_id[k]) begin
      int c;
      int t;
      c = rn1_id[k];
      t = rn1_tid[k];
      if (ck_used[c]) begin
        fail($sformatf("testbench: free_id %0d names a used checkpoint", c));
      end
      if (killed[t]) begin
        n_dropped_allocs++;
        continue;
      end
      arrived_last.push_back(c);
      ck_used[c] = 1'b1;
      ck_tid[c] = t;
      ck_seq[c] = rn1_seq[k];
      ck_snapped[c] = 1'b0;
      pend_id.push_back(c);
      pend_tid.push_back(t);
      pend_cycle.push_back(now - 1);
      n_allocs++;
    end
    granted_last = grant_id.size();
    late_last = 0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      killed_last[t] = killed[t];
      restored_last[t] = req_kill[t] == KILL_CKPT;
      freed_last[t]  = freed_now[t];
      late_last += freed_now[t] - (restored_last[t] ? 1 : 0);
    end

    // Map: RN2 writes of live threads win over the restore.
    int_written = '0;
    fp_written = '0;
    for (int n = 0; n < req_churn; n++) begin
      int t;
      int p;
      t = $urandom_range(NUM_THREADS - 1, 0);
      if (killed[t]) begin
        continue;
      end
      if ($urandom_range(1, 0) == 0) begin
        p = $urandom_range(INT_PREGS - 1, 0);
        if (!int_valid_m[p]) begin
          int_owner_m[p] = tid_t'(t);
          int_valid_m[p] = 1'b1;
          int_written[p] = 1'b1;
        end else if (!killed[int_owner_m[p]]) begin
          int_valid_m[p] = 1'b0;
          int_written[p] = 1'b1;
        end
      end else begin
        p = $urandom_range(FP_PREGS - 1, 0);
        if (!fp_valid_m[p]) begin
          fp_owner_m[p] = tid_t'(t);
          fp_valid_m[p] = 1'b1;
          fp_written[p] = 1'b1;
        end else if (!killed[fp_owner_m[p]]) begin
          fp_valid_m[p] = 1'b0;
          fp_written[p] = 1'b1;
        end
      end
    end
    int_valid_m = (int_valid_m & (int_written | ~int_mask_x)) |
        (int_value_x & int_mask_x & ~int_written);
    fp_valid_m = (fp_valid_m & (fp_written | ~fp_mask_x)) |
        (fp_value_x & fp_mask_x & ~fp_written);

    for (int t = 0; t < NUM_THREADS; t++) begin
      req_kill[t] = KILL_NONE;
    end
    req_free.delete();
    req_alloc.delete();
    req_commits = 0;
    req_churn = 0;
    @(negedge clk);
    now++;
  endtask

  // REQUEST HELPERS
  function automatic bit busy(int t);
    return req_kill[t] != KILL_NONE;
  endfunction

  // Reserves for thread t when an id is offered and the branch fits the
  // thread's reorder buffer window.
  function automatic bit want_alloc(int t);
    int open;
    open = 0;
    for (int j = 0; j < int'(u_ckpt_if.offer_count); j++) begin
      open += arriving(int'(u_ckpt_if.free_id[j])) ? 0 : 1;
    end
    if (busy(t) || req_alloc.size() >= 2 || req_alloc.size() >= open) begin
      return 1'b0;
    end
    for (int k = 0; k < req_alloc.size(); k++) begin
      if (req_alloc[k] == t) begin
        return 1'b0;
      end
    end
    if (next_seq[t] - oldest_seq(t) >= PART - 4) begin
      return 1'b0;
    end
    req_alloc.push_back(t);
    return 1'b1;
  endfunction

  function automatic int pick_resolvable(int t);
    int list[$];
    for (int c = 0; c < CHECKPOINTS; c++) begin
      if (resolvable(c) && (t < 0 || ck_tid[c] == t)) begin
        bit taken;
        taken = 1'b0;
        foreach (req_free[i]) begin
          taken |= req_free[i] == c;
        end
        for (int u = 0; u < NUM_THREADS; u++) begin
          taken |= (req_kill[u] == KILL_CKPT && req_kill_id[u] == c) ||
                   (req_kill[u] != KILL_NONE && ck_tid[c] == u);
        end
        if (!taken) begin
          list.push_back(c);
        end
      end
    end
    if (list.size() == 0) begin
      return -1;
    end
    return list[$urandom_range(list.size() - 1, 0)];
  endfunction

  task automatic idle_cycles(int n);
    for (int i = 0; i < n; i++) begin
      run_cycle();
    end
  endtask

  // DIRECTED: FULL FLUSH WITH A BRANCH IN FLIGHT
  // Thread 0 holds resolvable checkpoints, one reserved in the cycle before
  // the flush and still in rename, and the flush must free them all.
  task automatic phase_flush_frees_all();
    reset_dut();
    for (int n = 0; n < 3 && n < CHECKPOINTS - 1; n++) begin
      void'(want_alloc(0));
      run_cycle();
    end
    idle_cycles(5);
    void'(want_alloc(0));
    run_cycle();
    if (held(0) == 0) begin
      fail("flush case: no checkpoint reserved");
    end
    req_kill[0] = KILL_FULL;
    req_churn = 4;
    run_cycle();
    if (int'(u_ckpt_if.used[0]) != 0 || int'(u_ckpt_if.free_count) != CHECKPOINTS) begin
      fail($sformatf("flush case: used[0] %0d and free_count %0d after a full flush",
                     u_ckpt_if.used[0], u_ckpt_if.free_count));
    end else begin
      n_dr5_freed++;
    end
    idle_cycles(4);
  endtask

  // DIRECTED: FULL FLUSH IN THE CYCLE OF A REGISTERED COMMIT
  // Thread 0 commits a new tag over its old one, in each class, in the cycle
  // it is fully flushed. The restore must map the new tag and not the old one.
  task automatic phase_flush_with_commit();
    int new_tag;
    reset_dut();
    idle_cycles(2);
    for (int r = 0; r < 2; r++) begin
      new_tag = RESET_MAPPED + r;
      if (r == 0) begin
        int_owner_m[new_tag] = '0;
      end else begin
        fp_owner_m[new_tag] = '0;
      end
      req_commit_new.push_back(ptag_t'(new_tag));
      req_commit_old.push_back(ptag_t'(3));
      req_commit_class.push_back((r == 0) ? RC_INT : RC_FP);
    end
    req_kill[0] = KILL_FULL;
    run_cycle();
    if (!int_committed_m[RESET_MAPPED] || int_committed_m[3] ||
        !fp_committed_m[RESET_MAPPED + 1] || fp_committed_m[3]) begin
      fail("flush with commit: model committed vector not updated");
    end
    if (!u_checkpoint_store.int_committed_q[RESET_MAPPED] ||
        u_checkpoint_store.int_committed_q[3] ||
        !u_checkpoint_store.fp_committed_q[RESET_MAPPED + 1] ||
        u_checkpoint_store.fp_committed_q[3]) begin
      fail("flush with commit: committed vector lost the commit of the flush cycle");
    end else begin
      n_flush_commits++;
    end
    idle_cycles(4);
  endtask

  // DIRECTED: TWO RESTORES AND A FULL FLUSH IN ONE CYCLE
  task automatic phase_dual_restore();
    int first;
    int second;
    reset_dut();
    for (int n = 0; n < 4; n++) begin
      void'(want_alloc(0));
      void'(want_alloc(1));
      req_churn = 20;
      req_commits = 4;
      run_cycle();
    end
    if (NUM_THREADS > 2) begin
      void'(want_alloc(2));
    end
    idle_cycles(6);
    first = pick_resolvable(0);
    second = pick_resolvable(1);
    if (first < 0 || second < 0) begin
      fail("dual restore: no checkpoint to restore");
    end else begin
      req_kill[0] = KILL_CKPT;
      req_kill_id[0] = first;
      req_kill[1] = KILL_CKPT;
      req_kill_id[1] = second;
    end
    if (NUM_THREADS > 2) begin
      req_kill[2] = KILL_FULL;
    end
    req_churn = 20;
    req_commits = 6;
    run_cycle();
    idle_cycles(4);
  endtask

  // DIRECTED: RESTORE WITH EVERY CHECKPOINT HELD
  // Nothing is on offer until thread 0's mispredict frees its checkpoint and
  // the younger ones. In the next cycle the regain is set and a freed id is
  // offered, and thread 0 is granted one.
  task automatic phase_restore_all_held();
    int victim;
    int freed;
    int t;
    reset_dut();
    t = 0;
    for (int n = 0; n < 4 * CHECKPOINTS && (free_total() > 0 || grant_id.size() > 0); n++) begin
      for (int k = 0; k < NUM_THREADS && req_alloc.size() < 2; k++) begin
        void'(want_alloc(t));
        t = (t + 1) % NUM_THREADS;
      end
      run_cycle();
    end
    idle_cycles(SNAP_DELAY + 2);
    if (free_total() != 0 || int'(u_ckpt_if.offer_count) != 0) begin
      fail($sformatf("all held: %0d free and %0d offered after the fill", free_total(),
                     u_ckpt_if.offer_count));
    end
    victim = pick_resolvable(0);
    if (victim < 0) begin
      fail("all held: thread 0 holds no resolvable checkpoint");
      return;
    end
    req_kill[0] = KILL_CKPT;
    req_kill_id[0] = victim;
    run_cycle();
    freed = freed_last[0];

    // R+2: the restored id is on offer, and the younger ones follow a cycle later
    if (!u_ckpt_if.regain[0] || u_ckpt_if.regain[NUM_THREADS-1:1] != '0 ||
        int'(u_ckpt_if.offer_count) != 1 || int'(u_ckpt_if.free_id[0]) != victim) begin
      fail($sformatf("all held: regain %b, %0d offered (first %0d) at R+2 after %0d freed",
                     u_ckpt_if.regain, u_ckpt_if.offer_count, u_ckpt_if.free_id[0], freed));
    end else begin
      n_full_regains++;
    end
    if (!want_alloc(0)) begin
      fail("all held: no grant for thread 0 at R+2");
    end
    run_cycle();
    idle_cycles(2);
    if (held(0) == 0) begin
      fail("all held: the grant of R+2 did not reach the table");
    end
    idle_cycles(4);
  endtask

  // RANDOM TRAFFIC
  task automatic phase_random();
    int cycles;
    cycles = 4000;
    void'($value$plusargs("CYCLES=%d", cycles));
    reset_dut();
    for (int n = 0; n < cycles; n++) begin
      int restores;
      restores = 0;

      // Mispredicts and full flushes
      for (int t = 0; t < NUM_THREADS; t++) begin
        int r;
        r = $urandom_range(99, 0);
        if (r < 6 && restores < 2) begin
          int c;
          c = pick_resolvable(t);
          if (c >= 0) begin
            req_kill[t] = KILL_CKPT;
            req_kill_id[t] = c;
            restores++;
          end
        end else if (r < 8) begin
          req_kill[t] = KILL_FULL;
        end
      end

      // Correct resolutions
      for (int i = 0; i < NUM_BRANCH_PORTS; i++) begin
        if ($urandom_range(99, 0) < 30) begin
          int c;
          c = pick_resolvable(-1);
          if (c >= 0) begin
            req_free.push_back(c);
          end
        end
      end

      // Reservations, which must also leave the pool empty now and then
      for (int k = 0; k < 2; k++) begin
        if ($urandom_range(99, 0) < 45) begin
          void'(want_alloc($urandom_range(NUM_THREADS - 1, 0)));
        end
      end

      req_commits = $urandom_range(WIDTH, 0);
      req_churn = $urandom_range(12, 0);
      run_cycle();
    end
  endtask

  // MAIN
  initial begin
    errors = 0;
    now = 0;
    n_ckpt_restores = 0;
    n_full_flushes = 0;
    n_dual_restores = 0;
    n_mixed_cycles = 0;
    n_younger_freed = 0;
    n_resolves = 0;
    n_allocs = 0;
    n_dropped_snaps = 0;
    n_dr5_freed = 0;
    n_flush_commits = 0;
    n_dropped_allocs = 0;
    n_regains = 0;
    n_full_regains = 0;
    rst_n = 1'b0;
    drive_idle();
    phase_flush_frees_all();
    phase_flush_with_commit();
    phase_dual_restore();
    phase_restore_all_held();
    phase_random();
    run_cycle();
    $display("reservations %0d, resolutions %0d, checkpoint restores %0d (%0d younger freed)",
             n_allocs, n_resolves, n_ckpt_restores, n_younger_freed);
    $display("full flushes %0d, cycles with two restores %0d, with a restore and a flush %0d",
             n_full_flushes, n_dual_restores, n_mixed_cycles);
    $display("snapshot copies dropped %0d, cycles %0d", n_dropped_snaps, cycle);
    $display("reservations dropped in RN1 %0d, regains %0d", n_dropped_allocs, n_regains);
    if (n_dual_restores == 0 || n_younger_freed == 0 || n_dr5_freed == 0 ||
        n_flush_commits == 0 || n_full_regains == 0 || n_regains == 0 ||
        (NUM_THREADS > 2 && n_mixed_cycles == 0)) begin
      fail("a required case did not occur");
    end
    if (errors == 0) begin
      $display("TEST PASSED checkpoint_store");
    end else begin
      $fatal(1, "checkpoint_store: %0d errors", errors);
    end
    $finish;
  end

endmodule
