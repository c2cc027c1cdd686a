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

  // LIMITS AND ORDER
  room_t [NUM_THREADS-1:0][NUM_RES-1:0] lim_own;
  logic [NUM_THREADS-1:0][NUM_RES-1:0] own_one;
  room_t [NUM_THREADS-1:0][NUM_RES-1:0] lim_pool;
  room_t [NUM_THREADS-1:0][NUM_RES-1:0] lim_offer;
  take_t [NUM_THREADS-1:0][NUM_RES-1:0] reserve;
  take_t [NUM_THREADS-1:0][NUM_RES-1:0] grant_prev;
  take_t [NUM_RES-1:0] offer_limit;
  tmask_t recover;
  tmask_t gated;
  logic [NUM_THREADS-1:0][NUM_THREADS-1:0] ahead_of;

  // GRANTS
  take_t [NUM_THREADS-1:0][NUM_RES-1:0] grant;
  take_hot_t [NUM_THREADS-1:0][NUM_RES-1:0] deduct_first;
  take_t [NUM_THREADS-1:0][NUM_RES-1:0] deduct_second;
  take_hot_t [NUM_RES-1:0] first_grant_hot;
  take_t [NUM_THREADS-1:0] take_q;

  // OFFERS, ORDER AND FIT
  queue_t [NUM_THREADS-1:0][WIDTH-1:0] steer;
  res_mask_t [NUM_THREADS-1:0][WIDTH-1:0] needs;
  level_t [NUM_THREADS-1:0][NUM_RES-1:0][WIDTH:0] level;
  take_t [NUM_THREADS-1:0] max_take;
  logic repartition_q;
  tmask_t second;  // thread in the second position
  logic [POSITIONS-1:0] has;
  tid_t [POSITIONS-1:0] pos_tid;
  take_t [POSITIONS-1:0][NUM_RES-1:0][WIDTH:0] pos_prefix;
  level_t [POSITIONS-1:0][NUM_RES-1:0][WIDTH:0] pos_level;
  room_t [NUM_RES-1:0] second_own;
  room_t [NUM_RES-1:0] second_pool;
  room_t [NUM_RES-1:0] second_offer;
  logic [WIDTH:1] first_fits;
  logic [WIDTH:0][WIDTH:1] second_fits;
  logic [WIDTH:0] first_at;
  take_t [POSITIONS-1:0] pos_take;
  take_t [POSITIONS-1:0][NUM_RES-1:0] pos_grant;

  kv_thread_select_limits u_limits (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .flush(flush),
      .wbus(wbus),
      .int_fl(int_fl),
      .fp_fl(fp_fl),
      .ckpt(ckpt),
      .credit(credit),
      .iq_a(iq_a),
      .iq_b(iq_b),
      .iq_mem(iq_mem),
      .iq_fp(iq_fp),
      .grant(grant),
      .deduct_first(deduct_first),
      .deduct_second(deduct_second),
      .first_grant_hot(first_grant_hot),
      .second_grant(pos_grant[1]),
      .offer_limit(offer_limit),
      .lim_own(lim_own),
      .own_one(own_one),
      .lim_pool(lim_pool),
      .lim_offer(lim_offer),
      .reserve(reserve),
      .grant_prev(grant_prev),
      .recover(recover),
      .gated(gated),
      .ahead_of(ahead_of)
  );

  kv_thread_select_fit u_fit (
      .clk(clk),
      .rst_n(rst_n),
      .fe_uop(fe_uop),
      .fe_count(fe_count),
      .fe_take(fe_take),
      .cfg(cfg),
      .flush(flush),
      .iq_a(iq_a),
      .iq_b(iq_b),
      .lim_own(lim_own),
      .own_one(own_one),
      .lim_pool(lim_pool),
      .lim_offer(lim_offer),
      .reserve(reserve),
      .recover(recover),
      .ahead_of(ahead_of),
      .grant(grant),
      .deduct_first(deduct_first),
      .deduct_second(deduct_second),
      .first_grant_hot(first_grant_hot),
      .steer(steer),
      .needs(needs),
      .level(level),
      .max_take(max_take),
      .take_q(take_q),
      .repartition_q(repartition_q),
      .second(second),
      .has(has),
      .pos_tid(pos_tid),
      .pos_prefix(pos_prefix),
      .pos_level(pos_level),
      .second_own(second_own),
      .second_pool(second_pool),
      .second_offer(second_offer),
      .first_fits(first_fits),
      .second_fits(second_fits),
      .first_at(first_at),
      .pos_take(pos_take),
      .pos_grant(pos_grant)
  );

  kv_thread_select_rn1 u_rn1 (
      .clk(clk),
      .rst_n(rst_n),
      .fe_uop(fe_uop),
      .cfg(cfg),
      .flush(flush),
      .int_fl(int_fl),
      .fp_fl(fp_fl),
      .ckpt(ckpt),
      .credit(credit),
      .ts_out(ts_out),
      .steer(steer),
      .needs(needs),
      .has(has),
      .pos_tid(pos_tid),
      .pos_prefix(pos_prefix),
      .first_fits(first_fits),
      .second_fits(second_fits),
      .first_at(first_at),
      .pos_take(pos_take),
      .pos_grant(pos_grant),
      .grant_prev(grant_prev),
      .offer_limit(offer_limit)
  );

  kv_thread_select_stall u_stall (
      .clk(clk),
      .rst_n(rst_n),
      .fe_count(fe_count),
      .cfg(cfg),
      .flush(flush),
      .perf(perf),
      .lim_own(lim_own),
      .lim_pool(lim_pool),
      .lim_offer(lim_offer),
      .level(level),
      .pos_level(pos_level),
      .second_own(second_own),
      .second_pool(second_pool),
      .second_offer(second_offer),
      .repartition_q(repartition_q),
      .max_take(max_take),
      .first_take(pos_take[0]),
      .second(second),
      .gated(gated),
      .take_q(take_q)
  );

endmodule
