// Thread select limits and thread order, built a cycle ahead from registers.
module kv_thread_select_limits
  import kv_pkg::*;
  import kv_thread_select_pkg::*;
(
    input logic clk,
    input logic rst_n,
    kv_cfg_if.unit cfg,
    kv_flush_if.unit flush,
    kv_wb_if.unit wbus,
    kv_fl_if.ts int_fl,
    kv_fl_if.ts fp_fl,
    kv_ckpt_if.ts ckpt,
    kv_credit_if.ts credit,
    kv_iq_if.ts iq_a,
    kv_iq_if.ts iq_b,
    kv_iq_if.ts iq_mem,
    kv_iq_if.ts iq_fp,

    // GRANT OF THIS CYCLE
    input take_t [NUM_THREADS-1:0][NUM_RES-1:0] grant,
    input take_hot_t [NUM_THREADS-1:0][NUM_RES-1:0] deduct_first,  // one-hot
    input take_t [NUM_THREADS-1:0][NUM_RES-1:0] deduct_second,
    input take_hot_t [NUM_RES-1:0] first_grant_hot,  // first position's grant
    input take_t [NUM_RES-1:0] second_grant,

    // LIMITS AND ORDER FOR THIS CYCLE
    input take_t [NUM_RES-1:0] offer_limit,  // checkpoint ids left to grant
    output room_t [NUM_THREADS-1:0][NUM_RES-1:0] lim_own,  // thread's own cap or partition
    output logic [NUM_THREADS-1:0][NUM_RES-1:0] own_one,  // own room for one, without the regain
    output room_t [NUM_THREADS-1:0][NUM_RES-1:0] lim_pool,  // shared pool less the others' reserves
    output room_t [NUM_THREADS-1:0][NUM_RES-1:0] lim_offer,  // pre-picked tags and offered ids
    output take_t [NUM_THREADS-1:0][NUM_RES-1:0] reserve,  // pool reserve each thread is owed
    output take_t [NUM_THREADS-1:0][NUM_RES-1:0] grant_prev,  // grant of the previous cycle
    output tmask_t recover,  // cycle after the restore cycle
    output tmask_t gated,  // behind every ungated thread
    output logic [NUM_THREADS-1:0][NUM_THREADS-1:0] ahead_of  // t goes ahead of u
);

  typedef logic [1:0] rank_class_t;

  localparam rank_class_t CLASS_RECOVER_BRANCH = 2'd0;
  localparam rank_class_t CLASS_RECOVER_FLUSH = 2'd1;
  localparam rank_class_t CLASS_NORMAL = 2'd2;
  localparam rank_class_t CLASS_GATED = 2'd3;

  // COUNTS OF THE OTHER UNITS
  tmask_t kill_valid;
  tmask_t kill_all;
  logic [NUM_IQS-1:0][NUM_THREADS-1:0][IQ_COUNT_W-1:0] iq_occ;
  logic [NUM_IQS-1:0][IQ_COUNT_W-1:0] iq_free;
  logic [NUM_IQS-1:0][NUM_THREADS-1:0][TAKE_W-1:0] iq_regain;
  take_t [NUM_THREADS-1:0][NUM_RES-1:0] regain_own;
  take_t [NUM_THREADS-1:0][NUM_RES-1:0] regain_pool;

  assign iq_occ = {iq_fp.occ, iq_mem.occ, iq_b.occ, iq_a.occ};
  assign iq_free = {iq_fp.free_count, iq_mem.free_count, iq_b.free_count, iq_a.free_count};
  assign iq_regain = {iq_fp.regain, iq_mem.regain, iq_b.regain, iq_a.regain};

  assign kill_valid = kill_mask(flush.kill);

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) kill_all[t] = flush.kill[t].all;
  end

  // Regains of the units, one per limit and resource. The pool of a
  // register class regains what the allocation counters show freed, which
  // needs no scan of the free list's banks.
  always_comb begin
    regain_own  = '0;
    regain_pool = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      regain_own[t][RES_ROB]   = credit.regain_rob[t];
      regain_own[t][RES_LQ]    = credit.regain_lq[t];
      regain_own[t][RES_SQ]    = credit.regain_sq[t];
      regain_own[t][RES_INT]   = credit.regain_int[t];
      regain_own[t][RES_FP]    = credit.regain_fp[t];
      regain_own[t][RES_CKPT]  = take_t'(ckpt.regain[t]);
      regain_pool[t][RES_INT]  = credit.regain_int[t];
      regain_pool[t][RES_FP]   = credit.regain_fp[t];
      regain_pool[t][RES_CKPT] = take_t'(ckpt.regain[t]);
      for (int q = 0; q < NUM_IQS; q++) begin
        regain_own[t][RES_IQ0+q]  = iq_regain[q][t];
        regain_pool[t][RES_IQ0+q] = iq_regain[q][t];
      end
    end
  end

  // GRANT PIPELINE
  take_t [NUM_THREADS-1:0][NUM_RES-1:0] grant_q;  // group in RN1
  take_t [NUM_THREADS-1:0][NUM_RES-1:0] rn2_q;
  take_t [NUM_THREADS-1:0][NUM_RES-1:0] ds_q;
  deduct_t [NUM_THREADS-1:0][NUM_RES-1:0] flight_q;  // groups in RN2 and DS
  deduct_t [NUM_RES-1:0] flight_total_q;
  take_t [NUM_RES-1:0] take_kept_q;  // tags RN1 took in the previous cycle
  take_hot_t [NUM_THREADS-1:0][NUM_RES-1:0] deduct_first_q;
  take_t [NUM_THREADS-1:0][NUM_RES-1:0] deduct_second_q;
  take_hot_t [NUM_RES-1:0] first_grant_q;
  take_t [NUM_RES-1:0] second_grant_q;

  // RESERVES AND EARLY LEVELS
  // An own level is read up to twice WIDTH, a room of WIDTH above a grant of WIDTH
  localparam int unsigned OWN_SPAN = 2 * WIDTH - EARLY_LOW;

  typedef logic [OWN_SPAN:0] own_level_t;

  take_t [NUM_THREADS-1:0][NUM_RES-1:0] reserve_q;
  own_level_t [NUM_THREADS-1:0][NUM_RES-1:0] own_level_q;
  early_level_t [NUM_THREADS-1:0][NUM_RES-1:0] pool_level_q;

  // ORDER
  tmask_t recover_q;
  tid_t rr_q;
  tmask_t gated_q;
  logic [NUM_THREADS-1:0][NUM_THREADS-1:0] ahead_q;

  // GRANTS STILL AHEAD OF THE COUNTS
  // A killed thread's groups in RN1, RN2 and DS never reach a count, so
  // they are left out of its own limits. The totals keep them a cycle longer.
  take_t [NUM_THREADS-1:0][NUM_RES-1:0] grant_kept;
  deduct_t [NUM_THREADS-1:0][NUM_RES-1:0] flight_kept;
  deduct_t [NUM_THREADS-1:0][NUM_RES-1:0] flight_d;
  deduct_t [NUM_RES-1:0] flight_total_d;

  // RN1 takes the tags of the grants in it, less a killed thread's, which is
  // the take count of the free lists
  take_t [NUM_RES-1:0] take_kept_d;

  always_comb begin
    take_kept_d = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (!kill_valid[t]) begin
        take_kept_d[RES_INT] = take_kept_d[RES_INT] + grant_q[t][RES_INT];
        take_kept_d[RES_FP]  = take_kept_d[RES_FP] + grant_q[t][RES_FP];
      end
    end
  end

  always_comb begin
    flight_total_d = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int r = 0; r < NUM_RES; r++) begin
        grant_kept[t][r] = kill_valid[t] ? '0 : grant_q[t][r];
        flight_kept[t][r] = kill_valid[t] ? '0 : flight_q[t][r];
        flight_d[t][r] = '0;
        if (FLIGHT_RES[r] && !kill_valid[t]) begin
          flight_d[t][r] = flight_q[t][r] + deduct_t'(grant_q[t][r]) - deduct_t'(ds_q[t][r]);
        end
        flight_total_d[r] += flight_d[t][r];
      end
    end
  end

  // RESERVES
  // A reserve is what a thread still lacks of its share, counting its grants
  // up to the previous cycle. The excess of this cycle's grants over it is
  // taken off the others' pool limits with the deduction.
  calc_t [NUM_THREADS-1:0][NUM_RES-1:0] held;
  take_t [NUM_THREADS-1:0][NUM_RES-1:0] reserve_d;

  function automatic take_t reserve_left(input logic owed, input calc_t share, input calc_t used);
    if (!owed || used >= share) return '0;
    return take_t'(share - used);
  endfunction

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      held[t] = '0;
      held[t][RES_INT] = calc_t'(credit.int_inflight[t]) + calc_t'(grant_kept[t][RES_INT]);
      held[t][RES_FP] = calc_t'(credit.fp_inflight[t]) + calc_t'(grant_kept[t][RES_FP]);
      held[t][RES_CKPT] = calc_t'(ckpt.used[t]) + calc_t'(grant_kept[t][RES_CKPT]);
      for (int q = 0; q < NUM_IQS; q++) begin
        held[t][RES_IQ0+q] = calc_t'(iq_occ[q][t]) + calc_t'(grant_kept[t][RES_IQ0+q])
            + calc_t'(flight_kept[t][RES_IQ0+q]);
      end

      reserve_d[t] = '0;
      reserve_d[t][RES_INT] = reserve_left(cfg.active[t], calc_t'(REG_RESERVE), held[t][RES_INT]);
      reserve_d[t][RES_FP] = reserve_left(cfg.active[t], calc_t'(REG_RESERVE), held[t][RES_FP]);
      reserve_d[t][RES_CKPT] =
          reserve_left(cfg.active[t], calc_t'(CKPT_RESERVE), held[t][RES_CKPT]);
      for (int q = 0; q < NUM_IQS; q++) begin
        reserve_d[t][RES_IQ0+q] =
            reserve_left(cfg.active[t], calc_t'(IQ_RESERVE), held[t][RES_IQ0+q]);
      end
    end
  end

  // RESERVES OF THE POOL VALUES
  // A queue or checkpoint pool value takes each reserve from the counts it
  // is formed with. The reserve register still shows a unit that its thread
  // has just released as held, while the free count already shows it free,
  // so another thread could take it. The grants in RN1 are left out, because
  // the pool value takes off their whole total. The reserve is no less than
  // the register, which the deductions of this cycle's grants were formed
  // with, so a count that shows a grant early costs room but never overfills
  // the pool. A register pool takes the reserve register alone, because
  // the free list shows a release a cycle after dispatch's in-flight count
  // does, in the same cycle as the register.
  take_t [NUM_THREADS-1:0][NUM_RES-1:0] reserve_now;
  take_t [NUM_THREADS-1:0][NUM_RES-1:0] reserve_pool;
  calc_t [NUM_THREADS-1:0][NUM_RES-1:0] reserve_others;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      reserve_now[t] = '0;
      reserve_now[t][RES_CKPT] =
          reserve_left(cfg.active[t], calc_t'(CKPT_RESERVE), calc_t'(ckpt.used[t]));
      for (int q = 0; q < NUM_IQS; q++) begin
        reserve_now[t][RES_IQ0+q] = reserve_left(
          cfg.active[t],
          calc_t'(IQ_RESERVE),
          calc_t'(iq_occ[q][t]) + calc_t'(flight_kept[t][RES_IQ0+q])
        );
      end
      for (int r = 0; r < NUM_RES; r++) begin
        reserve_pool[t][r] = (reserve_now[t][r] > reserve_q[t][r]) ? reserve_now[t][r] :
            reserve_q[t][r];
      end
    end

    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int r = 0; r < NUM_RES; r++) begin
        reserve_others[t][r] = '0;
        for (int u = 0; u < NUM_THREADS; u++) begin
          if (u != t) reserve_others[t][r] += calc_t'(reserve_pool[u][r]);
        end
      end
    end
  end

  // POOL REGAINS
  take_t [NUM_RES-1:0] pool_regained;

  always_comb begin
    pool_regained = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int r = 0; r < NUM_RES; r++) begin
        pool_regained[r] |= take_t'(regain_pool[t][r]);
      end
    end
  end

  // EARLY LIMITS
  // Each count lacks the grants of the groups ahead of it. Counts kept by
  // dispatch, the free lists and the checkpoint store show a grant from two
  // cycles after TS, the queues from four. The grant of the cycle before TS
  // is left to the deduction. A pool value of a thread killed in this cycle
  // leaves out its own groups in RN1, RN2 and DS, which never reach a count.
  // A register pool value also adds this cycle's pool regain. Grants of this
  // cycle may use those tags and come off every pool value as deductions,
  // while the free count shows them only from the next cycle. The deduction
  // of the next cycle is known only after this cycle's fit, so each value is
  // flopped as a level that the deduction shifts.
  own_level_t [NUM_THREADS-1:0][NUM_RES-1:0] own_level_d;
  early_level_t [NUM_THREADS-1:0][NUM_RES-1:0] pool_level_d;
  calc_t [NUM_RES-1:0] grant_total;

  always_comb begin
    for (int r = 0; r < NUM_RES; r++) begin
      grant_total[r] = calc_t'(take_count(first_grant_q[r])) + calc_t'(second_grant_q[r]);
    end

    for (int t = 0; t < NUM_THREADS; t++) begin
      calc_t [NUM_RES-1:0] own_room;
      calc_t [NUM_RES-1:0] pool_room;
      calc_t [NUM_RES-1:0] pool_ahead;
      own_room = '0;
      pool_room = '0;
      pool_ahead = '0;

      own_room[RES_ROB] = calc_t'(credit.rob_free[t]);
      own_room[RES_LQ] = calc_t'(credit.lq_free[t]);
      own_room[RES_SQ] = calc_t'(credit.sq_free[t]);
      own_room[RES_INT] = calc_t'(cfg.cap_int_reg) - calc_t'(credit.int_inflight[t]);
      own_room[RES_FP] = calc_t'(cfg.cap_fp_reg) - calc_t'(credit.fp_inflight[t]);
      own_room[RES_CKPT] = calc_t'(cfg.cap_ckpt) - calc_t'(ckpt.used[t]);
      for (int q = 0; q < NUM_IQS; q++) begin
        own_room[RES_IQ0+q] = calc_t'(cfg.cap_iq[q]) - calc_t'(iq_occ[q][t]);
      end

      pool_room[RES_INT]  = calc_t'(int_fl.free_count) + calc_t'(pool_regained[RES_INT]);
      pool_room[RES_FP]   = calc_t'(fp_fl.free_count) + calc_t'(pool_regained[RES_FP]);
      pool_room[RES_CKPT] = calc_t'(ckpt.free_count);
      for (int q = 0; q < NUM_IQS; q++) begin
        pool_room[RES_IQ0+q] = calc_t'(iq_free[q]) - calc_t'(flight_total_q[RES_IQ0+q]);
      end
      for (int r = 0; r < NUM_RES; r++) begin
        if (kill_valid[t]) begin
          pool_ahead[r] = calc_t'(grant_q[t][r]) + (QUEUE_RES[r] ? calc_t'(flight_q[t][r]) : '0);
        end
      end

      for (int r = 0; r < NUM_RES; r++) begin
        own_level_d[t][r] =
            own_level_t'(early_level(own_room[r] - calc_t'(grant_kept[t][r]) -
                                     (QUEUE_RES[r] ? calc_t'(flight_kept[t][r]) : '0)));
        pool_level_d[t][r] = '1;
        if (SHARED_RES[r]) begin
          pool_level_d[t][r] =
              early_level(pool_room[r] - grant_total[r] + pool_ahead[r] - reserve_others[t][r]);
        end
      end
    end
  end

  // LIMITS OF THIS CYCLE
  // Each limit is a flopped level shifted into a room beside the fit by
  // one-hot decodes of registers, with no adder and no compare. The own
  // level is shifted by the thread's grant of the previous cycle. A
  // recovering thread took nothing in its restore cycle, so its own limit
  // is its early value plus its regain, and every other thread has no own
  // regain. The pool level is shifted by the deduction, kept in two parts:
  // the thread's own prefix where it held a position, and otherwise the
  // excess of that position's thread. What a recovery freed in a shared
  // pool is free for every thread. The pool and pre-pick limits take the OR
  // of every thread's regain, which is at least each regain and at most
  // their sum, so the second of two recovering threads finds what the first
  // one's recovery freed. The pre-pick limit is the free list's count less
  // the total grant of the previous cycle, and while a thread is in its
  // restore cycle less REG_HOLD as well, so the others leave the held tags
  // for it.
  logic restoring;
  take_t [NUM_RES-1:0] offer_regain;  // tags the refill of this cycle adds
  room_t [NUM_RES-1:0] offer_free;  // no thread in its restore cycle
  room_t [NUM_RES-1:0] offer_held;  // REG_HOLD tags left for a restoring thread

  // Pre-pick rooms for both cases. The kill flops arrive last, so they only
  // pick one room at the end.
  always_comb begin
    offer_regain = '0;
    for (int k = 0; k <= WIDTH; k++) begin
      if (take_kept_q[RES_INT] == take_t'(k)) offer_regain[RES_INT] = int_fl.regain_option[k];
      if (take_kept_q[RES_FP] == take_t'(k)) offer_regain[RES_FP] = fp_fl.regain_option[k];
    end

    offer_free = '0;
    offer_held = '0;
    for (int r = RES_INT; r <= RES_FP; r++) begin
      logic [PREPICK_DEPTH:1] queued;
      early_level_t available;
      logic [REACH_W+REG_HOLD-1:0] reach;  // the reach with and without the held tags
      logic hit;
      queued = (r == RES_INT) ? int_fl.prepick_level : fp_fl.prepick_level;
      for (int i = 0; i <= EARLY_SPAN; i++) begin
        if (i + EARLY_LOW <= 0) available[i] = 1'b1;
        else if (i + EARLY_LOW <= int'(PREPICK_DEPTH)) available[i] = queued[i+EARLY_LOW];
        else available[i] = 1'b0;
      end
      reach = (REACH_W + REG_HOLD)
          '(level_down(level_down(available, first_grant_q[r]), take_hot(second_grant_q[r])));
      hit = 1'b0;
      for (int a = 0; a <= WIDTH; a++) begin
        if (first_grant_q[r][a] && (second_grant_q[r] <= take_t'(int'(WIDTH) - a))) hit = 1'b1;
      end
      if (hit) begin
        offer_free[r] = room_regained(reach[REACH_W-1:0], offer_regain[r]);
        offer_held[r] = room_regained(reach[REG_HOLD+:REACH_W], offer_regain[r]);
      end
    end
  end

  always_comb begin
    restoring = (kill_valid & cfg.active) != '0;

    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int r = 0; r < NUM_RES; r++) begin
        early_level_t own_granted;
        room_t own_picked;
        reach_t pool_reach;
        own_granted = level_down(early_level_t'(own_level_q[t][r]), take_hot(grant_q[t][r]));
        for (int j = 1; j <= WIDTH; j++) own_picked[j] = own_granted[j-EARLY_LOW];

        // Bit 0 stays set, because the pool limit is clamped at -WIDTH before
        // the regain is added
        pool_reach = reach_t'(level_down(level_down(pool_level_q[t][r], deduct_first_q[t][r]),
                                         take_hot(deduct_second_q[t][r])));
        pool_reach[0] = 1'b1;

        own_one[t][r] = own_picked[1];
        lim_own[t][r] = recover_q[t] ?
            room_regained(own_level_q[t][r][REACH_W-1:0], regain_own[t][r]) : own_picked;
        lim_pool[t][r] = '1;
        lim_offer[t][r] = '1;
        if (SHARED_RES[r]) begin
          lim_pool[t][r] = room_regained(pool_reach, pool_regained[r]);
        end
        if (r == RES_CKPT) begin
          lim_offer[t][r] = room_of(offer_limit[r]);
        end else if (OFFERED_RES[r]) begin
          lim_offer[t][r] = restoring ? offer_held[r] : offer_free[r];
        end
      end
    end
  end

  assign reserve = reserve_q;
  assign grant_prev = grant_q;

  // THREAD ORDER
  // Round robin moves to the next active thread every cycle. ICOUNT counts a
  // thread's queue entries and its groups in RN1, RN2 and DS. Recovering
  // threads go ahead of the policy, a checkpoint restore ahead of a full
  // flush, and a thread gated by a load miss behind every other.
  tid_t rr_d;
  calc_t [NUM_THREADS-1:0] icount;
  logic [NUM_THREADS-1:0][NUM_THREADS-1:0] policy_before_d;
  rank_class_t [NUM_THREADS-1:0] rank_class_d;
  logic [NUM_THREADS-1:0][NUM_THREADS-1:0] ahead_d;

  always_comb begin
    rr_d = rr_q;
    for (int step = NUM_THREADS - 1; step >= 1; step--) begin
      tid_t candidate;
      candidate = tid_t'(rr_q + tid_t'(step));
      if (cfg.active[candidate]) rr_d = candidate;
    end

    for (int t = 0; t < NUM_THREADS; t++) begin
      icount[t] = calc_t'(grant_kept[t][RES_ROB]) + calc_t'(flight_kept[t][RES_ROB]);
      for (int q = 0; q < NUM_IQS; q++) begin
        icount[t] += calc_t'(iq_occ[q][t]);
      end
    end

    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int u = 0; u < NUM_THREADS; u++) begin
        logic rr_ahead;
        rr_ahead = tid_t'(tid_t'(t) - rr_d) < tid_t'(tid_t'(u) - rr_d);
        if (cfg.policy == POLICY_RR) begin
          policy_before_d[t][u] = rr_ahead;
        end else begin
          policy_before_d[t][u] = (icount[t] < icount[u]) || ((icount[t] == icount[u]) && rr_ahead);
        end
      end
    end

    for (int t = 0; t < NUM_THREADS; t++) begin
      if (kill_valid[t] && cfg.active[t] && !kill_all[t]) begin
        rank_class_d[t] = CLASS_RECOVER_BRANCH;
      end else if (kill_valid[t] && cfg.active[t]) begin
        rank_class_d[t] = CLASS_RECOVER_FLUSH;
      end else if ((cfg.policy == POLICY_ICOUNT_GATE) && wbus.miss_pending[t]) begin
        rank_class_d[t] = CLASS_GATED;
      end else begin
        rank_class_d[t] = CLASS_NORMAL;
      end
    end

    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int u = 0; u < NUM_THREADS; u++) begin
        ahead_d[t][u] = (rank_class_d[t] < rank_class_d[u])
                        || ((rank_class_d[t] == rank_class_d[u]) && policy_before_d[t][u]);
      end
    end
  end

  // LIMITS OF THE EMPTY ENGINE
  // The limit registers load these in reset, so the first cycle after a
  // reset of any length has the limits of the reset mode and caps. The
  // counts behind them may still hold the traffic before a short reset.
  typedef calc_t [NUM_RES-1:0] res_calc_t;
  typedef take_t [NUM_THREADS-1:0][NUM_RES-1:0] res_take_t;
  typedef own_level_t [NUM_THREADS-1:0][NUM_RES-1:0] own_levels_t;
  typedef early_level_t [NUM_THREADS-1:0][NUM_RES-1:0] pool_levels_t;

  localparam mode_e RESET_MODE = kv_ctrl_regs_pkg::CTRL_REGS_RESET.mode;
  localparam part_t RESET_PART = mode_partition(RESET_MODE);

  function automatic calc_t cap_of(input int unsigned value, input int unsigned width);
    if (value > (2 ** width) - 1) return calc_t'((2 ** width) - 1);
    return calc_t'(value);
  endfunction

  function automatic res_calc_t own_room_empty();
    res_calc_t room;
    room = '0;
    room[RES_ROB] = calc_t'(RESET_PART.rob_size);
    room[RES_LQ] = calc_t'(RESET_PART.lq_size);
    room[RES_SQ] = calc_t'(RESET_PART.sq_size);
    room[RES_INT] = cap_of(32'(kv_ctrl_regs_pkg::CAP_INT_REG_RESET), PCOUNT_W);
    room[RES_FP] = cap_of(32'(kv_ctrl_regs_pkg::CAP_FP_REG_RESET), PCOUNT_W);
    room[RES_CKPT] = cap_of(32'(kv_ctrl_regs_pkg::CAP_CKPT_RESET), CKPT_COUNT_W);
    room[RES_IQ0+IQ_A] = calc_t'(IQ_COUNT_W'(kv_ctrl_regs_pkg::CAP_IQ_INT_RESET));
    room[RES_IQ0+IQ_B] = calc_t'(IQ_COUNT_W'(kv_ctrl_regs_pkg::CAP_IQ_INT_RESET));
    room[RES_IQ0+IQ_MEM] = calc_t'(IQ_COUNT_W'(kv_ctrl_regs_pkg::CAP_IQ_MEM_RESET));
    room[RES_IQ0+IQ_FP] = calc_t'(IQ_COUNT_W'(kv_ctrl_regs_pkg::CAP_IQ_FP_RESET));
    return room;
  endfunction

  function automatic res_take_t reserve_empty();
    tmask_t active;
    res_take_t owed;
    active = mode_active(RESET_MODE);
    owed   = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (active[t]) begin
        owed[t][RES_INT]  = take_t'(REG_RESERVE);
        owed[t][RES_FP]   = take_t'(REG_RESERVE);
        owed[t][RES_CKPT] = take_t'(CKPT_RESERVE);
        for (int q = 0; q < NUM_IQS; q++) owed[t][RES_IQ0+q] = take_t'(IQ_RESERVE);
      end
    end
    return owed;
  endfunction

  function automatic pool_levels_t pool_level_empty();
    res_take_t owed;
    res_calc_t room;
    pool_levels_t level;
    owed = reserve_empty();
    room = '0;
    room[RES_INT] = calc_t'(INT_PREGS - NUM_THREADS * ARCH_REGS);
    room[RES_FP] = calc_t'(FP_PREGS - NUM_THREADS * ARCH_REGS);
    room[RES_CKPT] = calc_t'(CHECKPOINTS);
    room[RES_IQ0+IQ_A] = calc_t'(INT_IQ_ENTRIES);
    room[RES_IQ0+IQ_B] = calc_t'(INT_IQ_ENTRIES);
    room[RES_IQ0+IQ_MEM] = calc_t'(MEM_IQ_ENTRIES);
    room[RES_IQ0+IQ_FP] = calc_t'(FP_IQ_ENTRIES);
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int r = 0; r < NUM_RES; r++) begin
        calc_t value;
        value = room[r];
        for (int u = 0; u < NUM_THREADS; u++) begin
          if (u != t) value -= calc_t'(owed[u][r]);
        end
        level[t][r] = SHARED_RES[r] ? early_level(value) : '1;
      end
    end
    return level;
  endfunction

  function automatic own_levels_t own_level_empty();
    res_calc_t   room;
    own_levels_t level;
    room = own_room_empty();
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int r = 0; r < NUM_RES; r++) level[t][r] = own_level_t'(early_level(room[r]));
    end
    return level;
  endfunction

  localparam res_take_t RESERVE_EMPTY = reserve_empty();
  localparam own_levels_t OWN_LEVEL_EMPTY = own_level_empty();
  localparam pool_levels_t POOL_LEVEL_EMPTY = pool_level_empty();

  // REGISTERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      grant_q <= '0;
      rn2_q <= '0;
      ds_q <= '0;
      flight_q <= '0;
      flight_total_q <= '0;
      take_kept_q <= '0;
      for (int r = 0; r < NUM_RES; r++) begin
        for (int t = 0; t < NUM_THREADS; t++) deduct_first_q[t][r] <= take_hot(take_t'(0));
        first_grant_q[r] <= take_hot(take_t'(0));
      end
      deduct_second_q <= '0;
      second_grant_q <= '0;
      recover_q <= '0;
      rr_q <= '0;
      gated_q <= '0;
      for (int t = 0; t < NUM_THREADS; t++) begin
        for (int u = 0; u < NUM_THREADS; u++) begin
          ahead_q[t][u] <= (t < u);
        end
      end
    end else begin
      grant_q <= grant;
      for (int t = 0; t < NUM_THREADS; t++) begin
        for (int r = 0; r < NUM_RES; r++) begin
          rn2_q[t][r] <= FLIGHT_RES[r] ? grant_kept[t][r] : '0;
          ds_q[t][r]  <= (FLIGHT_RES[r] && !kill_valid[t]) ? rn2_q[t][r] : '0;
        end
      end
      flight_q <= flight_d;
      flight_total_q <= flight_total_d;
      take_kept_q <= take_kept_d;
      for (int r = 0; r < NUM_RES; r++) begin
        for (int t = 0; t < NUM_THREADS; t++) begin
          deduct_first_q[t][r]  <= SHARED_RES[r] ? deduct_first[t][r] : take_hot(take_t'(0));
          deduct_second_q[t][r] <= SHARED_RES[r] ? deduct_second[t][r] : '0;
        end
        first_grant_q[r]  <= SHARED_RES[r] ? first_grant_hot[r] : take_hot(take_t'(0));
        second_grant_q[r] <= SHARED_RES[r] ? second_grant[r] : '0;
      end
      recover_q <= kill_valid & cfg.active;
      rr_q <= rr_d;
      for (int t = 0; t < NUM_THREADS; t++) begin
        gated_q[t] <= rank_class_d[t] == CLASS_GATED;
      end
      ahead_q <= ahead_d;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reserve_q <= RESERVE_EMPTY;
      own_level_q <= OWN_LEVEL_EMPTY;
      pool_level_q <= POOL_LEVEL_EMPTY;
    end else begin
      reserve_q <= reserve_d;
      own_level_q <= own_level_d;
      pool_level_q <= pool_level_d;
    end
  end

  assign recover = recover_q;
  assign gated = gated_q;
  assign ahead_of = ahead_q;

endmodule
