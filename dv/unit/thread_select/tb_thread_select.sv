// Unit testbench of thread select against a sequential model of its selection rules.
module tb_thread_select;
  import kv_pkg::*;

  localparam int NT = NUM_THREADS;
  localparam int NQ = NUM_IQS;
  localparam int NR = 10;
  localparam int WATCHDOG_CYCLES = 200000;
  localparam int HOLD = 2;

  // Resource numbers of the model
  localparam int R_ROB = 0;
  localparam int R_LQ = 1;
  localparam int R_SQ = 2;
  localparam int R_IQ = 3;  // queue q is R_IQ + q
  localparam int R_INT = 7;
  localparam int R_FP = 8;
  localparam int R_CK = 9;

  // Registered inputs of one cycle, as the limits of the next cycle see them
  typedef struct {
    bit      valid;
    tmask_t  active;
    policy_e policy;
    int      cap_int;
    int      cap_fp;
    int      cap_ck;
    int      cap_iq[NQ];
    tmask_t  kill_valid;
    tmask_t  kill_all;
    tmask_t  miss_pending;
    int      rob_free[NT];
    int      lq_free[NT];
    int      sq_free[NT];
    int      int_inflight[NT];
    int      fp_inflight[NT];
    int      int_free;
    int      fp_free;
    int      int_regained;  // OR of the in-flight regains
    int      fp_regained;
    int      ck_free;
    int      ck_used[NT];
    int      occ[NQ][NT];
    int      iq_free[NQ];
    int      hist[3][NT][NR];
  } snap_t;

  typedef struct {
    bit     valid;
    int     pos;
    int     index;
    bit     last;
  } slot_src_t;

  `define TB_THREAD_SELECT
  `include "tb_rename_path_units.svh"
  `undef TB_THREAD_SELECT

  // The free lists' levels follow the driven counts. A pre-pick regain is
  // driven per thread and shown as their OR for every take.
  int fl_regain[2][NT];  // integer and FP

  always_comb begin
    for (int x = 1; x <= PREPICK_DEPTH; x++) begin
      u_int_fl_if.prepick_level[x] = int'(u_int_fl_if.prepick_count) >= x;
      u_fp_fl_if.prepick_level[x]  = int'(u_fp_fl_if.prepick_count) >= x;
    end
    for (int k = 0; k <= WIDTH; k++) begin
      int int_any;
      int fp_any;
      int_any = 0;
      fp_any  = 0;
      for (int t = 0; t < NT; t++) begin
        int_any |= fl_regain[0][t];
        fp_any |= fl_regain[1][t];
      end
      u_int_fl_if.regain_option[k] = TAKE_W'(int_any);
      u_fp_fl_if.regain_option[k]  = TAKE_W'(fp_any);
    end
  end

  int errors;

  // Grants of the TS cycle, which the unit registers before dispatch sees them
  logic [NT-1:0][TAKE_W-1:0] ts_grant_rob;
  logic [NT-1:0][TAKE_W-1:0] ts_grant_lq;
  logic [NT-1:0][TAKE_W-1:0] ts_grant_sq;
  logic [NT-1:0][TAKE_W-1:0] ts_grant_int;
  logic [NT-1:0][TAKE_W-1:0] ts_grant_fp;
  logic [NT-1:0][TAKE_W-1:0] ts_grant_ck;

  always_comb begin
    for (int t = 0; t < NT; t++) begin
      ts_grant_rob[t] = u_thread_select.grant[t][kv_thread_select_pkg::RES_ROB];
      ts_grant_lq[t]  = u_thread_select.grant[t][kv_thread_select_pkg::RES_LQ];
      ts_grant_sq[t]  = u_thread_select.grant[t][kv_thread_select_pkg::RES_SQ];
      ts_grant_int[t] = u_thread_select.grant[t][kv_thread_select_pkg::RES_INT];
      ts_grant_fp[t]  = u_thread_select.grant[t][kv_thread_select_pkg::RES_FP];
      ts_grant_ck[t]  = u_thread_select.grant[t][kv_thread_select_pkg::RES_CKPT];
    end
  end

  // MODEL STATE
  snap_t     prev;
  snap_t     prev2;  // the cycle before, as the reserve registers saw it
  tmask_t    last_active;
  int        hist[3][NT][NR];  // grants of the last three cycles, [0] newest
  int        rr;
  bit        after_reset;
  slot_src_t exp_src[WIDTH];
  ts_slot_t  exp_slot[WIDTH];
  int        exp_rob[WIDTH];  // ids of each slot, -1 where the slot takes none
  int        exp_lq[WIDTH];
  int        exp_sq[WIDTH];
  bit        exp_slot_valid;
  bit        exp_state_valid[2];
  int        exp_state_id[2];
  alloc_state_t exp_state[2];
  int        exp_state_tid[2];
  mode_e     exp_mode;  // partition the RN1 ids of the expected group assume
  bit        m_lean_a;  // steering state as the unit holds it
  bit        m_lean_b;
  int        m_phase[NT];

  // Results of the model for the current cycle
  int        m_take[NT];
  int        m_grant[NT][NR];
  int        m_queue[NT][WIDTH];
  int        m_stall[NT];
  int        m_stall_prev[NT];
  int        m_grant_prev[NT][NR];  // grants as dispatch sees them, registered
  int        m_pos_tid[2];
  bit        m_has[2];
  bit        m_ck[2];
  int        m_ck_id[2];
  bit        m_ck_granted[2][2];  // reservations of the two previous cycles, [0] newest
  int        m_ck_granted_id[2][2];
  int        m_ck_tid_prev[2];
  int        m_rob_tail_prev[NT];
  int        m_take_prev[NT];  // takes as the counters see them, two cycles late
  int        m_take_prev2[NT];
  int        m_stall_prev2[NT];
  bit        exp_state2_valid[2];  // state of the reservations of two cycles ago
  int        exp_state2_id[2];
  alloc_state_t exp_state2[2];
  int        exp_state2_tid[2];
  bit        exp_state2_mode_same;

  // Scenario counters
  int        rec_first_seen;
  int        rec_pair_seen;
  int        rec_adjacent_seen;
  int        rec_queue_seen;
  int        rec_prepick_seen;
  int        seen_stall[16];
  int        seen_pair;  // cycles where two threads took micro-ops
  int        seen_ckpt_pair;  // cycles with two checkpoint reservations

  // HELPERS
  function automatic int sat6(input int value);
    if (value < 0) return 0;
    if (value > WIDTH) return WIDTH;
    return value;
  endfunction

  function automatic int max0(input int value);
    return (value < 0) ? 0 : value;
  endfunction

  function automatic int part_size(input int ids, input mode_e mode);
    return ids >> mode_shift(mode);
  endfunction

  // Id of a thread advanced by n inside its queue
  function automatic int id_add(input int id, input int idx_w, input int ids, input int thread,
                                input mode_e mode, input int n);
    int size;
    int offset;
    int wrap;
    size = part_size(ids, mode);
    wrap = (id >> idx_w) & 1;
    offset = (id & ((1 << idx_w) - 1)) - thread * size + n;
    if (offset >= size) begin
      offset -= size;
      wrap ^= 1;
    end
    return (wrap << idx_w) | (thread * size + offset);
  endfunction

  // The counts show a grant two cycles after TS, so a group's bases are the
  // tails advanced by the thread's grant of the previous cycle.
  function automatic int rob_base(input int t);
    return id_add(int'(u_credit_if.rob_tail[t]), ROB_IDX_W, ROB_ENTRIES, t, u_cfg_if.mode,
                  m_grant_prev[t][R_ROB]);
  endfunction

  function automatic int lq_base(input int t);
    return id_add(int'(u_credit_if.lq_tail[t]), LQ_IDX_W, LQ_IDS, t, u_cfg_if.mode,
                  m_grant_prev[t][R_LQ]);
  endfunction

  function automatic int sq_base(input int t);
    return id_add(int'(u_credit_if.sq_tail[t]), SQ_IDX_W, SQ_IDS, t, u_cfg_if.mode,
                  m_grant_prev[t][R_SQ]);
  endfunction

  function automatic bit executes(input uop_t uop);
    return !uop.exc_valid && (int'(uop.uclass) <= int'(UC_FDIV));
  endfunction

  // Model of steering: ALU and branch micro-ops alternate by slot in the
  // thread's phase, unless the previous cycle's free counts lean to a queue
  function automatic void steer_thread(input int t, output int queue[WIDTH]);
    for (int i = 0; i < WIDTH; i++) begin
      int balanced;
      if (m_lean_a) balanced = IQ_A;
      else if (m_lean_b) balanced = IQ_B;
      else balanced = (((i % 2) ^ m_phase[t]) != 0) ? IQ_B : IQ_A;
      case (fe_uop[t][i].uclass)
        UC_ALU, UC_BR: queue[i] = balanced;
        UC_MUL, UC_I2F: queue[i] = IQ_A;
        UC_DIV: queue[i] = IQ_B;
        UC_LOAD, UC_STORE: queue[i] = IQ_MEM;
        UC_FP, UC_FDIV: queue[i] = IQ_FP;
        default: queue[i] = IQ_A;
      endcase
    end
  endfunction

  function automatic void uop_need(input uop_t uop, input int queue, output int need[NR]);
    for (int r = 0; r < NR; r++) need[r] = 0;
    need[R_ROB] = 1;
    if (executes(uop)) begin
      need[R_LQ] = (uop.uclass == UC_LOAD);
      need[R_SQ] = (uop.uclass == UC_STORE);
      need[R_IQ+queue] = 1;
      need[R_INT] = uop.dst.valid && (uop.dst.rclass == RC_INT) && (uop.dst.areg != 0);
      need[R_FP] = uop.dst.valid && (uop.dst.rclass == RC_FP);
      need[R_CK] = uop.needs_ckpt;
    end
  endfunction

  function automatic bit is_shared(input int r);
    return r >= R_IQ;
  endfunction

  function automatic int offered(input int t);
    return (int'(fe_count[t]) > WIDTH) ? WIDTH : int'(fe_count[t]);
  endfunction

  function automatic int group_end(input int t);
    for (int i = 0; i < offered(t); i++) begin
      if (fe_uop[t][i].needs_ckpt) return i + 1;
    end
    return offered(t);
  endfunction

  // LIMITS
  // A limit of cycle x is the count of x-1 less the grants that count
  // cannot show yet, within -WIDTH to 3 WIDTH, then less the deduction of
  // the grant of x-1 and plus the regain of x. Dispatch, the free lists and
  // the checkpoint store show a grant of TS cycle c from c+2, the queues from
  // c+4. The queue and checkpoint pool values take the reserves from the
  // counts of x-1, the register pool values and the deductions those of
  // x-2. Pre-picked tags and checkpoint offers are read in x itself.
  function automatic int clamp_early(input int value);
    if (value < -int'(WIDTH)) return -int'(WIDTH);
    if (value > 3 * int'(WIDTH)) return 3 * int'(WIDTH);
    return value;
  endfunction

  function automatic bit in_queue(input int r);
    return r >= R_IQ && r < R_IQ + NQ;
  endfunction

  // Reserve thread u was owed as the registers of this cycle hold it
  function automatic int owed(input int u, input int r);
    int held;
    int share;
    if (!prev2.active[u]) return 0;
    held = prev2.kill_valid[u] ? 0 : prev2.hist[0][u][r];
    case (r)
      R_INT: begin
        held += prev2.int_inflight[u];
        share = REG_RESERVE;
      end
      R_FP: begin
        held += prev2.fp_inflight[u];
        share = REG_RESERVE;
      end
      R_CK: begin
        held += prev2.ck_used[u];
        share = CKPT_RESERVE;
      end
      default: begin
        if (r < R_IQ || r >= R_IQ + NQ) return 0;
        held += prev2.occ[r-R_IQ][u];
        if (!prev2.kill_valid[u]) held += prev2.hist[1][u][r] + prev2.hist[2][u][r];
        share = IQ_RESERVE;
      end
    endcase
    return max0(share - held);
  endfunction

  // Reserve thread u is owed in the queue and checkpoint pool values, from
  // the counts of the previous cycle and its groups in RN2 and DS, and no
  // less than the reserve register. The register pools take the register.
  function automatic int owed_now(input int u, input int r);
    int held;
    int share;
    if (!prev.active[u]) return 0;
    case (r)
      R_INT, R_FP: return 0;
      R_CK: begin
        held  = prev.ck_used[u];
        share = CKPT_RESERVE;
      end
      default: begin
        if (r < R_IQ || r >= R_IQ + NQ) return 0;
        held = prev.occ[r-R_IQ][u];
        if (!prev.kill_valid[u]) held += prev.hist[1][u][r] + prev.hist[2][u][r];
        share = IQ_RESERVE;
      end
    endcase
    return max0(share - held);
  endfunction

  // A pool gets back the bitwise OR of every thread's regain, which lies
  // between the largest regain and their sum
  function automatic int regain_of(input int t, input int r, input int kind);
    int any;
    if (kind == 0) return regain_unit(t, r, kind);
    any = 0;
    for (int u = 0; u < NT; u++) any |= regain_unit(u, r, kind);
    return any;
  endfunction

  function automatic int regain_unit(input int t, input int r, input int kind);
    case (r)
      R_ROB: return kind == 0 ? int'(u_credit_if.regain_rob[t]) : 0;
      R_LQ: return kind == 0 ? int'(u_credit_if.regain_lq[t]) : 0;
      R_SQ: return kind == 0 ? int'(u_credit_if.regain_sq[t]) : 0;
      R_INT: return kind == 2 ? fl_regain[0][t] : int'(u_credit_if.regain_int[t]);
      R_FP: return kind == 2 ? fl_regain[1][t] : int'(u_credit_if.regain_fp[t]);
      R_CK: return kind == 2 ? 0 : int'(u_ckpt_if.regain[t]);
      R_IQ + IQ_A: return kind == 2 ? 0 : int'(u_iq_a_if.regain[t]);
      R_IQ + IQ_B: return kind == 2 ? 0 : int'(u_iq_b_if.regain[t]);
      R_IQ + IQ_MEM: return kind == 2 ? 0 : int'(u_iq_mem_if.regain[t]);
      default: return kind == 2 ? 0 : int'(u_iq_fp_if.regain[t]);
    endcase
  endfunction

  // A reservation of the previous cycle leaves unless a kill of its thread
  // drops it. Its id is masked in that cycle either way.
  function automatic bit reservation_left(input int h, input int p);
    if (h == 1) return m_ck_granted[1][p];
    return m_ck_granted[0][p] && !u_flush_if.kill[m_ck_tid_prev[p]].valid;
  endfunction

  function automatic bit reservation_masked(input int h, input int p);
    if (h == 1) return m_ck_granted[1][p];
    return m_ck_granted[0][p];
  endfunction

  // Checkpoint offers not reserved in the two previous cycles, in order
  function automatic int open_offers(output int ids[CKPT_OFFERS]);
    int count;
    count = 0;
    for (int j = 0; j < CKPT_OFFERS; j++) begin
      bit taken;
      ids[j] = 0;
      if (j >= int'(u_ckpt_if.offer_count)) continue;
      taken = 0;
      for (int h = 0; h < 2; h++) begin
        for (int p = 0; p < 2; p++) begin
          if (reservation_masked(h, p) && m_ck_granted_id[h][p] == int'(u_ckpt_if.free_id[j])) begin
            taken = 1;
          end
        end
      end
      for (int i = 0; i < count; i++) begin
        if (ids[i] == int'(u_ckpt_if.free_id[j])) taken = 1;
      end
      if (!taken) begin
        ids[count] = int'(u_ckpt_if.free_id[j]);
        count++;
      end
    end
    return count;
  endfunction

  function automatic void limits(input int t, output int own[NR], output int pool[NR],
                                 output int offer[NR]);
    int room;
    int total;
    int deduct;
    int ids[CKPT_OFFERS];
    bit restoring;

    restoring = 0;
    for (int u = 0; u < NT; u++) begin
      if (u_flush_if.kill[u].valid && u_cfg_if.active[u]) restoring = 1;
    end

    for (int r = 0; r < NR; r++) begin
      case (r)
        R_ROB: room = prev.rob_free[t];
        R_LQ: room = prev.lq_free[t];
        R_SQ: room = prev.sq_free[t];
        R_INT: room = prev.cap_int - prev.int_inflight[t];
        R_FP: room = prev.cap_fp - prev.fp_inflight[t];
        R_CK: room = prev.cap_ck - prev.ck_used[t];
        default: room = prev.cap_iq[r-R_IQ] - prev.occ[r-R_IQ][t];
      endcase
      if (!prev.kill_valid[t]) begin
        room -= prev.hist[0][t][r];
        if (in_queue(r)) room -= prev.hist[1][t][r] + prev.hist[2][t][r];
      end
      own[r] = sat6(clamp_early(room) - hist[0][t][r] + regain_of(t, r, 0));

      pool[r] = WIDTH;
      if (is_shared(r)) begin
        // A killed thread's own groups never reach a count. The free list
        // shows the tags of a register regain a cycle later.
        case (r)
          R_INT: room = prev.int_free + prev.int_regained;
          R_FP: room = prev.fp_free + prev.fp_regained;
          R_CK: room = prev.ck_free;
          default: begin
            room = prev.iq_free[r-R_IQ];
            for (int u = 0; u < NT; u++) begin
              if (u != t || !prev.kill_valid[t]) room -= prev.hist[1][u][r] + prev.hist[2][u][r];
            end
          end
        endcase
        deduct = hist[0][t][r];
        for (int u = 0; u < NT; u++) begin
          if (u != t || !prev.kill_valid[t]) room -= prev.hist[0][u][r];
          if (u != t) begin
            room -= (owed_now(u, r) > owed(u, r)) ? owed_now(u, r) : owed(u, r);
            deduct += max0(hist[0][u][r] - owed(u, r));
          end
        end
        pool[r] = sat6(clamp_early(room) - deduct + regain_of(t, r, 1));
      end

      offer[r] = WIDTH;
      if (r == R_INT || r == R_FP) begin
        total = 0;
        for (int u = 0; u < NT; u++) total += hist[0][u][r];
        if (restoring) total += HOLD;
        room = (r == R_INT) ? int'(u_int_fl_if.prepick_count) : int'(u_fp_fl_if.prepick_count);
        offer[r] = sat6(room - total + regain_of(t, r, 2));
      end else if (r == R_CK) begin
        offer[r] = sat6(open_offers(ids));
      end
    end
  endfunction

  function automatic logic [IQ_COUNT_W-1:0] iq_occ_now(input int q, input int t);
    case (q)
      IQ_A: return u_iq_a_if.occ[t];
      IQ_B: return u_iq_b_if.occ[t];
      IQ_MEM: return u_iq_mem_if.occ[t];
      default: return u_iq_fp_if.occ[t];
    endcase
  endfunction

  function automatic logic [IQ_COUNT_W-1:0] iq_free_now(input int q);
    case (q)
      IQ_A: return u_iq_a_if.free_count;
      IQ_B: return u_iq_b_if.free_count;
      IQ_MEM: return u_iq_mem_if.free_count;
      default: return u_iq_fp_if.free_count;
    endcase
  endfunction

  // ORDER
  // True when thread a goes ahead of thread b in this cycle.
  function automatic bit goes_ahead(input int a, input int b);
    int class_of[2];
    int thread[2];
    int icount[2];
    thread[0] = a;
    thread[1] = b;
    for (int k = 0; k < 2; k++) begin
      int t;
      t = thread[k];
      if (prev.valid && prev.kill_valid[t] && prev.active[t] && !prev.kill_all[t]) class_of[k] = 0;
      else if (prev.valid && prev.kill_valid[t] && prev.active[t]) class_of[k] = 1;
      else if (prev.valid && prev.policy == POLICY_ICOUNT_GATE && prev.miss_pending[t]) class_of[k] = 3;
      else class_of[k] = 2;
      icount[k] = 0;
      if (prev.valid) begin
        for (int q = 0; q < NQ; q++) icount[k] += prev.occ[q][t];
        if (!prev.kill_valid[t]) begin
          for (int h = 0; h < 3; h++) icount[k] += prev.hist[h][t][R_ROB];
        end
      end
    end
    if (class_of[0] != class_of[1]) return class_of[0] < class_of[1];
    if (prev.valid && prev.policy != POLICY_RR && icount[0] != icount[1]) begin
      return icount[0] < icount[1];
    end
    return ((a - rr + NT) % NT) < ((b - rr + NT) % NT);
  endfunction

  // FIT AND EXPECTED OUTPUTS
  task automatic model_cycle();
    bit   eligible[NT];
    int   own[2][NR];
    int   pool[2][NR];
    int   offer[2][NR];
    int   used[2][NR];
    int   first_cap;
    int   need[NR];
    int   second_first[NR];  // needs of the second thread's first micro-op, when it fits
    bit   keep_room;

    // A thread with no own room for its first offer takes no position,
    // unless it is recovering
    for (int t = 0; t < NT; t++) begin
      eligible[t] = u_cfg_if.active[t] && !u_flush_if.kill[t].valid && !u_cfg_if.drain
                    && fe_count[t] != 0;
      steer_thread(t, m_queue[t]);
      m_take[t] = 0;
      if (eligible[t] && !(prev.valid && prev.kill_valid[t] && prev.active[t])) begin
        limits(t, own[0], pool[0], offer[0]);
        uop_need(fe_uop[t][0], m_queue[t][0], need);
        for (int r = 0; r < NR; r++) begin
          if (need[r] > own[0][r]) eligible[t] = 0;
        end
      end
    end

    // Pick the first two eligible threads in order
    m_has[0] = 0;
    m_has[1] = 0;
    for (int t = 0; t < NT; t++) begin
      int ahead;
      if (!eligible[t]) continue;
      ahead = 0;
      for (int u = 0; u < NT; u++) begin
        if (u != t && eligible[u] && goes_ahead(u, t)) ahead++;
      end
      if (ahead < 2) begin
        m_has[ahead] = 1;
        m_pos_tid[ahead] = t;
      end
    end

    for (int p = 0; p < 2; p++) begin
      for (int r = 0; r < NR; r++) used[p][r] = 0;
      if (m_has[p]) limits(m_pos_tid[p], own[p], pool[p], offer[p]);
    end

    // A recovering first thread leaves a slot, and the room of the second's
    // first micro-op when that one fits, beyond its own first micro-op
    first_cap = WIDTH;
    keep_room = 0;
    for (int r = 0; r < NR; r++) second_first[r] = 0;
    if (m_has[1] && prev.valid && prev.kill_valid[m_pos_tid[0]] && prev.active[m_pos_tid[0]]) begin
      uop_need(fe_uop[m_pos_tid[1]][0], m_queue[m_pos_tid[1]][0], second_first);
      keep_room = 1;
      for (int r = 0; r < NR; r++) begin
        if (second_first[r] > own[1][r] || second_first[r] > pool[1][r]
            || second_first[r] > offer[1][r]) begin
          keep_room = 0;
        end
      end
      if (keep_room) first_cap = WIDTH - 1;
    end
    if (m_has[0]) begin
      int t;
      t = m_pos_tid[0];
      for (int i = 0; i < group_end(t) && i < first_cap; i++) begin
        bit fits;
        uop_need(fe_uop[t][i], m_queue[t][i], need);
        fits = 1;
        for (int r = 0; r < NR; r++) begin
          if (used[0][r] + need[r] > own[0][r] || used[0][r] + need[r] > pool[0][r]
              || used[0][r] + need[r] > offer[0][r]) begin
            fits = 0;
          end
          if (keep_room && i > 0 && is_shared(r)
              && (used[0][r] + need[r] + second_first[r] > pool[1][r]
                  || used[0][r] + need[r] + second_first[r] > offer[1][r])) begin
            fits = 0;
          end
        end
        if (!fits) break;
        for (int r = 0; r < NR; r++) used[0][r] += need[r];
        m_take[t]++;
      end
    end

    // Second thread, against what the first took
    if (m_has[1]) begin
      int t;
      t = m_pos_tid[1];
      for (int i = 0; i < group_end(t) && i < WIDTH - m_take[m_pos_tid[0]]; i++) begin
        bit fits;
        uop_need(fe_uop[t][i], m_queue[t][i], need);
        fits = 1;
        for (int r = 0; r < NR; r++) begin
          if (used[1][r] + need[r] > own[1][r]) fits = 0;
          if (is_shared(r) && (used[1][r] + need[r] + used[0][r] > pool[1][r]
                               || used[1][r] + need[r] + used[0][r] > offer[1][r])) begin
            fits = 0;
          end
        end
        if (!fits) break;
        for (int r = 0; r < NR; r++) used[1][r] += need[r];
        m_take[t]++;
      end
    end

    // Grants
    for (int t = 0; t < NT; t++) begin
      for (int r = 0; r < NR; r++) m_grant[t][r] = 0;
      for (int i = 0; i < m_take[t]; i++) begin
        uop_need(fe_uop[t][i], m_queue[t][i], need);
        for (int r = 0; r < NR; r++) m_grant[t][r] += need[r];
      end
    end
    for (int p = 0; p < 2; p++) begin
      m_ck[p] = m_has[p] && m_grant[m_pos_tid[p]][R_CK] != 0;
    end
    begin
      int ids[CKPT_OFFERS];
      void'(open_offers(ids));
      m_ck_id[0] = ids[0];
      m_ck_id[1] = m_ck[0] ? ids[1] : ids[0];
    end

    // Stall causes, from the first slot not taken
    for (int t = 0; t < NT; t++) begin
      int lim_own[NR];
      int lim_pool[NR];
      int lim_offer[NR];
      int count[NR];
      bit lacking[NR];
      bit second;
      second = m_has[1] && m_pos_tid[1] == t;
      if (!u_cfg_if.active[t] || fe_count[t] == 0) m_stall[t] = STALL_NONE;
      else if (u_flush_if.kill[t].valid) m_stall[t] = STALL_RECOVERY;
      else if (u_cfg_if.drain) m_stall[t] = STALL_DRAIN;
      else if (m_take[t] >= group_end(t)) m_stall[t] = STALL_NONE;
      else begin
        limits(t, lim_own, lim_pool, lim_offer);
        for (int r = 0; r < NR; r++) count[r] = 0;
        for (int i = 0; i <= m_take[t]; i++) begin
          uop_need(fe_uop[t][i], m_queue[t][i], need);
          for (int r = 0; r < NR; r++) count[r] += need[r];
        end
        for (int r = 0; r < NR; r++) begin
          lacking[r] = count[r] > lim_own[r];
          if (second && is_shared(r)) begin
            if (count[r] + used[0][r] > lim_pool[r] || count[r] + used[0][r] > lim_offer[r]) begin
              lacking[r] = 1;
            end
          end else if (count[r] > lim_pool[r] || count[r] > lim_offer[r]) begin
            lacking[r] = 1;
          end
        end
        if (lacking[R_ROB]) m_stall[t] = STALL_ROB;
        else if (lacking[R_LQ]) m_stall[t] = STALL_LQ;
        else if (lacking[R_SQ]) m_stall[t] = STALL_SQ;
        else if (lacking[R_IQ] || lacking[R_IQ+1] || lacking[R_IQ+2] || lacking[R_IQ+3]) begin
          m_stall[t] = STALL_IQ;
        end
        else if (lacking[R_INT]) m_stall[t] = STALL_INT_REG;
        else if (lacking[R_FP]) m_stall[t] = STALL_FP_REG;
        else if (lacking[R_CK]) m_stall[t] = STALL_CKPT;
        else if (prev.valid && prev.policy == POLICY_ICOUNT_GATE && prev.miss_pending[t]
                 && !(prev.kill_valid[t] && prev.active[t])) begin
          m_stall[t] = STALL_GATED;
        end
        else m_stall[t] = STALL_ARB;
      end
    end
  endtask

  // Expected group in RN1, built from this cycle's choice
  task automatic build_slots();
    int s;
    int thread_of[2];
    s = 0;
    exp_mode = u_cfg_if.mode;
    for (int p = 0; p < 2; p++) begin
      int t;
      exp_state_valid[p] = m_ck[p];
      if (!m_ck[p]) continue;
      t = m_pos_tid[p];
      exp_state_tid[p] = t;
      exp_state_id[p] = m_ck_id[p];
      exp_state[p].rob_tail = rob_id_t'(id_add(rob_base(t), ROB_IDX_W,
                                               ROB_ENTRIES, t, u_cfg_if.mode, m_take[t]));
      exp_state[p].lq_tail = lq_id_t'(id_add(lq_base(t), LQ_IDX_W, LQ_IDS, t,
                                             u_cfg_if.mode, m_grant[t][R_LQ]));
      exp_state[p].sq_tail = sq_id_t'(id_add(sq_base(t), SQ_IDX_W, SQ_IDS, t,
                                             u_cfg_if.mode, m_grant[t][R_SQ]));
      exp_state[p].int_alloc = u_credit_if.int_alloc[t] + PCOUNT_W'(m_grant_prev[t][R_INT] + m_grant[t][R_INT]);
      exp_state[p].fp_alloc = u_credit_if.fp_alloc[t] + PCOUNT_W'(m_grant_prev[t][R_FP] + m_grant[t][R_FP]);
    end
    for (int k = 0; k < WIDTH; k++) begin
      exp_src[k].valid = 0;
      exp_slot[k] = '0;
      exp_rob[k] = -1;
      exp_lq[k] = -1;
      exp_sq[k] = -1;
    end
    for (int p = 0; p < 2; p++) begin
      int t;
      int loads;
      int stores;
      if (!m_has[p]) continue;
      t = m_pos_tid[p];
      thread_of[p] = t;
      loads = 0;
      stores = 0;
      for (int i = 0; i < m_take[t]; i++) begin
        int need[NR];
        uop_need(fe_uop[t][i], m_queue[t][i], need);
        exp_src[s].valid = 1;
        exp_src[s].pos = p;
        exp_src[s].index = i;
        exp_slot[s].valid = 1'b1;
        exp_slot[s].tid = tid_t'(t);
        exp_slot[s].uop = fe_uop[t][i];
        exp_slot[s].index = SLOT_W'(i);
        exp_slot[s].loads = TAKE_W'(loads);
        exp_slot[s].stores = TAKE_W'(stores);
        exp_rob[s] = id_add(rob_base(t), ROB_IDX_W, ROB_ENTRIES, t, u_cfg_if.mode, i);
        if (need[R_LQ] != 0) begin
          exp_lq[s] = id_add(lq_base(t), LQ_IDX_W, LQ_IDS, t, u_cfg_if.mode, loads);
        end
        if (need[R_SQ] != 0) begin
          exp_sq[s] = id_add(sq_base(t), SQ_IDX_W, SQ_IDS, t, u_cfg_if.mode, stores);
        end
        loads += need[R_LQ];
        stores += need[R_SQ];
        exp_slot[s].iq = 2'(m_queue[t][i]);
        exp_slot[s].ckpt_valid = (need[R_CK] != 0);
        exp_slot[s].ckpt = ckpt_id_t'(m_ck_id[p]);
        exp_slot[s].last = (i == m_take[t] - 1);
        s++;
      end
    end
  endtask

  // CHECKS
  // Rename adds the bases to the slot's counts in RN1. The ids that result
  // are checked here against the model's.
  task automatic check_ids(input int s, input int t, input int index, input int loads,
                           input int stores);
    int rob;
    int lq;
    int sq;
    rob = id_add(int'(u_ts_if.rob_base[t]), ROB_IDX_W, ROB_ENTRIES, t, exp_mode, index);
    lq = id_add(int'(u_ts_if.lq_base[t]), LQ_IDX_W, LQ_IDS, t, exp_mode, loads);
    sq = id_add(int'(u_ts_if.sq_base[t]), SQ_IDX_W, SQ_IDS, t, exp_mode, stores);
    if (rob != exp_rob[s] || (exp_lq[s] >= 0 && lq != exp_lq[s])
        || (exp_sq[s] >= 0 && sq != exp_sq[s])) begin
      $error("cycle %0d: RN1 slot %0d ids rob %0h lq %0h sq %0h, model rob %0h lq %0h sq %0h",
             cycle, s, rob, lq, sq, exp_rob[s], exp_lq[s], exp_sq[s]);
      errors++;
    end
  endtask

  task automatic check_outputs();
    for (int t = 0; t < NT; t++) begin
      if (int'(fe_take[t]) != m_take[t]) begin
        $error("cycle %0d: thread %0d take %0d, model %0d", cycle, t, fe_take[t], m_take[t]);
        errors++;
      end
      if (int'(u_credit_if.grant_rob[t]) != m_grant_prev[t][R_ROB]
          || int'(u_credit_if.grant_lq[t]) != m_grant_prev[t][R_LQ]
          || int'(u_credit_if.grant_sq[t]) != m_grant_prev[t][R_SQ]
          || int'(u_credit_if.grant_int[t]) != m_grant_prev[t][R_INT]
          || int'(u_credit_if.grant_fp[t]) != m_grant_prev[t][R_FP]) begin
        $error("cycle %0d: thread %0d credit grant differs from the model", cycle, t);
        errors++;
      end
      if (int'(u_perf_if.renamed[t]) != m_take_prev[t]
          || int'(stall_pick(u_perf_if.stall_source, t, u_perf_if.renamed[t]))
             != m_stall_prev[t]) begin
        $error("cycle %0d: thread %0d perf renamed %0d stall %0d, model %0d %0d", cycle, t,
               u_perf_if.renamed[t], stall_pick(u_perf_if.stall_source, t, u_perf_if.renamed[t]),
               m_take_prev[t], m_stall_prev[t]);
        errors++;
      end
    end

    // Reservations of the previous cycle, each naming its branch, the last
    // micro-op of the thread's take
    for (int p = 0; p < 2; p++) begin
      bit expected;
      int t;
      int branch_rob;
      t = m_ck_tid_prev[p];
      expected = m_ck_granted[0][p] && !u_flush_if.kill[t].valid;
      branch_rob = id_add(m_rob_tail_prev[t], ROB_IDX_W, ROB_ENTRIES, t, u_cfg_if.mode,
                          m_take_prev[t] - 1);
      if (u_ckpt_if.alloc_valid[p] != expected) begin
        $error("cycle %0d: checkpoint reservation %0d valid %0b, model %0b", cycle, p,
               u_ckpt_if.alloc_valid[p], expected);
        errors++;
      end else if (expected) begin
        if (int'(u_ckpt_if.alloc_id[p]) != m_ck_granted_id[0][p] || int'(u_ckpt_if.alloc_tid[p]) != t
            || int'(u_ckpt_if.alloc_rob[p]) != branch_rob) begin
          $error("cycle %0d: checkpoint reservation %0d differs from the model", cycle, p);
          errors++;
        end
      end
    end
  endtask

  // RN1 assigns ids inside the partition in force in RN1. The engine changes
  // the partition only while drained, but the random phases switch modes
  // with a group in RN1, and the ids of that one group are not compared.
  task automatic check_slots();
    bit same_mode;
    same_mode = (u_cfg_if.mode == exp_mode);

    // Allocation state of the reservations of two cycles ago, formed in RN1
    // and sent from flops
    for (int p = 0; p < 2; p++) begin
      bit expected;
      expected = exp_state2_valid[p];
      if (u_ckpt_if.alloc_state_valid[p] !== expected) begin
        $error("cycle %0d: checkpoint state %0d valid %0b, model %0b", cycle, p,
               u_ckpt_if.alloc_state_valid[p], expected);
        errors++;
      end else if (expected && (int'(u_ckpt_if.alloc_state_id[p]) != exp_state2_id[p]
                                || int'(u_ckpt_if.alloc_state_tid[p]) != exp_state2_tid[p]
                                || (exp_state2_mode_same
                                    && u_ckpt_if.alloc_state[p] !== exp_state2[p]))) begin
        $error("cycle %0d: checkpoint state %0d differs from the model\n  got      %p\n  expected %p",
               cycle, p, u_ckpt_if.alloc_state[p], exp_state2[p]);
        errors++;
      end
      exp_state2_valid[p] = exp_slot_valid && exp_state_valid[p]
                            && !u_flush_if.kill[exp_state_tid[p]].valid;
      exp_state2_id[p] = exp_state_id[p];
      exp_state2_tid[p] = exp_state_tid[p];
      exp_state2[p] = exp_state[p];
    end
    exp_state2_mode_same = same_mode;
    for (int s = 0; s < WIDTH; s++) begin
      ts_slot_t expected;
      expected = exp_slot[s];
      if (exp_slot_valid && exp_src[s].valid && u_flush_if.kill[expected.tid].valid) begin
        expected.valid = 1'b0;
      end
      if (u_ts_if.slot[s].valid !== (exp_slot_valid && expected.valid)) begin
        $error("cycle %0d: RN1 slot %0d valid %0b, model %0b", cycle, s, u_ts_if.slot[s].valid,
               expected.valid);
        errors++;
      end else if (exp_slot_valid && expected.valid && u_ts_if.slot[s] !== expected) begin
        $error("cycle %0d: RN1 slot %0d differs from the model\n  got      %p\n  expected %p", cycle, s,
               u_ts_if.slot[s], expected);
        errors++;
      end else if (exp_slot_valid && expected.valid && same_mode) begin
        check_ids(s, int'(expected.tid), int'(expected.index), int'(expected.loads),
                  int'(expected.stores));
      end
    end
  endtask

  task automatic tally();
    int takers;
    takers = 0;
    for (int t = 0; t < NT; t++) begin
      seen_stall[m_stall[t]]++;
      if (m_take[t] != 0) takers++;
    end
    if (takers == 2) seen_pair++;
    if (m_ck[0] && m_ck[1]) seen_ckpt_pair++;
  endtask

  // Registered inputs of this cycle and the grant history, for the next cycle
  task automatic advance_model();
    prev2 = prev;
    prev.valid = 1;
    after_reset = 0;
    capture_inputs();
    prev.hist = hist;
    for (int t = 0; t < NT; t++) begin
      m_stall_prev2[t] = m_stall_prev[t];
      m_stall_prev[t] = m_stall[t];
      m_take_prev2[t] = m_take_prev[t];
      m_take_prev[t] = m_take[t];
      m_rob_tail_prev[t] = rob_base(t);
    end
    m_grant_prev = m_grant;
    for (int p = 0; p < 2; p++) begin
      m_ck_granted[1][p] = reservation_left(0, p);
      m_ck_granted_id[1][p] = m_ck_granted_id[0][p];
      m_ck_granted[0][p] = m_ck[p];
      m_ck_granted_id[0][p] = m_ck_id[p];
      m_ck_tid_prev[p] = m_pos_tid[p];
    end

    // Steering state for the next cycle
    m_lean_a = int'(u_iq_a_if.free_count) >= int'(u_iq_b_if.free_count) + WIDTH;
    m_lean_b = int'(u_iq_b_if.free_count) >= int'(u_iq_a_if.free_count) + WIDTH;
    for (int t = 0; t < NT; t++) m_phase[t] ^= m_take[t] % 2;

    // Round robin moves to the next active thread
    for (int step = 1; step < NT; step++) begin
      if (u_cfg_if.active[(rr + step) % NT]) begin
        rr = (rr + step) % NT;
        break;
      end
    end

    // A kill drops the thread's groups in RN1, RN2 and DS
    for (int t = 0; t < NT; t++) begin
      for (int r = 0; r < NR; r++) begin
        if (u_flush_if.kill[t].valid) begin
          hist[2][t][r] = 0;
          hist[1][t][r] = 0;
          hist[0][t][r] = 0;
        end else begin
          hist[2][t][r] = hist[1][t][r];
          hist[1][t][r] = hist[0][t][r];
          hist[0][t][r] = m_grant[t][r];
        end
      end
    end
  endtask

  // Registered counts and configuration as the unit samples them
  task automatic capture_inputs();
    prev.active = u_cfg_if.active;
    last_active = u_cfg_if.active;
    prev.policy = u_cfg_if.policy;
    prev.miss_pending = u_wb_if.miss_pending;
    prev.cap_int = int'(u_cfg_if.cap_int_reg);
    prev.cap_fp = int'(u_cfg_if.cap_fp_reg);
    prev.cap_ck = int'(u_cfg_if.cap_ckpt);
    for (int q = 0; q < NQ; q++) begin
      prev.cap_iq[q] = int'(u_cfg_if.cap_iq[q]);
      prev.iq_free[q] = int'(iq_free_now(q));
      for (int t = 0; t < NT; t++) prev.occ[q][t] = int'(iq_occ_now(q, t));
    end
    for (int t = 0; t < NT; t++) begin
      prev.kill_valid[t] = u_flush_if.kill[t].valid;
      prev.kill_all[t] = u_flush_if.kill[t].all;
      prev.rob_free[t] = int'(u_credit_if.rob_free[t]);
      prev.lq_free[t] = int'(u_credit_if.lq_free[t]);
      prev.sq_free[t] = int'(u_credit_if.sq_free[t]);
      prev.int_inflight[t] = int'(u_credit_if.int_inflight[t]);
      prev.fp_inflight[t] = int'(u_credit_if.fp_inflight[t]);
      prev.ck_used[t] = int'(u_ckpt_if.used[t]);
    end
    prev.int_free = int'(u_int_fl_if.free_count);
    prev.fp_free = int'(u_fp_fl_if.free_count);
    prev.int_regained = regain_of(0, R_INT, 1);
    prev.fp_regained = regain_of(0, R_FP, 1);
    prev.ck_free = int'(u_ckpt_if.free_count);
  endtask

  // The limit registers load the limits of the empty engine in reset, in the
  // reset mode and with the reset caps, whatever the counts and the
  // configuration show then
  task automatic capture_empty();
    mode_e mode;
    mode = kv_ctrl_regs_pkg::CTRL_REGS_RESET.mode;
    prev.active = mode_active(mode);
    prev.cap_int = int'(kv_ctrl_regs_pkg::CAP_INT_REG_RESET);
    prev.cap_fp = int'(kv_ctrl_regs_pkg::CAP_FP_REG_RESET);
    prev.cap_ck = int'(kv_ctrl_regs_pkg::CAP_CKPT_RESET);
    prev.cap_iq[IQ_A] = int'(kv_ctrl_regs_pkg::CAP_IQ_INT_RESET);
    prev.cap_iq[IQ_B] = int'(kv_ctrl_regs_pkg::CAP_IQ_INT_RESET);
    prev.cap_iq[IQ_MEM] = int'(kv_ctrl_regs_pkg::CAP_IQ_MEM_RESET);
    prev.cap_iq[IQ_FP] = int'(kv_ctrl_regs_pkg::CAP_IQ_FP_RESET);
    prev.iq_free[IQ_A] = INT_IQ_ENTRIES;
    prev.iq_free[IQ_B] = INT_IQ_ENTRIES;
    prev.iq_free[IQ_MEM] = MEM_IQ_ENTRIES;
    prev.iq_free[IQ_FP] = FP_IQ_ENTRIES;
    for (int t = 0; t < NT; t++) begin
      for (int q = 0; q < NQ; q++) prev.occ[q][t] = 0;
      prev.kill_valid[t] = 1'b0;
      prev.rob_free[t] = part_size(ROB_ENTRIES, mode);
      prev.lq_free[t] = part_size(LQ_IDS, mode);
      prev.sq_free[t] = part_size(SQ_IDS, mode);
      prev.int_inflight[t] = 0;
      prev.fp_inflight[t] = 0;
      prev.ck_used[t] = 0;
    end
    prev.int_free = INT_PREGS - NT * ARCH_REGS;
    prev.fp_free = FP_PREGS - NT * ARCH_REGS;
    prev.int_regained = 0;
    prev.fp_regained = 0;
    prev.ck_free = CHECKPOINTS;
  endtask

  // The order and the steering state start from their reset values
  task automatic reset_model();
    prev.valid = 0;
    prev.policy = POLICY_RR;
    for (int h = 0; h < 3; h++) begin
      for (int t = 0; t < NT; t++) begin
        for (int r = 0; r < NR; r++) hist[h][t][r] = 0;
      end
    end
    rr = 0;
    last_active = u_cfg_if.active;
    capture_inputs();
    capture_empty();
    prev.hist = hist;
    prev2 = prev;
    after_reset = 1;
    m_lean_a = 0;
    m_lean_b = 0;
    for (int t = 0; t < NT; t++) m_phase[t] = 0;
    for (int p = 0; p < 2; p++) exp_state_valid[p] = 0;
    exp_slot_valid = 0;
    for (int t = 0; t < NT; t++) begin
      m_stall_prev[t] = STALL_NONE;
      m_stall_prev2[t] = STALL_NONE;
      m_take_prev[t] = 0;
      m_take_prev2[t] = 0;
      m_rob_tail_prev[t] = 0;
    end
    for (int p = 0; p < 2; p++) begin
      exp_state2_valid[p] = 0;
      m_ck_tid_prev[p] = 0;
      for (int h = 0; h < 2; h++) begin
        m_ck_granted[h][p] = 0;
        m_ck_granted_id[h][p] = 0;
      end
    end
    m_grant_prev = '{default: 0};
  endtask

  // STIMULUS
  // Knobs of the random phases
  int   knob_kill;  // per mille per thread and cycle
  int   knob_drain;
  int   knob_ckpt;  // percent of micro-ops that need a checkpoint
  int   knob_tight;  // percent of cycles with scarce resources
  mode_e knob_mode;

  function automatic int rand_range(input int low, input int high);
    if (high <= low) return low;
    return low + int'($urandom % (high - low + 1));
  endfunction

  function automatic uop_t rand_uop();
    uop_t uop;
    int   pick;
    uop = '0;
    uop.pc = {$urandom, $urandom};
    uop.fe_tag = FE_TAG_W'($urandom);
    uop.func = FUNC_W'($urandom);
    uop.imm = $urandom;
    pick = rand_range(0, 99);
    if (pick < 35) uop.uclass = UC_ALU;
    else if (pick < 45) uop.uclass = UC_BR;
    else if (pick < 50) uop.uclass = UC_MUL;
    else if (pick < 53) uop.uclass = UC_DIV;
    else if (pick < 56) uop.uclass = UC_I2F;
    else if (pick < 70) uop.uclass = UC_LOAD;
    else if (pick < 80) uop.uclass = UC_STORE;
    else if (pick < 90) uop.uclass = UC_FP;
    else if (pick < 93) uop.uclass = UC_FDIV;
    else uop.uclass = UC_NONE;
    uop.src1 = '{valid: $urandom_range(1), rclass: rclass_e'($urandom_range(1)), areg: areg_t'($urandom)};
    uop.src2 = '{valid: $urandom_range(1), rclass: rclass_e'($urandom_range(1)), areg: areg_t'($urandom)};
    uop.src3 = '{valid: $urandom_range(1), rclass: rclass_e'($urandom_range(1)), areg: areg_t'($urandom)};
    uop.dst = '{valid: (rand_range(0, 9) < 8), rclass: rclass_e'(rand_range(0, 3) == 0),
                areg: areg_t'($urandom)};
    uop.needs_ckpt = rand_range(0, 99) < knob_ckpt;
    uop.exc_valid = rand_range(0, 99) < 4;
    uop.exc_cause = CAUSE_W'($urandom);
    return uop;
  endfunction

  function automatic int rand_id(input int idx_w, input int ids, input int t);
    int size;
    size = part_size(ids, knob_mode);
    return ($urandom_range(1) << idx_w) | (t * size + rand_range(0, size - 1));
  endfunction

  // One cycle of random inputs; a tight cycle draws small counts so limits bind
  task automatic drive_random();
    bit tight;
    tight = rand_range(0, 99) < knob_tight;
    u_cfg_if.drain = rand_range(0, 999) < knob_drain;
    for (int t = 0; t < NT; t++) begin
      int size;
      fe_count[t] = TAKE_W'(rand_range(0, 9) < 2 ? 0 : rand_range(1, WIDTH));
      for (int i = 0; i < WIDTH; i++) fe_uop[t][i] = rand_uop();
      u_flush_if.kill[t] = '0;
      if (rand_range(0, 999) < knob_kill) begin
        u_flush_if.kill[t].valid = 1'b1;
        u_flush_if.kill[t].all = $urandom_range(1);
        u_flush_if.kill[t].rob = rob_id_t'($urandom);
      end
      u_wb_if.miss_pending[t] = rand_range(0, 2) == 0;
      size = part_size(ROB_ENTRIES, knob_mode);
      u_credit_if.rob_tail[t] = rob_id_t'(rand_id(ROB_IDX_W, ROB_ENTRIES, t));
      u_credit_if.rob_free[t] = ROB_COUNT_W'(tight ? rand_range(0, 8) : rand_range(0, size));
      size = part_size(LQ_IDS, knob_mode);
      u_credit_if.lq_tail[t] = lq_id_t'(rand_id(LQ_IDX_W, LQ_IDS, t));
      u_credit_if.lq_free[t] = LQ_ID_W'(tight ? rand_range(0, 3) : rand_range(0, size));
      size = part_size(SQ_IDS, knob_mode);
      u_credit_if.sq_tail[t] = sq_id_t'(rand_id(SQ_IDX_W, SQ_IDS, t));
      u_credit_if.sq_free[t] = SQ_ID_W'(tight ? rand_range(0, 3) : rand_range(0, size));

      // Free counts never drop by more than the previous grant
      if ((prev.valid || after_reset) && !u_flush_if.kill[t].valid) begin
        if (int'(u_credit_if.rob_free[t]) < prev.rob_free[t] - hist[0][t][R_ROB]) begin
          u_credit_if.rob_free[t] = ROB_COUNT_W'(prev.rob_free[t] - hist[0][t][R_ROB]);
        end
        if (int'(u_credit_if.lq_free[t]) < prev.lq_free[t] - hist[0][t][R_LQ]) begin
          u_credit_if.lq_free[t] = LQ_ID_W'(prev.lq_free[t] - hist[0][t][R_LQ]);
        end
        if (int'(u_credit_if.sq_free[t]) < prev.sq_free[t] - hist[0][t][R_SQ]) begin
          u_credit_if.sq_free[t] = SQ_ID_W'(prev.sq_free[t] - hist[0][t][R_SQ]);
        end
      end
      u_credit_if.int_inflight[t] = PCOUNT_W'(tight ? rand_range(0, 10) : rand_range(0, 80));
      u_credit_if.fp_inflight[t] = PCOUNT_W'(tight ? rand_range(0, 10) : rand_range(0, 60));
      u_credit_if.int_alloc[t] = PCOUNT_W'($urandom);
      u_credit_if.fp_alloc[t] = PCOUNT_W'($urandom);
      u_ckpt_if.used[t] = CKPT_COUNT_W'(rand_range(0, tight ? 2 : CHECKPOINTS / NT));
    end
    u_int_fl_if.free_count = PCOUNT_W'(tight ? rand_range(0, 30) : rand_range(0, INT_PREGS / 2));
    u_fp_fl_if.free_count = PCOUNT_W'(tight ? rand_range(0, 30) : rand_range(0, FP_PREGS / 2));
    u_int_fl_if.prepick_count = 4'(rand_range(tight ? 0 : 6, PREPICK_DEPTH));
    u_fp_fl_if.prepick_count = 4'(rand_range(tight ? 0 : 6, PREPICK_DEPTH));
    u_ckpt_if.free_count = CKPT_COUNT_W'(rand_range(0, tight ? 4 : CHECKPOINTS));
    drive_offers(tight, 0);
    drive_regains();
    drive_queue(u_iq_a_if.occ, u_iq_a_if.free_count, INT_IQ_ENTRIES, tight);
    drive_queue(u_iq_b_if.occ, u_iq_b_if.free_count, INT_IQ_ENTRIES, tight);
    drive_queue(u_iq_mem_if.occ, u_iq_mem_if.free_count, MEM_IQ_ENTRIES, tight);
    drive_queue(u_iq_fp_if.occ, u_iq_fp_if.free_count, FP_IQ_ENTRIES, tight);
  endtask

  // Offers behave as the store's: those of the previous cycle stay in
  // order at the front, less the reservations that reached the store in
  // that cycle, and distinct new ids fill in behind them
  task automatic drive_offers(input bit tight, input bit fill);
    int kept[$];
    int count;
    int id;
    for (int j = 0; j < int'(u_ckpt_if.offer_count); j++) begin
      bit removed;
      removed = 0;
      for (int p = 0; p < 2; p++) begin
        if (m_ck_granted[1][p] && m_ck_granted_id[1][p] == int'(u_ckpt_if.free_id[j])) removed = 1;
      end
      if (!removed) kept.push_back(int'(u_ckpt_if.free_id[j]));
    end
    count = fill ? CKPT_OFFERS : rand_range(tight ? 0 : 2, CKPT_OFFERS);
    if (count < kept.size()) count = kept.size();
    id = int'($urandom % CHECKPOINTS);
    for (int j = 0; j < CKPT_OFFERS; j++) begin
      if (j < kept.size()) begin
        u_ckpt_if.free_id[j] = ckpt_id_t'(kept[j]);
      end else begin
        bit clash;
        do begin
          id = (id + 7) % CHECKPOINTS;
          clash = 0;
          for (int i = 0; i < j; i++) begin
            if (int'(u_ckpt_if.free_id[i]) == id) clash = 1;
          end
          for (int h = 0; h < 2; h++) begin
            for (int p = 0; p < 2; p++) begin
              if (m_ck_granted[h][p] && m_ck_granted_id[h][p] == id) clash = 1;
            end
          end
        end while (clash);
        u_ckpt_if.free_id[j] = ckpt_id_t'(id);
      end
    end
    u_ckpt_if.offer_count = ($bits(u_ckpt_if.offer_count))'(count);
  endtask

  // Regains only in the cycle after a thread's restore cycle
  task automatic drive_regains();
    clear_regains();
    for (int t = 0; t < NT; t++) begin
      if (prev.kill_valid[t] && rand_range(0, 1) == 1) begin
        u_credit_if.regain_rob[t] = TAKE_W'(rand_range(0, WIDTH));
        u_credit_if.regain_lq[t] = TAKE_W'(rand_range(0, WIDTH));
        u_credit_if.regain_sq[t] = TAKE_W'(rand_range(0, WIDTH));
        u_credit_if.regain_int[t] = TAKE_W'(rand_range(0, WIDTH));
        u_credit_if.regain_fp[t] = TAKE_W'(rand_range(0, WIDTH));
        fl_regain[0][t] = rand_range(0, WIDTH);
        fl_regain[1][t] = rand_range(0, WIDTH);
        u_ckpt_if.regain[t] = 1'(rand_range(0, 1));
        u_iq_a_if.regain[t] = TAKE_W'(rand_range(0, WIDTH));
        u_iq_b_if.regain[t] = TAKE_W'(rand_range(0, WIDTH));
        u_iq_mem_if.regain[t] = TAKE_W'(rand_range(0, WIDTH));
        u_iq_fp_if.regain[t] = TAKE_W'(rand_range(0, WIDTH));
      end
    end
  endtask

  task automatic clear_regains();
    u_credit_if.regain_rob = '0;
    u_credit_if.regain_lq = '0;
    u_credit_if.regain_sq = '0;
    u_credit_if.regain_int = '0;
    u_credit_if.regain_fp = '0;
    fl_regain = '{default: 0};
    u_ckpt_if.regain = '0;
    u_iq_a_if.regain = '0;
    u_iq_b_if.regain = '0;
    u_iq_mem_if.regain = '0;
    u_iq_fp_if.regain = '0;
  endtask

  task automatic drive_queue(output logic [NT-1:0][IQ_COUNT_W-1:0] occ,
                             output logic [IQ_COUNT_W-1:0] free_count, input int entries,
                             input bit tight);
    int left;
    left = entries;
    for (int t = 0; t < NT; t++) begin
      occ[t] = IQ_COUNT_W'(rand_range(0, tight ? left : left / 4));
      left -= int'(occ[t]);
    end
    free_count = IQ_COUNT_W'(tight ? rand_range(0, 4) : left);
  endtask

  task automatic set_config(input mode_e mode, input policy_e policy);
    knob_mode = mode;
    u_cfg_if.mode = mode;
    u_cfg_if.active = mode_active(mode);
    u_cfg_if.policy = policy;
    u_cfg_if.cap_int_reg = PCOUNT_W'(INT_PREGS - NUM_THREADS * ARCH_REGS);
    u_cfg_if.cap_fp_reg = PCOUNT_W'(FP_PREGS - NUM_THREADS * ARCH_REGS);
    u_cfg_if.cap_iq[IQ_A] = IQ_COUNT_W'(INT_IQ_ENTRIES - 2);
    u_cfg_if.cap_iq[IQ_B] = IQ_COUNT_W'(INT_IQ_ENTRIES - 2);
    u_cfg_if.cap_iq[IQ_MEM] = IQ_COUNT_W'(MEM_IQ_ENTRIES - 2);
    u_cfg_if.cap_iq[IQ_FP] = IQ_COUNT_W'(FP_IQ_ENTRIES - 2);
    u_cfg_if.cap_ckpt = CKPT_COUNT_W'(CHECKPOINTS - 1);
    u_cfg_if.drain = 1'b0;
    u_cfg_if.repartition = 1'b0;
  endtask

  // The model checks and moves at every falling edge out of reset, half a
  // cycle after the inputs were driven.
  bit model_on;

  always @(negedge clk) begin
    if (model_on && rst_n) begin
      check_slots();
      model_cycle();
      check_outputs();
      if (res_on) res_cycle();
      tally();
      build_slots();
      exp_slot_valid = 1;
      advance_model();
    end
  end

  // One clock with the inputs already driven
  task automatic step();
    @(posedge clk);
    #1;
  endtask

  task automatic do_reset();
    u_flush_if.kill = '0;
    clear_regains();
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    reset_model();
  endtask

  // A reset of one cycle in mid-traffic. The units' counts take their reset
  // values at the same edge as thread select, so in the reset cycle they
  // still show the traffic, with no register or queue entry left. In the
  // first cycle after it the only thread of the reset mode must take six
  // micro-ops with integer destinations.
  task automatic short_reset_case();
    set_config(MODE_SMT4, POLICY_ICOUNT);
    repeat (20) begin
      drive_random();
      step();
    end
    model_on = 0;
    drive_plain();
    for (int t = 0; t < NT; t++) begin
      u_credit_if.rob_free[t] = '0;
      u_credit_if.int_inflight[t] = PCOUNT_W'(40);
      for (int q = 0; q < NQ; q++) set_occ(q, t, 0);
    end
    u_int_fl_if.free_count = '0;
    u_fp_fl_if.free_count = '0;
    u_int_fl_if.prepick_count = '0;
    u_iq_a_if.free_count = '0;
    u_iq_b_if.free_count = '0;
    u_iq_mem_if.free_count = '0;
    u_iq_fp_if.free_count = '0;
    rst_n = 1'b0;
    step();
    rst_n = 1'b1;
    set_config(kv_ctrl_regs_pkg::CTRL_REGS_RESET.mode, kv_ctrl_regs_pkg::CTRL_REGS_RESET.policy);
    drive_plain();
    for (int t = 0; t < NT; t++) begin
      u_credit_if.int_inflight[t] = '0;
      if (!u_cfg_if.active[t]) fe_count[t] = '0;
    end
    u_int_fl_if.free_count = PCOUNT_W'(INT_PREGS - NT * ARCH_REGS);
    #2;
    if (int'(fe_take[0]) != WIDTH) begin
      $error("short reset: thread 0 took %0d of %0d in the first cycle after a reset of one cycle",
             fe_take[0], WIDTH);
      errors++;
    end
    step();
    do_reset();
    model_on = 1;
  endtask

  task automatic random_phase(input string name, input mode_e mode, input policy_e policy,
                              input int cycles);
    set_config(mode, policy);
    for (int k = 0; k < cycles; k++) begin
      drive_random();
      step();
    end
    $display("phase %s done at cycle %0d", name, cycle);
  endtask

  // DIRECTED RECOVERY CASES
  // Every thread offers six integer ALU micro-ops and resources are plentiful.
  task automatic drive_plain();
    u_cfg_if.drain = 1'b0;
    for (int t = 0; t < NT; t++) begin
      fe_count[t] = TAKE_W'(WIDTH);
      for (int i = 0; i < WIDTH; i++) begin
        fe_uop[t][i] = '0;
        fe_uop[t][i].uclass = UC_ALU;
        fe_uop[t][i].dst = '{valid: 1'b1, rclass: RC_INT, areg: areg_t'(i + 1)};
        fe_uop[t][i].src1 = '{valid: 1'b1, rclass: RC_INT, areg: areg_t'(i)};
      end
      u_flush_if.kill[t] = '0;
      u_wb_if.miss_pending[t] = 1'b0;
      u_credit_if.rob_tail[t] = rob_id_t'(t * part_size(ROB_ENTRIES, knob_mode));
      u_credit_if.rob_free[t] = ROB_COUNT_W'(part_size(ROB_ENTRIES, knob_mode));
      u_credit_if.lq_tail[t] = lq_id_t'(t * part_size(LQ_IDS, knob_mode));
      u_credit_if.lq_free[t] = LQ_ID_W'(part_size(LQ_IDS, knob_mode));
      u_credit_if.sq_tail[t] = sq_id_t'(t * part_size(SQ_IDS, knob_mode));
      u_credit_if.sq_free[t] = SQ_ID_W'(part_size(SQ_IDS, knob_mode));
      u_credit_if.int_inflight[t] = PCOUNT_W'(10);
      u_credit_if.fp_inflight[t] = PCOUNT_W'(10);
      u_credit_if.int_alloc[t] = '0;
      u_credit_if.fp_alloc[t] = '0;
      u_ckpt_if.used[t] = '0;
      for (int q = 0; q < NQ; q++) set_occ(q, t, 0);
    end
    u_int_fl_if.free_count = PCOUNT_W'(INT_PREGS / 2);
    u_fp_fl_if.free_count = PCOUNT_W'(FP_PREGS / 2);
    u_int_fl_if.prepick_count = 4'(PREPICK_DEPTH);
    u_fp_fl_if.prepick_count = 4'(PREPICK_DEPTH);
    u_ckpt_if.free_count = CKPT_COUNT_W'(CHECKPOINTS);
    drive_offers(0, 1);
    clear_regains();
    u_iq_a_if.free_count = IQ_COUNT_W'(INT_IQ_ENTRIES);
    u_iq_b_if.free_count = IQ_COUNT_W'(INT_IQ_ENTRIES);
    u_iq_mem_if.free_count = IQ_COUNT_W'(MEM_IQ_ENTRIES);
    u_iq_fp_if.free_count = IQ_COUNT_W'(FP_IQ_ENTRIES);
  endtask

  task automatic set_occ(input int q, input int t, input int value);
    case (q)
      IQ_A: u_iq_a_if.occ[t] = IQ_COUNT_W'(value);
      IQ_B: u_iq_b_if.occ[t] = IQ_COUNT_W'(value);
      IQ_MEM: u_iq_mem_if.occ[t] = IQ_COUNT_W'(value);
      default: u_iq_fp_if.occ[t] = IQ_COUNT_W'(value);
    endcase
  endtask

  // A step that keeps the integer counts consistent with the grants: in-flight
  // counts move with the grant, and the pool shrinks when RN1 takes the tags.
  task automatic engine_step();
    int popped;
    popped = 0;
    for (int t = 0; t < NT; t++) popped += hist[0][t][R_INT];
    step();
    u_int_fl_if.free_count = PCOUNT_W'(max0(int'(u_int_fl_if.free_count) - popped));
    for (int t = 0; t < NT; t++) begin
      u_credit_if.int_inflight[t] = u_credit_if.int_inflight[t] + PCOUNT_W'(m_grant[t][R_INT]);
    end
  endtask

  // Thread `victim` recovers with its reorder buffer queue full, both
  // integer queues full of its own entries up to the other threads' reserves
  // and two free registers in the pool beyond those reserves.
  // In R+2 it must go first and take at least one micro-op. With `two`, thread
  // `other` recovers in the same cycle, both with full reorder buffer queues,
  // and both must take a micro-op in R+2.
  task automatic recovery_case(input int victim, input int other, input bit full_flush,
                               input bit two);
    int reserve;
    set_config(MODE_SMT4, POLICY_ICOUNT_GATE);
    drive_plain();
    repeat (4) step();

    // Before the restore: the victim is out of reorder buffer entries and
    // queue entries, and the pool holds the others' reserves and two more.
    drive_plain();
    u_wb_if.miss_pending[victim] = 1'b1;
    u_credit_if.rob_free[victim] = '0;
    if (two) begin
      u_wb_if.miss_pending[other] = 1'b1;
      u_credit_if.rob_free[other] = '0;
    end else begin
      // The victim fills each integer queue up to the others' reserves
      set_occ(IQ_A, victim, INT_IQ_ENTRIES - IQ_RESERVE * (NT - 1));
      set_occ(IQ_B, victim, INT_IQ_ENTRIES - IQ_RESERVE * (NT - 1));
      u_iq_a_if.free_count = IQ_COUNT_W'(IQ_RESERVE * (NT - 1));
      u_iq_b_if.free_count = IQ_COUNT_W'(IQ_RESERVE * (NT - 1));
    end
    u_credit_if.int_inflight[victim] = PCOUNT_W'(40);
    reserve = 0;
    for (int u = 0; u < NT; u++) begin
      if (u != victim && u_cfg_if.active[u]) begin
        u_credit_if.int_inflight[u] = PCOUNT_W'(2);
        reserve += REG_RESERVE - 2;
      end
    end
    u_int_fl_if.free_count = PCOUNT_W'(reserve + HOLD);

    // Quiet cycles first, so that the earlier grants have left RN1 and the
    // limits start from these counts
    fe_count = '0;
    repeat (2) engine_step();
    u_int_fl_if.free_count = PCOUNT_W'(reserve + HOLD);
    engine_step();
    fe_count = {NT{TAKE_W'(WIDTH)}};
    repeat (8) engine_step();

    // Restore cycle R+1
    u_flush_if.kill[victim] = '{valid: 1'b1, all: full_flush, rob: '0};
    if (two) u_flush_if.kill[other] = '{valid: 1'b1, all: !full_flush, rob: '0};
    u_credit_if.rob_free[victim] = ROB_COUNT_W'(20);
    u_credit_if.int_inflight[victim] = PCOUNT_W'(8);
    if (two) u_credit_if.rob_free[other] = ROB_COUNT_W'(20);
    engine_step();

    // R+2: the freed queue entries show in the registered occupancy, and
    // the queues and the free list flop what the recovery freed
    u_flush_if.kill[victim] = '0;
    u_flush_if.kill[other] = '0;
    set_occ(IQ_A, victim, 0);
    set_occ(IQ_B, victim, 0);
    u_iq_a_if.free_count = IQ_COUNT_W'(INT_IQ_ENTRIES - 2);
    u_iq_b_if.free_count = IQ_COUNT_W'(INT_IQ_ENTRIES - 2);
    if (!two) begin
      u_iq_a_if.regain[victim] = TAKE_W'(WIDTH);
      u_iq_b_if.regain[victim] = TAKE_W'(WIDTH);
    end
    fl_regain[0][victim] = two ? WIDTH / 2 : WIDTH;
    u_credit_if.regain_int[victim] = TAKE_W'(two ? WIDTH / 2 : WIDTH);
    if (two) begin
      fl_regain[0][other] = WIDTH / 2;
      u_credit_if.regain_int[other] = TAKE_W'(WIDTH / 2);
    end
    #2;
    if (fe_take[victim] == 0) begin
      $error("cycle %0d: recovering thread %0d took nothing in R+2 (own %p pool %p stall %0d)",
             cycle, victim, u_thread_select.lim_own[victim], u_thread_select.lim_pool[victim],
             stall_pick(u_perf_if.stall_source, victim, u_perf_if.renamed[victim]));
      errors++;
    end
    if (two && fe_take[other] == 0) begin
      $error("cycle %0d: second recovering thread %0d took nothing in R+2", cycle, other);
      errors++;
    end
    step();
    clear_regains();

    // R+3: the victim's first micro-op is in RN1 slot 0, or the mispredicted
    // thread's when two recover together
    #2;
    begin
      int expected_first;
      expected_first = (two && !full_flush) ? victim : (two ? other : victim);
      if (!u_ts_if.slot[0].valid || int'(u_ts_if.slot[0].tid) != expected_first) begin
        $error("cycle %0d: RN1 slot 0 is not thread %0d", cycle, expected_first);
        errors++;
      end else if (two) begin
        rec_pair_seen++;
      end else begin
        rec_first_seen++;
      end
    end
    step();
  endtask

  // Thread `first` recovers one cycle before thread `second` while every
  // thread holds more than its reserve and the integer pool is used up. The
  // first takes six tags in its R+2 against its own regain, and the
  // second, whose recovery frees one register, must still take a micro-op
  // in its R+2. Its pool value of R+2 is formed while the free count shows
  // neither recovery.
  task automatic adjacent_recovery_case(input int first, input int second);
    set_config(MODE_SMT4, POLICY_RR);
    drive_plain();
    repeat (4) step();

    drive_plain();
    for (int t = 0; t < NT; t++) u_credit_if.int_inflight[t] = PCOUNT_W'(40);
    u_int_fl_if.free_count = '0;
    fe_count = '0;
    repeat (3) engine_step();
    fe_count[first]  = TAKE_W'(WIDTH);
    fe_count[second] = TAKE_W'(WIDTH);
    repeat (2) engine_step();

    // R+1 of the first thread
    u_flush_if.kill[first] = '{valid: 1'b1, all: 1'b0, rob: '0};
    engine_step();

    // R+2 of the first thread, R+1 of the second
    u_flush_if.kill[first] = '0;
    u_flush_if.kill[second] = '{valid: 1'b1, all: 1'b0, rob: '0};
    u_credit_if.int_inflight[first] = '0;
    u_credit_if.regain_int[first] = TAKE_W'(WIDTH);
    fl_regain[0][first] = WIDTH;
    #2;
    if (fe_take[first] != TAKE_W'(WIDTH)) begin
      $error("cycle %0d: first recovering thread %0d took %0d in R+2, six expected", cycle, first,
             fe_take[first]);
      errors++;
    end
    engine_step();
    clear_regains();

    // R+2 of the second thread
    u_flush_if.kill[second] = '0;
    u_credit_if.int_inflight[second] = PCOUNT_W'(39);
    u_credit_if.regain_int[second] = TAKE_W'(1);
    fl_regain[0][second] = 1;
    u_int_fl_if.free_count = PCOUNT_W'(40);
    #2;
    if (fe_take[second] == 0) begin
      $error("cycle %0d: thread %0d took nothing in R+2 a cycle after thread %0d's (pool %b)",
             cycle, second, first, u_thread_select.lim_pool[second][kv_thread_select_pkg::RES_INT]);
      errors++;
    end else begin
      rec_adjacent_seen++;
    end
    engine_step();
    clear_regains();
    step();
  endtask

  // Pre-picked tags limit integer grants even with a large free pool.
  task automatic prepick_case();
    set_config(MODE_SMT4, POLICY_RR);
    drive_plain();
    repeat (3) step();
    for (int k = 0; k < 20; k++) begin
      int granted;
      int prev_granted;
      drive_plain();
      u_int_fl_if.prepick_count = 4'(rand_range(0, 7));
      prev_granted = 0;
      for (int t = 0; t < NT; t++) prev_granted += hist[0][t][R_INT];
      #2;
      granted = 0;
      for (int t = 0; t < NT; t++) granted += int'(ts_grant_int[t]);
      if (granted > max0(int'(u_int_fl_if.prepick_count) - prev_granted)) begin
        $error("cycle %0d: %0d integer tags granted with %0d pre-picked and %0d in RN1", cycle,
               granted, u_int_fl_if.prepick_count, prev_granted);
        errors++;
      end
      step();
    end
  endtask

  // RESOURCE MODEL
  // Keeps every count that thread select reads as the units show it, from
  // the grants seen at the outputs, the kills it draws and random commits
  // and issues, and the free resources behind those counts. Every grant and
  // every limit is checked against the free resources of its cycle.
  localparam int RES_RECENT = 4;  // grants that cannot have committed yet, newest first

  bit   res_on;
  int   res_kill;  // per mille per thread and cycle
  int   res_commit_pct;
  int   res_issue_pct;
  int   res_rob_used[NT];
  int   res_lq_used[NT];
  int   res_sq_used[NT];
  int   res_occ[NQ][NT];
  int   res_grp[3][NT][NQ];  // queue entries of the groups in RN1, RN2 and DS
  int   res_inflight[2][NT];  // integer and FP registers allocated, not committed
  int   res_pool[2];  // free registers, pre-picked ones included
  int   res_prepick[2];
  int   res_pop[2];  // tags RN1 takes in this cycle
  int   res_pool_back[2];  // tags a restore frees, seen a cycle later
  int   res_ck_used[NT];
  int   res_ck_free;
  int   res_ck_back;
  int   res_recent[RES_RECENT][NT][NR];
  int   res_room_prev[NQ];  // free queue entries and own room of the previous cycle
  int   res_own_prev[NQ][NT];
  int   res_checks;
  kill_t res_kill_now[NT];

  function automatic int queue_entries(input int q);
    case (q)
      IQ_A, IQ_B: return INT_IQ_ENTRIES;
      IQ_MEM: return MEM_IQ_ENTRIES;
      default: return FP_IQ_ENTRIES;
    endcase
  endfunction

  function automatic int recent_sum(input int t, input int r);
    int sum;
    sum = 0;
    for (int h = 0; h < RES_RECENT; h++) sum += res_recent[h][t][r];
    return sum;
  endfunction

  task automatic res_violation(input string what, input int have, input int room);
    $error("cycle %0d: %s: %0d with %0d free", cycle, what, have, room);
    errors++;
  endtask

  task automatic res_start(input int int_pool, input int fp_pool);
    for (int t = 0; t < NT; t++) begin
      res_rob_used[t] = 0;
      res_lq_used[t] = 0;
      res_sq_used[t] = 0;
      res_ck_used[t] = 0;
      res_kill_now[t] = '0;
      for (int c = 0; c < 2; c++) res_inflight[c][t] = 0;
      for (int q = 0; q < NQ; q++) begin
        res_occ[q][t] = 0;
        for (int h = 0; h < 3; h++) res_grp[h][t][q] = 0;
      end
      for (int h = 0; h < RES_RECENT; h++) begin
        for (int r = 0; r < NR; r++) res_recent[h][t][r] = 0;
      end
    end
    res_pool[0] = int_pool;
    res_pool[1] = fp_pool;
    for (int c = 0; c < 2; c++) begin
      res_prepick[c] = (res_pool[c] < PREPICK_DEPTH) ? res_pool[c] : PREPICK_DEPTH;
      res_pop[c] = 0;
      res_pool_back[c] = 0;
    end
    res_ck_free = CHECKPOINTS;
    res_ck_back = 0;
    for (int q = 0; q < NQ; q++) begin
      res_room_prev[q] = queue_entries(q);
      for (int t = 0; t < NT; t++) res_own_prev[q][t] = queue_entries(q);
    end
  endtask

  // Counts of the model onto the inputs, as the units would drive them
  task automatic res_drive();
    int busy;
    clear_regains();
    for (int t = 0; t < NT; t++) begin
      u_flush_if.kill[t] = res_kill_now[t];
      u_credit_if.rob_free[t] = ROB_COUNT_W'(part_size(ROB_ENTRIES, knob_mode) - res_rob_used[t]);
      u_credit_if.lq_free[t] = LQ_ID_W'(part_size(LQ_IDS, knob_mode) - res_lq_used[t]);
      u_credit_if.sq_free[t] = SQ_ID_W'(part_size(SQ_IDS, knob_mode) - res_sq_used[t]);
      u_credit_if.int_inflight[t] = PCOUNT_W'(res_inflight[0][t]);
      u_credit_if.fp_inflight[t] = PCOUNT_W'(res_inflight[1][t]);
      u_ckpt_if.used[t] = CKPT_COUNT_W'(res_ck_used[t]);
      for (int q = 0; q < NQ; q++) set_occ(q, t, res_occ[q][t]);
    end
    u_int_fl_if.free_count = PCOUNT_W'(res_pool[0]);
    u_fp_fl_if.free_count = PCOUNT_W'(res_pool[1]);
    u_int_fl_if.prepick_count = 4'(res_prepick[0]);
    u_fp_fl_if.prepick_count = 4'(res_prepick[1]);
    u_ckpt_if.free_count = CKPT_COUNT_W'(res_ck_free);
    for (int q = 0; q < NQ; q++) begin
      busy = 0;
      for (int t = 0; t < NT; t++) busy += res_occ[q][t];
      case (q)
        IQ_A: u_iq_a_if.free_count = IQ_COUNT_W'(queue_entries(q) - busy);
        IQ_B: u_iq_b_if.free_count = IQ_COUNT_W'(queue_entries(q) - busy);
        IQ_MEM: u_iq_mem_if.free_count = IQ_COUNT_W'(queue_entries(q) - busy);
        default: u_iq_fp_if.free_count = IQ_COUNT_W'(queue_entries(q) - busy);
      endcase
    end
  endtask

  // Checks of one cycle at its outputs, then the counts of the next cycle
  task automatic res_cycle();
    int g[NT][NR];
    int own[NT][NR];
    int room[NR];
    int sum[NR];
    int prepick_room[2];
    bit killed[NT];

    for (int t = 0; t < NT; t++) begin
      killed[t] = res_kill_now[t].valid;
      for (int r = 0; r < NR; r++) g[t][r] = 0;
      g[t][R_ROB] = int'(ts_grant_rob[t]);
      g[t][R_LQ] = int'(ts_grant_lq[t]);
      g[t][R_SQ] = int'(ts_grant_sq[t]);
      g[t][R_INT] = int'(ts_grant_int[t]);
      g[t][R_FP] = int'(ts_grant_fp[t]);
      for (int q = 0; q < NQ; q++) res_grp[0][t][q] = 0;
    end
    for (int t = 0; t < NT; t++) g[t][R_CK] = int'(ts_grant_ck[t]);

    // Queue entries of the previous cycle's group, from RN1, against the
    // room of that cycle
    for (int s = 0; s < WIDTH; s++) begin
      if (u_ts_if.slot[s].valid && executes(u_ts_if.slot[s].uop)) begin
        res_grp[0][int'(u_ts_if.slot[s].tid)][int'(u_ts_if.slot[s].iq)]++;
      end
    end
    for (int q = 0; q < NQ; q++) begin
      int taken;
      taken = 0;
      for (int t = 0; t < NT; t++) begin
        taken += res_grp[0][t][q];
        if (res_grp[0][t][q] > max0(res_own_prev[q][t])) begin
          res_violation($sformatf("thread %0d queue %0d entries over its cap", t, q),
                        res_grp[0][t][q], res_own_prev[q][t]);
        end
      end
      if (taken > max0(res_room_prev[q])) begin
        res_violation($sformatf("queue %0d entries granted", q), taken, res_room_prev[q]);
      end
    end

    // A killed thread's groups still in the pipeline write nothing
    for (int t = 0; t < NT; t++) begin
      if (killed[t]) begin
        for (int h = 0; h < 3; h++) begin
          for (int q = 0; q < NQ; q++) res_grp[h][t][q] = 0;
        end
      end
    end

    // Free resources of this cycle
    for (int r = 0; r < NR; r++) room[r] = 0;
    for (int q = 0; q < NQ; q++) begin
      room[R_IQ+q] = queue_entries(q);
      for (int t = 0; t < NT; t++) begin
        int held;
        held = res_occ[q][t];
        for (int h = 0; h < 3; h++) held += res_grp[h][t][q];
        own[t][R_IQ+q] = int'(u_cfg_if.cap_iq[q]) - held;
        room[R_IQ+q] -= held;
      end
    end
    for (int c = 0; c < 2; c++) begin
      room[R_INT+c] = res_pool[c] - res_pop[c];
      prepick_room[c] = res_prepick[c] - res_pop[c];
    end
    room[R_CK] = res_ck_free;
    for (int t = 0; t < NT; t++) begin
      own[t][R_ROB] = part_size(ROB_ENTRIES, knob_mode) - res_rob_used[t];
      own[t][R_LQ] = part_size(LQ_IDS, knob_mode) - res_lq_used[t];
      own[t][R_SQ] = part_size(SQ_IDS, knob_mode) - res_sq_used[t];
      own[t][R_INT] = int'(u_cfg_if.cap_int_reg) - res_inflight[0][t];
      own[t][R_FP] = int'(u_cfg_if.cap_fp_reg) - res_inflight[1][t];
      own[t][R_CK] = int'(u_cfg_if.cap_ckpt) - res_ck_used[t];
    end

    // Grants and limits within them
    for (int r = 0; r < NR; r++) sum[r] = 0;
    for (int t = 0; t < NT; t++) begin
      for (int r = 0; r < NR; r++) begin
        sum[r] += g[t][r];
        if (r != R_IQ && r != R_IQ + 1 && r != R_IQ + 2 && r != R_IQ + 3 && g[t][r] > max0(own[t][r])) begin
          res_violation($sformatf("thread %0d resource %0d granted", t, r), g[t][r], own[t][r]);
        end
        if (u_cfg_if.active[t] && !killed[t]) begin
          if ($countones(u_thread_select.lim_own[t][r]) > max0(own[t][r])) begin
            res_violation($sformatf("thread %0d own limit of resource %0d", t, r),
                          $countones(u_thread_select.lim_own[t][r]), own[t][r]);
          end
          if (is_shared(r) && $countones(u_thread_select.lim_pool[t][r]) > max0(room[r])) begin
            res_violation($sformatf("thread %0d pool limit of resource %0d", t, r),
                          $countones(u_thread_select.lim_pool[t][r]), room[r]);
          end
        end
      end
    end
    for (int c = 0; c < 2; c++) begin
      if (sum[R_INT+c] > max0(room[R_INT+c])) res_violation($sformatf("class %0d tags granted", c),
                                                      sum[R_INT+c], room[R_INT+c]);
      if (sum[R_INT+c] > max0(prepick_room[c])) res_violation($sformatf("class %0d pre-picked tags granted", c),
                                                        sum[R_INT+c], prepick_room[c]);
    end
    if (sum[R_CK] > max0(room[R_CK])) res_violation("checkpoints granted", sum[R_CK], room[R_CK]);
    for (int q = 0; q < NQ; q++) begin
      res_room_prev[q] = room[R_IQ+q];
      for (int t = 0; t < NT; t++) res_own_prev[q][t] = own[t][R_IQ+q];
    end
    res_checks++;

    // NEXT CYCLE
    // Restores of this cycle free queue entries now, tags and checkpoints
    // were returned in this cycle and show in the next
    for (int t = 0; t < NT; t++) begin
      if (killed[t]) begin
        for (int q = 0; q < NQ; q++) res_occ[q][t] = 0;
      end
    end
    for (int c = 0; c < 2; c++) begin
      res_pool[c] += res_pool_back[c] - res_pop[c];
      res_prepick[c] -= res_pop[c];
      res_pool_back[c] = 0;
    end
    res_ck_free += res_ck_back - sum[R_CK];
    res_ck_back = 0;

    for (int h = RES_RECENT - 1; h > 0; h--) res_recent[h] = res_recent[h-1];
    for (int t = 0; t < NT; t++) begin
      for (int r = 0; r < NR; r++) res_recent[0][t][r] = g[t][r];
      res_rob_used[t] += g[t][R_ROB];
      res_lq_used[t] += g[t][R_LQ];
      res_sq_used[t] += g[t][R_SQ];
      res_inflight[0][t] += g[t][R_INT];
      res_inflight[1][t] += g[t][R_FP];
      res_ck_used[t] += g[t][R_CK];

      // DS writes its group and the queues issue
      for (int q = 0; q < NQ; q++) begin
        res_occ[q][t] += res_grp[2][t][q];
        if (res_occ[q][t] > 0 && rand_range(0, 99) < res_issue_pct) begin
          res_occ[q][t] -= rand_range(1, res_occ[q][t] < 3 ? res_occ[q][t] : 3);
        end
      end

      // Commits, of micro-ops old enough to have been written
      if (!killed[t] && rand_range(0, 99) < res_commit_pct) begin
        int n;
        n = rand_range(0, max0(res_rob_used[t] - recent_sum(t, R_ROB)));
        res_rob_used[t] -= (n < WIDTH) ? n : WIDTH;
        for (int c = 0; c < 2; c++) begin
          n = rand_range(0, max0(res_inflight[c][t] - recent_sum(t, R_INT + c)));
          if (n > WIDTH) n = WIDTH;
          res_inflight[c][t] -= n;
          res_pool[c] += n;  // old tags released
        end
        n = rand_range(0, max0(res_lq_used[t] - recent_sum(t, R_LQ)));
        res_lq_used[t] -= (n < 2) ? n : 2;
        n = rand_range(0, max0(res_sq_used[t] - recent_sum(t, R_SQ)));
        res_sq_used[t] -= (n < 2) ? n : 2;
        if (res_ck_used[t] - recent_sum(t, R_CK) > 0 && rand_range(0, 1) == 0) begin
          res_ck_used[t]--;
          res_ck_free++;
        end
      end
    end
    for (int q = 0; q < NQ; q++) begin
      for (int t = 0; t < NT; t++) begin
        res_grp[2][t][q] = res_grp[1][t][q];
        res_grp[1][t][q] = res_grp[0][t][q];
        res_grp[0][t][q] = 0;
      end
    end

    // Pre-pick refill, up to eight tags a cycle
    for (int c = 0; c < 2; c++) begin
      int fill;
      fill = res_pool[c] - res_prepick[c];
      if (fill > 8) fill = 8;
      if (fill > PREPICK_DEPTH - res_prepick[c]) fill = PREPICK_DEPTH - res_prepick[c];
      res_prepick[c] += fill;
    end

    // Kills of the next cycle. Dispatch shows the restored counts in the
    // restore cycle. The restore keeps an older part of what the thread holds.
    for (int t = 0; t < NT; t++) begin
      res_kill_now[t] = '0;
      if (u_cfg_if.active[t] && !killed[t] && rand_range(0, 999) < res_kill) begin
        int keep;
        res_kill_now[t].valid = 1'b1;
        res_kill_now[t].all = rand_range(0, 3) == 0;
        res_kill_now[t].rob = rob_id_t'($urandom);
        keep = rand_range(0, max0(res_rob_used[t] - recent_sum(t, R_ROB)));
        res_rob_used[t] = keep;
        keep = rand_range(0, max0(res_lq_used[t] - recent_sum(t, R_LQ)));
        res_lq_used[t] = keep;
        keep = rand_range(0, max0(res_sq_used[t] - recent_sum(t, R_SQ)));
        res_sq_used[t] = keep;
        for (int c = 0; c < 2; c++) begin
          keep = rand_range(0, max0(res_inflight[c][t] - recent_sum(t, R_INT + c)));
          // Tags of this cycle's group were never taken from the list
          res_pool_back[c] += res_inflight[c][t] - keep - g[t][R_INT + c];
          res_inflight[c][t] = keep;
        end
        keep = rand_range(0, max0(res_ck_used[t] - recent_sum(t, R_CK)));
        res_ck_back += res_ck_used[t] - keep;
        res_ck_used[t] = keep;
      end
    end

    // RN1 of the next cycle takes this cycle's tags, unless its thread is killed
    for (int c = 0; c < 2; c++) begin
      res_pop[c] = 0;
      for (int t = 0; t < NT; t++) begin
        if (!res_kill_now[t].valid) res_pop[c] += g[t][R_INT + c];
      end
    end
  endtask

  task automatic res_phase(input string name, input mode_e mode, input policy_e policy,
                           input int cycles, input int int_pool, input int fp_pool);
    set_config(mode, policy);
    drive_plain();
    res_start(int_pool, fp_pool);
    fe_count = '0;
    res_drive();
    repeat (4) step();
    res_on = 1;
    for (int k = 0; k < cycles; k++) begin
      drive_random();
      res_drive();
      step();
    end
    res_on = 0;
    $display("phase %s done at cycle %0d", name, cycle);
  endtask

  // A thread close to the end of a resource takes what is left and nothing
  // more while its grant is still on its way to the count. `which` picks the
  // reorder buffer (counted at the grant), queue A (counted from DS writes)
  // or the integer pool (counted from RN1's pops).
  task automatic reservation_case(input int which);
    int took[8];
    int total;
    int left;
    set_config(which == 0 ? MODE_SMT4 : MODE_SMT1, POLICY_RR);
    drive_plain();
    res_start(which == 2 ? 6 : 200, 200);
    left = 6;
    if (which == 0) res_rob_used[0] = part_size(ROB_ENTRIES, knob_mode) - left;
    if (which == 1) res_occ[IQ_A][0] = int'(u_cfg_if.cap_iq[IQ_A]) - left;
    res_commit_pct = 0;
    res_issue_pct = 0;
    res_kill = 0;
    fe_count = '0;
    for (int i = 0; i < WIDTH; i++) fe_uop[0][i].uclass = (which == 1) ? UC_MUL : UC_ALU;
    res_drive();
    repeat (4) step();
    res_on = 1;
    fe_count[0] = TAKE_W'(WIDTH);
    total = 0;
    for (int k = 0; k < 8; k++) begin
      res_drive();
      #2;
      took[k] = int'(fe_take[0]);
      total += took[k];
      step();
    end
    res_on = 0;
    if (total > left) begin
      $error("reservation case %0d: %0d micro-ops taken over %p with %0d free", which, total, took, left);
      errors++;
    end
    if (took[0] != left) begin
      $error("reservation case %0d: first take %0d, %0d free", which, took[0], left);
      errors++;
    end
    if (took[2] != 0) begin
      $error("reservation case %0d: limit two cycles after a full take let %0d more in", which,
             took[2]);
      errors++;
    end
    $display("reservation case %0d: takes %p", which, took);
  endtask

  // Two threads recover together. Queue `queue` is full of the first
  // thread's wrong-path entries and the second thread holds its reserve
  // there, which the restore keeps. The second thread offers only micro-ops
  // for that queue and must take one in R+2.
  task automatic paired_queue_case(input int first, input int second, input int queue);
    uclass_e uclass;
    int entries;
    uclass = (queue == IQ_FP) ? UC_FP : UC_LOAD;
    entries = queue_entries(queue);
    set_config(MODE_SMT4, POLICY_RR);
    drive_plain();
    res_start(100, 100);
    res_commit_pct = 0;
    res_issue_pct = 0;
    res_kill = 0;
    res_occ[queue][first] = entries - IQ_RESERVE;
    res_occ[queue][second] = IQ_RESERVE;
    for (int i = 0; i < WIDTH; i++) begin
      fe_uop[second][i].uclass = uclass;
      fe_uop[second][i].dst = '{valid: 1'b1, rclass: RC_FP, areg: areg_t'(i + 1)};
    end
    fe_count = '0;
    res_drive();
    repeat (5) step();
    res_on = 1;

    // Restore cycle R+1 for both, the first thread's entries are killed
    fe_count[first] = TAKE_W'(WIDTH);
    fe_count[second] = TAKE_W'(WIDTH);
    res_kill_now[first] = '{valid: 1'b1, all: 1'b0, rob: '0};
    res_kill_now[second] = '{valid: 1'b1, all: 1'b0, rob: '0};
    res_drive();
    step();

    // R+2: the killed entries show in the queue's counts, and the second
    // thread keeps its own entries. The queue flopped what the kill freed.
    res_occ[queue][second] = IQ_RESERVE;
    res_drive();
    case (queue)
      IQ_MEM: u_iq_mem_if.regain[first] = TAKE_W'(WIDTH);
      default: u_iq_fp_if.regain[first] = TAKE_W'(WIDTH);
    endcase
    #2;
    if (fe_take[second] == 0) begin
      $error("cycle %0d: thread %0d took nothing in R+2 with queue %0d freed by thread %0d (stall %0d)",
             cycle, second, queue, first,
             stall_pick(u_perf_if.stall_source, second, u_perf_if.renamed[second]));
      errors++;
    end else begin
      rec_queue_seen++;
    end
    if (fe_take[first] == 0) begin
      $error("cycle %0d: thread %0d took nothing in R+2 beside thread %0d", cycle, first, second);
      errors++;
    end
    step();
    res_on = 0;
  endtask

  // Thread `victim` is in its restore cycle while the others offer integer
  // micro-ops against a short pre-pick queue that is not refilled. The
  // others must leave it the held tags, so that it takes one in R+2.
  task automatic prepick_recovery_case(input int victim);
    int other_tags;
    set_config(NT > 2 ? MODE_SMT4 : MODE_SMT2, POLICY_RR);
    drive_plain();
    fe_count = '0;
    u_int_fl_if.prepick_count = 4'(WIDTH);
    repeat (4) step();

    // R+1
    for (int t = 0; t < NT; t++) fe_count[t] = (t == victim) ? '0 : TAKE_W'(WIDTH);
    u_flush_if.kill[victim] = '{valid: 1'b1, all: 1'b0, rob: '0};
    #2;
    other_tags = 0;
    for (int t = 0; t < NT; t++) other_tags += int'(ts_grant_int[t]);
    if (other_tags > WIDTH - HOLD) begin
      $error("cycle %0d: %0d tags granted beside a restore with %0d pre-picked", cycle, other_tags,
             WIDTH);
      errors++;
    end
    step();

    // R+2: nothing was refilled, and RN1 takes the others' tags from the
    // same queue now
    u_flush_if.kill[victim] = '0;
    fe_count[victim] = TAKE_W'(WIDTH);
    #2;
    if (ts_grant_int[victim] == '0) begin
      $error("cycle %0d: recovering thread %0d got no integer tag in R+2", cycle, victim);
      errors++;
    end else begin
      rec_prepick_seen++;
    end
    step();
  endtask

  // MAIN
  initial begin
    int unsigned seed;
    errors = 0;
    rec_first_seen = 0;
    rec_pair_seen = 0;
    rec_adjacent_seen = 0;
    rec_queue_seen = 0;
    rec_prepick_seen = 0;
    res_on = 0;
    res_checks = 0;
    seen_stall = '{default: 0};
    seen_pair = 0;
    seen_ckpt_pair = 0;
    seed = $urandom;
    $display("tb_thread_select: first random draw %0d", seed);
    fe_uop = '0;
    fe_count = '0;
    knob_kill = 30;
    knob_drain = 20;
    knob_ckpt = 12;
    knob_tight = 50;
    set_config(MODE_SMT4, POLICY_RR);
    drive_plain();
    model_on = 0;
    do_reset();
    model_on = 1;

    random_phase("round robin", MODE_SMT4, POLICY_RR, 3000);
    random_phase("icount", MODE_SMT4, POLICY_ICOUNT, 3000);
    random_phase("icount gated", MODE_SMT4, POLICY_ICOUNT_GATE, 3000);
    knob_ckpt = 40;
    random_phase("branch heavy", MODE_SMT4, POLICY_ICOUNT, 2000);
    knob_ckpt = 12;
    knob_tight = 90;
    random_phase("scarce", MODE_SMT4, POLICY_ICOUNT_GATE, 2000);
    knob_tight = 30;

    do_reset();
    random_phase("two threads", MODE_SMT2, POLICY_ICOUNT, 2000);
    do_reset();
    random_phase("one thread", MODE_SMT1, POLICY_RR, 1500);

    do_reset();
    prepick_case();
    for (int victim = 0; victim < NT; victim++) begin
      recovery_case(victim, (victim + 1) % NT, 1'b0, 1'b0);
      recovery_case(victim, (victim + 1) % NT, 1'b1, 1'b0);
      if (NT > 1) begin
        recovery_case(victim, (victim + NT - 1) % NT, 1'b0, 1'b1);
        recovery_case(victim, (victim + NT - 1) % NT, 1'b1, 1'b1);
        adjacent_recovery_case(victim, (victim + 1) % NT);
      end
    end

    // Reservations, paired recoveries over a full queue, and random traffic
    // with kills against the resource model
    for (int which = 0; which < 3; which++) reservation_case(which);
    for (int first = 0; first < NT; first++) begin
      for (int second = 0; second < NT; second++) begin
        if (first == second) continue;
        paired_queue_case(first, second, IQ_FP);
        paired_queue_case(first, second, IQ_MEM);
      end
    end
    for (int victim = 0; victim < NT; victim++) prepick_recovery_case(victim);
    res_commit_pct = 40;
    res_issue_pct = 30;
    res_kill = 30;
    res_phase("resources round robin", MODE_SMT4, POLICY_RR, 2000, 40, 30);
    res_phase("resources icount gated", MODE_SMT4, POLICY_ICOUNT_GATE, 2000, 24, 24);
    res_kill = 80;
    res_phase("resources kill heavy", MODE_SMT4, POLICY_ICOUNT, 1500, 30, 20);
    res_kill = 30;
    res_phase("resources two threads", MODE_SMT2, POLICY_ICOUNT, 1500, 30, 30);

    // Reset in mid-traffic, then random again from the first cycle after it
    set_config(MODE_SMT4, POLICY_ICOUNT);
    repeat (5) begin
      drive_random();
      step();
    end
    do_reset();
    random_phase("after reset", MODE_SMT4, POLICY_ICOUNT, 1000);
    short_reset_case();

    $display("stall causes seen %p, two-thread groups %0d, two checkpoints %0d", seen_stall,
             seen_pair, seen_ckpt_pair);
    for (int cause = 0; cause <= int'(STALL_ARB); cause++) begin
      if (seen_stall[cause] == 0) begin
        $error("stall cause %0d never seen", cause);
        errors++;
      end
    end
    $display("resource checks %0d, paired queue recoveries %0d, pre-pick recoveries %0d", res_checks,
             rec_queue_seen, rec_prepick_seen);
    if (res_checks == 0 || (NT > 1 && rec_queue_seen == 0) || rec_prepick_seen != NT) begin
      $error("resource model cases did not run");
      errors++;
    end
    if (rec_first_seen == 0 || (NT > 1 && (rec_pair_seen == 0 || rec_adjacent_seen != NT))) begin
      $error("recovery cases did not complete");
      errors++;
    end
    if (errors != 0) $fatal(1, "tb_thread_select: %0d errors", errors);
    $display("TEST PASSED tb_thread_select");
    $finish;
  end

endmodule
