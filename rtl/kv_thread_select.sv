// Thread select: picks up to two threads and six micro-ops a cycle.
module kv_thread_select
  import kv_pkg::*;
  import kv_thread_select_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input uop_t [NUM_THREADS-1:0][WIDTH-1:0] fe_uop,
    input logic [NUM_THREADS-1:0][TAKE_W-1:0] fe_count,
    output logic [NUM_THREADS-1:0][TAKE_W-1:0] fe_take,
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
    kv_ts_if.ts ts_out,
    kv_perf_if.ts perf
);

  localparam int unsigned POSITIONS = 2;  // threads per group
  localparam int unsigned POS_W = $clog2(POSITIONS);

  typedef logic [1:0] queue_t;

  typedef struct packed {
    logic      valid;
    tid_t      tid;
    areg_ref_t src1;
    areg_ref_t src2;
    areg_ref_t src3;
    areg_ref_t dst;
    logic      last;
  } slot_key_t;

  typedef struct packed {
    logic [POS_W-1:0]  pos;
    logic [SLOT_W-1:0] index;
  } slot_source_t;

  tmask_t kill_valid;
  tmask_t kill_all;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      kill_valid[t] = flush.kill[t].valid;
      kill_all[t]   = flush.kill[t].all;
    end
  end

  // LIMITS
  take_t [NUM_THREADS-1:0][NUM_RES-1:0] grant;
  deduct_t [NUM_THREADS-1:0][NUM_RES-1:0] pool_deduct;
  deduct_t [NUM_RES-1:0] grant_total;
  take_t [NUM_THREADS-1:0] take;
  take_t [NUM_THREADS-1:0][NUM_RES-1:0][WIDTH:0] prefix;  // needs of each thread's first k offers
  take_t [NUM_THREADS-1:0][NUM_RES-1:0] lim_own;
  take_t [NUM_THREADS-1:0][NUM_RES-1:0] lim_pool;
  take_t [NUM_THREADS-1:0][NUM_RES-1:0] lim_offer;
  take_t [NUM_THREADS-1:0][NUM_RES-1:0] reserve;
  take_t [NUM_THREADS-1:0][NUM_RES-1:0] grant_prev;
  take_t [NUM_THREADS-1:0][NUM_RES-1:0] regain_own;
  take_t [NUM_THREADS-1:0][NUM_RES-1:0] regain_pool;
  take_t [NUM_THREADS-1:0][NUM_RES-1:0] regain_offer;
  take_t [NUM_RES-1:0] offer_limit;
  tmask_t recover;
  tmask_t gated;
  logic [NUM_THREADS-1:0][NUM_THREADS-1:0] ahead_of;
  logic [NUM_IQS-1:0][NUM_THREADS-1:0][IQ_COUNT_W-1:0] iq_occ;
  logic [NUM_IQS-1:0][IQ_COUNT_W-1:0] iq_free;
  logic [NUM_IQS-1:0][NUM_THREADS-1:0][TAKE_W-1:0] iq_regain;
  tmask_t [POSITIONS-1:0] pos_sel;
  take_t [POSITIONS-1:0] pos_take;
  take_t [WIDTH:0] second_take;  // for each take of the first thread
  logic [WIDTH:0] first_at;  // first thread takes k, one-hot

  take_t [NUM_THREADS-1:0] take_q;

  assign iq_occ = {iq_fp.occ, iq_mem.occ, iq_b.occ, iq_a.occ};
  assign iq_free = {iq_fp.free_count, iq_mem.free_count, iq_b.free_count, iq_a.free_count};
  assign iq_regain = {iq_fp.regain, iq_mem.regain, iq_b.regain, iq_a.regain};

  // Regains of the units, one per limit and resource
  always_comb begin
    regain_own   = '0;
    regain_pool  = '0;
    regain_offer = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      regain_own[t][RES_ROB]   = credit.regain_rob[t];
      regain_own[t][RES_LQ]    = credit.regain_lq[t];
      regain_own[t][RES_SQ]    = credit.regain_sq[t];
      regain_own[t][RES_INT]   = credit.regain_int[t];
      regain_own[t][RES_FP]    = credit.regain_fp[t];
      regain_own[t][RES_CKPT]  = take_t'(ckpt.regain[t]);
      regain_pool[t][RES_INT]  = int_fl.regain[t];
      regain_pool[t][RES_FP]   = fp_fl.regain[t];
      regain_pool[t][RES_CKPT] = take_t'(ckpt.regain[t]);
      regain_offer[t][RES_INT] = int_fl.regain[t];
      regain_offer[t][RES_FP]  = fp_fl.regain[t];
      for (int q = 0; q < NUM_IQS; q++) begin
        regain_own[t][RES_IQ0+q]  = iq_regain[q][t];
        regain_pool[t][RES_IQ0+q] = iq_regain[q][t];
      end
    end
  end

  kv_thread_select_limits u_limits (
      .clk(clk),
      .rst_n(rst_n),
      .active(cfg.active),
      .policy(cfg.policy),
      .miss_pending(wbus.miss_pending),
      .cap_int_reg(cfg.cap_int_reg),
      .cap_fp_reg(cfg.cap_fp_reg),
      .cap_iq(cfg.cap_iq),
      .cap_ckpt(cfg.cap_ckpt),
      .kill_valid(kill_valid),
      .kill_all(kill_all),
      .rob_free(credit.rob_free),
      .lq_free(credit.lq_free),
      .sq_free(credit.sq_free),
      .int_inflight(credit.int_inflight),
      .fp_inflight(credit.fp_inflight),
      .int_free(int_fl.free_count),
      .fp_free(fp_fl.free_count),
      .int_prepick(int_fl.prepick_count),
      .fp_prepick(fp_fl.prepick_count),
      .ckpt_free(ckpt.free_count),
      .ckpt_used(ckpt.used),
      .iq_occ(iq_occ),
      .iq_free(iq_free),
      .regain_own(regain_own),
      .regain_pool(regain_pool),
      .regain_offer(regain_offer),
      .grant(grant),
      .pool_deduct(pool_deduct),
      .grant_total(grant_total),
      .offer_limit(offer_limit),
      .lim_own(lim_own),
      .lim_pool(lim_pool),
      .lim_offer(lim_offer),
      .reserve(reserve),
      .grant_prev(grant_prev),
      .recover(recover),
      .gated(gated),
      .ahead_of(ahead_of)
  );

  // STEERING
  // ALU and branch micro-ops alternate between the integer queues by slot,
  // in a phase kept per thread, unless the previous cycle's free counts lean
  // to one queue by a whole group. Every input is a flop.
  localparam int unsigned STEER_LEAN = WIDTH;

  logic   lean_a_q;
  logic   lean_b_q;
  tmask_t phase_q;  // XOR of the thread's takes up to two cycles back
  tmask_t phase;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lean_a_q <= 1'b0;
      lean_b_q <= 1'b0;
      phase_q  <= '0;
    end else begin
      lean_a_q <= calc_t'(iq_a.free_count) >= calc_t'(iq_b.free_count) + calc_t'(STEER_LEAN);
      lean_b_q <= calc_t'(iq_b.free_count) >= calc_t'(iq_a.free_count) + calc_t'(STEER_LEAN);
      phase_q  <= phase;
    end
  end

  // OFFERS
  take_t     [NUM_THREADS-1:0]                       offered;
  take_t     [NUM_THREADS-1:0]                       max_take;
  queue_t    [NUM_THREADS-1:0][  WIDTH-1:0]          steer;
  res_mask_t [NUM_THREADS-1:0][  WIDTH-1:0]          needs;
  logic      [NUM_THREADS-1:0][    WIDTH:1]          allowed;
  level_t    [NUM_THREADS-1:0][NUM_RES-1:0][WIDTH:0] level;  // prefix counts as levels

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      logic ended;
      phase[t] = phase_q[t] ^ take_q[t][0];
      offered[t] = (fe_count[t] > take_t'(WIDTH)) ? take_t'(WIDTH) : fe_count[t];
      max_take[t] = offered[t];
      ended = 1'b0;
      for (int i = 0; i < WIDTH; i++) begin
        queue_t balanced;
        if (lean_a_q) balanced = queue_t'(IQ_A);
        else if (lean_b_q) balanced = queue_t'(IQ_B);
        else if ((i % 2 == 1) != phase[t]) balanced = queue_t'(IQ_B);
        else balanced = queue_t'(IQ_A);

        unique case (fe_uop[t][i].uclass)
          UC_ALU, UC_BR: steer[t][i] = balanced;
          UC_MUL, UC_I2F: steer[t][i] = queue_t'(IQ_A);
          UC_DIV: steer[t][i] = queue_t'(IQ_B);
          UC_LOAD, UC_STORE: steer[t][i] = queue_t'(IQ_MEM);
          UC_FP, UC_FDIV: steer[t][i] = queue_t'(IQ_FP);
          default: steer[t][i] = queue_t'(IQ_A);
        endcase
        needs[t][i] = uop_needs(fe_uop[t][i], steer[t][i]);

        // Group ends after the first micro-op that needs a checkpoint
        if (!ended && (take_t'(i) < offered[t]) && fe_uop[t][i].needs_ckpt) begin
          max_take[t] = take_t'(i + 1);
          ended = 1'b1;
        end
      end

      // Offers past the count are left in the sums, because no take reaches
      // them
      for (int r = 0; r < NUM_RES; r++) begin
        level[t][r][0] = level_t'(1);
        for (int i = 0; i < WIDTH; i++) begin
          level[t][r][i+1] = level_add(level[t][r][i], needs[t][i][r]);
        end
        for (int i = 0; i <= WIDTH; i++) begin
          prefix[t][r][i] = level_count(level[t][r][i]);
        end
      end

      // Offers up to i that the count and the first checkpoint allow
      for (int i = 1; i <= WIDTH; i++) begin
        allowed[t][i] = fe_count[t] >= take_t'(i);
        for (int j = 0; j < i - 1; j++) begin
          if (fe_uop[t][j].needs_ckpt) allowed[t][i] = 1'b0;
        end
      end
    end
  end

  // CHECKPOINT OFFERS
  // The store drops a reserved id from its offers only when the reservation
  // reaches it from RN1, so the ids granted in the previous cycle are still
  // offered. They are masked by place, not by id compare, to keep the
  // compare off the path to fe_take. The store keeps its offers in order and
  // packs the ones it keeps to the front, so the place of each reservation
  // among the next cycle's offers is known from flops of this cycle. A
  // reservation that a kill drops in RN1 stays in the offers and is open
  // again in the next cycle. The first two open offers go to the positions.
  localparam int unsigned OFFER_W = $clog2(CKPT_OFFERS + 1);

  typedef logic [CKPT_OFFERS-1:0] offer_mask_t;

  logic        [POSITIONS-1:0] pos_ckpt_q;  // reservations leaving in RN1
  tid_t        [POSITIONS-1:0] pos_tid_q;
  ckpt_id_t    [POSITIONS-1:0] pos_ckpt_id_q;
  offer_mask_t [POSITIONS-1:0] pos_place_q;  // their places among this cycle's offers

  offer_mask_t                 offer_valid;
  offer_mask_t                 offer_open;
  offer_mask_t                 offer_kept;
  offer_mask_t [POSITIONS-1:0] open_at;  // first and second open offer
  offer_mask_t [POSITIONS-1:0] open_next;  // their places in the next cycle
  ckpt_id_t    [POSITIONS-1:0] open_id;
  take_t       [  POSITIONS:0] open_limit;  // for each number of reservations

  always_comb begin
    for (int j = 0; j < CKPT_OFFERS; j++) begin
      offer_valid[j] = OFFER_W'(j) < ckpt.offer_count;
    end
    offer_open = offer_valid & ~pos_place_q[0] & ~pos_place_q[1];

    open_at = '0;
    for (int j = 0; j < CKPT_OFFERS; j++) begin
      int unsigned below;
      below = 0;
      for (int i = 0; i < j; i++) begin
        below += int'(offer_open[i]);
      end
      for (int p = 0; p < POSITIONS; p++) begin
        if (offer_open[j] && (below == p)) open_at[p][j] = 1'b1;
      end
    end

    open_id = '0;
    for (int p = 0; p < POSITIONS; p++) begin
      for (int j = 0; j < CKPT_OFFERS; j++) begin
        if (open_at[p][j]) open_id[p] |= ckpt.free_id[j];
      end
    end

    // Every reservation sits at an offer the store still counts
    for (int n = 0; n <= POSITIONS; n++) begin
      open_limit[n] = sat_take(calc_t'(ckpt.offer_count) - calc_t'(n));
    end
    offer_limit = '0;
    unique case (pos_ckpt_q)
      2'b00:   offer_limit[RES_CKPT] = open_limit[0];
      2'b11:   offer_limit[RES_CKPT] = open_limit[2];
      default: offer_limit[RES_CKPT] = open_limit[1];
    endcase

    // Offers the store keeps at the end of this cycle, packed in order
    for (int j = 0; j < CKPT_OFFERS; j++) begin
      offer_kept[j] = offer_valid[j] && !(ckpt.alloc_valid[0] && pos_place_q[0][j])
                      && !(ckpt.alloc_valid[1] && pos_place_q[1][j]);
    end
    open_next = '0;
    for (int j = 0; j < CKPT_OFFERS; j++) begin
      int unsigned place;
      place = 0;
      for (int i = 0; i < j; i++) begin
        place += int'(offer_kept[i]);
      end
      for (int p = 0; p < POSITIONS; p++) begin
        if (open_at[p][j]) open_next[p][place] = 1'b1;
      end
    end
  end

  // REPARTITION HOLD
  // Dispatch shows the new partitions two cycles after the repartition, with
  // zero free entries and the old tails in the cycle between, so nothing is
  // taken in that cycle.
  logic repartition_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      repartition_q <= 1'b0;
    end else begin
      repartition_q <= cfg.repartition;
    end
  end

  // THREAD ORDER
  // The order comes registered. The first two eligible threads in it take
  // part, each position selected one-hot. Reset is left out of eligibility,
  // to keep it off the fit. A take in a reset cycle reaches only registers
  // that the same edge resets, and fe_take is masked at the output.
  tmask_t                 eligible;
  logic   [POSITIONS-1:0] has;
  tid_t   [POSITIONS-1:0] pos_tid;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      eligible[t] = cfg.active[t] && !kill_valid[t] && !cfg.drain && !repartition_q
                    && (fe_count[t] != '0);
    end

    for (int t = 0; t < NUM_THREADS; t++) begin
      logic any_ahead;
      logic two_ahead;
      any_ahead = 1'b0;
      two_ahead = 1'b0;
      for (int u = 0; u < NUM_THREADS; u++) begin
        if ((u != t) && eligible[u] && ahead_of[u][t]) begin
          two_ahead = two_ahead || any_ahead;
          any_ahead = 1'b1;
        end
      end
      pos_sel[0][t] = eligible[t] && !any_ahead;
      pos_sel[1][t] = eligible[t] && any_ahead && !two_ahead;
    end

    for (int p = 0; p < POSITIONS; p++) begin
      has[p] = pos_sel[p] != '0;
      pos_tid[p] = '0;
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (pos_sel[p][t]) pos_tid[p] = tid_t'(t);
      end
    end
  end

  // OWN FITS
  // Whether the first i offers of a thread fit its own limits does not
  // depend on its position, so it is found for every thread.
  logic [NUM_THREADS-1:0][WIDTH:1] own_fits;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int i = 1; i <= WIDTH; i++) begin
        own_fits[t][i] = allowed[t][i];
        for (int r = 0; r < NUM_RES; r++) begin
          if (level_over(level[t][r][i], lim_own[t][r])) own_fits[t][i] = 1'b0;
        end
      end
    end
  end

  // FIT
  // The first thread takes the longest prefix within its limits. The second
  // thread's take is found for each of the seven takes of the first, against
  // what that take uses of every shared limit, and the first take picks one
  // at the end. Each take is read off the edge of its fit vector.
  take_t [POSITIONS-1:0][NUM_RES-1:0][WIDTH:0] pos_prefix;
  level_t [POSITIONS-1:0][NUM_RES-1:0][WIDTH:0] pos_level;
  take_t [POSITIONS-1:0][NUM_RES-1:0] pos_own;
  take_t [POSITIONS-1:0][NUM_RES-1:0] pos_pool;
  take_t [POSITIONS-1:0][NUM_RES-1:0] pos_offer;
  take_t [POSITIONS-1:0][NUM_RES-1:0] pos_reserve;
  logic [POSITIONS-1:0][WIDTH:1] pos_own_fits;
  logic [POSITIONS-1:0] pos_recover;
  logic both_recover;
  logic second_alone;  // second's first micro-op fits on its own
  logic [WIDTH:1] first_fits;
  logic [WIDTH:0][WIDTH:1] second_fits;
  logic [WIDTH:0][WIDTH:0] second_at;  // second takes j after a first take of k

  function automatic logic [WIDTH:0] take_edge(input logic [WIDTH:1] fits);
    logic [WIDTH+1:0] padded;
    logic [  WIDTH:0] edge_at;
    padded = {1'b0, fits, 1'b1};
    for (int k = 0; k <= WIDTH; k++) begin
      edge_at[k] = padded[k] && !padded[k+1];
    end
    return edge_at;
  endfunction

  function automatic take_t take_count(input logic [WIDTH:0] edge_at);
    take_t count;
    count = '0;
    for (int k = 1; k <= WIDTH; k++) begin
      if (edge_at[k]) count |= take_t'(k);
    end
    return count;
  endfunction

  always_comb begin
    for (int p = 0; p < POSITIONS; p++) begin
      pos_prefix[p] = '0;
      pos_level[p] = '0;
      pos_own[p] = '0;
      pos_pool[p] = '0;
      pos_offer[p] = '0;
      pos_reserve[p] = '0;
      pos_own_fits[p] = '0;
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (pos_sel[p][t]) begin
          pos_prefix[p] = pos_prefix[p] | prefix[t];
          pos_level[p] = pos_level[p] | level[t];
          pos_own[p] = pos_own[p] | lim_own[t];
          pos_pool[p] = pos_pool[p] | lim_pool[t];
          pos_offer[p] = pos_offer[p] | lim_offer[t];
          pos_reserve[p] = pos_reserve[p] | reserve[t];
          pos_own_fits[p] = pos_own_fits[p] | own_fits[t];
        end
      end
      pos_recover[p] = (pos_sel[p] & recover) != '0;
    end

    // Two recovering threads: the first leaves a slot, and the room of the
    // second's first micro-op when that one fits at all, so that both enter
    // RN1 at R+3
    both_recover = pos_recover[0] && pos_recover[1];
    second_alone = pos_own_fits[1][1];
    for (int r = 0; r < NUM_RES; r++) begin
      if (level_over(
              pos_level[1][r][1], pos_pool[1][r]
          ) || level_over(
              pos_level[1][r][1], pos_offer[1][r]
          )) begin
        second_alone = 1'b0;
      end
    end

    for (int i = 1; i <= WIDTH; i++) begin
      first_fits[i] = pos_own_fits[0][i] && !(both_recover && (i == WIDTH));
      for (int r = 0; r < NUM_RES; r++) begin
        if (level_over(
                pos_level[0][r][i], pos_pool[0][r]
            ) || level_over(
                pos_level[0][r][i], pos_offer[0][r]
            )) begin
          first_fits[i] = 1'b0;
        end
        if (both_recover && second_alone && (SHARED_RES[r] || OFFERED_RES[r]) && (level_sum_over(
                pos_level[0][r][i], pos_level[1][r][1], pos_pool[1][r]
            ) || level_sum_over(
                pos_level[0][r][i], pos_level[1][r][1], pos_offer[1][r]
            ))) begin
          first_fits[i] = 1'b0;
        end
      end
    end
    first_at = take_edge(first_fits);
    pos_take[0] = take_count(first_at);

    for (int k = 0; k <= WIDTH; k++) begin
      for (int i = 1; i <= WIDTH; i++) begin
        second_fits[k][i] = (i + k <= WIDTH) && pos_own_fits[1][i];
        for (int r = 0; r < NUM_RES; r++) begin
          if ((SHARED_RES[r] || OFFERED_RES[r]) && (level_sum_over(
                  pos_level[1][r][i], pos_level[0][r][k], pos_pool[1][r]
              ) || level_sum_over(
                  pos_level[1][r][i], pos_level[0][r][k], pos_offer[1][r]
              ))) begin
            second_fits[k][i] = 1'b0;
          end
        end
      end
      second_at[k]   = take_edge(second_fits[k]);
      second_take[k] = take_count(second_at[k]);
    end

    pos_take[1] = '0;
    for (int k = 0; k <= WIDTH; k++) begin
      if (first_at[k]) pos_take[1] |= second_take[k];
    end
  end

  // GRANTS AND DEDUCTIONS
  // Another thread's grant shrinks a pool limit only by what it took beyond
  // the reserve it was owed, because that reserve was set aside already.
  // Every sum is formed for each take of the first thread beside the second
  // fit, and the first take selects one into the flops.
  take_t [POSITIONS-1:0][NUM_RES-1:0][WIDTH:0] pos_excess;
  deduct_t [NUM_RES-1:0] first_deduct;  // for the first position's thread
  deduct_t [NUM_RES-1:0] second_deduct;
  deduct_t [NUM_RES-1:0] other_deduct;  // for a thread outside the group
  take_t [POSITIONS-1:0][NUM_RES-1:0] pos_grant;

  always_comb begin
    for (int p = 0; p < POSITIONS; p++) begin
      for (int r = 0; r < NUM_RES; r++) begin
        for (int k = 0; k <= WIDTH; k++) begin
          pos_excess[p][r][k] = (pos_prefix[p][r][k] > pos_reserve[p][r])
                                ? pos_prefix[p][r][k] - pos_reserve[p][r] : '0;
        end
      end
    end

    first_deduct = '0;
    second_deduct = '0;
    other_deduct = '0;
    grant_total = '0;
    pos_grant = '0;
    for (int r = 0; r < NUM_RES; r++) begin
      for (int k = 0; k <= WIDTH; k++) begin
        take_t first_grant;
        take_t first_excess;
        take_t second_grant;
        take_t second_excess;
        first_grant   = pos_prefix[0][r][k];
        first_excess  = pos_excess[0][r][k];
        second_grant  = prefix_at(pos_prefix[1][r], second_take[k]);
        second_excess = prefix_at(pos_excess[1][r], second_take[k]);
        if (first_at[k]) begin
          pos_grant[0][r] |= first_grant;
          pos_grant[1][r] |= second_grant;
          first_deduct[r] |= deduct_t'(first_grant) + deduct_t'(second_excess);
          second_deduct[r] |= deduct_t'(second_grant) + deduct_t'(first_excess);
          other_deduct[r] |= deduct_t'(first_excess) + deduct_t'(second_excess);
          grant_total[r] |= deduct_t'(first_grant) + deduct_t'(second_grant);
        end
      end
    end

    for (int t = 0; t < NUM_THREADS; t++) begin
      take[t] = '0;
      for (int p = 0; p < POSITIONS; p++) begin
        if (pos_sel[p][t]) take[t] = pos_take[p];
      end
      for (int r = 0; r < NUM_RES; r++) begin
        if (pos_sel[0][t]) begin
          grant[t][r] = pos_grant[0][r];
          pool_deduct[t][r] = first_deduct[r];
        end else if (pos_sel[1][t]) begin
          grant[t][r] = pos_grant[1][r];
          pool_deduct[t][r] = second_deduct[r];
        end else begin
          grant[t][r] = '0;
          pool_deduct[t][r] = other_deduct[r];
        end
      end
    end
  end

  assign fe_take = rst_n ? take : '0;

  // CHECKPOINT RESERVATION
  // Reservations leave from flops in RN1, a kill of the thread in that cycle
  // masking them. The reservation names the group's first reorder buffer
  // index. A partial kill always names a branch, which ends its group, so
  // this index releases the checkpoint exactly as its branch's own would.
  logic        [  POSITIONS-1:0] pos_ckpt;
  ckpt_id_t    [  POSITIONS-1:0] pos_ckpt_id;
  offer_mask_t [  POSITIONS-1:0] pos_place;
  rob_id_t     [NUM_THREADS-1:0] rob_base_q;

  always_comb begin
    for (int p = 0; p < POSITIONS; p++) begin
      pos_ckpt[p] = has[p] && (pos_grant[p][RES_CKPT] != '0);
    end
    pos_ckpt_id[0] = open_id[0];
    pos_ckpt_id[1] = pos_ckpt[0] ? open_id[1] : open_id[0];
    pos_place[0]   = pos_ckpt[0] ? open_next[0] : '0;
    pos_place[1]   = !pos_ckpt[1] ? '0 : pos_ckpt[0] ? open_next[1] : open_next[0];

    for (int p = 0; p < POSITIONS; p++) begin
      ckpt.alloc_valid[p] = pos_ckpt_q[p] && !kill_valid[pos_tid_q[p]];
      ckpt.alloc_id[p] = pos_ckpt_id_q[p];
      ckpt.alloc_tid[p] = pos_tid_q[p];
      ckpt.alloc_rob[p] = rob_base_q[pos_tid_q[p]];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pos_ckpt_q  <= '0;
      pos_place_q <= '0;
    end else begin
      pos_ckpt_q  <= pos_ckpt;
      pos_place_q <= pos_place;
    end
  end

  always_ff @(posedge clk) begin
    pos_tid_q <= pos_tid;
    pos_ckpt_id_q <= pos_ckpt_id;
  end

  // STALL CAUSES
  // The resource that stops a thread is found for every take it could end
  // at, beside the fit. The candidates leave in flops with the takes, and
  // the counters pick one by the take.
  function automatic stall_e lack_cause(input res_mask_t lacking);
    if (lacking[RES_ROB]) return STALL_ROB;
    if (lacking[RES_LQ]) return STALL_LQ;
    if (lacking[RES_SQ]) return STALL_SQ;
    if (lacking[RES_IQ0+:NUM_IQS] != '0) return STALL_IQ;
    if (lacking[RES_INT]) return STALL_INT_REG;
    if (lacking[RES_FP]) return STALL_FP_REG;
    if (lacking[RES_CKPT]) return STALL_CKPT;
    return STALL_NONE;
  endfunction

  stall_e [NUM_THREADS-1:0][WIDTH:1] solo_cause;
  stall_e [WIDTH:0][WIDTH:1] second_cause;
  stall_e [NUM_THREADS-1:0] early_stall;  // decided without the take

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int n = 1; n <= WIDTH; n++) begin
        res_mask_t lacking;
        for (int r = 0; r < NUM_RES; r++) begin
          lacking[r] = (prefix[t][r][n] > lim_own[t][r]) || (prefix[t][r][n] > lim_pool[t][r])
                       || (prefix[t][r][n] > lim_offer[t][r]);
        end
        solo_cause[t][n] = lack_cause(lacking);
      end
    end

    for (int k = 0; k <= WIDTH; k++) begin
      for (int n = 1; n <= WIDTH; n++) begin
        res_mask_t lacking;
        for (int r = 0; r < NUM_RES; r++) begin
          logic [TAKE_W:0] both;
          both = {1'b0, pos_prefix[1][r][n]} + {1'b0, pos_prefix[0][r][k]};
          lacking[r] = (pos_prefix[1][r][n] > pos_own[1][r])
                       || ((SHARED_RES[r] || OFFERED_RES[r])
                           && ((both > {1'b0, pos_pool[1][r]}) || (both > {1'b0, pos_offer[1][r]})));
        end
        second_cause[k][n] = lack_cause(lacking);
      end
    end

    for (int t = 0; t < NUM_THREADS; t++) begin
      if (!cfg.active[t] || (fe_count[t] == '0)) early_stall[t] = STALL_NONE;
      else if (kill_valid[t]) early_stall[t] = STALL_RECOVERY;
      else if (cfg.drain || repartition_q) early_stall[t] = STALL_DRAIN;
      else early_stall[t] = STALL_ARB;
    end
  end

  stall_e [NUM_THREADS-1:0][WIDTH:1] solo_cause_q;
  stall_e [WIDTH:0][WIDTH:1] second_cause_q;
  stall_e [NUM_THREADS-1:0] early_stall_q;
  take_t [NUM_THREADS-1:0] max_take_q;
  take_t [POSITIONS-1:0] pos_take_q;
  tmask_t second_q;
  tmask_t gated_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      solo_cause_q <= '0;
      second_cause_q <= '0;
      early_stall_q <= {NUM_THREADS{STALL_NONE}};
      take_q <= '0;
      max_take_q <= '0;
      pos_take_q <= '0;
      second_q <= '0;
      gated_q <= '0;
    end else begin
      solo_cause_q <= solo_cause;
      second_cause_q <= second_cause;
      early_stall_q <= early_stall;
      take_q <= take;
      max_take_q <= max_take;
      pos_take_q <= pos_take;
      second_q <= pos_sel[1];
      gated_q <= gated;
    end
  end

  always_comb begin
    perf.stall_source.solo = solo_cause_q;
    perf.stall_source.paired = second_cause_q;
    perf.stall_source.early = early_stall_q;
    perf.stall_source.max_take = max_take_q;
    perf.stall_source.first_take = pos_take_q[0];
    perf.stall_source.second = second_q;
    perf.stall_source.gated = gated_q;
  end

  assign perf.renamed = take_q;

  // RN1 ALIGNMENT
  // Only the thread and register names are aligned to slots in TS, for the
  // RN1 lookups. The payload is flopped per thread and aligned in RN1.
  slot_key_t    [    WIDTH-1:0]            key_d;
  slot_key_t    [    WIDTH-1:0]            key_q;
  slot_source_t [    WIDTH-1:0]            source_d;
  slot_source_t [    WIDTH-1:0]            source_q;
  ts_slot_t     [POSITIONS-1:0][WIDTH-1:0] payload_d;
  ts_slot_t     [POSITIONS-1:0][WIDTH-1:0] payload_q;

  // Keys of each position's offers are picked while the fit runs, so the
  // takes only shift them into slots.
  slot_key_t    [POSITIONS-1:0][WIDTH-1:0] pos_key;
  logic         [    WIDTH+1:1]            first_more;  // fits with the end marked
  logic         [      WIDTH:0][WIDTH+1:1] second_more;

  always_comb begin
    for (int p = 0; p < POSITIONS; p++) begin
      for (int i = 0; i < WIDTH; i++) begin
        pos_key[p][i] = '0;
        pos_key[p][i].tid = pos_tid[p];
        pos_key[p][i].src1 = fe_uop[pos_tid[p]][i].src1;
        pos_key[p][i].src2 = fe_uop[pos_tid[p]][i].src2;
        pos_key[p][i].src3 = fe_uop[pos_tid[p]][i].src3;
        pos_key[p][i].dst = fe_uop[pos_tid[p]][i].dst;
      end
    end

    // Slot s holds the first thread's offer s while its fit reaches past s,
    // or else the second's offer s - k after a first take of k
    first_more = {1'b0, first_fits};
    for (int k = 0; k <= WIDTH; k++) begin
      second_more[k] = {1'b0, second_fits[k]};
    end

    for (int s = 0; s < WIDTH; s++) begin
      slot_key_t              second_key;
      logic                   second_slot;
      logic                   second_last;
      logic      [SLOT_W-1:0] second_index;
      second_key   = '0;
      second_slot  = 1'b0;
      second_last  = 1'b0;
      second_index = '0;
      for (int k = 0; k <= s; k++) begin
        if (first_at[k]) begin
          second_key |= pos_key[1][s-k];
          second_index |= SLOT_W'(s - k);
          if (second_fits[k][s-k+1]) begin
            second_slot = 1'b1;
            second_last = !second_more[k][s-k+2];
          end
        end
      end

      source_d[s] = '0;
      key_d[s] = pos_key[0][s];
      if (first_fits[s+1]) begin
        source_d[s].index = SLOT_W'(s);
        key_d[s].valid = 1'b1;
        key_d[s].last = !first_more[s+2];
      end else if (second_slot) begin
        source_d[s].pos = POS_W'(1);
        source_d[s].index = second_index;
        key_d[s] = second_key;
        key_d[s].valid = 1'b1;
        key_d[s].last = second_last;
      end
    end

    for (int p = 0; p < POSITIONS; p++) begin
      for (int i = 0; i < WIDTH; i++) begin
        tid_t thread;
        thread = pos_tid[p];
        payload_d[p][i] = '0;
        payload_d[p][i].tid = thread;
        payload_d[p][i].uop = fe_uop[thread][i];
        payload_d[p][i].iq = steer[thread][i];
        payload_d[p][i].ckpt_valid = needs[thread][i][RES_CKPT];
        payload_d[p][i].ckpt = pos_ckpt_id[p];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      key_q <= '0;
      source_q <= '0;
    end else begin
      key_q <= key_d;
      source_q <= source_d;
    end
  end

  always_ff @(posedge clk) begin
    payload_q <= payload_d;
  end

  // RN1 ID BASES
  // The tails that dispatch shows in the TS cycle already hold every earlier
  // grant, so flopped they are the bases of the group in RN1. The prefix
  // counts of each position's offers do not depend on the take and are
  // flopped with them.
  localparam int unsigned COUNT_LQ = 0;
  localparam int unsigned COUNT_SQ = 1;
  localparam int unsigned COUNT_INT = 2;
  localparam int unsigned COUNT_FP = 3;
  localparam int unsigned COUNTS = 4;

  typedef take_t [COUNTS-1:0][WIDTH:0] count_rows_t;

  lq_id_t      [NUM_THREADS-1:0]               lq_base_q;
  sq_id_t      [NUM_THREADS-1:0]               sq_base_q;
  logic        [NUM_THREADS-1:0][PCOUNT_W-1:0] int_base_q;
  logic        [NUM_THREADS-1:0][PCOUNT_W-1:0] fp_base_q;
  count_rows_t [  POSITIONS-1:0]               count_d;
  count_rows_t [  POSITIONS-1:0]               count_q;

  always_comb begin
    for (int p = 0; p < POSITIONS; p++) begin
      count_d[p][COUNT_LQ]  = pos_prefix[p][RES_LQ];
      count_d[p][COUNT_SQ]  = pos_prefix[p][RES_SQ];
      count_d[p][COUNT_INT] = pos_prefix[p][RES_INT];
      count_d[p][COUNT_FP]  = pos_prefix[p][RES_FP];
    end
  end

  // The tails and allocation counts show a grant two cycles after TS, so the
  // group's bases add the thread's grant of the previous cycle, which is in
  // RN1 now. A killed thread takes nothing in its kill cycle, and the
  // restored tail shows in the next one.
  always_ff @(posedge clk) begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      rob_base_q[t] <= rob_plus(credit.rob_tail[t], tid_t'(t), grant_prev[t][RES_ROB]);
      lq_base_q[t]  <= lq_plus(credit.lq_tail[t], tid_t'(t), grant_prev[t][RES_LQ]);
      sq_base_q[t]  <= sq_plus(credit.sq_tail[t], tid_t'(t), grant_prev[t][RES_SQ]);
      int_base_q[t] <= credit.int_alloc[t] + PCOUNT_W'(grant_prev[t][RES_INT]);
      fp_base_q[t]  <= credit.fp_alloc[t] + PCOUNT_W'(grant_prev[t][RES_FP]);
    end
    count_q <= count_d;
  end

  function automatic rob_id_t rob_plus(input rob_id_t base, input tid_t thread, input take_t count);
    return rob_advance(base, cfg.part, thread, count);
  endfunction

  function automatic lq_id_t lq_plus(input lq_id_t base, input tid_t thread, input take_t count);
    return lq_advance(base, cfg.part, thread, count);
  endfunction

  function automatic sq_id_t sq_plus(input sq_id_t base, input tid_t thread, input take_t count);
    return sq_advance(base, cfg.part, thread, count);
  endfunction

  // RN1 SLOTS
  // Rename adds the bases and counts in RN1, so these leave from flops
  // through the slot mux alone.
  always_comb begin
    for (int s = 0; s < WIDTH; s++) begin
      tid_t thread;
      logic [POS_W-1:0] pos;
      take_t index;
      thread = key_q[s].tid;
      pos = source_q[s].pos;
      index = take_t'(source_q[s].index);

      ts_out.slot[s] = '0;
      for (int i = 0; i < WIDTH; i++) begin
        if (source_q[s].index == SLOT_W'(i)) ts_out.slot[s] = payload_q[pos][i];
      end
      ts_out.slot[s].valid = key_q[s].valid && !flush.kill[thread].valid;
      ts_out.slot[s].tid = thread;
      ts_out.slot[s].uop.src1 = key_q[s].src1;
      ts_out.slot[s].uop.src2 = key_q[s].src2;
      ts_out.slot[s].uop.src3 = key_q[s].src3;
      ts_out.slot[s].uop.dst = key_q[s].dst;
      ts_out.slot[s].last = key_q[s].last;
      ts_out.slot[s].index = source_q[s].index;
      ts_out.slot[s].loads = prefix_at(count_q[pos][COUNT_LQ], index);
      ts_out.slot[s].stores = prefix_at(count_q[pos][COUNT_SQ], index);
    end
  end

  assign ts_out.rob_base = rob_base_q;
  assign ts_out.lq_base  = lq_base_q;
  assign ts_out.sq_base  = sq_base_q;

  // RN1 GRANTS
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      credit.grant_rob[t] = grant_prev[t][RES_ROB];
      credit.grant_lq[t]  = grant_prev[t][RES_LQ];
      credit.grant_sq[t]  = grant_prev[t][RES_SQ];
      credit.grant_int[t] = grant_prev[t][RES_INT];
      credit.grant_fp[t]  = grant_prev[t][RES_FP];
      int_fl.grant[t]     = grant_prev[t][RES_INT];
      fp_fl.grant[t]      = grant_prev[t][RES_FP];
    end
  end

  // CHECKPOINT STATE
  // The branch ends its thread's group, so the state after the group is the
  // thread's bases advanced by the whole take. It is formed in RN1 and sent
  // from flops a cycle after the reservation.
  logic         [POSITIONS-1:0] state_valid_q;
  ckpt_id_t     [POSITIONS-1:0] state_id_q;
  tid_t         [POSITIONS-1:0] state_tid_q;
  alloc_state_t [POSITIONS-1:0] state_d;
  alloc_state_t [POSITIONS-1:0] state_q;

  always_comb begin
    for (int p = 0; p < POSITIONS; p++) begin
      tid_t  thread;
      take_t count;
      thread = pos_tid_q[p];
      count = pos_take_q[p];
      state_d[p].rob_tail = rob_plus(rob_base_q[thread], thread, count);
      state_d[p].lq_tail =
          lq_plus(lq_base_q[thread], thread, prefix_at(count_q[p][COUNT_LQ], count));
      state_d[p].sq_tail =
          sq_plus(sq_base_q[thread], thread, prefix_at(count_q[p][COUNT_SQ], count));
      state_d[p].int_alloc = int_base_q[thread] +
          PCOUNT_W'(prefix_at(count_q[p][COUNT_INT], count));
      state_d[p].fp_alloc = fp_base_q[thread] + PCOUNT_W'(prefix_at(count_q[p][COUNT_FP], count));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_valid_q <= '0;
    end else begin
      state_valid_q <= ckpt.alloc_valid;
    end
  end

  always_ff @(posedge clk) begin
    state_id_q <= pos_ckpt_id_q;
    state_tid_q <= pos_tid_q;
    state_q <= state_d;
  end

  always_comb begin
    for (int p = 0; p < POSITIONS; p++) begin
      ckpt.alloc_state_valid[p] = state_valid_q[p] && !kill_valid[state_tid_q[p]];
      ckpt.alloc_state_id[p] = state_id_q[p];
      ckpt.alloc_state[p] = state_q[p];
    end
  end

endmodule
