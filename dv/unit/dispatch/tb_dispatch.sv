// Unit testbench of dispatch and the queue write port: allocation counters, ready bits and port binding against a model.
module tb_dispatch;
  import kv_pkg::*;

  localparam int NT = NUM_THREADS;
  localparam int NQ = NUM_IQS;
  localparam int WATCHDOG_CYCLES = 200000;
  localparam int REG_MOD = 2 ** PCOUNT_W;
  localparam int HOT_TAGS = 12;  // most tags are drawn from this few, so events meet

  // CLOCK, RESET AND WATCHDOG
  logic clk;
  logic rst_n;
  int   cycle;
  int   errors;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle++;
      if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle);
    end
  end

  // DUT
  kv_cfg_if u_cfg_if ();
  assign u_cfg_if.part = mode_partition(u_cfg_if.mode);
  kv_flush_if u_flush_if ();
  kv_ds_if u_ds_if ();
  kv_credit_if u_credit_if ();
  kv_credit_if u_ts_credit_if ();  // grants in the TS cycle
  kv_ckpt_if u_ckpt_if ();
  kv_commit_if u_commit_if ();
  kv_wb_if u_wb_if ();
  kv_wake_if u_wake_if ();
  kv_iq_if u_iq_a_if ();
  kv_iq_if u_iq_b_if ();
  kv_iq_if u_iq_mem_if ();
  kv_iq_if u_iq_fp_if ();

  // Thread select registers its grants, and a killed thread takes nothing
  always_ff @(posedge clk) begin
    for (int t = 0; t < NT; t++) begin
      if (!rst_n || u_flush_if.kill[t].valid) begin
        u_credit_if.grant_rob[t] <= '0;
        u_credit_if.grant_lq[t]  <= '0;
        u_credit_if.grant_sq[t]  <= '0;
        u_credit_if.grant_int[t] <= '0;
        u_credit_if.grant_fp[t]  <= '0;
      end else begin
        u_credit_if.grant_rob[t] <= u_ts_credit_if.grant_rob[t];
        u_credit_if.grant_lq[t]  <= u_ts_credit_if.grant_lq[t];
        u_credit_if.grant_sq[t]  <= u_ts_credit_if.grant_sq[t];
        u_credit_if.grant_int[t] <= u_ts_credit_if.grant_int[t];
        u_credit_if.grant_fp[t]  <= u_ts_credit_if.grant_fp[t];
      end
    end
  end

  kv_dispatch u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(u_cfg_if.unit),
      .flush(u_flush_if.unit),
      .credit(u_credit_if.ds),
      .ckpt(u_ckpt_if.ds),
      .commit(u_commit_if.unit),
      .wbus(u_wb_if.unit)
  );

  kv_sched_write u_write (
      .clk(clk),
      .rst_n(rst_n),
      .flush(u_flush_if.unit),
      .ds_in(u_ds_if.ds),
      .wake(u_wake_if.sink),
      .iq_a(u_iq_a_if.ds),
      .iq_b(u_iq_b_if.ds),
      .iq_mem(u_iq_mem_if.ds),
      .iq_fp(u_iq_fp_if.ds)
  );

  // COUNTER MODEL
  // Every pointer is an unbounded count since the last reset or repartition;
  // an id is the count modulo the queue size above the thread's base, with
  // the wrap bit from the count divided by the size.
  typedef struct {
    int rob_alloc;
    int rob_head;
    int lq_alloc;
    int lq_head;
    int sq_alloc;
    int sq_commit;
    int sq_head;
    int int_alloc;
    int int_commit;
    int fp_alloc;
    int fp_commit;
  } count_t;

  count_t cnt[NT];
  mode_e  mode;

  function automatic int size_of(input int ids);
    return ids >> mode_shift(mode);
  endfunction

  function automatic int id_of(input int count, input int ids, input int idx_w, input int t);
    int size;
    size = size_of(ids);
    return (((count / size) % 2) << idx_w) | (t * size + count % size);
  endfunction

  // Count in [low, high] whose id is the one given
  function automatic int count_of(input int id, input int ids, input int idx_w, input int t,
                                  input int low, input int high);
    for (int c = low; c <= high; c++) begin
      if (id_of(c, ids, idx_w, t) == id) return c;
    end
    return -1;
  endfunction

  // READY MODEL
  bit      int_ready[INT_PREGS];
  shadow_t int_shadow[INT_PREGS];
  bit      fp_ready[FP_PREGS];
  shadow_t fp_shadow[FP_PREGS];

  // The table takes each wakeup a cycle after its bus, from this copy
  wakeup_t held_wake[NUM_WAKE];

  // Event counters, to show the random stimulus reached each case
  int seen_wake_capture;
  int seen_close_capture;
  int seen_cancel_source;
  int seen_group_dep;
  int seen_cancel_drop;
  int seen_restore;
  int seen_flush;
  int seen_repartition;
  int seen_ds_kill;
  int seen_tr2;
  int seen_regain_case;

  function automatic int rand_range(input int low, input int high);
    if (high <= low) return low;
    return low + int'($urandom % (high - low + 1));
  endfunction

  function automatic bit executes(input uop_t uop);
    return !uop.exc_valid && (int'(uop.uclass) <= int'(UC_FDIV));
  endfunction

  // Source state seen at DS: {ready, shadow}
  function automatic logic [SHADOW_SLOTS:0] model_source(input int s, input areg_ref_t src,
                                                         input ptag_t tag);
    bit      ready;
    shadow_t shadow;
    bit      hit;
    if (!src.valid) return {1'b1, shadow_t'(0)};
    for (int older = 0; older < s; older++) begin
      rn_slot_t o;
      o = u_ds_if.slot[older];
      if (o.valid && !u_flush_if.kill[o.tid].valid && executes(o.uop) && o.uop.dst.valid
          && o.uop.dst.rclass == src.rclass && o.pdst == tag) begin
        seen_group_dep++;
        return '0;
      end
    end
    hit = 0;
    shadow = '0;
    for (int w = 0; w < NUM_WAKE; w++) begin
      if (held_wake[w].valid && held_wake[w].rclass == src.rclass && held_wake[w].tag == tag) begin
        hit = 1;
        shadow |= held_wake[w].shadow;
      end
    end
    if (hit) begin
      seen_wake_capture++;
      if ((shadow & u_wake_if.cancel_mask) != 0) begin
        seen_cancel_source++;
        return '0;
      end
      if ((shadow & u_wake_if.close_mask) != 0) seen_close_capture++;
      return {1'b1, shadow & ~u_wake_if.close_mask};
    end
    if (src.rclass == RC_INT) begin
      ready = int_ready[int'(tag)];
      shadow = int_shadow[int'(tag)];
    end else begin
      ready = fp_ready[int'(tag)];
      shadow = fp_shadow[int'(tag)];
    end
    if (ready && (shadow & u_wake_if.cancel_mask) != 0) begin
      seen_cancel_source++;
      return '0;
    end
    if ((shadow & u_wake_if.close_mask) != 0) seen_close_capture++;
    return ready ? {1'b1, shadow & ~u_wake_if.close_mask} : '0;
  endfunction

  function automatic int port_of(input rn_slot_t slot, inout bit turn[NQ]);
    int q;
    bit second;
    int port;
    q = int'(slot.iq);
    if (slot.uop.uclass inside {UC_ALU, UC_LOAD}
        || (slot.uop.uclass == UC_FP && !slot.uop.src3.valid)) begin
      second  = turn[q];
      turn[q] = !turn[q];
    end else begin
      second = slot.uop.uclass inside {UC_MUL, UC_I2F, UC_DIV, UC_FDIV};
    end
    case (q)
      IQ_A: port = second ? PORT_MUL : PORT_ALU0;
      IQ_B: port = second ? PORT_DIV : PORT_ALU2;
      IQ_MEM: port = (slot.uop.uclass == UC_STORE) ? PORT_ST : (second ? PORT_LD1 : PORT_LD0);
      default: port = second ? PORT_FP1 : PORT_FP0;
    endcase
    return port;
  endfunction

  function automatic logic [IQ_COUNT_W-1:0] port_occ_of(input int q, input int k);
    case (q)
      IQ_A: return u_iq_a_if.port_occ[k];
      IQ_B: return u_iq_b_if.port_occ[k];
      IQ_MEM: return u_iq_mem_if.port_occ[k];
      default: return u_iq_fp_if.port_occ[k];
    endcase
  endfunction

  function automatic logic [WIDTH-1:0] wr_valid_of(input int q);
    case (q)
      IQ_A: return u_iq_a_if.wr_valid;
      IQ_B: return u_iq_b_if.wr_valid;
      IQ_MEM: return u_iq_mem_if.wr_valid;
      default: return u_iq_fp_if.wr_valid;
    endcase
  endfunction

  function automatic iq_entry_t wr_entry_of(input int q, input int s);
    case (q)
      IQ_A: return u_iq_a_if.wr_entry[s];
      IQ_B: return u_iq_b_if.wr_entry[s];
      IQ_MEM: return u_iq_mem_if.wr_entry[s];
      default: return u_iq_fp_if.wr_entry[s];
    endcase
  endfunction

  // CHECKS OF ONE CYCLE
  task automatic check_ds();
    bit turn[NQ];
    for (int q = 0; q < NQ; q++) turn[q] = port_occ_of(q, 1) < port_occ_of(q, 0);
    for (int s = 0; s < WIDTH; s++) begin
      rn_slot_t  slot;
      bit        enters;
      iq_entry_t expected;
      logic [SHADOW_SLOTS:0] state;
      slot = u_ds_if.slot[s];
      if (slot.valid && u_flush_if.kill[slot.tid].valid) seen_ds_kill++;
      enters = slot.valid && !u_flush_if.kill[slot.tid].valid && executes(slot.uop);
      for (int q = 0; q < NQ; q++) begin
        if (wr_valid_of(q)[s] !== (enters && int'(slot.iq) == q)) begin
          $error("cycle %0d: slot %0d queue %0d write %0b, model %0b", cycle, s, q,
                 wr_valid_of(q)[s], enters && int'(slot.iq) == q);
          errors++;
        end
      end
      if (!enters) continue;
      expected.tid = slot.tid;
      expected.rob = slot.rob;
      expected.uclass = slot.uop.uclass;
      expected.func = slot.uop.func;
      expected.imm = slot.uop.imm;
      expected.pc = slot.uop.pc;
      expected.fe_tag = slot.uop.fe_tag;
      expected.port = 4'(port_of(slot, turn));
      state = model_source(s, slot.uop.src1, slot.psrc1);
      expected.src1_valid = slot.uop.src1.valid;
      expected.src1_class = slot.uop.src1.rclass;
      expected.src1_tag = slot.psrc1;
      expected.src1_ready = state[SHADOW_SLOTS];
      expected.src1_shadow = state[SHADOW_SLOTS-1:0];
      state = model_source(s, slot.uop.src2, slot.psrc2);
      expected.src2_valid = slot.uop.src2.valid;
      expected.src2_class = slot.uop.src2.rclass;
      expected.src2_tag = slot.psrc2;
      expected.src2_ready = state[SHADOW_SLOTS];
      expected.src2_shadow = state[SHADOW_SLOTS-1:0];
      state = model_source(s, slot.uop.src3, slot.psrc3);
      expected.src3_valid = slot.uop.src3.valid;
      expected.src3_class = slot.uop.src3.rclass;
      expected.src3_tag = slot.psrc3;
      expected.src3_ready = state[SHADOW_SLOTS];
      expected.src3_shadow = state[SHADOW_SLOTS-1:0];
      expected.dst_valid = slot.uop.dst.valid;
      expected.dst_class = slot.uop.dst.rclass;
      expected.dst_tag = slot.pdst;
      expected.ckpt_valid = slot.ckpt_valid;
      expected.ckpt = slot.ckpt;
      expected.lq_id = slot.lq_id;
      expected.sq_id = slot.sq_id;
      if (wr_entry_of(int'(slot.iq), s) !== expected) begin
        $error("cycle %0d: slot %0d entry differs\n  got      %p\n  expected %p", cycle, s,
               wr_entry_of(int'(slot.iq), s), expected);
        errors++;
      end
    end
  endtask

  // Ready table at the end of the cycle
  task automatic advance_ready();
    for (int p = 0; p < INT_PREGS; p++) begin
      if (int_ready[p] && (int_shadow[p] & u_wake_if.cancel_mask) != 0) begin
        int_ready[p] = 0;
        int_shadow[p] = '0;
      end
      int_shadow[p] &= ~u_wake_if.close_mask;
    end
    for (int p = 0; p < FP_PREGS; p++) begin
      if (fp_ready[p] && (fp_shadow[p] & u_wake_if.cancel_mask) != 0) begin
        fp_ready[p] = 0;
        fp_shadow[p] = '0;
      end
      fp_shadow[p] &= ~u_wake_if.close_mask;
    end
    for (int p = 0; p < INT_PREGS; p++) if (!int_ready[p]) int_shadow[p] = '0;
    for (int p = 0; p < FP_PREGS; p++) if (!fp_ready[p]) fp_shadow[p] = '0;

    // Wakeups held from the last cycle; several on one tag merge their masks,
    // and one that this cycle's cancel reaches leaves the register not ready
    begin
      bit      int_hit[INT_PREGS];
      bit      fp_hit[FP_PREGS];
      shadow_t merged;
      for (int p = 0; p < INT_PREGS; p++) int_hit[p] = 0;
      for (int p = 0; p < FP_PREGS; p++) fp_hit[p] = 0;
      for (int w = 0; w < NUM_WAKE; w++) begin
        wakeup_t wk;
        wk = held_wake[w];
        if (!wk.valid) continue;
        if (wk.rclass == RC_INT) begin
          if (!int_hit[int'(wk.tag)]) int_shadow[int'(wk.tag)] = '0;
          int_hit[int'(wk.tag)] = 1;
          int_shadow[int'(wk.tag)] |= wk.shadow;
        end else begin
          if (!fp_hit[int'(wk.tag)]) fp_shadow[int'(wk.tag)] = '0;
          fp_hit[int'(wk.tag)] = 1;
          fp_shadow[int'(wk.tag)] |= wk.shadow;
        end
      end
      for (int p = 0; p < INT_PREGS; p++) begin
        if (!int_hit[p]) continue;
        merged = int_shadow[p];
        int_ready[p] = (merged & u_wake_if.cancel_mask) == 0;
        if (!int_ready[p]) seen_cancel_drop++;
        int_shadow[p] = int_ready[p] ? merged & ~u_wake_if.close_mask : '0;
      end
      for (int p = 0; p < FP_PREGS; p++) begin
        if (!fp_hit[p]) continue;
        merged = fp_shadow[p];
        fp_ready[p] = (merged & u_wake_if.cancel_mask) == 0;
        if (!fp_ready[p]) seen_cancel_drop++;
        fp_shadow[p] = fp_ready[p] ? merged & ~u_wake_if.close_mask : '0;
      end
    end

    for (int s = 0; s < WIDTH; s++) begin
      rn_slot_t slot;
      slot = u_ds_if.slot[s];
      if (slot.valid && !u_flush_if.kill[slot.tid].valid && executes(slot.uop)
          && slot.uop.dst.valid) begin
        if (slot.uop.dst.rclass == RC_INT) begin
          int_ready[int'(slot.pdst)] = 0;
          int_shadow[int'(slot.pdst)] = '0;
        end else begin
          fp_ready[int'(slot.pdst)] = 0;
          fp_shadow[int'(slot.pdst)] = '0;
        end
      end
    end

    for (int w = 0; w < NUM_WAKE; w++) begin
      held_wake[w] = u_wake_if.wake[w];
      held_wake[w].valid = u_wake_if.wake[w].valid
                           && (u_wake_if.wake[w].shadow & u_wake_if.cancel_mask) == 0;
      held_wake[w].shadow = u_wake_if.wake[w].shadow & ~u_wake_if.close_mask;
    end
  endtask

  // The counts are registers, so the grant in the grant register of the
  // cycle shows only from the next cycle, and so do the drains reported in
  // the cycle before, which dispatch flops first. Everything else in the
  // model shows.
  logic [1:0] drained_last[NT];

  task automatic latch_drains();
    for (int t = 0; t < NT; t++) drained_last[t] = u_wb_if.st_drained[t];
  endtask

  function automatic count_t shown(input int t);
    count_t c;
    c = cnt[t];
    c.sq_head -= int'(drained_last[t]);
    c.rob_alloc -= int'(u_credit_if.grant_rob[t]);
    c.lq_alloc -= int'(u_credit_if.grant_lq[t]);
    c.sq_alloc -= int'(u_credit_if.grant_sq[t]);
    c.int_alloc -= int'(u_credit_if.grant_int[t]);
    c.fp_alloc -= int'(u_credit_if.grant_fp[t]);
    return c;
  endfunction

  task automatic check_credit();
    for (int t = 0; t < NT; t++) begin
      count_t c;
      int exp_rob_tail;
      int exp_lq_tail;
      int exp_sq_tail;
      if (!u_cfg_if.active[t]) continue;
      c = shown(t);
      exp_rob_tail = id_of(c.rob_alloc, ROB_ENTRIES, ROB_IDX_W, t);
      exp_lq_tail = id_of(c.lq_alloc, LQ_IDS, LQ_IDX_W, t);
      exp_sq_tail = id_of(c.sq_alloc, SQ_IDS, SQ_IDX_W, t);
      if (int'(u_credit_if.rob_tail[t]) != exp_rob_tail
          || int'(u_credit_if.rob_free[t]) != size_of(ROB_ENTRIES) - (c.rob_alloc - c.rob_head)
          || int'(u_credit_if.lq_tail[t]) != exp_lq_tail
          || int'(u_credit_if.lq_free[t]) != size_of(LQ_IDS) - (c.lq_alloc - c.lq_head)
          || int'(u_credit_if.sq_tail[t]) != exp_sq_tail
          || int'(u_credit_if.sq_free[t]) != size_of(SQ_IDS) - (c.sq_alloc - c.sq_head)
          || int'(u_credit_if.int_alloc[t]) != c.int_alloc % REG_MOD
          || int'(u_credit_if.fp_alloc[t]) != c.fp_alloc % REG_MOD
          || int'(u_credit_if.int_inflight[t]) != (c.int_alloc - c.int_commit) % REG_MOD
          || int'(u_credit_if.fp_inflight[t]) != (c.fp_alloc - c.fp_commit) % REG_MOD) begin
        $error("cycle %0d: thread %0d credit differs: rob %0d/%0d free %0d/%0d lq %0d/%0d free %0d/%0d sq %0d/%0d free %0d/%0d int %0d/%0d infl %0d/%0d",
               cycle, t, u_credit_if.rob_tail[t], exp_rob_tail, u_credit_if.rob_free[t],
               size_of(ROB_ENTRIES) - (c.rob_alloc - c.rob_head), u_credit_if.lq_tail[t],
               exp_lq_tail, u_credit_if.lq_free[t], size_of(LQ_IDS) - (c.lq_alloc - c.lq_head),
               u_credit_if.sq_tail[t], exp_sq_tail, u_credit_if.sq_free[t],
               size_of(SQ_IDS) - (c.sq_alloc - c.sq_head), u_credit_if.int_alloc[t],
               c.int_alloc % REG_MOD, u_credit_if.int_inflight[t],
               (c.int_alloc - c.int_commit) % REG_MOD);
        errors++;
      end
    end
  endtask

  // CHECKPOINT STATE
  // Dispatch reads the state of a restore from its own copy, written from
  // thread select's flops at least two cycles before the restore. A random
  // restore is therefore planned two cycles ahead, and the thread's commits
  // in between stop at the planned tails, as they stop at a branch.
  alloc_state_t restore_state[NT];  // state of this cycle's restore
  int           plan_left[NT];  // cycles to a planned restore, zero for none
  int           plan_id[NT];
  alloc_state_t plan_state[NT];
  count_t       plan_count[NT];
  int           next_ckpt;

  task automatic record_state(input int port, input int thread, input int id,
                              input alloc_state_t state);
    u_ckpt_if.alloc_state_valid[port] = 1'b1;
    u_ckpt_if.alloc_state_id[port] = ckpt_id_t'(id);
    u_ckpt_if.alloc_state_tid[port] = tid_t'(thread);
    u_ckpt_if.alloc_state[port] = state;
  endtask

  function automatic alloc_state_t state_of(input int t, input count_t keep);
    alloc_state_t state;
    state.rob_tail = rob_id_t'(id_of(keep.rob_alloc, ROB_ENTRIES, ROB_IDX_W, t));
    state.lq_tail = lq_id_t'(id_of(keep.lq_alloc, LQ_IDS, LQ_IDX_W, t));
    state.sq_tail = sq_id_t'(id_of(keep.sq_alloc, SQ_IDS, SQ_IDX_W, t));
    state.int_alloc = PCOUNT_W'(keep.int_alloc);
    state.fp_alloc = PCOUNT_W'(keep.fp_alloc);
    return state;
  endfunction

  // ENTRY MODEL
  // Every entry a thread holds is kept as its allocation number, and each
  // count the credits show is recounted from the held entries every cycle.
  int rob_held[NT][$];
  int lq_held[NT][$];
  int sq_held[NT][$];  // allocated, not committed
  int sq_done[NT][$];  // committed, not drained
  int int_held[NT][$];
  int fp_held[NT][$];
  int rob_next[NT];
  int lq_next[NT];
  int sq_next[NT];
  int int_next[NT];
  int fp_next[NT];

  // Entries kept by a restore to the id or count given
  function automatic int kept_by_id(ref int held[$], input int next, input int id, input int ids,
                                    input int idx_w, input int t);
    foreach (held[i]) begin
      if (id_of(held[i], ids, idx_w, t) == id) return i;
    end
    if (id_of(next, ids, idx_w, t) == id) return held.size();
    return -1;
  endfunction

  function automatic int kept_by_count(ref int held[$], input int next, input int count);
    foreach (held[i]) begin
      if (held[i] % REG_MOD == count) return i;
    end
    if (next % REG_MOD == count) return held.size();
    return -1;
  endfunction

  task automatic reset_entries(input bit pointers_only);
    for (int t = 0; t < NT; t++) begin
      rob_held[t].delete();
      lq_held[t].delete();
      sq_held[t].delete();
      sq_done[t].delete();
      rob_next[t] = 0;
      lq_next[t] = 0;
      sq_next[t] = 0;
      if (!pointers_only) begin
        int_held[t].delete();
        fp_held[t].delete();
        int_next[t] = 0;
        fp_next[t] = 0;
      end
    end
  endtask

  task automatic advance_entries();
    for (int t = 0; t < NT; t++) begin
      int keep;
      repeat (int'(u_commit_if.count[t])) void'(rob_held[t].pop_front());
      repeat (int'(u_commit_if.load_count[t])) void'(lq_held[t].pop_front());
      repeat (int'(u_commit_if.store_count[t])) sq_done[t].push_back(sq_held[t].pop_front());
      repeat (int'(u_wb_if.st_drained[t])) void'(sq_done[t].pop_front());
      repeat (int'(u_commit_if.int_count[t])) void'(int_held[t].pop_front());
      repeat (int'(u_commit_if.fp_count[t])) void'(fp_held[t].pop_front());

      if (u_flush_if.kill[t].valid && u_flush_if.restore_ckpt[t]) begin
        alloc_state_t state;
        state = restore_state[t];
        keep = kept_by_id(rob_held[t], rob_next[t], int'(state.rob_tail), ROB_ENTRIES, ROB_IDX_W, t);
        if (keep < rob_held[t].size()) rob_next[t] = rob_held[t][keep];
        while (rob_held[t].size() > keep) void'(rob_held[t].pop_back());
        keep = kept_by_id(lq_held[t], lq_next[t], int'(state.lq_tail), LQ_IDS, LQ_IDX_W, t);
        if (keep < lq_held[t].size()) lq_next[t] = lq_held[t][keep];
        while (lq_held[t].size() > keep) void'(lq_held[t].pop_back());
        keep = kept_by_id(sq_held[t], sq_next[t], int'(state.sq_tail), SQ_IDS, SQ_IDX_W, t);
        if (keep < sq_held[t].size()) sq_next[t] = sq_held[t][keep];
        while (sq_held[t].size() > keep) void'(sq_held[t].pop_back());
        keep = kept_by_count(int_held[t], int_next[t], int'(state.int_alloc));
        if (keep < int_held[t].size()) int_next[t] = int_held[t][keep];
        while (int_held[t].size() > keep) void'(int_held[t].pop_back());
        keep = kept_by_count(fp_held[t], fp_next[t], int'(state.fp_alloc));
        if (keep < fp_held[t].size()) fp_next[t] = fp_held[t][keep];
        while (fp_held[t].size() > keep) void'(fp_held[t].pop_back());
      end else if (u_flush_if.kill[t].valid) begin
        if (rob_held[t].size() != 0) rob_next[t] = rob_held[t][0];
        if (lq_held[t].size() != 0) lq_next[t] = lq_held[t][0];
        if (sq_held[t].size() != 0) sq_next[t] = sq_held[t][0];
        if (int_held[t].size() != 0) int_next[t] = int_held[t][0];
        if (fp_held[t].size() != 0) fp_next[t] = fp_held[t][0];
        rob_held[t].delete();
        lq_held[t].delete();
        sq_held[t].delete();
        int_held[t].delete();
        fp_held[t].delete();
      end else begin
        repeat (int'(u_ts_credit_if.grant_rob[t])) rob_held[t].push_back(rob_next[t]++);
        repeat (int'(u_ts_credit_if.grant_lq[t])) lq_held[t].push_back(lq_next[t]++);
        repeat (int'(u_ts_credit_if.grant_sq[t])) sq_held[t].push_back(sq_next[t]++);
        repeat (int'(u_ts_credit_if.grant_int[t])) int_held[t].push_back(int_next[t]++);
        repeat (int'(u_ts_credit_if.grant_fp[t])) fp_held[t].push_back(fp_next[t]++);
      end
    end
  endtask

  // Credits against the recount of the held entries, after the clock edge
  task automatic check_recount();
    for (int t = 0; t < NT; t++) begin
      int rob_free;
      int lq_free;
      int sq_free;
      int rob_next_shown;
      int lq_next_shown;
      int sq_next_shown;
      int int_next_shown;
      int fp_next_shown;
      int int_held_shown;
      int fp_held_shown;
      if (!u_cfg_if.active[t]) continue;
      rob_next_shown = rob_next[t] - int'(u_credit_if.grant_rob[t]);
      lq_next_shown = lq_next[t] - int'(u_credit_if.grant_lq[t]);
      sq_next_shown = sq_next[t] - int'(u_credit_if.grant_sq[t]);
      int_next_shown = int_next[t] - int'(u_credit_if.grant_int[t]);
      fp_next_shown = fp_next[t] - int'(u_credit_if.grant_fp[t]);
      int_held_shown = int_held[t].size() - int'(u_credit_if.grant_int[t]);
      fp_held_shown = fp_held[t].size() - int'(u_credit_if.grant_fp[t]);
      rob_free = size_of(ROB_ENTRIES) - rob_held[t].size() + int'(u_credit_if.grant_rob[t]);
      lq_free = size_of(LQ_IDS) - lq_held[t].size() + int'(u_credit_if.grant_lq[t]);
      sq_free = size_of(SQ_IDS) - sq_held[t].size() - sq_done[t].size()
                + int'(u_credit_if.grant_sq[t]) - int'(drained_last[t]);
      if (int'(u_credit_if.rob_free[t]) != rob_free
          || int'(u_credit_if.rob_tail[t]) != id_of(rob_next_shown, ROB_ENTRIES, ROB_IDX_W, t)) begin
        $error("cycle %0d: thread %0d reorder buffer free %0d tail %0d, recount %0d tail %0d", cycle, t,
               u_credit_if.rob_free[t], u_credit_if.rob_tail[t], rob_free,
               id_of(rob_next_shown, ROB_ENTRIES, ROB_IDX_W, t));
        errors++;
      end
      if (int'(u_credit_if.lq_free[t]) != lq_free
          || int'(u_credit_if.lq_tail[t]) != id_of(lq_next_shown, LQ_IDS, LQ_IDX_W, t)) begin
        $error("cycle %0d: thread %0d load ids free %0d tail %0d, recount %0d tail %0d", cycle, t,
               u_credit_if.lq_free[t], u_credit_if.lq_tail[t], lq_free,
               id_of(lq_next_shown, LQ_IDS, LQ_IDX_W, t));
        errors++;
      end
      if (int'(u_credit_if.sq_free[t]) != sq_free
          || int'(u_credit_if.sq_tail[t]) != id_of(sq_next_shown, SQ_IDS, SQ_IDX_W, t)) begin
        $error("cycle %0d: thread %0d store ids free %0d tail %0d, recount %0d tail %0d", cycle, t,
               u_credit_if.sq_free[t], u_credit_if.sq_tail[t], sq_free,
               id_of(sq_next_shown, SQ_IDS, SQ_IDX_W, t));
        errors++;
      end
      if (int'(u_credit_if.int_inflight[t]) != int_held_shown
          || int'(u_credit_if.int_alloc[t]) != int_next_shown % REG_MOD
          || int'(u_credit_if.fp_inflight[t]) != fp_held_shown
          || int'(u_credit_if.fp_alloc[t]) != fp_next_shown % REG_MOD) begin
        $error("cycle %0d: thread %0d registers in flight %0d/%0d allocated %0d/%0d, recount %0d/%0d allocated %0d/%0d",
               cycle, t, u_credit_if.int_inflight[t], u_credit_if.fp_inflight[t],
               u_credit_if.int_alloc[t], u_credit_if.fp_alloc[t], int_held_shown,
               fp_held_shown, int_next_shown % REG_MOD, fp_next_shown % REG_MOD);
        errors++;
      end
    end
  endtask

  // STIMULUS
  int knob_kill;  // per mille per thread

  int knob_hot;  // percent of tags drawn from the hot few

  function automatic ptag_t rand_tag(input rclass_e rclass);
    int regs;
    regs = (rclass == RC_INT) ? INT_PREGS : FP_PREGS;
    if (rand_range(0, 99) < knob_hot) return ptag_t'(rand_range(0, HOT_TAGS - 1));
    return ptag_t'(rand_range(0, regs - 1));
  endfunction

  function automatic rn_slot_t rand_slot();
    rn_slot_t slot;
    int       pick;
    slot = '0;
    slot.valid = rand_range(0, 9) < 8;
    slot.tid = tid_t'(rand_range(0, NT - 1));
    slot.uop.pc = {$urandom, $urandom};
    slot.uop.fe_tag = FE_TAG_W'($urandom);
    slot.uop.func = FUNC_W'($urandom);
    slot.uop.imm = $urandom;
    pick = rand_range(0, 99);
    if (pick < 30) slot.uop.uclass = UC_ALU;
    else if (pick < 40) slot.uop.uclass = UC_BR;
    else if (pick < 46) slot.uop.uclass = UC_MUL;
    else if (pick < 50) slot.uop.uclass = UC_DIV;
    else if (pick < 54) slot.uop.uclass = UC_I2F;
    else if (pick < 68) slot.uop.uclass = UC_LOAD;
    else if (pick < 78) slot.uop.uclass = UC_STORE;
    else if (pick < 90) slot.uop.uclass = UC_FP;
    else if (pick < 94) slot.uop.uclass = UC_FDIV;
    else slot.uop.uclass = UC_NONE;
    slot.uop.exc_valid = rand_range(0, 99) < 4;
    slot.uop.src1 = '{valid: rand_range(0, 9) < 8, rclass: rclass_e'(rand_range(0, 3) == 0),
                      areg: areg_t'($urandom)};
    slot.uop.src2 = '{valid: rand_range(0, 9) < 6, rclass: rclass_e'(rand_range(0, 3) == 0),
                      areg: areg_t'($urandom)};
    slot.uop.src3 = '{valid: rand_range(0, 9) < 2, rclass: RC_FP, areg: areg_t'($urandom)};
    slot.uop.dst = '{valid: rand_range(0, 9) < 8, rclass: rclass_e'(rand_range(0, 2) == 0),
                     areg: areg_t'($urandom)};
    slot.uop.needs_ckpt = slot.uop.uclass == UC_BR;
    slot.rob = rob_id_t'($urandom);
    slot.lq_id = lq_id_t'($urandom);
    slot.sq_id = sq_id_t'($urandom);
    case (slot.uop.uclass)
      UC_ALU, UC_BR: slot.iq = $urandom_range(1) ? 2'(IQ_A) : 2'(IQ_B);
      UC_MUL, UC_I2F: slot.iq = 2'(IQ_A);
      UC_DIV: slot.iq = 2'(IQ_B);
      UC_LOAD, UC_STORE: slot.iq = 2'(IQ_MEM);
      default: slot.iq = 2'(IQ_FP);
    endcase
    slot.ckpt_valid = slot.uop.needs_ckpt;
    slot.ckpt = ckpt_id_t'($urandom);
    slot.psrc1 = rand_tag(slot.uop.src1.rclass);
    slot.psrc2 = rand_tag(slot.uop.src2.rclass);
    slot.psrc3 = rand_tag(slot.uop.src3.rclass);
    slot.pdst = rand_tag(slot.uop.dst.rclass);
    slot.pdst_old = rand_tag(slot.uop.dst.rclass);
    return slot;
  endfunction

  function automatic wakeup_t rand_wake();
    wakeup_t wk;
    wk.valid = rand_range(0, 9) < 4;
    wk.rclass = rclass_e'(rand_range(0, 2) == 0);
    wk.tag = rand_tag(wk.rclass);
    wk.shadow = (rand_range(0, 9) < 5) ? shadow_t'(0) : shadow_t'($urandom);
    wk.tid = tid_t'($urandom);
    return wk;
  endfunction

  // Random counter traffic of one cycle, legal for the model's counts
  task automatic drive_counters();
    int state_port;
    state_port = 0;
    u_ckpt_if.alloc_state_valid = '0;
    u_ckpt_if.alloc_state_id = ckpt_id_t'($urandom);
    u_ckpt_if.alloc_state_tid = '0;
    u_ckpt_if.alloc_state = {$urandom, $urandom, $urandom, $urandom};
    for (int t = 0; t < NT; t++) begin
      count_t c;
      bit     planned;
      int     room_rob;
      int     room_lq;
      int     room_sq;
      int     room_int;
      int     room_fp;
      c = cnt[t];
      u_flush_if.kill[t] = '0;
      u_flush_if.restore_ckpt[t] = 1'b0;
      u_flush_if.ckpt[t] = ckpt_id_t'($urandom);
      restore_state[t] = alloc_state_t'({$urandom, $urandom, $urandom});
      planned = plan_left[t] != 0;
      if (planned) plan_left[t]--;
      u_ts_credit_if.grant_rob[t] = '0;
      u_ts_credit_if.grant_lq[t] = '0;
      u_ts_credit_if.grant_sq[t] = '0;
      u_ts_credit_if.grant_int[t] = '0;
      u_ts_credit_if.grant_fp[t] = '0;
      u_commit_if.count[t] = '0;
      u_commit_if.int_count[t] = '0;
      u_commit_if.fp_count[t] = '0;
      u_commit_if.load_count[t] = '0;
      u_commit_if.store_count[t] = '0;
      u_wb_if.st_drained[t] = '0;
      if (!u_cfg_if.active[t]) continue;

      // Commits and drains within what is held. A commit never reaches an
      // entry whose grant arrives in the same cycle.
      c = shown(t);
      c.sq_head = cnt[t].sq_head;
      room_rob = c.rob_alloc - c.rob_head;
      room_lq = c.lq_alloc - c.lq_head;
      room_sq = c.sq_alloc - c.sq_commit;
      room_int = c.int_alloc - c.int_commit;
      room_fp = c.fp_alloc - c.fp_commit;
      if (planned) begin
        room_rob = plan_count[t].rob_alloc - c.rob_head;
        room_lq = plan_count[t].lq_alloc - c.lq_head;
        room_sq = plan_count[t].sq_alloc - c.sq_commit;
        room_int = plan_count[t].int_alloc - c.int_commit;
        room_fp = plan_count[t].fp_alloc - c.fp_commit;
      end
      u_commit_if.count[t] = TAKE_W'(rand_range(0, min(WIDTH, room_rob)));
      u_commit_if.load_count[t] = TAKE_W'(rand_range(0, min(int'(u_commit_if.count[t]),
                                                            room_lq)));
      u_commit_if.store_count[t] = 2'(rand_range(0, min(2, room_sq)));
      u_commit_if.int_count[t] = TAKE_W'(rand_range(0, min(int'(u_commit_if.count[t]),
                                                           room_int)));
      u_commit_if.fp_count[t] = TAKE_W'(rand_range(0, min(int'(u_commit_if.count[t]),
                                                          room_fp)));
      u_wb_if.st_drained[t] = 2'(rand_range(0, min(2, c.sq_commit - c.sq_head)));

      // Planned restore: no grant for the thread. The commit register may
      // still bring commits of the cycle before, which are older than the
      // recovery point.
      if (planned && plan_left[t] == 0) begin
        u_flush_if.kill[t].valid = 1'b1;
        u_flush_if.restore_ckpt[t] = 1'b1;
        u_flush_if.ckpt[t] = ckpt_id_t'(plan_id[t]);
        restore_state[t] = plan_state[t];
        continue;
      end

      if (!planned && rand_range(0, 999) < knob_kill) begin
        if (rand_range(0, 2) != 0) begin
          // Plan a restore two cycles on, to tails held now
          if (state_port < 2) begin
            count_t keep;
            keep.rob_alloc = rand_range(c.rob_head + int'(u_commit_if.count[t]), c.rob_alloc);
            keep.lq_alloc = rand_range(c.lq_head + int'(u_commit_if.load_count[t]), c.lq_alloc);
            keep.sq_alloc = rand_range(c.sq_commit + int'(u_commit_if.store_count[t]),
                                       c.sq_alloc);
            keep.int_alloc = rand_range(c.int_commit + int'(u_commit_if.int_count[t]),
                                        c.int_alloc);
            keep.fp_alloc = rand_range(c.fp_commit + int'(u_commit_if.fp_count[t]), c.fp_alloc);
            plan_left[t] = 2;
            plan_id[t] = next_ckpt;
            plan_count[t] = keep;
            plan_state[t] = state_of(t, keep);
            record_state(state_port, t, plan_id[t], plan_state[t]);
            state_port++;
            next_ckpt = (next_ckpt + 1) % CHECKPOINTS;
          end
        end else begin
          // Full flush: no grant for the thread
          u_flush_if.kill[t].valid = 1'b1;
          u_flush_if.kill[t].all = 1'b1;
          continue;
        end
      end

      // Grants within the free entries
      c = cnt[t];
      u_ts_credit_if.grant_rob[t] = TAKE_W'(rand_range(0, min(WIDTH, size_of(ROB_ENTRIES)
                                                               - (c.rob_alloc - c.rob_head))));
      u_ts_credit_if.grant_lq[t] = TAKE_W'(rand_range(0, min(int'(u_ts_credit_if.grant_rob[t]),
                                                          size_of(LQ_IDS) - (c.lq_alloc - c.lq_head))));
      u_ts_credit_if.grant_sq[t] = TAKE_W'(rand_range(0, min(int'(u_ts_credit_if.grant_rob[t])
                                                          - int'(u_ts_credit_if.grant_lq[t]),
                                                          size_of(SQ_IDS) - (c.sq_alloc - c.sq_head))));
      u_ts_credit_if.grant_int[t] = TAKE_W'(rand_range(0, int'(u_ts_credit_if.grant_rob[t])));
      u_ts_credit_if.grant_fp[t] = TAKE_W'(rand_range(0, int'(u_ts_credit_if.grant_rob[t])
                                                      - int'(u_ts_credit_if.grant_int[t])));
    end
  endtask

  function automatic int reg_mod(input int value);
    return ((value % REG_MOD) + REG_MOD) % REG_MOD;
  endfunction

  function automatic int min(input int a, input int b);
    return (a < b) ? a : b;
  endfunction

  // Counter model at the end of the cycle
  task automatic advance_counters();
    for (int t = 0; t < NT; t++) begin
      cnt[t].rob_head += int'(u_commit_if.count[t]);
      cnt[t].lq_head += int'(u_commit_if.load_count[t]);
      cnt[t].sq_commit += int'(u_commit_if.store_count[t]);
      cnt[t].sq_head += int'(u_wb_if.st_drained[t]);
      cnt[t].int_commit += int'(u_commit_if.int_count[t]);
      cnt[t].fp_commit += int'(u_commit_if.fp_count[t]);
      if (u_flush_if.kill[t].valid && u_flush_if.restore_ckpt[t]) begin
        alloc_state_t state;
        state = restore_state[t];
        cnt[t].rob_alloc = count_of(int'(state.rob_tail), ROB_ENTRIES, ROB_IDX_W, t,
                                    cnt[t].rob_head, cnt[t].rob_alloc);
        cnt[t].lq_alloc = count_of(int'(state.lq_tail), LQ_IDS, LQ_IDX_W, t, cnt[t].lq_head,
                                   cnt[t].lq_alloc);
        cnt[t].sq_alloc = count_of(int'(state.sq_tail), SQ_IDS, SQ_IDX_W, t, cnt[t].sq_commit,
                                   cnt[t].sq_alloc);
        cnt[t].int_alloc = cnt[t].int_commit + reg_mod(int'(state.int_alloc) - cnt[t].int_commit);
        cnt[t].fp_alloc = cnt[t].fp_commit + reg_mod(int'(state.fp_alloc) - cnt[t].fp_commit);
        seen_restore++;
      end else if (u_flush_if.kill[t].valid) begin
        cnt[t].rob_alloc = cnt[t].rob_head;
        cnt[t].lq_alloc = cnt[t].lq_head;
        cnt[t].sq_alloc = cnt[t].sq_commit;
        cnt[t].int_alloc = cnt[t].int_commit;
        cnt[t].fp_alloc = cnt[t].fp_commit;
        seen_flush++;
      end else begin
        cnt[t].rob_alloc += int'(u_ts_credit_if.grant_rob[t]);
        cnt[t].lq_alloc += int'(u_ts_credit_if.grant_lq[t]);
        cnt[t].sq_alloc += int'(u_ts_credit_if.grant_sq[t]);
        cnt[t].int_alloc += int'(u_ts_credit_if.grant_int[t]);
        cnt[t].fp_alloc += int'(u_ts_credit_if.grant_fp[t]);
      end
    end
  endtask

  // REGAIN
  // The register view of each thread before the clock edge, so the regain
  // after a recovery is the drop of its used and in-flight counts.
  bit     killed_now[NT];
  count_t view_before[NT];
  int     seen_regain;

  task automatic record_view();
    for (int t = 0; t < NT; t++) begin
      killed_now[t] = u_flush_if.kill[t].valid;
      view_before[t] = shown(t);
    end
  endtask

  function automatic int clamp_regain(input int drop);
    if (drop < 0) return 0;
    return (drop > WIDTH) ? WIDTH : drop;
  endfunction

  task automatic check_regain();
    for (int t = 0; t < NT; t++) begin
      count_t b;
      count_t a;
      int     expected[5];
      int     got[5];
      if (!u_cfg_if.active[t]) continue;
      b = view_before[t];
      a = shown(t);
      expected = '{default: 0};
      if (killed_now[t]) begin
        expected[0] = clamp_regain((b.rob_alloc - b.rob_head) - (a.rob_alloc - a.rob_head));
        expected[1] = clamp_regain((b.lq_alloc - b.lq_head) - (a.lq_alloc - a.lq_head));
        expected[2] = clamp_regain((b.sq_alloc - b.sq_head) - (a.sq_alloc - a.sq_head));
        expected[3] = clamp_regain((b.int_alloc - b.int_commit) - (a.int_alloc - a.int_commit));
        expected[4] = clamp_regain((b.fp_alloc - b.fp_commit) - (a.fp_alloc - a.fp_commit));
        if (expected[0] != 0 || expected[3] != 0) seen_regain++;
      end
      got[0] = int'(u_credit_if.regain_rob[t]);
      got[1] = int'(u_credit_if.regain_lq[t]);
      got[2] = int'(u_credit_if.regain_sq[t]);
      got[3] = int'(u_credit_if.regain_int[t]);
      got[4] = int'(u_credit_if.regain_fp[t]);
      if (got != expected) begin
        $error("cycle %0d: thread %0d regain rob %0d lq %0d sq %0d int %0d fp %0d, expected %0d %0d %0d %0d %0d",
               cycle, t, got[0], got[1], got[2], got[3], got[4], expected[0], expected[1],
               expected[2], expected[3], expected[4]);
        errors++;
      end
    end
  endtask

  task automatic drive_ds();
    int writes[NQ];
    for (int q = 0; q < NQ; q++) writes[q] = 0;
    for (int s = 0; s < WIDTH; s++) begin
      u_ds_if.slot[s] = rand_slot();
      if (u_ds_if.slot[s].valid && executes(u_ds_if.slot[s].uop)) writes[int'(u_ds_if.slot[s].iq)]++;
    end
    for (int w = 0; w < NUM_WAKE; w++) begin
      wakeup_t wk;
      wk = rand_wake();
      case (w / 2)
        0: u_wake_if.wake_int_a[w % 2] = wk;
        1: u_wake_if.wake_int_b[w % 2] = wk;
        2: u_wake_if.wake_mem[w % 2] = wk;
        3: u_wake_if.wake_fp[w % 2] = wk;
        default: u_wake_if.wake_late[w % 2] = wk;
      endcase
    end
    u_wake_if.close_mask = (rand_range(0, 3) == 0) ? shadow_t'(1 << rand_range(0, 5)) : '0;
    u_wake_if.cancel_mask = (rand_range(0, 3) == 0) ? shadow_t'(1 << rand_range(0, 5)) : '0;
    u_wake_if.cancel_mask &= ~u_wake_if.close_mask;
    drop_cancelled_wakeups();
    for (int q = 0; q < NQ; q++) begin
      for (int k = 0; k < 2; k++) set_port_occ(q, k, rand_range(0, 7));
      set_free(q, rand_range(writes[q], 12));
    end
  endtask

  // Producers never broadcast a bit of the cycle's cancel
  task automatic drop_cancelled_wakeups();
    for (int k = 0; k < 2; k++) begin
      if ((u_wake_if.wake_int_a[k].shadow & u_wake_if.cancel_mask) != 0)
        u_wake_if.wake_int_a[k].valid = 1'b0;
      if ((u_wake_if.wake_int_b[k].shadow & u_wake_if.cancel_mask) != 0)
        u_wake_if.wake_int_b[k].valid = 1'b0;
      if ((u_wake_if.wake_mem[k].shadow & u_wake_if.cancel_mask) != 0)
        u_wake_if.wake_mem[k].valid = 1'b0;
      if ((u_wake_if.wake_fp[k].shadow & u_wake_if.cancel_mask) != 0)
        u_wake_if.wake_fp[k].valid = 1'b0;
      if ((u_wake_if.wake_late[k].shadow & u_wake_if.cancel_mask) != 0)
        u_wake_if.wake_late[k].valid = 1'b0;
    end
  endtask

  task automatic set_port_occ(input int q, input int k, input int value);
    case (q)
      IQ_A: u_iq_a_if.port_occ[k] = IQ_COUNT_W'(value);
      IQ_B: u_iq_b_if.port_occ[k] = IQ_COUNT_W'(value);
      IQ_MEM: u_iq_mem_if.port_occ[k] = IQ_COUNT_W'(value);
      default: u_iq_fp_if.port_occ[k] = IQ_COUNT_W'(value);
    endcase
  endtask

  task automatic set_free(input int q, input int value);
    case (q)
      IQ_A: u_iq_a_if.free_count = IQ_COUNT_W'(value);
      IQ_B: u_iq_b_if.free_count = IQ_COUNT_W'(value);
      IQ_MEM: u_iq_mem_if.free_count = IQ_COUNT_W'(value);
      default: u_iq_fp_if.free_count = IQ_COUNT_W'(value);
    endcase
  endtask

  task automatic reset_model();
    for (int t = 0; t < NT; t++) cnt[t] = '{default: 0};
    for (int t = 0; t < NT; t++) drained_last[t] = '0;
    reset_entries(1'b0);
    for (int p = 0; p < INT_PREGS; p++) begin
      int_ready[p] = 1;
      int_shadow[p] = '0;
    end
    for (int p = 0; p < FP_PREGS; p++) begin
      fp_ready[p] = 1;
      fp_shadow[p] = '0;
    end
    for (int w = 0; w < NUM_WAKE; w++) held_wake[w] = '0;
  endtask

  task automatic quiet_inputs();
    u_cfg_if.repartition = 1'b0;
    u_cfg_if.drain = 1'b0;
    u_ckpt_if.alloc_state_valid = '0;
    u_ckpt_if.alloc_state_id = '0;
    u_ckpt_if.alloc_state = '0;
    for (int t = 0; t < NT; t++) begin
      u_flush_if.kill[t] = '0;
      u_flush_if.restore_ckpt[t] = 1'b0;
      u_flush_if.ckpt[t] = '0;
      plan_left[t] = 0;
      u_ts_credit_if.grant_rob[t] = '0;
      u_ts_credit_if.grant_lq[t] = '0;
      u_ts_credit_if.grant_sq[t] = '0;
      u_ts_credit_if.grant_int[t] = '0;
      u_ts_credit_if.grant_fp[t] = '0;
      u_commit_if.count[t] = '0;
      u_commit_if.int_count[t] = '0;
      u_commit_if.fp_count[t] = '0;
      u_commit_if.load_count[t] = '0;
      u_commit_if.store_count[t] = '0;
      u_wb_if.st_drained[t] = '0;
    end
    for (int s = 0; s < WIDTH; s++) u_ds_if.slot[s] = '0;
    u_wake_if.wake_int_a = '0;
    u_wake_if.wake_int_b = '0;
    u_wake_if.wake_mem = '0;
    u_wake_if.wake_fp = '0;
    u_wake_if.wake_late = '0;
    u_wake_if.close_mask = '0;
    u_wake_if.cancel_mask = '0;
    for (int q = 0; q < NQ; q++) begin
      set_free(q, 12);
      set_port_occ(q, 0, 0);
      set_port_occ(q, 1, 0);
    end
  endtask

  // Reset puts the reset mode in force, as the register block does, and a
  // test in another mode repartitions to it afterwards.
  task automatic do_reset();
    rst_n = 1'b0;
    mode = kv_ctrl_regs_pkg::CTRL_REGS_RESET.mode;
    u_cfg_if.mode = mode;
    u_cfg_if.active = mode_active(mode);
    quiet_inputs();
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    reset_model();
  endtask

  // One clocked step with the inputs already driven
  task automatic step();
    #4;
    record_view();
    check_ds();
    advance_counters();
    advance_entries();
    advance_ready();
    latch_drains();
    @(posedge clk);
    #1;
    check_credit();
    check_recount();
    check_regain();
  endtask

  task automatic random_phase(input string name, input mode_e new_mode, input int cycles);
    mode = new_mode;
    u_cfg_if.mode = new_mode;
    u_cfg_if.active = mode_active(new_mode);
    for (int k = 0; k < cycles; k++) begin
      drive_counters();
      drive_ds();
      step();
    end
    $display("phase %s done at cycle %0d", name, cycle);
  endtask

  // Drain every queue, pulse repartition, then run in the new mode
  task automatic repartition_to(input mode_e new_mode);
    quiet_inputs();
    for (int t = 0; t < NT; t++) begin
      while (cnt[t].rob_head != cnt[t].rob_alloc || cnt[t].lq_head != cnt[t].lq_alloc
             || cnt[t].sq_commit != cnt[t].sq_alloc || cnt[t].sq_head != cnt[t].sq_commit
             || cnt[t].int_commit != cnt[t].int_alloc || cnt[t].fp_commit != cnt[t].fp_alloc) begin
        count_t c;
        quiet_inputs();
        c = shown(t);
        u_commit_if.count[t] = TAKE_W'(min(WIDTH, c.rob_alloc - c.rob_head));
        u_commit_if.load_count[t] = TAKE_W'(min(WIDTH, c.lq_alloc - c.lq_head));
        u_commit_if.store_count[t] = 2'(min(2, c.sq_alloc - c.sq_commit));
        u_commit_if.int_count[t] = TAKE_W'(min(WIDTH, c.int_alloc - c.int_commit));
        u_commit_if.fp_count[t] = TAKE_W'(min(WIDTH, c.fp_alloc - c.fp_commit));
        u_wb_if.st_drained[t] = 2'(min(2, cnt[t].sq_commit - cnt[t].sq_head));
        step();
      end
    end
    quiet_inputs();
    u_cfg_if.repartition = 1'b1;
    #4;
    check_ds();
    advance_ready();
    latch_drains();
    @(posedge clk);
    #1;
    for (int t = 0; t < NT; t++) begin
      cnt[t].rob_alloc = 0;
      cnt[t].rob_head = 0;
      cnt[t].lq_alloc = 0;
      cnt[t].lq_head = 0;
      cnt[t].sq_alloc = 0;
      cnt[t].sq_commit = 0;
      cnt[t].sq_head = 0;
    end
    reset_entries(1'b1);
    u_cfg_if.repartition = 1'b0;
    mode = new_mode;
    u_cfg_if.mode = new_mode;
    u_cfg_if.active = mode_active(new_mode);
    #1;
    for (int t = 0; t < NT; t++) begin
      if (u_credit_if.rob_free[t] !== '0 || u_credit_if.lq_free[t] !== '0
          || u_credit_if.sq_free[t] !== '0) begin
        $error("cycle %0d: thread %0d shows free entries in the cycle after a repartition",
               cycle, t);
        errors++;
      end
    end
    seen_repartition++;
  endtask

  // DIRECTED CLOSE AND CANCEL CASES
  // A load's speculative wakeup readies tag 5 with slot 2 in cycle W. In W+1
  // a consumer at DS reads it while slot 2 is cancelled, so it must enter not
  // ready. Tag 6 is readied with slot 3 and read in the cycle that closes
  // slot 3, so it enters ready with an empty mask.
  task automatic dr4_case();
    rn_slot_t slot;
    quiet_inputs();
    u_wake_if.wake_mem[0] = '{valid: 1'b1, rclass: RC_INT, tag: ptag_t'(5),
                              shadow: shadow_t'(6'b000100), tid: '0};
    u_wake_if.wake_mem[1] = '{valid: 1'b1, rclass: RC_INT, tag: ptag_t'(6),
                              shadow: shadow_t'(6'b001000), tid: '0};
    step();

    quiet_inputs();
    slot = '0;
    slot.valid = 1'b1;
    slot.uop.uclass = UC_ALU;
    slot.iq = 2'(IQ_A);
    slot.uop.src1 = '{valid: 1'b1, rclass: RC_INT, areg: areg_t'(1)};
    slot.uop.src2 = '{valid: 1'b1, rclass: RC_INT, areg: areg_t'(2)};
    slot.psrc1 = ptag_t'(5);
    slot.psrc2 = ptag_t'(6);
    u_ds_if.slot[0] = slot;
    u_wake_if.cancel_mask = shadow_t'(6'b000100);
    u_wake_if.close_mask = shadow_t'(6'b001000);
    #4;
    if (u_iq_a_if.wr_entry[0].src1_ready !== 1'b0) begin
      $error("cycle %0d: source readied by a cancelled load entered ready", cycle);
      errors++;
    end
    if (u_iq_a_if.wr_entry[0].src2_ready !== 1'b1 || u_iq_a_if.wr_entry[0].src2_shadow !== '0) begin
      $error("cycle %0d: source read in its close cycle kept the closed bit", cycle);
      errors++;
    end
    #0;
    record_view();
    check_ds();
    advance_counters();
    advance_entries();
    advance_ready();
    latch_drains();
    @(posedge clk);
    #1;
    check_credit();
    check_recount();
    check_regain();
    quiet_inputs();
  endtask

  // FLUSH AFTER COMMITS OF THE SAME CYCLE
  // A thread holds two addi and an ecall. In cycle R both addi commit and the
  // ecall faults at the head, and in R+1 the thread is flushed. The flush must
  // count the two commits of R, or the in-flight count becomes -2 and the
  // register cap check never passes again.
  task automatic tr2_case();
    int t;
    int cap;
    int room;
    int take;
    t = (NT > 2) ? 2 : NT - 1;
    cap = INT_PREGS - NT * ARCH_REGS - (NT - 1) * REG_RESERVE;

    // Start from an empty thread
    quiet_inputs();
    u_flush_if.kill[t].valid = 1'b1;
    u_flush_if.kill[t].all = 1'b1;
    step();
    quiet_inputs();
    step();

    quiet_inputs();
    u_ts_credit_if.grant_rob[t] = TAKE_W'(3);
    u_ts_credit_if.grant_int[t] = TAKE_W'(2);
    step();
    quiet_inputs();
    step();

    quiet_inputs();
    u_commit_if.count[t] = TAKE_W'(2);
    u_commit_if.int_count[t] = TAKE_W'(2);
    step();

    quiet_inputs();
    u_flush_if.kill[t].valid = 1'b1;
    u_flush_if.kill[t].all = 1'b1;
    #2;
    if (int'(u_credit_if.int_inflight[t]) != 0) begin
      $error("cycle %0d: thread %0d has %0d integer registers in flight in its flush cycle, expected 0",
             cycle, t, u_credit_if.int_inflight[t]);
      errors++;
    end
    step();

    quiet_inputs();
    room = cap - int'(u_credit_if.int_inflight[t]);
    if (int'(u_credit_if.int_inflight[t]) != 0 || room < 1) begin
      $error("cycle %0d: thread %0d has %0d integer registers in flight after its flush, so the cap of %0d leaves room for %0d",
             cycle, t, u_credit_if.int_inflight[t], cap, room);
      errors++;
    end
    take = (room > WIDTH) ? WIDTH : ((room < 0) ? 0 : room);
    u_ts_credit_if.grant_rob[t] = TAKE_W'(take);
    u_ts_credit_if.grant_int[t] = TAKE_W'(take);
    step();
    quiet_inputs();
    step();
    if (take == 0 || int'(u_credit_if.int_inflight[t]) != take) begin
      $error("cycle %0d: thread %0d shows %0d integer registers in flight after a grant of %0d",
             cycle, t, u_credit_if.int_inflight[t], take);
      errors++;
    end
    seen_tr2++;
  endtask

  // REGAIN AFTER A WRONG PATH
  // Thread t fills its whole reorder buffer share on a wrong path behind a
  // branch at its third entry. The branch's restore in R+1 also brings the
  // two commits of R through the commit register. In R+2 the thread's count
  // is exact and the regain holds six, the most that one group can use.
  // A second, shorter wrong path then checks an amount below the clamp.
  task automatic start_empty(input int t);
    quiet_inputs();
    u_flush_if.kill[t].valid = 1'b1;
    u_flush_if.kill[t].all = 1'b1;
    step();
    quiet_inputs();
    step();
  endtask

  task automatic fill_thread(input int t, input int entries);
    int left;
    left = entries;
    while (left > 0) begin
      int take;
      take = (left > WIDTH) ? WIDTH : left;
      quiet_inputs();
      u_ts_credit_if.grant_rob[t] = TAKE_W'(take);
      u_ts_credit_if.grant_int[t] = TAKE_W'(take / 2);
      u_ts_credit_if.grant_lq[t] = TAKE_W'(1);
      u_ts_credit_if.grant_fp[t] = TAKE_W'(1);
      step();
      left -= take;
    end
    quiet_inputs();
    step();
  endtask

  task automatic expect_regain(input int t, input int rob, input int int_regs, input string what);
    if (int'(u_credit_if.regain_rob[t]) != rob || int'(u_credit_if.regain_int[t]) != int_regs) begin
      $error("cycle %0d: thread %0d regain after %s: rob %0d int %0d, expected %0d and %0d", cycle,
             t, what, u_credit_if.regain_rob[t], u_credit_if.regain_int[t], rob, int_regs);
      errors++;
    end
  endtask

  task automatic regain_case();
    int           t;
    count_t       c;
    alloc_state_t state;
    t = NT - 1;
    start_empty(t);
    fill_thread(t, size_of(ROB_ENTRIES));
    if (int'(u_credit_if.rob_free[t]) != 0) begin
      $error("cycle %0d: thread %0d still shows %0d free entries after filling its share", cycle,
             t, u_credit_if.rob_free[t]);
      errors++;
    end

    // R+1: restore to the entry after the branch, with two commits of R
    quiet_inputs();
    c = cnt[t];
    state.rob_tail = rob_id_t'(id_of(c.rob_head + 3, ROB_ENTRIES, ROB_IDX_W, t));
    state.lq_tail = lq_id_t'(id_of(c.lq_head + 1, LQ_IDS, LQ_IDX_W, t));
    state.sq_tail = sq_id_t'(id_of(c.sq_alloc, SQ_IDS, SQ_IDX_W, t));
    state.int_alloc = PCOUNT_W'(c.int_commit + 1);
    state.fp_alloc = PCOUNT_W'(c.fp_commit + 1);
    record_state(0, t, 3, state);
    step();
    quiet_inputs();
    step();
    quiet_inputs();
    u_commit_if.count[t] = TAKE_W'(2);
    u_commit_if.int_count[t] = TAKE_W'(1);
    u_flush_if.kill[t].valid = 1'b1;
    u_flush_if.restore_ckpt[t] = 1'b1;
    u_flush_if.ckpt[t] = ckpt_id_t'(3);
    restore_state[t] = state;
    step();
    expect_regain(t, WIDTH, WIDTH, "a full wrong path");
    if (int'(u_credit_if.rob_free[t]) != size_of(ROB_ENTRIES) - 1) begin
      $error("cycle %0d: thread %0d shows %0d free entries after its restore, expected %0d", cycle,
             t, u_credit_if.rob_free[t], size_of(ROB_ENTRIES) - 1);
      errors++;
    end
    quiet_inputs();
    step();
    expect_regain(t, 0, 0, "the cycle after");

    // Ten more entries, and a restore that keeps six of the eleven held
    fill_thread(t, 10);
    quiet_inputs();
    c = cnt[t];
    state.rob_tail = rob_id_t'(id_of(c.rob_head + 7, ROB_ENTRIES, ROB_IDX_W, t));
    state.lq_tail = lq_id_t'(id_of(c.lq_alloc, LQ_IDS, LQ_IDX_W, t));
    state.sq_tail = sq_id_t'(id_of(c.sq_alloc, SQ_IDS, SQ_IDX_W, t));
    state.int_alloc = PCOUNT_W'(c.int_alloc - 3);
    state.fp_alloc = PCOUNT_W'(c.fp_alloc);
    record_state(1, t, 17, state);
    step();
    quiet_inputs();
    step();
    quiet_inputs();
    u_flush_if.kill[t].valid = 1'b1;
    u_flush_if.restore_ckpt[t] = 1'b1;
    u_flush_if.ckpt[t] = ckpt_id_t'(17);
    restore_state[t] = state;
    step();
    expect_regain(t, 4, 3, "a short wrong path");
    seen_regain_case++;
  endtask

  // FULL FLUSH WITH COMMITS OF THE EVENT CYCLE
  // Two addi and an ecall are held. The addi commit in R, the ecall faults
  // at the head in R, and the commit register brings the two commits in
  // R+1, the cycle of the full flush. In R+2 nothing is in flight and the
  // regain holds all three entries and both registers.
  task automatic flush_regain_case();
    int t;
    t = 0;
    start_empty(t);
    quiet_inputs();
    u_ts_credit_if.grant_rob[t] = TAKE_W'(3);
    u_ts_credit_if.grant_int[t] = TAKE_W'(2);
    step();
    quiet_inputs();
    step();
    quiet_inputs();
    step();

    quiet_inputs();
    u_commit_if.count[t] = TAKE_W'(2);
    u_commit_if.int_count[t] = TAKE_W'(2);
    u_flush_if.kill[t].valid = 1'b1;
    u_flush_if.kill[t].all = 1'b1;
    step();
    expect_regain(t, 3, 2, "a full flush with commits in its event cycle");
    if (int'(u_credit_if.int_inflight[t]) != 0 || int'(u_credit_if.rob_free[t])
        != size_of(ROB_ENTRIES)) begin
      $error("cycle %0d: thread %0d shows %0d registers in flight and %0d free entries after its flush",
             cycle, t, u_credit_if.int_inflight[t], u_credit_if.rob_free[t]);
      errors++;
    end
    seen_regain_case++;
  endtask

  // MAIN
  initial begin
    int unsigned seed;
    string       test_name;
    errors = 0;
    seen_wake_capture = 0;
    seen_close_capture = 0;
    seen_cancel_source = 0;
    seen_group_dep = 0;
    seen_cancel_drop = 0;
    seen_restore = 0;
    next_ckpt = 0;
    seen_flush = 0;
    seen_repartition = 0;
    seen_ds_kill = 0;
    seen_tr2 = 0;
    seen_regain = 0;
    seen_regain_case = 0;
    seed = $urandom;
    $display("tb_dispatch: first random draw %0d", seed);
    u_cfg_if.policy = POLICY_RR;
    knob_kill = 20;
    knob_hot = 70;
    do_reset();
    repartition_to(MODE_SMT4);

    if (!$value$plusargs("TEST=%s", test_name)) test_name = "all";
    if (test_name == "tr2") begin
      tr2_case();
      random_phase("after the flush", MODE_SMT4, 500);
      tr2_case();
      flush_regain_case();
      regain_case();
      random_phase("after the regain cases", MODE_SMT4, 500);
      if (errors != 0) $fatal(1, "tb_dispatch: %0d errors", errors);
      $display("TEST PASSED tb_dispatch tr2");
      $finish;
    end

    dr4_case();
    tr2_case();
    flush_regain_case();
    regain_case();
    random_phase("four threads", MODE_SMT4, 4000);
    repartition_to(MODE_SMT2);
    random_phase("two threads", MODE_SMT2, 3000);
    repartition_to(MODE_SMT1);
    random_phase("one thread", MODE_SMT1, 3000);
    repartition_to(MODE_SMT4);
    knob_hot = 95;
    random_phase("hot tags", MODE_SMT4, 3000);

    // Reset in mid-traffic, then traffic from the first cycle after it
    repeat (5) begin
      drive_counters();
      drive_ds();
      step();
    end
    do_reset();
    random_phase("after reset", kv_ctrl_regs_pkg::CTRL_REGS_RESET.mode, 2000);
    repartition_to(MODE_SMT4);
    dr4_case();

    $display("wake captures %0d, close %0d, cancelled sources %0d, group dependences %0d, dropped wakeups %0d, restores %0d, flushes %0d, repartitions %0d, killed DS slots %0d",
             seen_wake_capture, seen_close_capture, seen_cancel_source, seen_group_dep,
             seen_cancel_drop, seen_restore, seen_flush, seen_repartition, seen_ds_kill);
    if (seen_wake_capture == 0 || seen_close_capture == 0 || seen_cancel_source == 0
        || seen_group_dep == 0 || seen_cancel_drop == 0 || seen_restore == 0 || seen_flush == 0
        || seen_repartition == 0 || seen_tr2 == 0 || seen_regain == 0
        || seen_regain_case != 2) begin
      $error("a case of the random stimulus was never reached");
      errors++;
    end
    if (errors != 0) $fatal(1, "tb_dispatch: %0d errors", errors);
    $display("TEST PASSED tb_dispatch");
    $finish;
  end

endmodule
