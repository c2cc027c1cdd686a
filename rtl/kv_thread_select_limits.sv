// Thread select limits and priority order, prepared a cycle ahead from registered counts.
module kv_thread_select_limits
  import kv_pkg::*;
  import kv_thread_select_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // CONFIGURATION AND RECOVERY
    input tmask_t                                     active,
    input policy_e                                    policy,
    input tmask_t                                     miss_pending,
    input logic    [    PCOUNT_W-1:0]                 cap_int_reg,
    input logic    [    PCOUNT_W-1:0]                 cap_fp_reg,
    input logic    [     NUM_IQS-1:0][IQ_COUNT_W-1:0] cap_iq,
    input logic    [CKPT_COUNT_W-1:0]                 cap_ckpt,
    input tmask_t                                     kill_valid,
    input tmask_t                                     kill_all,

    // COUNTS
    // The plain counts leave out a checkpoint restore of this cycle, which
    // reaches the next_ counts only. Those are flopped and used from the
    // cycle after the restore.
    input logic [            NUM_THREADS-1:0][ ROB_COUNT_W-1:0]                 rob_free,
    input logic [            NUM_THREADS-1:0][     LQ_ID_W-1:0]                 lq_free,
    input logic [            NUM_THREADS-1:0][     SQ_ID_W-1:0]                 sq_free,
    input logic [            NUM_THREADS-1:0][    PCOUNT_W-1:0]                 int_inflight,
    input logic [            NUM_THREADS-1:0][    PCOUNT_W-1:0]                 fp_inflight,
    input logic [            NUM_THREADS-1:0][ ROB_COUNT_W-1:0]                 next_rob_free,
    input logic [            NUM_THREADS-1:0][     LQ_ID_W-1:0]                 next_lq_free,
    input logic [            NUM_THREADS-1:0][     SQ_ID_W-1:0]                 next_sq_free,
    input logic [            NUM_THREADS-1:0][    PCOUNT_W-1:0]                 next_int_inflight,
    input logic [            NUM_THREADS-1:0][    PCOUNT_W-1:0]                 next_fp_inflight,
    input logic [               PCOUNT_W-1:0]                                   int_free,
    input logic [               PCOUNT_W-1:0]                                   fp_free,
    input logic [$clog2(PREPICK_DEPTH+1)-1:0]                                   int_prepick,
    input logic [$clog2(PREPICK_DEPTH+1)-1:0]                                   fp_prepick,
    input logic [           CKPT_COUNT_W-1:0]                                   ckpt_free,
    input logic [            NUM_THREADS-1:0][CKPT_COUNT_W-1:0]                 ckpt_used,
    input logic [                NUM_IQS-1:0][ NUM_THREADS-1:0][IQ_COUNT_W-1:0] iq_occ,
    input logic [                NUM_IQS-1:0][  IQ_COUNT_W-1:0]                 iq_free,

    // GRANT OF THIS CYCLE
    input take_t [NUM_THREADS-1:0][NUM_RES-1:0][WIDTH:0] prefix,  // needs of the first k offers
    input tmask_t [1:0] pos_sel,  // first and second thread, one-hot
    input logic [WIDTH:0] first_at,  // take of the first thread, one-hot
    input take_t [WIDTH:0] second_take,  // for each take of the first
    input take_t [NUM_THREADS-1:0][NUM_RES-1:0] grant,

    // LIMITS AND ORDER FOR THIS CYCLE
    output take_t [NUM_THREADS-1:0][NUM_RES-1:0] lim_own,  // thread's own cap
    output take_t [NUM_THREADS-1:0][NUM_RES-1:0] lim_pool,  // shared pool less the others' reserves
    output tmask_t recover,  // cycle after the restore cycle
    output tmask_t gated,  // behind every ungated thread
    output logic [NUM_THREADS-1:0][NUM_THREADS-1:0] ahead_of  // t goes ahead of u
);

  localparam int unsigned HIST = 3;  // grants of the groups in RN1, RN2 and DS
  localparam int unsigned HIST_DS = HIST - 1;

  typedef logic [1:0] rank_class_t;

  localparam rank_class_t CLASS_RECOVER_BRANCH = 2'd0;
  localparam rank_class_t CLASS_RECOVER_FLUSH = 2'd1;
  localparam rank_class_t CLASS_NORMAL = 2'd2;
  localparam rank_class_t CLASS_GATED = 2'd3;

  // STATE
  early_t [NUM_THREADS-1:0][NUM_RES-1:0] early_own_q;
  early_pool_t [NUM_THREADS-1:0][NUM_RES-1:0] early_pool_q;
  take_t [HIST-1:0][NUM_THREADS-1:0][NUM_RES-1:0] hist_q;  // [0] is the previous cycle
  take_t [NUM_THREADS-1:0][NUM_RES-1:0] deduct_first_q;  // first thread's share of the deduction
  take_t [NUM_THREADS-1:0][NUM_RES-1:0] deduct_second_q;
  take_t [NUM_RES-1:0] grant_first_q;
  take_t [NUM_RES-1:0] grant_second_q;
  take_t [NUM_THREADS-1:0][NUM_RES-1:0] own_restored_q;  // own limits after a restore
  limit_t [NUM_THREADS-1:0][NUM_RES-1:0] killed_reserve_q;  // others' register reserves after a kill
  limit_t [NUM_THREADS-1:0][NUM_RES-1:0] regain_base_q;  // early pool limit less the pool base
  calc_t [NUM_RES-1:0] regain_cap_q;
  take_t [NUM_THREADS-1:0] reg_reserve_q;  // per active thread
  take_t [NUM_THREADS-1:0] ckpt_reserve_q;
  take_t [NUM_THREADS-1:0] iq_reserve_q;
  tmask_t recover_q;
  tid_t rr_q;
  tmask_t gated_q;
  logic [NUM_THREADS-1:0][NUM_THREADS-1:0] ahead_q;

  early_t [NUM_THREADS-1:0][NUM_RES-1:0] early_own_d;
  early_pool_t [NUM_THREADS-1:0][NUM_RES-1:0] early_pool_d;
  take_t [NUM_THREADS-1:0][NUM_RES-1:0] reserve_d;  // pool reserve each thread is owed
  take_t [NUM_THREADS-1:0][NUM_RES-1:0] deduct_first_d;
  take_t [NUM_THREADS-1:0][NUM_RES-1:0] deduct_second_d;
  take_t [NUM_RES-1:0] grant_first_d;
  take_t [NUM_RES-1:0] grant_second_d;
  take_t [NUM_THREADS-1:0][NUM_RES-1:0] own_restored_d;
  calc_t [NUM_THREADS-1:0][NUM_RES-1:0] restored_reserve;
  limit_t [NUM_THREADS-1:0][NUM_RES-1:0] killed_reserve_d;
  calc_t [NUM_RES-1:0] pool_base_d;
  limit_t [NUM_THREADS-1:0][NUM_RES-1:0] regain_base_d;
  calc_t [NUM_RES-1:0] regain_cap_d;
  calc_t [NUM_THREADS-1:0][NUM_RES-1:0] pool_offset;  // early pool limit less the base, unclamped
  tid_t rr_d;
  logic [NUM_THREADS-1:0][NUM_THREADS-1:0] policy_before_d;
  rank_class_t [NUM_THREADS-1:0] rank_class_d;
  logic [NUM_THREADS-1:0][NUM_THREADS-1:0] ahead_d;

  // PENDING GROUPS
  // Grants of a killed thread's groups in RN1, RN2 and DS never reach a
  // count, so they are left out.
  calc_t [NUM_THREADS-1:0][NUM_RES-1:0] pending;
  calc_t [NUM_RES-1:0] pending_total;
  calc_t [NUM_RES-1:0] pop_total;  // tags RN1 takes this cycle
  calc_t [NUM_RES-1:0] write_total;  // entries DS writes this cycle

  always_comb begin
    pending = '0;
    pending_total = '0;
    pop_total = '0;
    write_total = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int r = 0; r < NUM_RES; r++) begin
        if (!kill_valid[t]) begin
          for (int h = 0; h < HIST; h++) begin
            pending[t][r] += calc_t'(hist_q[h][t][r]);
          end
          pop_total[r] += calc_t'(hist_q[0][t][r]);
          write_total[r] += calc_t'(hist_q[HIST_DS][t][r]);
        end
        pending_total[r] += pending[t][r];
      end
    end
  end

  // EARLY LIMITS
  // A killed thread's register reserve is left out of the others' pool
  // limits here, because its count may still be restored in this cycle. It
  // is flopped from the restored count and taken off in the next cycle.
  calc_t [NUM_THREADS-1:0] int_reserve;
  calc_t [NUM_THREADS-1:0] fp_reserve;
  calc_t [NUM_THREADS-1:0] int_reserve_kept;
  calc_t [NUM_THREADS-1:0] fp_reserve_kept;
  calc_t [NUM_THREADS-1:0] ckpt_reserve;
  calc_t [NUM_IQS-1:0][NUM_THREADS-1:0] iq_occ_eff;
  calc_t [NUM_IQS-1:0][NUM_THREADS-1:0] iq_reserve;
  calc_t int_reserve_total;
  calc_t fp_reserve_total;
  calc_t ckpt_reserve_total;
  calc_t [NUM_IQS-1:0] iq_reserve_total;

  function automatic calc_t reserve_left(input calc_t reserve, input calc_t used);
    return (used < reserve) ? reserve - used : '0;
  endfunction

  always_comb begin
    int_reserve_total  = '0;
    fp_reserve_total   = '0;
    ckpt_reserve_total = '0;
    iq_reserve_total   = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      int_reserve[t] = reserve_left(calc_t'(reg_reserve_q[t]), calc_t'(int_inflight[t]));
      fp_reserve[t] = reserve_left(calc_t'(reg_reserve_q[t]), calc_t'(fp_inflight[t]));
      ckpt_reserve[t] = reserve_left(calc_t'(ckpt_reserve_q[t]), calc_t'(ckpt_used[t]));
      int_reserve_kept[t] = kill_valid[t] ? '0 : int_reserve[t];
      fp_reserve_kept[t] = kill_valid[t] ? '0 : fp_reserve[t];
      int_reserve_total += int_reserve_kept[t];
      fp_reserve_total += fp_reserve_kept[t];
      ckpt_reserve_total += ckpt_reserve[t];
      for (int q = 0; q < NUM_IQS; q++) begin
        iq_occ_eff[q][t] = calc_t'(iq_occ[q][t]) + pending[t][RES_IQ0+q];
        iq_reserve[q][t] = reserve_left(calc_t'(iq_reserve_q[t]), iq_occ_eff[q][t]);
        iq_reserve_total[q] += iq_reserve[q][t];
      end
    end

    for (int t = 0; t < NUM_THREADS; t++) begin
      calc_t hold;
      hold = kill_valid[t] ? '0 : calc_t'(REG_HOLD);

      reserve_d[t] = '0;
      reserve_d[t][RES_INT] = take_t'(int_reserve[t]);
      reserve_d[t][RES_FP] = take_t'(fp_reserve[t]);
      reserve_d[t][RES_CKPT] = take_t'(ckpt_reserve[t]);
      for (int q = 0; q < NUM_IQS; q++) begin
        reserve_d[t][RES_IQ0+q] = take_t'(iq_reserve[q][t]);
      end

      early_own_d[t][RES_ROB] = sat_early(calc_t'(rob_free[t]));
      early_own_d[t][RES_LQ] = sat_early(calc_t'(lq_free[t]));
      early_own_d[t][RES_SQ] = sat_early(calc_t'(sq_free[t]));
      early_own_d[t][RES_INT] = sat_early(calc_t'(cap_int_reg) - calc_t'(int_inflight[t]));
      early_own_d[t][RES_FP] = sat_early(calc_t'(cap_fp_reg) - calc_t'(fp_inflight[t]));
      early_own_d[t][RES_CKPT] = sat_early(calc_t'(cap_ckpt) - calc_t'(ckpt_used[t]));

      early_pool_d[t][RES_ROB] = early_pool_t'(EARLY_MAX);
      early_pool_d[t][RES_LQ] = early_pool_t'(EARLY_MAX);
      early_pool_d[t][RES_SQ] = early_pool_t'(EARLY_MAX);
      early_pool_d[t][RES_INT] = sat_early_pool(calc_t'(int_free) - pop_total[RES_INT] -
                                                (int_reserve_total - int_reserve_kept[t]) - hold);
      early_pool_d[t][RES_FP] = sat_early_pool(
          calc_t'(fp_free) - pop_total[RES_FP] - (fp_reserve_total - fp_reserve_kept[t]) - hold);
      early_pool_d[t][RES_CKPT] =
          sat_early_pool(calc_t'(ckpt_free) - (ckpt_reserve_total - ckpt_reserve[t]));

      pool_offset[t] = '0;
      pool_offset[t][RES_ROB] = calc_t'(EARLY_MAX);
      pool_offset[t][RES_LQ] = calc_t'(EARLY_MAX);
      pool_offset[t][RES_SQ] = calc_t'(EARLY_MAX);
      pool_offset[t][RES_INT] = -(int_reserve_total - int_reserve_kept[t]) - hold;
      pool_offset[t][RES_FP] = -(fp_reserve_total - fp_reserve_kept[t]) - hold;
      pool_offset[t][RES_CKPT] = -(ckpt_reserve_total - ckpt_reserve[t]);

      for (int q = 0; q < NUM_IQS; q++) begin
        early_own_d[t][RES_IQ0+q] = sat_early(calc_t'(cap_iq[q]) - iq_occ_eff[q][t]);
        early_pool_d[t][RES_IQ0+q] = sat_early_pool(calc_t'(iq_free[q]) - pending_total[RES_IQ0+q] -
                                                    (iq_reserve_total[q] - iq_reserve[q][t]));
        pool_offset[t][RES_IQ0+q] = write_total[RES_IQ0+q] - pending_total[RES_IQ0+q] -
            (iq_reserve_total[q] - iq_reserve[q][t]);
      end
    end
  end

  // RESTORED COUNTS
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      own_restored_d[t] = '0;
      own_restored_d[t][RES_ROB] = sat_take(calc_t'(next_rob_free[t]));
      own_restored_d[t][RES_LQ] = sat_take(calc_t'(next_lq_free[t]));
      own_restored_d[t][RES_SQ] = sat_take(calc_t'(next_sq_free[t]));
      own_restored_d[t][RES_INT] = sat_take(calc_t'(cap_int_reg) - calc_t'(next_int_inflight[t]));
      own_restored_d[t][RES_FP] = sat_take(calc_t'(cap_fp_reg) - calc_t'(next_fp_inflight[t]));

      restored_reserve[t] = '0;
      if (kill_valid[t]) begin
        restored_reserve[t][RES_INT] =
            reserve_left(calc_t'(reg_reserve_q[t]), calc_t'(next_int_inflight[t]));
        restored_reserve[t][RES_FP] =
            reserve_left(calc_t'(reg_reserve_q[t]), calc_t'(next_fp_inflight[t]));
      end
    end

    for (int t = 0; t < NUM_THREADS; t++) begin
      killed_reserve_d[t] = '0;
      for (int u = 0; u < NUM_THREADS; u++) begin
        if (u != t) begin
          killed_reserve_d[t][RES_INT] += limit_t'(restored_reserve[u][RES_INT]);
          killed_reserve_d[t][RES_FP] += limit_t'(restored_reserve[u][RES_FP]);
        end
      end
    end
  end

  // POOL BASES
  // Each shared free count less the events of this cycle that the early
  // limits already took off. Next cycle's count less this base is what the
  // cycle freed, releases and kills of every thread together. The checkpoint
  // grant of this cycle is added back from its flop instead, to keep it off
  // the path from the fit. The base is taken off the early pool limit here,
  // so a recovering thread adds only the next free count to a register. The
  // free counts cancel out of that difference, so it is built from the
  // reserves and pending grants alone. The clamp at EARLY_MAX becomes a cap
  // on the base, applied in the next cycle once the reserves of other killed
  // threads are known.
  always_comb begin
    pool_base_d = '0;
    pool_base_d[RES_INT] = calc_t'(int_free) - pop_total[RES_INT];
    pool_base_d[RES_FP] = calc_t'(fp_free) - pop_total[RES_FP];
    pool_base_d[RES_CKPT] = calc_t'(ckpt_free);
    for (int q = 0; q < NUM_IQS; q++) begin
      pool_base_d[RES_IQ0+q] = calc_t'(iq_free[q]) - write_total[RES_IQ0+q];
    end
    for (int r = 0; r < NUM_RES; r++) begin
      regain_cap_d[r] = calc_t'(EARLY_MAX) - pool_base_d[r];
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int r = 0; r < NUM_RES; r++) begin
        regain_base_d[t][r] = limit_t'(pool_offset[t][r]);
      end
    end
  end

  // GRANT DEDUCTIONS
  // Another thread's grant shrinks a pool limit only by what it took beyond
  // the reserve it was owed, because that reserve was already set aside.
  // Only the two threads in the group take anything. Each thread's deduction
  // is the first position's share plus the second's, and the two shares are
  // flopped apart and added in the next cycle, so no adder follows the fit.
  // Every share is found for each of the seven takes of the first thread
  // beside the fit and the first take selects it.
  take_t [NUM_THREADS-1:0][NUM_RES-1:0][WIDTH:0] excess_at;
  take_t [1:0][NUM_RES-1:0][WIDTH:0] pos_needs;
  take_t [1:0][NUM_RES-1:0][WIDTH:0] pos_excess;
  take_t [WIDTH:0][NUM_RES-1:0] second_grant_at;
  take_t [WIDTH:0][NUM_RES-1:0] second_excess_at;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int r = 0; r < NUM_RES; r++) begin
        for (int k = 0; k <= WIDTH; k++) begin
          excess_at[t][r][k] = (prefix[t][r][k] > reserve_d[t][r])
                               ? prefix[t][r][k] - reserve_d[t][r] : '0;
        end
      end
    end

    for (int p = 0; p < 2; p++) begin
      pos_needs[p]  = '0;
      pos_excess[p] = '0;
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (pos_sel[p][t]) begin
          pos_needs[p]  = pos_needs[p] | prefix[t];
          pos_excess[p] = pos_excess[p] | excess_at[t];
        end
      end
    end

    for (int k = 0; k <= WIDTH; k++) begin
      for (int r = 0; r < NUM_RES; r++) begin
        second_grant_at[k][r]  = prefix_at(pos_needs[1][r], second_take[k]);
        second_excess_at[k][r] = prefix_at(pos_excess[1][r], second_take[k]);
      end
    end

    for (int r = 0; r < NUM_RES; r++) begin
      take_t first_excess;
      take_t second_excess;
      grant_first_d[r] = '0;
      grant_second_d[r] = '0;
      first_excess = '0;
      second_excess = '0;
      for (int k = 0; k <= WIDTH; k++) begin
        if (first_at[k]) begin
          grant_first_d[r] |= pos_needs[0][r][k];
          first_excess |= pos_excess[0][r][k];
          grant_second_d[r] |= second_grant_at[k][r];
          second_excess |= second_excess_at[k][r];
        end
      end
      for (int t = 0; t < NUM_THREADS; t++) begin
        deduct_first_d[t][r]  = pos_sel[0][t] ? grant_first_d[r] : first_excess;
        deduct_second_d[t][r] = pos_sel[1][t] ? grant_second_d[r] : second_excess;
      end
    end
  end

  // LIMITS OF THIS CYCLE
  // A recovering thread's queue and checkpoint limits come straight from
  // this cycle's counts, which are exact in the cycle after the restore, and
  // its reorder buffer, id and register limits from the restored counts
  // flopped in the restore cycle. Its pool limits get back what the restore
  // cycle freed, which the early limits could not see. Every pool limit
  // loses the register reserves of the other threads killed a cycle ago.
  localparam res_mask_t OWN_NOW = 10'b10_0111_1000;

  calc_t [NUM_THREADS-1:0][NUM_RES-1:0] own_now;
  limit_t [NUM_THREADS-1:0][NUM_RES-1:0] early;
  limit_t [NUM_THREADS-1:0][NUM_RES-1:0] regain;
  calc_t [NUM_THREADS-1:0][NUM_RES-1:0] regain_capped;
  calc_t [NUM_RES-1:0] free_now;
  calc_t [NUM_RES-1:0] grant_total;
  calc_t prepick_hold;

  always_comb begin
    for (int r = 0; r < NUM_RES; r++) begin
      grant_total[r] = calc_t'(grant_first_q[r]) + calc_t'(grant_second_q[r]);
    end

    free_now = '0;
    free_now[RES_INT] = calc_t'(int_free);
    free_now[RES_FP] = calc_t'(fp_free);
    free_now[RES_CKPT] = calc_t'(ckpt_free) + grant_total[RES_CKPT];
    for (int q = 0; q < NUM_IQS; q++) begin
      free_now[RES_IQ0+q] = calc_t'(iq_free[q]);
    end

    for (int t = 0; t < NUM_THREADS; t++) begin
      own_now[t] = '0;
      own_now[t][RES_CKPT] = calc_t'(cap_ckpt) - calc_t'(ckpt_used[t]);
      for (int q = 0; q < NUM_IQS; q++) begin
        own_now[t][RES_IQ0+q] = calc_t'(cap_iq[q]) - calc_t'(iq_occ[q][t]);
      end

      for (int r = 0; r < NUM_RES; r++) begin
        early[t][r] = limit_t'(early_pool_q[t][r]) - limit_t'(deduct_first_q[t][r])
            - limit_t'(deduct_second_q[t][r]) - killed_reserve_q[t][r];
        regain[t][r] = regain_base_q[t][r] - limit_t'(deduct_first_q[t][r])
            - limit_t'(deduct_second_q[t][r]) - killed_reserve_q[t][r] + small_count(free_now[r]);
        regain_capped[t][r] = regain_cap_q[r] - calc_t'(deduct_first_q[t][r])
            - calc_t'(deduct_second_q[t][r]) + free_now[r];
      end
    end

    // While a thread is in its restore cycle the others leave REG_HOLD
    // pre-picked tags of each class, so the refill cannot starve it in the
    // next cycle, when it goes first.
    prepick_hold = ((kill_valid & active) != '0) ? calc_t'(REG_HOLD) : '0;

    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int r = 0; r < NUM_RES; r++) begin
        if (recover_q[t]) begin
          lim_own[t][r]  = OWN_NOW[r] ? sat_take(own_now[t][r]) : own_restored_q[t][r];
          lim_pool[t][r] = sat_limit(regain[t][r]);
          if (sat_take(regain_capped[t][r]) < lim_pool[t][r]) begin
            lim_pool[t][r] = sat_take(regain_capped[t][r]);
          end
        end else begin
          lim_own[t][r]  = sat_take(calc_t'(early_own_q[t][r]) - calc_t'(hist_q[0][t][r]));
          lim_pool[t][r] = sat_limit(early[t][r]);
        end
      end

      // RN1 takes only pre-picked tags
      if (sat_take(
              calc_t'(int_prepick) - grant_total[RES_INT] - prepick_hold
          ) < lim_pool[t][RES_INT]) begin
        lim_pool[t][RES_INT] = sat_take(calc_t'(int_prepick) - grant_total[RES_INT] - prepick_hold);
      end
      if (sat_take(
              calc_t'(fp_prepick) - grant_total[RES_FP] - prepick_hold
          ) < lim_pool[t][RES_FP]) begin
        lim_pool[t][RES_FP] = sat_take(calc_t'(fp_prepick) - grant_total[RES_FP] - prepick_hold);
      end
    end
  end

  // THREAD ORDER
  // Round robin moves to the next active thread every cycle. ICOUNT counts a
  // thread's queue entries and its groups still in RN1, RN2 and DS.
  // Recovering threads go ahead of the policy, a checkpoint restore ahead of
  // a full flush, and a thread gated by a load miss behind every other. The
  // order of the next cycle is flopped, so the gate acts from the cycle after
  // the miss is reported.
  calc_t [NUM_THREADS-1:0] icount;

  always_comb begin
    rr_d = rr_q;
    for (int step = NUM_THREADS - 1; step >= 1; step--) begin
      tid_t cand;
      cand = tid_t'(rr_q + tid_t'(step));
      if (active[cand]) begin
        rr_d = cand;
      end
    end

    for (int t = 0; t < NUM_THREADS; t++) begin
      icount[t] = pending[t][RES_ROB];
      for (int q = 0; q < NUM_IQS; q++) begin
        icount[t] += calc_t'(iq_occ[q][t]);
      end
    end

    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int u = 0; u < NUM_THREADS; u++) begin
        logic rr_ahead;
        rr_ahead = tid_t'(tid_t'(t) - rr_d) < tid_t'(tid_t'(u) - rr_d);
        if (policy == POLICY_RR) begin
          policy_before_d[t][u] = rr_ahead;
        end else begin
          policy_before_d[t][u] = (icount[t] < icount[u]) || ((icount[t] == icount[u]) && rr_ahead);
        end
      end
    end

    for (int t = 0; t < NUM_THREADS; t++) begin
      if (kill_valid[t] && active[t] && !kill_all[t]) begin
        rank_class_d[t] = CLASS_RECOVER_BRANCH;
      end else if (kill_valid[t] && active[t]) begin
        rank_class_d[t] = CLASS_RECOVER_FLUSH;
      end else if ((policy == POLICY_ICOUNT_GATE) && miss_pending[t]) begin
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

  // REGISTERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      deduct_first_q <= '0;
      deduct_second_q <= '0;
      grant_first_q <= '0;
      grant_second_q <= '0;
      killed_reserve_q <= '0;
      hist_q <= '0;
      recover_q <= '0;
      rr_q <= '0;
      gated_q <= '0;
      for (int t = 0; t < NUM_THREADS; t++) begin
        for (int u = 0; u < NUM_THREADS; u++) begin
          ahead_q[t][u] <= (t < u);
        end
      end
    end else begin
      deduct_first_q <= deduct_first_d;
      deduct_second_q <= deduct_second_d;
      grant_first_q <= grant_first_d;
      grant_second_q <= grant_second_d;
      killed_reserve_q <= killed_reserve_d;
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (kill_valid[t]) begin
          for (int h = 0; h < HIST; h++) begin
            hist_q[h][t] <= '0;
          end
        end else begin
          hist_q[0][t] <= grant[t];
          for (int h = 1; h < HIST; h++) begin
            hist_q[h][t] <= hist_q[h-1][t];
          end
        end
      end
      recover_q <= kill_valid & active;
      rr_q <= rr_d;
      for (int t = 0; t < NUM_THREADS; t++) begin
        gated_q[t] <= rank_class_d[t] == CLASS_GATED;
      end
      ahead_q <= ahead_d;
    end
  end

  // The early limits and the reserves follow the counts and the
  // configuration in reset too. Every count they read is in its reset state
  // by the last reset cycle, so the first cycle after reset already has full
  // limits.
  always_ff @(posedge clk) begin
    early_own_q <= early_own_d;
    early_pool_q <= early_pool_d;
    regain_base_q <= regain_base_d;
    regain_cap_q <= regain_cap_d;
    own_restored_q <= own_restored_d;
    for (int t = 0; t < NUM_THREADS; t++) begin
      reg_reserve_q[t]  <= active[t] ? take_t'(REG_RESERVE) : '0;
      ckpt_reserve_q[t] <= active[t] ? take_t'(CKPT_RESERVE) : '0;
      iq_reserve_q[t]   <= active[t] ? take_t'(IQ_RESERVE) : '0;
    end
  end

  assign recover = recover_q;
  assign gated = gated_q;
  assign ahead_of = ahead_q;

endmodule
