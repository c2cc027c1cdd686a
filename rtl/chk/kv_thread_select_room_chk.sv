// Exact room checks on thread select's grants, bound in the engine.
module kv_thread_select_room_chk
  import kv_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input kill_t [NUM_THREADS-1:0] kill,
    input logic [NUM_THREADS-1:0][kv_thread_select_pkg::NUM_RES-1:0][TAKE_W-1:0] grant,

    // COUNTS AND CAPS
    input logic [NUM_THREADS-1:0][ROB_COUNT_W-1:0] rob_free,
    input logic [NUM_THREADS-1:0][LQ_ID_W-1:0] lq_free,
    input logic [NUM_THREADS-1:0][SQ_ID_W-1:0] sq_free,
    input logic [PCOUNT_W-1:0] cap_int_reg,
    input logic [PCOUNT_W-1:0] cap_fp_reg,
    input logic [NUM_IQS-1:0][IQ_COUNT_W-1:0] cap_iq,
    input logic [CKPT_COUNT_W-1:0] cap_ckpt,
    input logic [NUM_THREADS-1:0][PCOUNT_W-1:0] int_inflight,
    input logic [NUM_THREADS-1:0][PCOUNT_W-1:0] fp_inflight,
    input logic [PCOUNT_W-1:0] int_free,
    input logic [PCOUNT_W-1:0] fp_free,
    input logic [$clog2(PREPICK_DEPTH+1)-1:0] int_prepick,
    input logic [$clog2(PREPICK_DEPTH+1)-1:0] fp_prepick,
    input logic [NUM_IQS-1:0][NUM_THREADS-1:0][IQ_COUNT_W-1:0] iq_occ,
    input logic [NUM_IQS-1:0][IQ_COUNT_W-1:0] iq_free,
    input logic [CKPT_COUNT_W-1:0] ckpt_free,
    input logic [NUM_THREADS-1:0][CKPT_COUNT_W-1:0] ckpt_used,
    input logic [1:0] alloc_valid,
    input ckpt_id_t [1:0] alloc_id,
    input ckpt_id_t [CKPT_OFFERS-1:0] free_id,
    input logic [$clog2(CKPT_OFFERS+1)-1:0] offer_count,

    // RECOVERY REGAINS
    input logic [NUM_THREADS-1:0][TAKE_W-1:0] regain_rob,
    input logic [NUM_THREADS-1:0][TAKE_W-1:0] regain_lq,
    input logic [NUM_THREADS-1:0][TAKE_W-1:0] regain_sq,
    input logic [NUM_THREADS-1:0][TAKE_W-1:0] int_inflight_regain,
    input logic [NUM_THREADS-1:0][TAKE_W-1:0] fp_inflight_regain,
    input logic [NUM_IQS-1:0][NUM_THREADS-1:0][TAKE_W-1:0] iq_regain,
    input logic [NUM_THREADS-1:0] ckpt_regain
);

  // A grant fits what is free when it is made: the unit's registered count,
  // less the grants that the count does not show yet, plus what a recovery
  // freed that the count does not show yet. Reserves and held tags are left
  // out, so this is the room of the resource itself, and every limit that
  // thread select applies must be within it. A count shows a grant of c
  // from c+2 (reorder buffer, ids, registers, checkpoints) or c+4 (queues).
  // A kill drops the thread's groups in RN1, RN2 and DS. The shared pools
  // keep a group killed in this cycle, which the count may still show.

  localparam int unsigned RES = kv_thread_select_pkg::NUM_RES;
  localparam int unsigned IQ0 = kv_thread_select_pkg::RES_IQ0;
  localparam int unsigned INT = kv_thread_select_pkg::RES_INT;
  localparam int unsigned FP = kv_thread_select_pkg::RES_FP;
  localparam int unsigned CKPT = kv_thread_select_pkg::RES_CKPT;

  int unsigned rn1_q[NUM_THREADS][RES];  // grants in RN1, RN2 and DS
  int unsigned rn2_q[NUM_THREADS][RES];
  int unsigned ds_q [NUM_THREADS][RES];

  always_ff @(posedge clk) begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int r = 0; r < RES; r++) begin
        rn1_q[t][r] <= rst_n ? int'(grant[t][r]) : 0;
        rn2_q[t][r] <= (rst_n && !kill[t].valid) ? rn1_q[t][r] : 0;
        ds_q[t][r]  <= (rst_n && !kill[t].valid) ? rn2_q[t][r] : 0;
      end
    end
  end

  // Thread select forms the own limits of a cycle in the cycle before, so a
  // grant is judged against the caps of that cycle. Reset loads the reset
  // caps, which thread select's limit registers take in reset as well.
  int cap_int_q;
  int cap_fp_q;
  int cap_iq_q[NUM_IQS];
  int cap_ckpt_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cap_int_q <= cap_reset(kv_ctrl_regs_pkg::CAP_INT_REG_RESET, PCOUNT_W);
      cap_fp_q <= cap_reset(kv_ctrl_regs_pkg::CAP_FP_REG_RESET, PCOUNT_W);
      cap_ckpt_q <= cap_reset(kv_ctrl_regs_pkg::CAP_CKPT_RESET, CKPT_COUNT_W);
      cap_iq_q[IQ_A] <= int'(IQ_COUNT_W'(kv_ctrl_regs_pkg::CAP_IQ_INT_RESET));
      cap_iq_q[IQ_B] <= int'(IQ_COUNT_W'(kv_ctrl_regs_pkg::CAP_IQ_INT_RESET));
      cap_iq_q[IQ_MEM] <= int'(IQ_COUNT_W'(kv_ctrl_regs_pkg::CAP_IQ_MEM_RESET));
      cap_iq_q[IQ_FP] <= int'(IQ_COUNT_W'(kv_ctrl_regs_pkg::CAP_IQ_FP_RESET));
    end else begin
      cap_int_q  <= int'(cap_int_reg);
      cap_fp_q   <= int'(cap_fp_reg);
      cap_ckpt_q <= int'(cap_ckpt);
      for (int q = 0; q < NUM_IQS; q++) cap_iq_q[q] <= int'(cap_iq[q]);
    end
  end

  function automatic int cap_reset(input int unsigned value, input int unsigned width);
    if (value > (2 ** width) - 1) return (2 ** width) - 1;
    return int'(value);
  endfunction

  function automatic int unsigned unseen(input int t, input int r);
    if (r >= IQ0 && r < IQ0 + NUM_IQS) return rn1_q[t][r] + rn2_q[t][r] + ds_q[t][r];
    return rn1_q[t][r];
  endfunction

  int own_room[NUM_THREADS][RES];  // room of the thread's partition or cap
  int pool_room[RES];  // room of the shared pool
  int pool_taken[RES];  // grants of this cycle and those not shown
  logic [NUM_THREADS-1:0][RES-1:0] own_fits;
  logic [RES-1:0] pool_fits;

  always_comb begin
    for (int r = 0; r < RES; r++) begin
      pool_room[r]  = 0;
      pool_taken[r] = 0;
    end
    pool_room[INT]  = int'(int_free);
    pool_room[FP]   = int'(fp_free);
    pool_room[CKPT] = int'(ckpt_free);
    for (int q = 0; q < NUM_IQS; q++) pool_room[IQ0+q] = int'(iq_free[q]);

    for (int t = 0; t < NUM_THREADS; t++) begin
      own_room[t][kv_thread_select_pkg::RES_ROB] = int'(rob_free[t]) + int'(regain_rob[t]);
      own_room[t][kv_thread_select_pkg::RES_LQ] = int'(lq_free[t]) + int'(regain_lq[t]);
      own_room[t][kv_thread_select_pkg::RES_SQ] = int'(sq_free[t]) + int'(regain_sq[t]);
      own_room[t][INT] = cap_int_q - int'(int_inflight[t]) + int'(int_inflight_regain[t]);
      own_room[t][FP] = cap_fp_q - int'(fp_inflight[t]) + int'(fp_inflight_regain[t]);
      own_room[t][CKPT] = cap_ckpt_q - int'(ckpt_used[t]) + int'(ckpt_regain[t]);
      for (int q = 0; q < NUM_IQS; q++) begin
        own_room[t][IQ0+q] = cap_iq_q[q] - int'(iq_occ[q][t]) + int'(iq_regain[q][t]);
        pool_room[IQ0+q] += int'(iq_regain[q][t]);
      end
      pool_room[INT] += int'(int_inflight_regain[t]);
      pool_room[FP] += int'(fp_inflight_regain[t]);
      pool_room[CKPT] += int'(ckpt_regain[t]);
      for (int r = 0; r < RES; r++) begin
        own_fits[t][r] = int'(grant[t][r]) + int'(unseen(t, r)) <= own_room[t][r];
        pool_taken[r] += int'(grant[t][r]) + int'(unseen(t, r));
      end
    end
    for (int r = 0; r < RES; r++) begin
      pool_fits[r] = !kv_thread_select_pkg::SHARED_RES[r] || pool_taken[r] <= pool_room[r];
    end
  end

  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_exact
    for (genvar r = 0; r < RES; r++) begin : g_res
      a_own_exact :
      assert property (@(posedge clk) disable iff (!rst_n) grant[t][r] != '0 |-> own_fits[t][r])
      else
        $error(
            "thread select: thread %0d granted %0d of resource %0d past its room %0d (%0d not shown)",
            t,
            grant[t][r],
            r,
            own_room[t][r],
            unseen(
                t, r
            )
        );
    end
  end

  for (genvar r = 0; r < RES; r++) begin : g_pool_exact
    a_pool_exact :
    assert property (@(posedge clk) disable iff (!rst_n) pool_fits[r])
    else
      $error(
          "thread select: resource %0d granted past its pool, %0d taken of %0d",
          r,
          pool_taken[r],
          pool_room[r]
      );
  end

  // Tags each cycle's grant needs from the pre-pick queue in RN1
  int unsigned int_total_q;
  int unsigned fp_total_q;

  always_ff @(posedge clk) begin
    int unsigned int_total;
    int unsigned fp_total;
    int_total = 0;
    fp_total  = 0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      int_total += int'(grant[t][kv_thread_select_pkg::RES_INT]);
      fp_total += int'(grant[t][kv_thread_select_pkg::RES_FP]);
    end
    int_total_q <= rst_n ? int_total : 0;
    fp_total_q  <= rst_n ? fp_total : 0;
  end

  // RN1 takes each cycle's tags from the pre-pick queue as it stands then,
  // and each cycle's checkpoint ids from the offers not reserved by the
  // group now in RN1
  a_prepick_int_exact :
  assert property (@(posedge clk) disable iff (!rst_n) int_total_q <= int'(int_prepick))
  else
    $error("thread select: RN1 needs %0d integer tags, %0d pre-picked", int_total_q, int_prepick);

  a_prepick_fp_exact :
  assert property (@(posedge clk) disable iff (!rst_n) fp_total_q <= int'(fp_prepick))
  else $error("thread select: RN1 needs %0d FP tags, %0d pre-picked", fp_total_q, fp_prepick);

  int unsigned ckpt_total;
  int unsigned offers_open;

  always_comb begin
    ckpt_total  = 0;
    offers_open = 0;
    for (int t = 0; t < NUM_THREADS; t++) ckpt_total += int'(grant[t][CKPT]);
    for (int j = 0; j < CKPT_OFFERS; j++) begin
      logic open;
      open = j < int'(offer_count);
      for (int p = 0; p < 2; p++) begin
        if (alloc_valid[p] && (alloc_id[p] == free_id[j])) open = 1'b0;
      end
      offers_open += int'(open);
    end
  end

  a_ckpt_offers_exact :
  assert property (@(posedge clk) disable iff (!rst_n) ckpt_total <= offers_open)
  else $error("thread select: %0d checkpoints granted, %0d offers open", ckpt_total, offers_open);

endmodule

bind kv_engine kv_thread_select_room_chk u_thread_select_room_chk (
    .clk(clk),
    .rst_n(rst_n),
    .kill(u_flush_if.kill),
    .grant(u_rename_cluster.u_thread_select.grant),
    .rob_free(u_credit_if.rob_free),
    .lq_free(u_credit_if.lq_free),
    .sq_free(u_credit_if.sq_free),
    .cap_int_reg(u_cfg_if.cap_int_reg),
    .cap_fp_reg(u_cfg_if.cap_fp_reg),
    .cap_iq(u_cfg_if.cap_iq),
    .cap_ckpt(u_cfg_if.cap_ckpt),
    .int_inflight(u_credit_if.int_inflight),
    .fp_inflight(u_credit_if.fp_inflight),
    .int_free(u_rename_cluster.u_int_fl_if.free_count),
    .fp_free(u_rename_cluster.u_fp_fl_if.free_count),
    .int_prepick(u_rename_cluster.u_int_fl_if.prepick_count),
    .fp_prepick(u_rename_cluster.u_fp_fl_if.prepick_count),
    .iq_occ(u_rename_cluster.u_thread_select.u_limits.iq_occ),
    .iq_free(u_rename_cluster.u_thread_select.u_limits.iq_free),
    .ckpt_free(u_rename_cluster.u_ckpt_if.free_count),
    .ckpt_used(u_rename_cluster.u_ckpt_if.used),
    .alloc_valid(u_rename_cluster.u_ckpt_if.alloc_valid),
    .alloc_id(u_rename_cluster.u_ckpt_if.alloc_id),
    .free_id(u_rename_cluster.u_ckpt_if.free_id),
    .offer_count(u_rename_cluster.u_ckpt_if.offer_count),
    .regain_rob(u_credit_if.regain_rob),
    .regain_lq(u_credit_if.regain_lq),
    .regain_sq(u_credit_if.regain_sq),
    .int_inflight_regain(u_credit_if.regain_int),
    .fp_inflight_regain(u_credit_if.regain_fp),
    .iq_regain(u_rename_cluster.u_thread_select.u_limits.iq_regain),
    .ckpt_regain(u_rename_cluster.u_ckpt_if.regain)
);
