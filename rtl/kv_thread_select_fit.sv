// Thread select fit: offers, thread choice, fit and grants of the TS cycle.
module kv_thread_select_fit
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
    kv_iq_if.ts iq_a,
    kv_iq_if.ts iq_b,

    // LIMITS AND ORDER
    input room_t [NUM_THREADS-1:0][NUM_RES-1:0] lim_own,
    input logic [NUM_THREADS-1:0][NUM_RES-1:0] own_one,  // room for one before any regain
    input room_t [NUM_THREADS-1:0][NUM_RES-1:0] lim_pool,
    input room_t [NUM_THREADS-1:0][NUM_RES-1:0] lim_offer,
    input take_t [NUM_THREADS-1:0][NUM_RES-1:0] reserve,
    input tmask_t recover,
    input logic [NUM_THREADS-1:0][NUM_THREADS-1:0] ahead_of,

    // GRANTS, FLOPPED BY THE LIMITS
    output take_t [NUM_THREADS-1:0][NUM_RES-1:0] grant,
    output take_hot_t [NUM_THREADS-1:0][NUM_RES-1:0] deduct_first,  // one-hot
    output take_t [NUM_THREADS-1:0][NUM_RES-1:0] deduct_second,
    output take_hot_t [NUM_RES-1:0] first_grant_hot,  // first position's grant

    // OFFERS, ORDER AND FIT
    output queue_t [NUM_THREADS-1:0][WIDTH-1:0] steer,
    output res_mask_t [NUM_THREADS-1:0][WIDTH-1:0] needs,
    output level_t [NUM_THREADS-1:0][NUM_RES-1:0][WIDTH:0] level,  // needs of each thread's first k offers
    output take_t [NUM_THREADS-1:0] max_take,  // up to the first checkpoint
    output take_t [NUM_THREADS-1:0] take_q,
    output logic repartition_q,  // nothing is taken in the cycle after a repartition
    output tmask_t second,  // thread in the second position
    output logic [POSITIONS-1:0] has,
    output tid_t [POSITIONS-1:0] pos_tid,
    output take_t [POSITIONS-1:0][NUM_RES-1:0][WIDTH:0] pos_prefix,
    output level_t [POSITIONS-1:0][NUM_RES-1:0][WIDTH:0] pos_level,
    output room_t [NUM_RES-1:0] second_own,  // limits of the second position's thread
    output room_t [NUM_RES-1:0] second_pool,
    output room_t [NUM_RES-1:0] second_offer,
    output logic [WIDTH:1] first_fits,
    output logic [WIDTH:0][WIDTH:1] second_fits,
    output logic [WIDTH:0] first_at,  // first thread takes k, one-hot
    output take_t [POSITIONS-1:0] pos_take,
    output take_t [POSITIONS-1:0][NUM_RES-1:0] pos_grant
);

  tmask_t kill_valid;

  assign kill_valid = kill_mask(flush.kill);

  take_t [NUM_THREADS-1:0] take;
  tmask_t eligible;
  tmask_t [POSITIONS-1:0] pos_sel;

  room_t [POSITIONS-1:0][NUM_RES-1:0] pos_own;
  room_t [POSITIONS-1:0][NUM_RES-1:0] pos_pool;
  room_t [POSITIONS-1:0][NUM_RES-1:0] pos_offer;

  assign second = pos_sel[1];
  assign second_own = pos_own[1];
  assign second_pool = pos_pool[1];
  assign second_offer = pos_offer[1];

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
  take_t [NUM_THREADS-1:0][NUM_RES-1:0][WIDTH:0] prefix;
  take_t [NUM_THREADS-1:0]                       offered;
  logic  [NUM_THREADS-1:0][    WIDTH:1]          allowed;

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

  // REPARTITION HOLD
  // Dispatch shows the new partitions two cycles after the repartition, with
  // zero free entries and the old tails in the cycle between, so nothing is
  // taken in that cycle.

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      repartition_q <= 1'b0;
    end else begin
      repartition_q <= cfg.repartition;
    end
  end

  // THREAD ORDER
  // The order comes registered. The first two eligible threads in it take
  // part, each position selected one-hot. A thread whose own limits have no
  // room for its first offer would take nothing, so it leaves the positions
  // to the others. That check reads the first slot's class and flags and the
  // flopped own room for one, which has no regain in it. A recovering thread
  // skips the check, so it keeps its place ahead of the others and its regain
  // stays off the choice. The choice is formed from the order alone for
  // every set of eligible threads, and the eligible set picks one.
  // Reset is left out of eligibility and of fe_take, to keep it off the
  // fit. A take in a reset cycle reaches only registers that the same edge
  // resets, and the engine masks fe_take with its reset.
  localparam int unsigned THREAD_SETS = 2 ** NUM_THREADS;

  tmask_t first_room;
  tmask_t offering;  // eligible but for a kill
  tmask_t [THREAD_SETS-1:0][POSITIONS-1:0] set_sel;
  logic [THREAD_SETS-1:0][NUM_THREADS-1:0][NUM_THREADS-1:0] set_pair;
  tmask_t [THREAD_SETS-1:0] set_lone;
  logic [NUM_THREADS-1:0][NUM_THREADS-1:0] pair_sel;  // t first and u second
  tmask_t lone_sel;  // first with no second

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      queue_t balanced;
      logic   unit_room;
      logic   dst_room;
      if (lean_a_q) balanced = queue_t'(IQ_A);
      else if (lean_b_q) balanced = queue_t'(IQ_B);
      else if (phase[t]) balanced = queue_t'(IQ_B);
      else balanced = queue_t'(IQ_A);

      dst_room = !fe_uop[t][0].dst.valid || ((fe_uop[t][0].dst.rclass == RC_INT) ?
          ((fe_uop[t][0].dst.areg == '0) || own_one[t][RES_INT]) : own_one[t][RES_FP]);
      unique case (fe_uop[t][0].uclass)
        UC_ALU, UC_BR: unit_room = own_one[t][RES_IQ0+int'(balanced)];
        UC_MUL, UC_I2F: unit_room = own_one[t][RES_IQ0+IQ_A];
        UC_DIV: unit_room = own_one[t][RES_IQ0+IQ_B];
        UC_LOAD: unit_room = own_one[t][RES_IQ0+IQ_MEM] && own_one[t][RES_LQ];
        UC_STORE: unit_room = own_one[t][RES_IQ0+IQ_MEM] && own_one[t][RES_SQ];
        UC_FP, UC_FDIV: unit_room = own_one[t][RES_IQ0+IQ_FP];
        default: unit_room = 1'b1;
      endcase
      if (fe_uop[t][0].uclass inside {UC_ALU, UC_BR, UC_MUL, UC_DIV, UC_I2F, UC_LOAD, UC_STORE,
                                      UC_FP, UC_FDIV}) begin
        unit_room = unit_room && dst_room && (!fe_uop[t][0].needs_ckpt || own_one[t][RES_CKPT]);
      end

      first_room[t] = recover[t] || (own_one[t][RES_ROB] && (fe_uop[t][0].exc_valid || unit_room));
      offering[t] = cfg.active[t] && !cfg.drain && !repartition_q && (fe_count[t] != '0)
                    && first_room[t];
    end

    // The kill flops arrive last, so they enter the eligible set at the end
    eligible = offering & ~kill_valid;

    for (int m = 0; m < THREAD_SETS; m++) begin
      tmask_t candidate;
      candidate = tmask_t'(m);
      for (int t = 0; t < NUM_THREADS; t++) begin
        logic any_ahead;
        logic two_ahead;
        any_ahead = 1'b0;
        two_ahead = 1'b0;
        for (int u = 0; u < NUM_THREADS; u++) begin
          if ((u != t) && candidate[u] && ahead_of[u][t]) begin
            two_ahead = two_ahead || any_ahead;
            any_ahead = 1'b1;
          end
        end
        set_sel[m][0][t] = candidate[t] && !any_ahead;
        set_sel[m][1][t] = candidate[t] && any_ahead && !two_ahead;
      end
      for (int t = 0; t < NUM_THREADS; t++) begin
        set_lone[m][t] = set_sel[m][0][t] && (set_sel[m][1] == '0);
        for (int u = 0; u < NUM_THREADS; u++) begin
          set_pair[m][t][u] = (u != t) && set_sel[m][0][t] && set_sel[m][1][u];
        end
      end
    end

    pos_sel  = '0;
    pair_sel = '0;
    lone_sel = '0;
    for (int m = 0; m < THREAD_SETS; m++) begin
      if (eligible == tmask_t'(m)) begin
        pos_sel  = set_sel[m];
        pair_sel = set_pair[m];
        lone_sel = set_lone[m];
      end
    end

    for (int p = 0; p < POSITIONS; p++) begin
      has[p] = pos_sel[p] != '0;
      pos_tid[p] = '0;
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (pos_sel[p][t]) pos_tid[p] = tid_t'(t);
      end
    end
  end

  // THREAD FITS
  // Whether the first i offers of a thread fit its own limits, and its own,
  // pool and pre-pick limits together, does not depend on its position, so
  // both are found for every thread beside the thread choice.
  logic [NUM_THREADS-1:0][WIDTH:1] own_fits;
  logic [NUM_THREADS-1:0][WIDTH:1] solo_fits;
  tmask_t alone;  // first micro-op fits on its own
  room_t [NUM_THREADS-1:0][NUM_RES-1:0] shared_room;  // pool and pre-pick rooms together

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int r = 0; r < NUM_RES; r++) begin
        shared_room[t][r] = lim_pool[t][r] & lim_offer[t][r];
      end
      for (int i = 1; i <= WIDTH; i++) begin
        own_fits[t][i] = allowed[t][i];
        for (int r = 0; r < NUM_RES; r++) begin
          if (level_over(level[t][r][i], lim_own[t][r])) own_fits[t][i] = 1'b0;
        end
        solo_fits[t][i] = own_fits[t][i];
        for (int r = 0; r < NUM_RES; r++) begin
          if (level_over(level[t][r][i], shared_room[t][r])) solo_fits[t][i] = 1'b0;
        end
      end
      alone[t] = solo_fits[t][1];
    end
  end

  // PAIR FITS
  // Both positions' fits are found for every ordered pair of threads, beside
  // the thread choice, and the pair choice picks one at the end. The second
  // thread's fit is found for each of the seven takes of the first, against
  // what that take uses of every shared limit. Each take is read off the
  // edge of its fit vector.
  // A recovering thread in the first position leaves a slot, and the room
  // of the second's first micro-op when that one fits at all, but never
  // gives up its own first micro-op. Other threads then lose at most one
  // cycle also when two recoveries fall in adjacent cycles.
  logic [NUM_THREADS-1:0][NUM_RES-1:0][WIDTH:1][WIDTH:0] fits_less;  // within the rooms less a
  level_t [NUM_THREADS-1:0][NUM_RES-1:0][WIDTH:0] count_at;  // prefix k holds a, one-hot
  logic [NUM_THREADS-1:0][WIDTH:0] solo_at;
  take_t [NUM_THREADS-1:0] solo_take;
  logic [NUM_THREADS-1:0][NUM_THREADS-1:0] leave_room;  // recovering t keeps room for u
  logic [NUM_THREADS-1:0][NUM_THREADS-1:0][WIDTH:1] keep_over;
  logic [NUM_THREADS-1:0][NUM_THREADS-1:0][WIDTH:1] lead_fits;
  logic [NUM_THREADS-1:0][NUM_THREADS-1:0][WIDTH:0] lead_at;
  take_t [NUM_THREADS-1:0][NUM_THREADS-1:0] lead_take;
  logic [NUM_THREADS-1:0][NUM_THREADS-1:0][WIDTH:0][WIDTH:1] follow_fits;
  logic [NUM_THREADS-1:0][NUM_THREADS-1:0][WIDTH:0][WIDTH:0] follow_at;
  logic [NUM_THREADS-1:0][NUM_THREADS-1:0][WIDTH:0] pair_second_at;
  take_t [NUM_THREADS-1:0][NUM_THREADS-1:0] pair_second_take;

  // Shared rooms less every amount the first thread can use
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int r = 0; r < NUM_RES; r++) begin
        for (int i = 1; i <= WIDTH; i++) begin
          for (int a = 0; a <= WIDTH; a++) begin
            fits_less[t][r][i][a] =
                !level_sum_over(level[t][r][i], level_t'((2 ** (a + 1)) - 1), shared_room[t][r]);
          end
        end
        for (int k = 0; k <= WIDTH; k++) begin
          count_at[t][r][k] = level[t][r][k] & ~(level[t][r][k] >> 1);
        end
      end
      solo_at[t]   = take_edge(solo_fits[t]);
      solo_take[t] = take_count(solo_at[t]);
    end
  end

  // First position
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int u = 0; u < NUM_THREADS; u++) begin
        leave_room[t][u] = recover[t] && alone[u];
        keep_over[t][u]  = '0;
        for (int i = 2; i <= WIDTH; i++) begin
          for (int r = 0; r < NUM_RES; r++) begin
            if (SHARED_RES[r] && level_sum_over(
                    level[t][r][i], level[u][r][1], shared_room[u][r]
                )) begin
              keep_over[t][u][i] = 1'b1;
            end
          end
        end
        keep_over[t][u][WIDTH] = 1'b1;
        for (int i = 1; i <= WIDTH; i++) begin
          lead_fits[t][u][i] = solo_fits[t][i] && !(leave_room[t][u] && keep_over[t][u][i]);
        end
        lead_at[t][u]   = take_edge(lead_fits[t][u]);
        lead_take[t][u] = take_count(lead_at[t][u]);
      end
    end
  end

  // Second position, for each take of the first
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int u = 0; u < NUM_THREADS; u++) begin
        pair_second_at[t][u]   = '0;
        pair_second_take[t][u] = '0;
        for (int k = 0; k <= WIDTH; k++) begin
          for (int i = 1; i <= WIDTH; i++) begin
            follow_fits[t][u][k][i] = (i + k <= WIDTH) && own_fits[u][i];
            for (int r = 0; r < NUM_RES; r++) begin
              if (SHARED_RES[r] && ((count_at[t][r][k] & fits_less[u][r][i]) == '0)) begin
                follow_fits[t][u][k][i] = 1'b0;
              end
            end
          end
          follow_at[t][u][k] = take_edge(follow_fits[t][u][k]);
          if (lead_at[t][u][k]) begin
            pair_second_at[t][u] |= follow_at[t][u][k];
            pair_second_take[t][u] |= take_count(follow_at[t][u][k]);
          end
        end
      end
    end
  end

  // FIT
  // The pair choice picks the takes and the fits for RN1
  always_comb begin
    first_fits = '0;
    first_at = '0;
    pos_take = '0;
    second_fits = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      take[t] = '0;
      if (lone_sel[t]) begin
        first_fits |= solo_fits[t];
        first_at |= solo_at[t];
        pos_take[0] |= solo_take[t];
        take[t] |= solo_take[t];
      end
      for (int u = 0; u < NUM_THREADS; u++) begin
        if (pair_sel[t][u]) begin
          first_fits |= lead_fits[t][u];
          first_at |= lead_at[t][u];
          second_fits |= follow_fits[t][u];
          pos_take[0] |= lead_take[t][u];
          pos_take[1] |= pair_second_take[t][u];
          take[t] |= lead_take[t][u];
        end
        if (pair_sel[u][t]) take[t] |= pair_second_take[u][t];
      end
    end
  end

  // GRANTS AND DEDUCTIONS
  // Another thread's grant shrinks a pool limit only by what it took beyond
  // the reserve it was owed, because that reserve was set aside already. A
  // thread's deduction is kept in two parts, one for each position: its own
  // grant where it holds the position, and otherwise the excess of that
  // position's grant. Each part is picked for every take beside the fit, so
  // only that position's take selects it into the flops, and the limits
  // shift by both parts in the next cycle. An empty position takes zero.
  // The first part is kept one-hot. The second take settles later and has
  // the grants to select as well, so its part stays binary, which keeps its
  // load low, and the limits decode it while they shift by the first.
  logic [WIDTH:0] first_taken;  // first thread takes k, one-hot
  logic [WIDTH:0] second_at;  // second thread takes j, one-hot
  take_t [NUM_THREADS-1:0][NUM_RES-1:0][WIDTH:0] excess;  // beyond the reserve, by take
  take_t [POSITIONS-1:0][NUM_RES-1:0][WIDTH:0] pos_excess_row;
  take_hot_t [NUM_RES-1:0][WIDTH:0] first_prefix_hot;
  take_hot_t [NUM_RES-1:0][WIDTH:0] first_excess_hot;
  take_hot_t [NUM_THREADS-1:0][NUM_RES-1:0][WIDTH:0] first_part;  // by the first take
  take_t [NUM_THREADS-1:0][NUM_RES-1:0][WIDTH:0] second_part;  // by the second take

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int r = 0; r < NUM_RES; r++) begin
        for (int k = 0; k <= WIDTH; k++) begin
          excess[t][r][k] = (prefix[t][r][k] > reserve[t][r]) ? prefix[t][r][k] - reserve[t][r] : '0;
        end
      end
    end

    for (int p = 0; p < POSITIONS; p++) begin
      pos_prefix[p] = '0;
      pos_level[p] = '0;
      pos_own[p] = '0;
      pos_pool[p] = '0;
      pos_offer[p] = '0;
      pos_excess_row[p] = '0;
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (pos_sel[p][t]) begin
          pos_prefix[p] = pos_prefix[p] | prefix[t];
          pos_level[p] = pos_level[p] | level[t];
          pos_own[p] = pos_own[p] | lim_own[t];
          pos_pool[p] = pos_pool[p] | lim_pool[t];
          pos_offer[p] = pos_offer[p] | lim_offer[t];
          pos_excess_row[p] = pos_excess_row[p] | excess[t];
        end
      end
    end

    first_prefix_hot = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (pos_sel[0][t]) first_prefix_hot = first_prefix_hot | count_at[t];
    end
    for (int r = 0; r < NUM_RES; r++) begin
      for (int k = 0; k <= WIDTH; k++) begin
        first_prefix_hot[r][k][0] |= !has[0];
        first_excess_hot[r][k] = take_hot(pos_excess_row[0][r][k]);
      end
    end

    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int r = 0; r < NUM_RES; r++) begin
        for (int k = 0; k <= WIDTH; k++) begin
          first_part[t][r][k]  = pos_sel[0][t] ? count_at[t][r][k] : first_excess_hot[r][k];
          second_part[t][r][k] = pos_sel[1][t] ? prefix[t][r][k] : pos_excess_row[1][r][k];
        end
      end
    end
  end

  always_comb begin
    first_taken = first_at;
    first_taken[0] = first_at[0] || !has[0];
    second_at = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int u = 0; u < NUM_THREADS; u++) begin
        if (pair_sel[t][u]) second_at |= pair_second_at[t][u];
      end
    end
    second_at[0] = second_at[0] || !has[1];

    pos_grant = '0;
    first_grant_hot = '0;
    deduct_first = '0;
    deduct_second = '0;
    for (int r = 0; r < NUM_RES; r++) begin
      for (int k = 0; k <= WIDTH; k++) begin
        if (first_taken[k]) begin
          pos_grant[0][r] |= pos_prefix[0][r][k];
          first_grant_hot[r] |= first_prefix_hot[r][k];
          for (int t = 0; t < NUM_THREADS; t++) deduct_first[t][r] |= first_part[t][r][k];
        end
        if (second_at[k]) begin
          pos_grant[1][r] |= pos_prefix[1][r][k];
          for (int t = 0; t < NUM_THREADS; t++) deduct_second[t][r] |= second_part[t][r][k];
        end
      end
    end

    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int r = 0; r < NUM_RES; r++) begin
        if (pos_sel[0][t]) grant[t][r] = pos_grant[0][r];
        else if (pos_sel[1][t]) grant[t][r] = pos_grant[1][r];
        else grant[t][r] = '0;
      end
    end
  end

  assign fe_take = take;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      take_q <= '0;
    end else begin
      take_q <= take;
    end
  end

endmodule
