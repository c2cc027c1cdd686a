// Per-thread allocation counters of reorder buffer entries, load and store ids and registers.
module kv_dispatch_alloc
  import kv_pkg::*;
(
    input logic clk,
    input logic rst_n,
    kv_cfg_if.unit cfg,
    kv_flush_if.unit flush,
    kv_credit_if.ds credit,
    kv_ckpt_if.ds ckpt,
    kv_commit_if.unit commit,
    kv_wb_if.unit wbus
);

  // Pointers are absolute ids (wrap bit above the index) inside the thread's
  // range of cfg.part.
  typedef logic [ROB_ID_W-1:0] rob_ptr_t;
  typedef logic [LQ_ID_W-1:0] lq_ptr_t;
  typedef logic [SQ_ID_W-1:0] sq_ptr_t;
  typedef logic [ROB_COUNT_W-1:0] rob_count_t;
  typedef logic [LQ_ID_W-1:0] lq_count_t;
  typedef logic [SQ_ID_W-1:0] sq_count_t;
  typedef logic [PCOUNT_W-1:0] reg_count_t;
  typedef logic [TAKE_W-1:0] take_t;
  typedef logic [1:0] pair_t;

  // Entries from head up to tail, both of one thread's range
  function automatic id_calc_t id_distance(input id_calc_t head, input id_calc_t tail,
                                           input int unsigned idx_w, input id_calc_t size);
    id_calc_t index_mask;
    id_calc_t diff;
    index_mask = (id_calc_t'(1) << idx_w) - 1;
    diff = (tail & index_mask) - (head & index_mask);
    return (head[idx_w] != tail[idx_w]) ? diff + size : diff;
  endfunction

  // Drop from an old count to a new one, clamped to 0..WIDTH
  function automatic take_t regain_of(input id_calc_t old_count, input id_calc_t new_count);
    id_calc_t drop;
    drop = old_count - new_count;
    if (new_count > old_count) return '0;
    if (drop > id_calc_t'(WIDTH)) return take_t'(WIDTH);
    return take_t'(drop);
  endfunction

  // GRANTS
  // Thread select sends its grants from flops, in the cycle after TS. A
  // thread takes nothing in its restore cycle, and a grant that arrives in
  // that cycle belongs to a squashed group and is dropped.
  take_t [NUM_THREADS-1:0] grant_rob;
  take_t [NUM_THREADS-1:0] grant_lq;
  take_t [NUM_THREADS-1:0] grant_sq;
  take_t [NUM_THREADS-1:0] grant_int;
  take_t [NUM_THREADS-1:0] grant_fp;

  assign grant_rob = credit.grant_rob;
  assign grant_lq  = credit.grant_lq;
  assign grant_sq  = credit.grant_sq;
  assign grant_int = credit.grant_int;
  assign grant_fp  = credit.grant_fp;

  // COMMITS AND DRAINS
  // The commit counts come from the commit register, so the commits of R
  // arrive in R+1. Drains are an engine input and are flopped here.
  take_t [NUM_THREADS-1:0] commit_rob;
  take_t [NUM_THREADS-1:0] commit_lq;
  pair_t [NUM_THREADS-1:0] commit_sq;
  take_t [NUM_THREADS-1:0] commit_int;
  take_t [NUM_THREADS-1:0] commit_fp;
  pair_t [NUM_THREADS-1:0] drain_sq_q;

  assign commit_rob = commit.count;
  assign commit_lq  = commit.load_count;
  assign commit_sq  = commit.store_count;
  assign commit_int = commit.int_count;
  assign commit_fp  = commit.fp_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drain_sq_q <= '0;
    end else begin
      drain_sq_q <= wbus.st_drained;
    end
  end

  // CHECKPOINT STATE
  // Dispatch keeps its own copy of each checkpoint's allocation state, so a
  // restore reads it by the flush controller's flopped id and the checkpoint
  // store is out of the path. The copy is written a cycle after thread
  // select sends it, from registers, and no branch resolves that early.
  // The kill drops the state of a killed thread's group on this side, so
  // it crosses no second unit before a register.
  localparam int unsigned STATE_W = $bits(alloc_state_t);

  logic     [            1:0]              state_we_q;
  ckpt_id_t [            1:0]              state_waddr_q;
  logic     [            1:0][STATE_W-1:0] state_wdata_q;
  ckpt_id_t [NUM_THREADS-1:0]              state_raddr;
  logic     [NUM_THREADS-1:0][STATE_W-1:0] state_rdata;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_we_q <= '0;
    end else begin
      for (int k = 0; k < 2; k++) begin
        state_we_q[k] <= ckpt.alloc_state_valid[k] && !flush.kill[ckpt.alloc_state_tid[k]].valid;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < 2; k++) begin
      state_waddr_q[k] <= ckpt.alloc_state_id[k];
      state_wdata_q[k] <= ckpt.alloc_state[k];
    end
  end

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      state_raddr[t] = flush.ckpt[t];
    end
  end

  kv_ram_mp #(
      .DEPTH(CHECKPOINTS),
      .DATA_W(STATE_W),
      .WRITE_PORTS(2),
      .READ_PORTS(NUM_THREADS)
  ) u_state_ram (
      .clk(clk),
      .we(state_we_q),
      .waddr(state_waddr_q),
      .wdata(state_wdata_q),
      .raddr(state_raddr),
      .rdata(state_rdata)
  );

  // COUNTERS
  // fresh_q marks the first cycle after reset or a repartition, when every
  // pointer is loaded with the base of the partition now in force.
  logic                         fresh_q;
  rob_ptr_t   [NUM_THREADS-1:0] rob_tail_q;
  rob_ptr_t   [NUM_THREADS-1:0] rob_head_q;
  rob_count_t [NUM_THREADS-1:0] rob_used_q;
  rob_count_t [NUM_THREADS-1:0] rob_free_q;
  lq_ptr_t    [NUM_THREADS-1:0] lq_tail_q;
  lq_ptr_t    [NUM_THREADS-1:0] lq_head_q;
  lq_count_t  [NUM_THREADS-1:0] lq_used_q;
  lq_count_t  [NUM_THREADS-1:0] lq_free_q;
  sq_ptr_t    [NUM_THREADS-1:0] sq_tail_q;
  sq_ptr_t    [NUM_THREADS-1:0] sq_commit_q;  // committed, not yet drained
  sq_ptr_t    [NUM_THREADS-1:0] sq_head_q;
  sq_count_t  [NUM_THREADS-1:0] sq_used_q;
  sq_count_t  [NUM_THREADS-1:0] sq_free_q;
  reg_count_t [NUM_THREADS-1:0] int_alloc_q;
  reg_count_t [NUM_THREADS-1:0] int_commit_q;
  reg_count_t [NUM_THREADS-1:0] int_inflight_q;
  reg_count_t [NUM_THREADS-1:0] fp_alloc_q;
  reg_count_t [NUM_THREADS-1:0] fp_commit_q;
  reg_count_t [NUM_THREADS-1:0] fp_inflight_q;

  rob_ptr_t   [NUM_THREADS-1:0] rob_tail_d;
  rob_ptr_t   [NUM_THREADS-1:0] rob_head_d;
  rob_count_t [NUM_THREADS-1:0] rob_used_d;
  lq_ptr_t    [NUM_THREADS-1:0] lq_tail_d;
  lq_ptr_t    [NUM_THREADS-1:0] lq_head_d;
  lq_count_t  [NUM_THREADS-1:0] lq_used_d;
  sq_ptr_t    [NUM_THREADS-1:0] sq_tail_d;
  sq_ptr_t    [NUM_THREADS-1:0] sq_commit_d;
  sq_ptr_t    [NUM_THREADS-1:0] sq_head_d;
  sq_count_t  [NUM_THREADS-1:0] sq_used_d;
  sq_count_t  [NUM_THREADS-1:0] sq_flush_used;  // committed stores not yet drained
  reg_count_t [NUM_THREADS-1:0] int_alloc_d;
  reg_count_t [NUM_THREADS-1:0] int_commit_d;
  reg_count_t [NUM_THREADS-1:0] int_inflight_d;
  reg_count_t [NUM_THREADS-1:0] fp_alloc_d;
  reg_count_t [NUM_THREADS-1:0] fp_commit_d;
  reg_count_t [NUM_THREADS-1:0] fp_inflight_d;
  logic       [NUM_THREADS-1:0] restore;
  logic       [NUM_THREADS-1:0] flush_all;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      alloc_state_t state;
      rob_ptr_t     rob_base;
      lq_ptr_t      lq_base;
      sq_ptr_t      sq_base;
      state = alloc_state_t'(state_rdata[t]);
      rob_base = rob_ptr_t'(cfg.part.rob_base[t]);
      lq_base = lq_ptr_t'(cfg.part.lq_base[t]);
      sq_base = sq_ptr_t'(cfg.part.sq_base[t]);
      restore[t] = !fresh_q && flush.kill[t].valid && flush.restore_ckpt[t];
      flush_all[t] = !fresh_q && flush.kill[t].valid && !flush.restore_ckpt[t];

      // Commits and drains
      int_commit_d[t] = int_commit_q[t] + reg_count_t'(commit_int[t]);
      fp_commit_d[t] = fp_commit_q[t] + reg_count_t'(commit_fp[t]);
      if (fresh_q) begin
        rob_head_d[t]  = rob_base;
        lq_head_d[t]   = lq_base;
        sq_commit_d[t] = sq_base;
        sq_head_d[t]   = sq_base;
      end else begin
        rob_head_d[t] = rob_ptr_t'(id_advance(
          id_calc_t'(rob_head_q[t]),
          ROB_IDX_W,
          id_calc_t'(cfg.part.rob_size),
          id_calc_t'(cfg.part.rob_end[t]),
          id_calc_t'(commit_rob[t])
        ));
        lq_head_d[t] = lq_ptr_t'(id_advance(
          id_calc_t'(lq_head_q[t]),
          LQ_IDX_W,
          id_calc_t'(cfg.part.lq_size),
          id_calc_t'(cfg.part.lq_end[t]),
          id_calc_t'(commit_lq[t])
        ));
        sq_commit_d[t] = sq_ptr_t'(id_advance(
          id_calc_t'(sq_commit_q[t]),
          SQ_IDX_W,
          id_calc_t'(cfg.part.sq_size),
          id_calc_t'(cfg.part.sq_end[t]),
          id_calc_t'(commit_sq[t])
        ));
        sq_head_d[t] = sq_ptr_t'(id_advance(
          id_calc_t'(sq_head_q[t]),
          SQ_IDX_W,
          id_calc_t'(cfg.part.sq_size),
          id_calc_t'(cfg.part.sq_end[t]),
          id_calc_t'(drain_sq_q[t])
        ));
      end
      sq_flush_used[t] = sq_count_t'(id_distance(id_calc_t'(sq_head_d[t]), id_calc_t'(sq_commit_d[t]
                                                 ), SQ_IDX_W, id_calc_t'(cfg.part.sq_size)));

      // Allocation
      // A restore reloads the state stored with the checkpoint, and a full
      // flush takes the next commit values, which hold the commits of the
      // event cycle. Grants arriving for the thread are dropped.
      if (fresh_q) begin
        rob_tail_d[t] = rob_base;
        lq_tail_d[t] = lq_base;
        sq_tail_d[t] = sq_base;
        rob_used_d[t] = '0;
        lq_used_d[t] = '0;
        sq_used_d[t] = '0;
        int_alloc_d[t] = int_alloc_q[t] + reg_count_t'(grant_int[t]);
        fp_alloc_d[t] = fp_alloc_q[t] + reg_count_t'(grant_fp[t]);
        int_inflight_d[t] = int_inflight_q[t] + reg_count_t'(grant_int[t])
                            - reg_count_t'(commit_int[t]);
        fp_inflight_d[t] = fp_inflight_q[t] + reg_count_t'(grant_fp[t])
                           - reg_count_t'(commit_fp[t]);
      end else if (restore[t]) begin
        rob_tail_d[t] = state.rob_tail;
        lq_tail_d[t] = state.lq_tail;
        sq_tail_d[t] = state.sq_tail;
        // Measured from the registered heads, with the cycle's commits and
        // drains taken off after, so the commit counts stay out of the wrap
        // compare. Neither passes the restored tails.
        rob_used_d[t] = rob_count_t'(id_distance(
          id_calc_t'(rob_head_q[t]),
          id_calc_t'(state.rob_tail),
          ROB_IDX_W,
          id_calc_t'(cfg.part.rob_size)
        )) - rob_count_t'(commit_rob[t]);
        lq_used_d[t] = lq_count_t'(id_distance(
          id_calc_t'(lq_head_q[t]),
          id_calc_t'(state.lq_tail),
          LQ_IDX_W,
          id_calc_t'(cfg.part.lq_size)
        )) - lq_count_t'(commit_lq[t]);
        sq_used_d[t] = sq_count_t'(id_distance(
          id_calc_t'(sq_head_q[t]),
          id_calc_t'(state.sq_tail),
          SQ_IDX_W,
          id_calc_t'(cfg.part.sq_size)
        )) - sq_count_t'(drain_sq_q[t]);
        int_alloc_d[t] = state.int_alloc;
        fp_alloc_d[t] = state.fp_alloc;
        int_inflight_d[t] = state.int_alloc - int_commit_d[t];
        fp_inflight_d[t] = state.fp_alloc - fp_commit_d[t];
      end else if (flush_all[t]) begin
        rob_tail_d[t] = rob_head_d[t];
        lq_tail_d[t] = lq_head_d[t];
        sq_tail_d[t] = sq_commit_d[t];
        rob_used_d[t] = '0;
        lq_used_d[t] = '0;
        sq_used_d[t] = sq_flush_used[t];
        int_alloc_d[t] = int_commit_d[t];
        fp_alloc_d[t] = fp_commit_d[t];
        int_inflight_d[t] = '0;
        fp_inflight_d[t] = '0;
      end else begin
        rob_tail_d[t] = rob_ptr_t'(id_advance(
          id_calc_t'(rob_tail_q[t]),
          ROB_IDX_W,
          id_calc_t'(cfg.part.rob_size),
          id_calc_t'(cfg.part.rob_end[t]),
          id_calc_t'(grant_rob[t])
        ));
        lq_tail_d[t] = lq_ptr_t'(id_advance(
          id_calc_t'(lq_tail_q[t]),
          LQ_IDX_W,
          id_calc_t'(cfg.part.lq_size),
          id_calc_t'(cfg.part.lq_end[t]),
          id_calc_t'(grant_lq[t])
        ));
        sq_tail_d[t] = sq_ptr_t'(id_advance(
          id_calc_t'(sq_tail_q[t]),
          SQ_IDX_W,
          id_calc_t'(cfg.part.sq_size),
          id_calc_t'(cfg.part.sq_end[t]),
          id_calc_t'(grant_sq[t])
        ));
        rob_used_d[t] = rob_used_q[t] + rob_count_t'(grant_rob[t]) - rob_count_t'(commit_rob[t]);
        lq_used_d[t] = lq_used_q[t] + lq_count_t'(grant_lq[t]) - lq_count_t'(commit_lq[t]);
        sq_used_d[t] = sq_used_q[t] + sq_count_t'(grant_sq[t]) - sq_count_t'(drain_sq_q[t]);
        int_alloc_d[t] = int_alloc_q[t] + reg_count_t'(grant_int[t]);
        fp_alloc_d[t] = fp_alloc_q[t] + reg_count_t'(grant_fp[t]);
        int_inflight_d[t] = int_inflight_q[t] + reg_count_t'(grant_int[t])
                            - reg_count_t'(commit_int[t]);
        fp_inflight_d[t] = fp_inflight_q[t] + reg_count_t'(grant_fp[t])
                           - reg_count_t'(commit_fp[t]);
      end
    end
  end

  // Pointers and queue counts start again at every repartition
  always_ff @(posedge clk) begin
    if (!rst_n || cfg.repartition) begin
      fresh_q <= 1'b1;
      rob_tail_q <= '0;
      rob_head_q <= '0;
      rob_used_q <= '0;
      lq_tail_q <= '0;
      lq_head_q <= '0;
      lq_used_q <= '0;
      sq_tail_q <= '0;
      sq_commit_q <= '0;
      sq_head_q <= '0;
      sq_used_q <= '0;
    end else begin
      fresh_q <= 1'b0;
      rob_tail_q <= rob_tail_d;
      rob_head_q <= rob_head_d;
      rob_used_q <= rob_used_d;
      lq_tail_q <= lq_tail_d;
      lq_head_q <= lq_head_d;
      lq_used_q <= lq_used_d;
      sq_tail_q <= sq_tail_d;
      sq_commit_q <= sq_commit_d;
      sq_head_q <= sq_head_d;
      sq_used_q <= sq_used_d;
    end
  end

  // The free counts are registers of their own, so the credits leave flops
  // with no subtract behind them. The cycle after a repartition shows no
  // free entries, because the new sizes are in force only from that cycle.
  // Reset takes the sizes of the reset mode as constants, because the
  // partition input still shows the mode from before a reset of one cycle.
  localparam part_t RESET_PART = mode_partition(kv_ctrl_regs_pkg::CTRL_REGS_RESET.mode);

  always_ff @(posedge clk) begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (!rst_n) begin
        rob_free_q[t] <= RESET_PART.rob_size;
        lq_free_q[t]  <= lq_count_t'(RESET_PART.lq_size);
        sq_free_q[t]  <= sq_count_t'(RESET_PART.sq_size);
      end else if (cfg.repartition) begin
        rob_free_q[t] <= '0;
        lq_free_q[t]  <= '0;
        sq_free_q[t]  <= '0;
      end else begin
        rob_free_q[t] <= cfg.part.rob_size - rob_used_d[t];
        lq_free_q[t]  <= lq_count_t'(cfg.part.lq_size) - lq_used_d[t];
        sq_free_q[t]  <= sq_count_t'(cfg.part.sq_size) - sq_used_d[t];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      int_alloc_q <= '0;
      int_commit_q <= '0;
      int_inflight_q <= '0;
      fp_alloc_q <= '0;
      fp_commit_q <= '0;
      fp_inflight_q <= '0;
    end else begin
      int_alloc_q <= int_alloc_d;
      int_commit_q <= int_commit_d;
      int_inflight_q <= int_inflight_d;
      fp_alloc_q <= fp_alloc_d;
      fp_commit_q <= fp_commit_d;
      fp_inflight_q <= fp_inflight_d;
    end
  end

  // RECOVERY REGAIN
  // In the cycle after a restore or full flush, each field holds how much
  // the recovery raised the thread's free count (or lowered its in-flight
  // count) over the register of the recovery cycle. The commits of the
  // event cycle are part of it, because they reach the counts in that cycle.
  take_t [NUM_THREADS-1:0] regain_rob_q;
  take_t [NUM_THREADS-1:0] regain_lq_q;
  take_t [NUM_THREADS-1:0] regain_sq_q;
  take_t [NUM_THREADS-1:0] regain_int_q;
  take_t [NUM_THREADS-1:0] regain_fp_q;

  always_ff @(posedge clk) begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (!rst_n || !(restore[t] || flush_all[t])) begin
        regain_rob_q[t] <= '0;
        regain_lq_q[t]  <= '0;
        regain_sq_q[t]  <= '0;
        regain_int_q[t] <= '0;
        regain_fp_q[t]  <= '0;
      end else begin
        regain_rob_q[t] <= regain_of(id_calc_t'(rob_used_q[t]), id_calc_t'(rob_used_d[t]));
        regain_lq_q[t]  <= regain_of(id_calc_t'(lq_used_q[t]), id_calc_t'(lq_used_d[t]));
        regain_sq_q[t]  <= regain_of(id_calc_t'(sq_used_q[t]), id_calc_t'(sq_used_d[t]));
        regain_int_q[t] <= regain_of(id_calc_t'(int_inflight_q[t]), id_calc_t'(int_inflight_d[t]));
        regain_fp_q[t]  <= regain_of(id_calc_t'(fp_inflight_q[t]), id_calc_t'(fp_inflight_d[t]));
      end
    end
  end

  // CREDITS
  assign credit.rob_tail     = rob_tail_q;
  assign credit.rob_free     = rob_free_q;
  assign credit.lq_tail      = lq_tail_q;
  assign credit.lq_free      = lq_free_q;
  assign credit.sq_tail      = sq_tail_q;
  assign credit.sq_free      = sq_free_q;
  assign credit.int_alloc    = int_alloc_q;
  assign credit.fp_alloc     = fp_alloc_q;
  assign credit.int_inflight = int_inflight_q;
  assign credit.fp_inflight  = fp_inflight_q;
  assign credit.regain_rob   = regain_rob_q;
  assign credit.regain_lq    = regain_lq_q;
  assign credit.regain_sq    = regain_sq_q;
  assign credit.regain_int   = regain_int_q;
  assign credit.regain_fp    = regain_fp_q;

endmodule
