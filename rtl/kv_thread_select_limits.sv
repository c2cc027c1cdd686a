// Thread select limits and thread order, built a cycle ahead from registers.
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

    // COUNTS OF THE OTHER UNITS
    input logic [            NUM_THREADS-1:0][ ROB_COUNT_W-1:0]                 rob_free,
    input logic [            NUM_THREADS-1:0][     LQ_ID_W-1:0]                 lq_free,
    input logic [            NUM_THREADS-1:0][     SQ_ID_W-1:0]                 sq_free,
    input logic [            NUM_THREADS-1:0][    PCOUNT_W-1:0]                 int_inflight,
    input logic [            NUM_THREADS-1:0][    PCOUNT_W-1:0]                 fp_inflight,
    input logic [               PCOUNT_W-1:0]                                   int_free,
    input logic [               PCOUNT_W-1:0]                                   fp_free,
    input logic [$clog2(PREPICK_DEPTH+1)-1:0]                                   int_prepick,
    input logic [$clog2(PREPICK_DEPTH+1)-1:0]                                   fp_prepick,
    input logic [           CKPT_COUNT_W-1:0]                                   ckpt_free,
    input logic [            NUM_THREADS-1:0][CKPT_COUNT_W-1:0]                 ckpt_used,
    input logic [                NUM_IQS-1:0][ NUM_THREADS-1:0][IQ_COUNT_W-1:0] iq_occ,
    input logic [                NUM_IQS-1:0][  IQ_COUNT_W-1:0]                 iq_free,

    // RECOVERY REGAINS, NONZERO AT R+2 ONLY
    input take_t [NUM_THREADS-1:0][NUM_RES-1:0] regain_own,
    input take_t [NUM_THREADS-1:0][NUM_RES-1:0] regain_pool,
    input take_t [NUM_THREADS-1:0][NUM_RES-1:0] regain_offer,

    // GRANT OF THIS CYCLE
    input take_t [NUM_THREADS-1:0][NUM_RES-1:0] grant,
    input deduct_t [NUM_THREADS-1:0][NUM_RES-1:0] pool_deduct,  // own grant plus the others' excess
    input deduct_t [NUM_RES-1:0] grant_total,

    // LIMITS AND ORDER FOR THIS CYCLE
    input take_t [NUM_RES-1:0] offer_limit,  // checkpoint ids left to grant
    output take_t [NUM_THREADS-1:0][NUM_RES-1:0] lim_own,  // thread's own cap or partition
    output take_t [NUM_THREADS-1:0][NUM_RES-1:0] lim_pool,  // shared pool less the others' reserves
    output take_t [NUM_THREADS-1:0][NUM_RES-1:0] lim_offer,  // pre-picked tags and offered ids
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

  // GRANT PIPELINE
  take_t [NUM_THREADS-1:0][NUM_RES-1:0] grant_q;  // group in RN1
  take_t [NUM_THREADS-1:0][NUM_RES-1:0] rn2_q;
  take_t [NUM_THREADS-1:0][NUM_RES-1:0] ds_q;
  deduct_t [NUM_THREADS-1:0][NUM_RES-1:0] flight_q;  // groups in RN2 and DS
  deduct_t [NUM_RES-1:0] flight_total_q;
  deduct_t [NUM_RES-1:0] grant_total_q;
  deduct_t [NUM_RES-1:0] grant_hold_q;  // with the tags held beside a restore
  deduct_t [NUM_THREADS-1:0][NUM_RES-1:0] pool_deduct_q;

  // RESERVES AND EARLY LIMITS
  take_t [NUM_THREADS-1:0][NUM_RES-1:0] reserve_q;
  calc_t [NUM_RES-1:0] reserve_total_q;
  early_t [NUM_THREADS-1:0][NUM_RES-1:0] own_early_q;
  early_t [NUM_THREADS-1:0][NUM_RES-1:0] pool_early_q;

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
  calc_t [NUM_RES-1:0] reserve_total_d;

  function automatic take_t reserve_left(input logic owed, input calc_t share, input calc_t used);
    if (!owed || used >= share) return '0;
    return take_t'(share - used);
  endfunction

  always_comb begin
    reserve_total_d = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      held[t] = '0;
      held[t][RES_INT] = calc_t'(int_inflight[t]) + calc_t'(grant_kept[t][RES_INT]);
      held[t][RES_FP] = calc_t'(fp_inflight[t]) + calc_t'(grant_kept[t][RES_FP]);
      held[t][RES_CKPT] = calc_t'(ckpt_used[t]) + calc_t'(grant_kept[t][RES_CKPT]);
      for (int q = 0; q < NUM_IQS; q++) begin
        held[t][RES_IQ0+q] = calc_t'(iq_occ[q][t]) + calc_t'(grant_kept[t][RES_IQ0+q])
            + calc_t'(flight_kept[t][RES_IQ0+q]);
      end

      reserve_d[t] = '0;
      reserve_d[t][RES_INT] = reserve_left(active[t], calc_t'(REG_RESERVE), held[t][RES_INT]);
      reserve_d[t][RES_FP] = reserve_left(active[t], calc_t'(REG_RESERVE), held[t][RES_FP]);
      reserve_d[t][RES_CKPT] = reserve_left(active[t], calc_t'(CKPT_RESERVE), held[t][RES_CKPT]);
      for (int q = 0; q < NUM_IQS; q++) begin
        reserve_d[t][RES_IQ0+q] = reserve_left(active[t], calc_t'(IQ_RESERVE), held[t][RES_IQ0+q]);
      end
      for (int r = 0; r < NUM_RES; r++) begin
        reserve_total_d[r] += calc_t'(reserve_d[t][r]);
      end
    end
  end

  // EARLY LIMITS
  // Each count lacks the grants of the groups ahead of it. Counts kept by
  // dispatch, the free lists and the checkpoint store show a grant from two
  // cycles after TS, the queues from four. The grant of the cycle before TS
  // is left to the deduction. Every thread but one in its restore cycle
  // leaves REG_HOLD free registers of each class, which that thread may take
  // in the next cycle.
  early_t [NUM_THREADS-1:0][NUM_RES-1:0] own_early_d;
  early_t [NUM_THREADS-1:0][NUM_RES-1:0] pool_early_d;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      calc_t [NUM_RES-1:0] own_room;
      calc_t [NUM_RES-1:0] pool_room;
      own_room = '0;
      pool_room = '0;

      own_room[RES_ROB] = calc_t'(rob_free[t]);
      own_room[RES_LQ] = calc_t'(lq_free[t]);
      own_room[RES_SQ] = calc_t'(sq_free[t]);
      own_room[RES_INT] = calc_t'(cap_int_reg) - calc_t'(int_inflight[t]);
      own_room[RES_FP] = calc_t'(cap_fp_reg) - calc_t'(fp_inflight[t]);
      own_room[RES_CKPT] = calc_t'(cap_ckpt) - calc_t'(ckpt_used[t]);
      for (int q = 0; q < NUM_IQS; q++) begin
        own_room[RES_IQ0+q] = calc_t'(cap_iq[q]) - calc_t'(iq_occ[q][t]);
      end

      pool_room[RES_INT]  = calc_t'(int_free) - (kill_valid[t] ? '0 : calc_t'(REG_HOLD));
      pool_room[RES_FP]   = calc_t'(fp_free) - (kill_valid[t] ? '0 : calc_t'(REG_HOLD));
      pool_room[RES_CKPT] = calc_t'(ckpt_free);
      for (int q = 0; q < NUM_IQS; q++) begin
        pool_room[RES_IQ0+q] = calc_t'(iq_free[q]) - calc_t'(flight_total_q[RES_IQ0+q]);
      end

      for (int r = 0; r < NUM_RES; r++) begin
        own_early_d[t][r] = sat_early(own_room[r] - calc_t'(grant_kept[t][r]) -
                                      (QUEUE_RES[r] ? calc_t'(flight_kept[t][r]) : '0));
        pool_early_d[t][r] = early_t'(EARLY_HIGH);
        if (SHARED_RES[r]) begin
          pool_early_d[t][r] = sat_early(pool_room[r] - calc_t'(grant_total_q[r])
                                         - (reserve_total_q[r] - calc_t'(reserve_q[t][r])));
        end
      end
    end
  end

  // LIMITS OF THIS CYCLE
  // Pre-picked tags are read in TS itself, because their refill of the
  // previous cycle is needed at full rate. While any thread is in its
  // restore cycle the others leave REG_HOLD of them for it, which selects
  // between two limits so the kill stays off the adder. What a recovery
  // freed in a shared pool is free for every thread. The pool and pre-pick
  // limits add the OR of every thread's regain, which is at least each
  // regain and at most their sum, so the second of two recovering threads
  // finds what the first one's recovery freed. An adder over the threads
  // here would sit on the path to fe_take.
  logic restoring;
  calc_t [NUM_RES-1:0] offered_now;
  take_t [NUM_RES-1:0] offer_left;
  take_t [NUM_RES-1:0] offer_held;  // with the held tags left beside a restore
  take_t [NUM_RES-1:0] pool_regained;
  take_t [NUM_RES-1:0] offer_regained;

  always_comb begin
    restoring = (kill_valid & active) != '0;
    pool_regained = '0;
    offer_regained = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int r = 0; r < NUM_RES; r++) begin
        pool_regained[r] |= take_t'(regain_pool[t][r]);
        offer_regained[r] |= take_t'(regain_offer[t][r]);
      end
    end
    offered_now = '0;
    offered_now[RES_INT] = calc_t'(int_prepick);
    offered_now[RES_FP] = calc_t'(fp_prepick);
    for (int r = 0; r < NUM_RES; r++) begin
      offer_left[r] =
          sat_take(offered_now[r] - calc_t'(grant_total_q[r]) + calc_t'(offer_regained[r]));
      offer_held[r] =
          sat_take(offered_now[r] - calc_t'(grant_hold_q[r]) + calc_t'(offer_regained[r]));
    end

    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int r = 0; r < NUM_RES; r++) begin
        lim_own[t][r] =
            sat_limit(own_early_q[t][r], deduct_t'(grant_q[t][r]), take_t'(regain_own[t][r]));
        lim_pool[t][r] = take_t'(WIDTH);
        lim_offer[t][r] = take_t'(WIDTH);
        if (SHARED_RES[r]) begin
          lim_pool[t][r] = sat_limit(pool_early_q[t][r], pool_deduct_q[t][r], pool_regained[r]);
        end
        if (r == RES_CKPT) begin
          lim_offer[t][r] = offer_limit[r];
        end else if (OFFERED_RES[r]) begin
          lim_offer[t][r] = restoring ? offer_held[r] : offer_left[r];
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
      if (active[candidate]) rr_d = candidate;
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
      grant_q <= '0;
      rn2_q <= '0;
      ds_q <= '0;
      flight_q <= '0;
      flight_total_q <= '0;
      grant_total_q <= '0;
      grant_hold_q <= '0;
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
      for (int r = 0; r < NUM_RES; r++) begin
        grant_hold_q[r] <= grant_total[r] + deduct_t'(REG_HOLD);
      end
      pool_deduct_q <= pool_deduct;
      recover_q <= kill_valid & active;
      rr_q <= rr_d;
      for (int t = 0; t < NUM_THREADS; t++) begin
        gated_q[t] <= rank_class_d[t] == CLASS_GATED;
      end
      ahead_q <= ahead_d;
    end
  end

  // The early limits and reserves follow the counts in reset too. Every
  // count is in its reset state by the last reset cycle, so the first cycle
  // after reset has full limits.
  always_ff @(posedge clk) begin
    reserve_q <= reserve_d;
    reserve_total_q <= reserve_total_d;
    own_early_q <= own_early_d;
    pool_early_q <= pool_early_d;
  end

  assign recover = recover_q;
  assign gated = gated_q;
  assign ahead_of = ahead_q;

endmodule
