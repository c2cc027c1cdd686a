// Assertions bound to kv_thread_select.
module kv_thread_select_chk
  import kv_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [NUM_THREADS-1:0][TAKE_W-1:0] fe_count,
    input logic [NUM_THREADS-1:0][TAKE_W-1:0] fe_take,
    input tmask_t active,
    input logic drain,
    input kill_t [NUM_THREADS-1:0] kill,
    input logic [NUM_THREADS-1:0][ROB_COUNT_W-1:0] rob_free,
    input logic [NUM_THREADS-1:0][LQ_ID_W-1:0] lq_free,
    input logic [NUM_THREADS-1:0][SQ_ID_W-1:0] sq_free,
    input logic [NUM_THREADS-1:0][kv_thread_select_pkg::NUM_RES-1:0][TAKE_W-1:0] grant,
    input logic [NUM_THREADS-1:0][TAKE_W-1:0] regain_rob,
    input logic [NUM_THREADS-1:0][TAKE_W-1:0] regain_lq,
    input logic [NUM_THREADS-1:0][TAKE_W-1:0] regain_sq,
    input logic [TAKE_W-1:0] int_regain,  // tags the refill of this cycle adds for recovering threads
    input logic [TAKE_W-1:0] fp_regain,
    input logic [$clog2(PREPICK_DEPTH+1)-1:0] int_prepick,
    input logic [$clog2(PREPICK_DEPTH+1)-1:0] fp_prepick,
    input logic [1:0] alloc_valid,
    input ckpt_id_t [1:0] alloc_id,
    input ckpt_id_t [CKPT_OFFERS-1:0] free_id,
    input logic [$clog2(CKPT_OFFERS+1)-1:0] offer_count,
    input logic [1:0] pos_ckpt,
    input ckpt_id_t [1:0] pos_ckpt_id,
    input logic [1:0][CKPT_OFFERS-1:0] pos_place,
    input logic [1:0] state_valid,
    input ckpt_id_t [1:0] state_id,
    input ts_slot_t [WIDTH-1:0] slot,
    input tmask_t recover,
    input tmask_t eligible,
    input logic has_first,
    input tid_t first_tid,
    input logic has_second,
    input tid_t second_tid,
    input tmask_t second,  // thread in the second position, one-hot
    input logic [NUM_THREADS-1:0][NUM_THREADS-1:0] ahead_of
);

  // Grants of the TS cycle, before they are registered for dispatch
  logic [NUM_THREADS-1:0][TAKE_W-1:0] grant_rob;
  logic [NUM_THREADS-1:0][TAKE_W-1:0] grant_lq;
  logic [NUM_THREADS-1:0][TAKE_W-1:0] grant_sq;
  logic [NUM_THREADS-1:0][TAKE_W-1:0] grant_int;
  logic [NUM_THREADS-1:0][TAKE_W-1:0] grant_fp;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      grant_rob[t] = grant[t][kv_thread_select_pkg::RES_ROB];
      grant_lq[t]  = grant[t][kv_thread_select_pkg::RES_LQ];
      grant_sq[t]  = grant[t][kv_thread_select_pkg::RES_SQ];
      grant_int[t] = grant[t][kv_thread_select_pkg::RES_INT];
      grant_fp[t]  = grant[t][kv_thread_select_pkg::RES_FP];
    end
  end

  // TAKES
  int unsigned take_total;
  int unsigned takers;
  int unsigned int_total;
  int unsigned fp_total;
  int unsigned int_regained;
  int unsigned fp_regained;

  always_comb begin
    take_total = 0;
    takers = 0;
    int_total = 0;
    fp_total = 0;
    int_regained = int'(int_regain);
    fp_regained = int'(fp_regain);
    for (int t = 0; t < NUM_THREADS; t++) begin
      take_total += int'(fe_take[t]);
      int_total += int'(grant_int[t]);
      fp_total += int'(grant_fp[t]);
      if (fe_take[t] != '0) takers++;
    end
  end

  a_group_width :
  assert property (@(posedge clk) disable iff (!rst_n) take_total <= WIDTH && takers <= 2)
  else $error("thread select: %0d micro-ops from %0d threads", take_total, takers);

  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_thread
    a_take_offered :
    assert property (@(posedge clk) disable iff (!rst_n) int'(fe_take[t]) <= int'(fe_count[t]))
    else $error("thread select: thread %0d took more than offered", t);

    a_take_allowed :
    assert property (@(posedge clk) disable iff (!rst_n)
      (!active[t] || kill[t].valid || drain) |-> fe_take[t] == '0)
    else $error("thread select: thread %0d took while inactive, killed or draining", t);

    // A regain is room that the recovery freed and the count does not show yet
    a_rob_credit :
    assert property (@(posedge clk) disable iff (!rst_n)
      int'(grant_rob[t]) <= int'(rob_free[t]) + int'(regain_rob[t]))
    else $error("thread select: thread %0d granted more reorder buffer entries than free", t);

    a_id_credit :
    assert property (@(posedge clk) disable iff (!rst_n)
      int'(grant_lq[t]) <= int'(lq_free[t]) + int'(regain_lq[t])
      && int'(grant_sq[t]) <= int'(sq_free[t]) + int'(regain_sq[t]))
    else $error("thread select: thread %0d granted more load or store ids than free", t);
  end

  // Integer and FP grants stay within the pre-picked tags RN1 has not taken.
  // A grant in a reset cycle never reaches RN1, so it is not carried over.
  int unsigned int_total_q;
  int unsigned fp_total_q;

  always_ff @(posedge clk) begin
    int_total_q <= rst_n ? int_total : 0;
    fp_total_q  <= rst_n ? fp_total : 0;
  end

  a_prepick_int :
  assert property (@(posedge clk) disable iff (!rst_n) int_total == 0 || int_total + int_total_q <= int'(int_prepick) + int_regained)
  else $error("thread select: more integer tags granted than pre-picked");

  a_prepick_fp :
  assert property (@(posedge clk) disable iff (!rst_n) fp_total == 0 || fp_total + fp_total_q <= int'(fp_prepick) + fp_regained)
  else $error("thread select: more FP tags granted than pre-picked");

  // Beside a restore cycle the other threads leave the held tags of each class
  logic restoring;

  always_comb begin
    restoring = 1'b0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (kill[t].valid && active[t]) restoring = 1'b1;
    end
  end

  a_prepick_hold_int :
  assert property (@(posedge clk) disable iff (!rst_n)
    restoring && int_total != 0 |-> int_total + int_total_q + kv_thread_select_pkg::REG_HOLD <= int'(int_prepick) + int_regained)
  else $error("thread select: integer tags granted beside a restore left fewer than the held tags");

  a_prepick_hold_fp :
  assert property (@(posedge clk) disable iff (!rst_n)
    restoring && fp_total != 0 |-> fp_total + fp_total_q + kv_thread_select_pkg::REG_HOLD <= int'(fp_prepick) + fp_regained)
  else $error("thread select: FP tags granted beside a restore left fewer than the held tags");

  a_ckpt_ids :
  assert property (@(posedge clk) disable iff (!rst_n)
    (alloc_valid == 2'b11) |-> alloc_id[0] != alloc_id[1])
  else $error("thread select: one checkpoint reserved twice");

  // A recovering thread that offers goes ahead of every other thread
  a_recovery_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((recover & eligible) != '0) |-> has_first && recover[first_tid])
  else $error("thread select: recovering thread not first");

  // Thread order is strict: no thread ahead of itself, and of two threads
  // exactly one ahead of the other
  logic order_strict;

  always_comb begin
    order_strict = 1'b1;
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (ahead_of[t][t]) order_strict = 1'b0;
      for (int u = t + 1; u < NUM_THREADS; u++) begin
        if (ahead_of[t][u] == ahead_of[u][t]) order_strict = 1'b0;
      end
    end
  end

  a_order_strict :
  assert property (@(posedge clk) disable iff (!rst_n) order_strict)
  else $error("thread select: thread order is not strict");

  // A cycle in the order passes the check above, but leaves no eligible
  // thread of the cycle first and more than one second
  logic order_transitive;

  always_comb begin
    order_transitive = 1'b1;
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int u = 0; u < NUM_THREADS; u++) begin
        for (int v = 0; v < NUM_THREADS; v++) begin
          if ((v != t) && ahead_of[t][u] && ahead_of[u][v] && !ahead_of[t][v]) begin
            order_transitive = 1'b0;
          end
        end
      end
    end
  end

  a_order_transitive :
  assert property (@(posedge clk) disable iff (!rst_n) order_transitive)
  else $error("thread select: thread order is not transitive");

  // POSITIONS
  // The fit does not show the first position's select, so it is rebuilt
  // from the order as the eligible threads with no eligible thread ahead.
  tmask_t first;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      first[t] = eligible[t];
      for (int u = 0; u < NUM_THREADS; u++) begin
        if ((u != t) && eligible[u] && ahead_of[u][t]) first[t] = 1'b0;
      end
    end
  end

  a_first_single :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(first))
  else $error("thread select: first position holds %0d threads", $countones($sampled(first)));

  a_second_single :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(second))
  else $error("thread select: second position holds %0d threads", $countones($sampled(second)));

  a_position_tid :
  assert property (@(posedge clk) disable iff (!rst_n)
    has_first == (first != '0) && (!has_first || first[first_tid])
    && has_second == (second != '0) && (!has_second || second[second_tid]))
  else $error("thread select: position threads disagree with the selects");

  a_second_after_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    has_second |-> has_first && (second_tid != first_tid))
  else $error("thread select: second position held without a distinct first");

  // Queue by class, and ALU or branch to either integer queue
  logic [WIDTH-1:0][1:0] expected_queue;

  always_comb begin
    for (int s = 0; s < WIDTH; s++) begin
      unique case (slot[s].uop.uclass)
        UC_DIV: expected_queue[s] = 2'(IQ_B);
        UC_LOAD, UC_STORE: expected_queue[s] = 2'(IQ_MEM);
        UC_FP, UC_FDIV: expected_queue[s] = 2'(IQ_FP);
        default: expected_queue[s] = 2'(IQ_A);
      endcase
    end
  end

  // Reservations leave a cycle after TS and name an id offered in TS. RN1
  // sends the state of each reservation a cycle later under the same id.
  logic [1:0] alloc_was_offered;
  ckpt_id_t [CKPT_OFFERS-1:0] free_id_q;
  logic [$clog2(CKPT_OFFERS+1)-1:0] offer_count_q;

  always_ff @(posedge clk) begin
    free_id_q <= free_id;
    offer_count_q <= rst_n ? offer_count : '0;
  end

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      alloc_was_offered[p] = 1'b0;
      for (int j = 0; j < CKPT_OFFERS; j++) begin
        if ((j < int'(offer_count_q)) && (alloc_id[p] == free_id_q[j])) begin
          alloc_was_offered[p] = 1'b1;
        end
      end
    end
  end

  // An id reserved in one cycle is never reserved again in the next, while
  // the store still offers it
  logic [1:0] alloc_valid_q;
  ckpt_id_t [1:0] alloc_id_q;

  always_ff @(posedge clk) begin
    alloc_valid_q <= rst_n ? alloc_valid : '0;
    alloc_id_q <= alloc_id;
  end

  for (genvar p = 0; p < 2; p++) begin : g_ckpt
    a_ckpt_once :
    assert property (@(posedge clk) disable iff (!rst_n)
      alloc_valid[p] |-> !(alloc_valid_q[0] && (alloc_id_q[0] == alloc_id[p]))
                         && !(alloc_valid_q[1] && (alloc_id_q[1] == alloc_id[p])))
    else $error("thread select: checkpoint %0d reserved in two cycles running", alloc_id[p]);

    a_ckpt_offered :
    assert property (@(posedge clk) disable iff (!rst_n) alloc_valid[p] |-> alloc_was_offered[p])
    else $error("thread select: checkpoint %0d reserved without being offered", alloc_id[p]);

    a_ckpt_state :
    assert property (@(posedge clk) disable iff (!rst_n) state_valid[p] |-> $past(
        alloc_valid[p]
    ) && (state_id[p] == $past(
        alloc_id[p]
    )))
    else $error("thread select: RN1 checkpoint state %0d without its reservation", p);
  end

  // The offers hold distinct ids, and each reservation still in RN1 sits
  // at the place thread select keeps for it, so masking by place leaves no
  // reserved id open
  logic offers_distinct;
  logic [1:0] place_right;

  always_comb begin
    offers_distinct = 1'b1;
    for (int j = 0; j < CKPT_OFFERS; j++) begin
      for (int i = 0; i < j; i++) begin
        if ((j < int'(offer_count)) && (free_id[i] == free_id[j])) offers_distinct = 1'b0;
      end
    end
    for (int p = 0; p < 2; p++) begin
      place_right[p] = !pos_ckpt[p] && (pos_place[p] == '0);
      for (int j = 0; j < CKPT_OFFERS; j++) begin
        if (pos_ckpt[p] && (pos_place[p] == CKPT_OFFERS'(1) << j) && (j < int'(offer_count))
            && (free_id[j] == pos_ckpt_id[p])) begin
          place_right[p] = 1'b1;
        end
      end
    end
  end

  a_offers_distinct :
  assert property (@(posedge clk) disable iff (!rst_n) offers_distinct)
  else $error("thread select: one checkpoint id offered twice");

  a_offer_place :
  assert property (@(posedge clk) disable iff (!rst_n) place_right == 2'b11)
  else $error("thread select: reserved checkpoint not at its kept place among the offers");

  a_offer_places_apart :
  assert property (@(posedge clk) disable iff (!rst_n) (pos_place[0] & pos_place[1]) == '0)
  else $error("thread select: two reservations at one offer");

  for (genvar s = 0; s < WIDTH; s++) begin : g_slot
    a_steer :
    assert property (@(posedge clk) disable iff (!rst_n)
      slot[s].valid && !slot[s].uop.exc_valid |-> int'(slot[s].iq) == int'(expected_queue[s])
        || (slot[s].uop.uclass inside {UC_ALU, UC_BR}) && slot[s].iq == 2'(IQ_B)
        || slot[s].uop.uclass == UC_NONE)
    else $error("thread select: slot %0d steered to the wrong queue", s);
  end

endmodule

bind kv_thread_select kv_thread_select_chk u_thread_select_chk (
    .clk(clk),
    .rst_n(rst_n),
    .fe_count(fe_count),
    .fe_take(fe_take),
    .active(cfg.active),
    .drain(cfg.drain),
    .kill(flush.kill),
    .rob_free(credit.rob_free),
    .lq_free(credit.lq_free),
    .sq_free(credit.sq_free),
    .grant(grant),
    .regain_rob(credit.regain_rob),
    .regain_lq(credit.regain_lq),
    .regain_sq(credit.regain_sq),
    .int_regain(u_limits.offer_regain[kv_thread_select_pkg::RES_INT]),
    .fp_regain(u_limits.offer_regain[kv_thread_select_pkg::RES_FP]),
    .int_prepick(int_fl.prepick_count),
    .fp_prepick(fp_fl.prepick_count),
    .alloc_valid(ckpt.alloc_valid),
    .alloc_id(ckpt.alloc_id),
    .free_id(ckpt.free_id),
    .offer_count(ckpt.offer_count),
    .pos_ckpt(u_rn1.pos_ckpt_q),
    .pos_ckpt_id(u_rn1.pos_ckpt_id_q),
    .pos_place(u_rn1.pos_place_q),
    .state_valid(ckpt.alloc_state_valid),
    .state_id(ckpt.alloc_state_id),
    .slot(ts_out.slot),
    .recover(recover),
    .eligible(u_fit.eligible),
    .has_first(has[0]),
    .first_tid(pos_tid[0]),
    .has_second(has[1]),
    .second_tid(pos_tid[1]),
    .second(u_fit.second),
    .ahead_of(ahead_of)
);
