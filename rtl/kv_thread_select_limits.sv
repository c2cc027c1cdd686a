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
    input deduct_t [NUM_THREADS-1:0][NUM_RES-1:0] pool_deduct,  // own grant plus the others' excess
    input deduct_t [NUM_RES-1:0] grant_total,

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
  deduct_t [NUM_RES-1:0] grant_total_q;
  take_t [NUM_RES-1:0] take_kept_q;  // tags RN1 took in the previous cycle
  deduct_t [NUM_THREADS-1:0][NUM_RES-1:0] pool_deduct_q;

  // RESERVES AND EARLY LIMITS
  take_t [NUM_THREADS-1:0][NUM_RES-1:0] reserve_q;
  early_t [NUM_THREADS-1:0][NUM_RES-1:0] own_early_q;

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
  // while the free count shows them only from the next cycle.
  early_t [NUM_THREADS-1:0][NUM_RES-1:0] own_early_d;
  early_t [NUM_THREADS-1:0][NUM_RES-1:0] pool_early_d;

  always_comb begin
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
        own_early_d[t][r] = sat_early(own_room[r] - calc_t'(grant_kept[t][r]) -
                                      (QUEUE_RES[r] ? calc_t'(flight_kept[t][r]) : '0));
        pool_early_d[t][r] = early_t'(EARLY_HIGH);
        if (SHARED_RES[r]) begin
          pool_early_d[t][r] = sat_early(
              pool_room[r] - calc_t'(grant_total_q[r]) + pool_ahead[r] - reserve_others[t][r]);
        end
      end
    end
  end

  // LIMIT OPTIONS
  // The deduction of the next cycle is known only after this cycle's fit,
  // so every limit that it can select is formed now and flopped. The own
  // limit has an option for each own grant, and the pool limit one for each
  // deduction.
  take_t [NUM_THREADS-1:0][NUM_RES-1:0][WIDTH:0] own_option_d;
  take_t [NUM_THREADS-1:0][NUM_RES-1:0][WIDTH:0] own_option_q;
  option_t [NUM_THREADS-1:0][NUM_RES-1:0][DEDUCT_MAX:0] pool_option_d;
  option_t [NUM_THREADS-1:0][NUM_RES-1:0][DEDUCT_MAX:0] pool_option_q;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int r = 0; r < NUM_RES; r++) begin
        for (int g = 0; g <= WIDTH; g++) begin
          own_option_d[t][r][g] = sat_take(calc_t'(own_early_d[t][r]) - calc_t'(g));
        end
        for (int d = 0; d <= DEDUCT_MAX; d++) begin
          pool_option_d[t][r][d] = option_t'(WIDTH);
          if (SHARED_RES[r]) begin
            pool_option_d[t][r][d] = sat_option(calc_t'(pool_early_d[t][r]) - calc_t'(d));
          end
        end
      end
    end
  end

  // LIMITS OF THIS CYCLE
  // Each limit is a flopped option picked by a flopped grant, and a regain
  // shifts its reach into a room beside the fit. A recovering thread took
  // nothing in its restore cycle, so its own limit is its early value plus
  // its regain, and every other thread has no own regain. What a recovery
  // freed in a shared pool is free for every thread. The pool and pre-pick
  // limits take the OR of every thread's regain, which is at least each
  // regain and at most their sum, so the second of two recovering threads
  // finds what the first one's recovery freed. The pre-pick limit is the
  // free list's count, a level, shifted by the total grant of the previous
  // cycle, and while a thread is in its restore cycle by REG_HOLD as well,
  // so the others leave the held tags for it.
  logic restoring;
  take_t [NUM_RES-1:0] offer_regain;  // tags the refill of this cycle adds
  room_t [NUM_RES-1:0] offer_free;  // no thread in its restore cycle
  room_t [NUM_RES-1:0] offer_held;  // REG_HOLD tags left for a restoring thread
  room_t [NUM_THREADS-1:0][NUM_RES-1:0][WIDTH:0] own_room;
  reach_t [NUM_THREADS-1:0][NUM_RES-1:0] own_reach;  // early value of a recovering thread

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
      queued = (r == RES_INT) ? int_fl.prepick_level : fp_fl.prepick_level;
      for (int i = 0; i <= EARLY_SPAN; i++) begin
        if (i + EARLY_LOW <= 0) available[i] = 1'b1;
        else if (i + EARLY_LOW <= int'(PREPICK_DEPTH)) available[i] = queued[i+EARLY_LOW];
        else available[i] = 1'b0;
      end
      reach = (REACH_W + REG_HOLD)'(level_down(available, take_hot(take_t'(grant_total_q[r]))));
      if (grant_total_q[r] <= deduct_t'(WIDTH)) begin
        offer_free[r] = room_regained(reach[REACH_W-1:0], offer_regain[r]);
        offer_held[r] = room_regained(reach[REG_HOLD+:REACH_W], offer_regain[r]);
      end
    end
  end

  always_comb begin
    restoring = (kill_valid & cfg.active) != '0;

    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int r = 0; r < NUM_RES; r++) begin
        own_reach[t][r] = reach_of(calc_t'(own_early_q[t][r]));
        for (int g = 0; g <= WIDTH; g++) begin
          own_room[t][r][g] = room_of(own_option_q[t][r][g]);
        end
      end
    end

    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int r = 0; r < NUM_RES; r++) begin
        room_t   own_picked;
        reach_t  pool_picked;
        option_t pool_value;
        logic    pool_hit;
        own_picked = '0;
        for (int g = 0; g <= WIDTH; g++) begin
          if (grant_q[t][r] == take_t'(g)) own_picked = own_room[t][r][g];
        end
        pool_value = '0;
        pool_hit   = 1'b0;
        for (int d = 0; d <= DEDUCT_MAX; d++) begin
          if (pool_deduct_q[t][r] == deduct_t'(d)) begin
            pool_value = pool_option_q[t][r][d];
            pool_hit   = 1'b1;
          end
        end
        pool_picked = pool_hit ? reach_of(calc_t'(pool_value)) : '0;

        own_one[t][r] = own_picked[1];
        lim_own[t][r] = recover_q[t] ? room_regained(own_reach[t][r], regain_own[t][r]) :
            own_picked;
        lim_pool[t][r] = '1;
        lim_offer[t][r] = '1;
        if (SHARED_RES[r]) begin
          lim_pool[t][r] = room_regained(pool_picked, pool_regained[r]);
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
  typedef early_t [NUM_THREADS-1:0][NUM_RES-1:0] res_early_t;
  typedef take_t [NUM_THREADS-1:0][NUM_RES-1:0][WIDTH:0] own_options_t;
  typedef option_t [NUM_THREADS-1:0][NUM_RES-1:0][DEDUCT_MAX:0] pool_options_t;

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

  function automatic res_early_t pool_early_empty();
    res_take_t  owed;
    res_calc_t  room;
    res_early_t early;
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
        early[t][r] = SHARED_RES[r] ? sat_early(value) : early_t'(EARLY_HIGH);
      end
    end
    return early;
  endfunction

  function automatic res_early_t own_early_empty();
    res_calc_t  room;
    res_early_t early;
    room = own_room_empty();
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int r = 0; r < NUM_RES; r++) early[t][r] = sat_early(room[r]);
    end
    return early;
  endfunction

  function automatic own_options_t own_option_empty();
    res_early_t   early;
    own_options_t option;
    early = own_early_empty();
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int r = 0; r < NUM_RES; r++) begin
        for (int g = 0; g <= WIDTH; g++) begin
          option[t][r][g] = sat_take(calc_t'(early[t][r]) - calc_t'(g));
        end
      end
    end
    return option;
  endfunction

  function automatic pool_options_t pool_option_empty();
    res_early_t early;
    pool_options_t option;
    early = pool_early_empty();
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int r = 0; r < NUM_RES; r++) begin
        for (int d = 0; d <= DEDUCT_MAX; d++) begin
          option[t][r][d] = option_t'(WIDTH);
          if (SHARED_RES[r]) option[t][r][d] = sat_option(calc_t'(early[t][r]) - calc_t'(d));
        end
      end
    end
    return option;
  endfunction

  localparam res_take_t RESERVE_EMPTY = reserve_empty();
  localparam res_early_t OWN_EARLY_EMPTY = own_early_empty();
  localparam own_options_t OWN_OPTION_EMPTY = own_option_empty();
  localparam pool_options_t POOL_OPTION_EMPTY = pool_option_empty();

  // REGISTERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      grant_q <= '0;
      rn2_q <= '0;
      ds_q <= '0;
      flight_q <= '0;
      flight_total_q <= '0;
      grant_total_q <= '0;
      take_kept_q <= '0;
      pool_deduct_q <= '0;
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
      grant_total_q <= grant_total;
      take_kept_q <= take_kept_d;
      pool_deduct_q <= pool_deduct;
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
      own_early_q <= OWN_EARLY_EMPTY;
      own_option_q <= OWN_OPTION_EMPTY;
      pool_option_q <= POOL_OPTION_EMPTY;
    end else begin
      reserve_q <= reserve_d;
      own_early_q <= own_early_d;
      own_option_q <= own_option_d;
      pool_option_q <= pool_option_d;
    end
  end

  assign recover = recover_q;
  assign gated = gated_q;
  assign ahead_of = ahead_q;

endmodule
