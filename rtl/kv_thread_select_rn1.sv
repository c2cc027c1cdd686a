// Thread select RN1 side: checkpoint reservations, lookup keys, id bases and grants.
module kv_thread_select_rn1
  import kv_pkg::*;
  import kv_thread_select_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input uop_t [NUM_THREADS-1:0][WIDTH-1:0] fe_uop,
    kv_cfg_if.unit cfg,
    kv_flush_if.unit flush,
    kv_fl_if.ts int_fl,
    kv_fl_if.ts fp_fl,
    kv_ckpt_if.ts ckpt,
    kv_credit_if.ts credit,
    kv_ts_if.ts ts_out,

    // OFFERS AND FIT OF THE TS CYCLE
    input queue_t [NUM_THREADS-1:0][WIDTH-1:0] steer,
    input res_mask_t [NUM_THREADS-1:0][WIDTH-1:0] needs,
    input logic [POSITIONS-1:0] has,
    input tid_t [POSITIONS-1:0] pos_tid,
    input take_t [POSITIONS-1:0][NUM_RES-1:0][WIDTH:0] pos_prefix,
    input logic [WIDTH:1] first_fits,
    input logic [WIDTH:0][WIDTH:1] second_fits,
    input logic [WIDTH:0] first_at,
    input take_t [POSITIONS-1:0] pos_take,
    input take_t [POSITIONS-1:0][NUM_RES-1:0] pos_grant,
    input take_t [NUM_THREADS-1:0][NUM_RES-1:0] grant_prev,  // grant of the previous cycle
    output take_t [NUM_RES-1:0] offer_limit  // checkpoint ids left to grant
);

  tmask_t kill_valid;

  assign kill_valid = kill_mask(flush.kill);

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

  // CHECKPOINT RESERVATION
  // Reservations leave in RN1, a kill of the thread in that cycle masking
  // them. Each names the index of its branch, the last micro-op of the take,
  // added up in RN1 from the flopped base and take. The group's first index
  // will not do, because the micro-ops ahead of the branch can commit, and a
  // kill point more than a lap after a committed index compares wrongly.
  logic        [  POSITIONS-1:0] pos_ckpt;
  ckpt_id_t    [  POSITIONS-1:0] pos_ckpt_id;
  offer_mask_t [  POSITIONS-1:0] pos_place;
  rob_id_t     [NUM_THREADS-1:0] rob_base_q;
  take_t       [  POSITIONS-1:0] pos_take_q;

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
      ckpt.alloc_rob[p] =
          rob_plus(rob_base_q[pos_tid_q[p]], pos_tid_q[p], pos_take_q[p] - take_t'(1));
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
    if (!rst_n) begin
      pos_take_q <= '0;
    end else begin
      pos_take_q <= pos_take;
    end
  end

  always_ff @(posedge clk) begin
    pos_tid_q <= pos_tid;
    pos_ckpt_id_q <= pos_ckpt_id;
  end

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
      ckpt.alloc_state_valid[p] = state_valid_q[p];
      ckpt.alloc_state_id[p] = state_id_q[p];
      ckpt.alloc_state_tid[p] = state_tid_q[p];
      ckpt.alloc_state[p] = state_q[p];
    end
  end

endmodule
