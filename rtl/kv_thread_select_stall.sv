// Thread select stall causes: the candidates of every take, for the counters.
module kv_thread_select_stall
  import kv_pkg::*;
  import kv_thread_select_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [NUM_THREADS-1:0][TAKE_W-1:0] fe_count,
    kv_cfg_if.unit cfg,
    kv_flush_if.unit flush,
    kv_perf_if.ts perf,

    // LIMITS AND FIT OF THE TS CYCLE
    input room_t [NUM_THREADS-1:0][NUM_RES-1:0] lim_own,
    input room_t [NUM_THREADS-1:0][NUM_RES-1:0] lim_pool,
    input room_t [NUM_THREADS-1:0][NUM_RES-1:0] lim_offer,
    input level_t [NUM_THREADS-1:0][NUM_RES-1:0][WIDTH:0] level,
    input level_t [POSITIONS-1:0][NUM_RES-1:0][WIDTH:0] pos_level,
    input room_t [NUM_RES-1:0] second_own,  // limits of the second position's thread
    input room_t [NUM_RES-1:0] second_pool,
    input room_t [NUM_RES-1:0] second_offer,
    input logic repartition_q,
    input take_t [NUM_THREADS-1:0] max_take,
    input take_t first_take,
    input tmask_t second,  // thread in the second position
    input tmask_t gated,
    input take_t [NUM_THREADS-1:0] take_q
);

  tmask_t kill_valid;

  assign kill_valid = kill_mask(flush.kill);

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
          lacking[r] = level_over(level[t][r][n], lim_own[t][r]) || level_over(
              level[t][r][n], lim_pool[t][r]) || level_over(level[t][r][n], lim_offer[t][r]);
        end
        solo_cause[t][n] = lack_cause(lacking);
      end
    end

    for (int k = 0; k <= WIDTH; k++) begin
      for (int n = 1; n <= WIDTH; n++) begin
        res_mask_t lacking;
        for (int r = 0; r < NUM_RES; r++) begin
          lacking[r] = level_over(pos_level[1][r][n], second_own[r]) ||
              ((SHARED_RES[r] || OFFERED_RES[r]) &&
               (level_sum_over(pos_level[1][r][n], pos_level[0][r][k], second_pool[r]) ||
                level_sum_over(pos_level[1][r][n], pos_level[0][r][k], second_offer[r])));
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
  take_t first_take_q;
  tmask_t second_q;
  tmask_t gated_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      solo_cause_q <= '0;
      second_cause_q <= '0;
      early_stall_q <= {NUM_THREADS{STALL_NONE}};
      max_take_q <= '0;
      first_take_q <= '0;
      second_q <= '0;
      gated_q <= '0;
    end else begin
      solo_cause_q <= solo_cause;
      second_cause_q <= second_cause;
      early_stall_q <= early_stall;
      max_take_q <= max_take;
      first_take_q <= first_take;
      second_q <= second;
      gated_q <= gated;
    end
  end

  always_comb begin
    perf.stall_source.solo = solo_cause_q;
    perf.stall_source.paired = second_cause_q;
    perf.stall_source.early = early_stall_q;
    perf.stall_source.max_take = max_take_q;
    perf.stall_source.first_take = first_take_q;
    perf.stall_source.second = second_q;
    perf.stall_source.gated = gated_q;
  end

  assign perf.renamed = take_q;

endmodule
