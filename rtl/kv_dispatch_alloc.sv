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

  // Every counter is a register fed by events flopped one cycle earlier, and
  // the credits show its next value, so thread select sees the grants and
  // commits of the previous cycle exactly as before. Pointers are absolute ids
  // (wrap bit above the index) inside the thread's range of cfg.part.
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

  // GRANTS
  // Thread select sends its grants registered, in the cycle after TS. A
  // thread takes nothing in its restore cycle, so no grant of a group that
  // the kill drops ever arrives.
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

  // FLOPPED EVENTS
  take_t [NUM_THREADS-1:0] commit_rob_q;
  take_t [NUM_THREADS-1:0] commit_lq_q;
  pair_t [NUM_THREADS-1:0] commit_sq_q;
  take_t [NUM_THREADS-1:0] commit_int_q;
  take_t [NUM_THREADS-1:0] commit_fp_q;
  pair_t [NUM_THREADS-1:0] drain_sq_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit_rob_q <= '0;
      commit_lq_q  <= '0;
      commit_sq_q  <= '0;
      commit_int_q <= '0;
      commit_fp_q  <= '0;
      drain_sq_q   <= '0;
    end else begin
      commit_rob_q <= commit.count;
      commit_lq_q  <= commit.load_count;
      commit_sq_q  <= commit.store_count;
      commit_int_q <= commit.int_count;
      commit_fp_q  <= commit.fp_count;
      drain_sq_q   <= wbus.st_drained;
    end
  end

  // COUNTERS
  // fresh_q marks the first cycle after reset or a repartition, when every
  // pointer is loaded with the base of the partition now in force.
  logic                         fresh_q;
  rob_ptr_t   [NUM_THREADS-1:0] rob_tail_q;
  rob_ptr_t   [NUM_THREADS-1:0] rob_head_q;
  rob_count_t [NUM_THREADS-1:0] rob_used_q;
  lq_ptr_t    [NUM_THREADS-1:0] lq_tail_q;
  lq_ptr_t    [NUM_THREADS-1:0] lq_head_q;
  lq_count_t  [NUM_THREADS-1:0] lq_used_q;
  sq_ptr_t    [NUM_THREADS-1:0] sq_tail_q;
  sq_ptr_t    [NUM_THREADS-1:0] sq_commit_q;  // committed, not yet drained
  sq_ptr_t    [NUM_THREADS-1:0] sq_head_q;
  sq_count_t  [NUM_THREADS-1:0] sq_used_q;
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
  reg_count_t [NUM_THREADS-1:0] int_alloc_d;
  reg_count_t [NUM_THREADS-1:0] int_commit_d;
  reg_count_t [NUM_THREADS-1:0] int_inflight_d;
  reg_count_t [NUM_THREADS-1:0] fp_alloc_d;
  reg_count_t [NUM_THREADS-1:0] fp_commit_d;
  reg_count_t [NUM_THREADS-1:0] fp_inflight_d;
  rob_count_t [NUM_THREADS-1:0] rob_used_early;
  lq_count_t  [NUM_THREADS-1:0] lq_used_early;
  sq_count_t  [NUM_THREADS-1:0] sq_used_early;
  reg_count_t [NUM_THREADS-1:0] int_inflight_early;
  reg_count_t [NUM_THREADS-1:0] fp_inflight_early;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      alloc_state_t restore;
      rob_ptr_t     rob_base;
      lq_ptr_t      lq_base;
      sq_ptr_t      sq_base;
      restore = ckpt.restore_state[t];
      rob_base = rob_ptr_t'(cfg.part.rob_base[t]);
      lq_base = lq_ptr_t'(cfg.part.lq_base[t]);
      sq_base = sq_ptr_t'(cfg.part.sq_base[t]);

      // Commits and drains
      int_commit_d[t] = int_commit_q[t] + reg_count_t'(commit_int_q[t]);
      fp_commit_d[t] = fp_commit_q[t] + reg_count_t'(commit_fp_q[t]);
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
          id_calc_t'(commit_rob_q[t])
        ));
        lq_head_d[t] = lq_ptr_t'(id_advance(
          id_calc_t'(lq_head_q[t]),
          LQ_IDX_W,
          id_calc_t'(cfg.part.lq_size),
          id_calc_t'(cfg.part.lq_end[t]),
          id_calc_t'(commit_lq_q[t])
        ));
        sq_commit_d[t] = sq_ptr_t'(id_advance(
          id_calc_t'(sq_commit_q[t]),
          SQ_IDX_W,
          id_calc_t'(cfg.part.sq_size),
          id_calc_t'(cfg.part.sq_end[t]),
          id_calc_t'(commit_sq_q[t])
        ));
        sq_head_d[t] = sq_ptr_t'(id_advance(
          id_calc_t'(sq_head_q[t]),
          SQ_IDX_W,
          id_calc_t'(cfg.part.sq_size),
          id_calc_t'(cfg.part.sq_end[t]),
          id_calc_t'(drain_sq_q[t])
        ));
      end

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
                            - reg_count_t'(commit_int_q[t]);
        fp_inflight_d[t] = fp_inflight_q[t] + reg_count_t'(grant_fp[t])
                           - reg_count_t'(commit_fp_q[t]);
      end else if (flush.kill[t].valid && ckpt.restore_valid[t]) begin
        rob_tail_d[t] = restore.rob_tail;
        lq_tail_d[t] = restore.lq_tail;
        sq_tail_d[t] = restore.sq_tail;
        rob_used_d[t] = rob_count_t'(id_distance(
          id_calc_t'(rob_head_d[t]),
          id_calc_t'(restore.rob_tail),
          ROB_IDX_W,
          id_calc_t'(cfg.part.rob_size)
        ));
        lq_used_d[t] = lq_count_t'(id_distance(
          id_calc_t'(lq_head_d[t]),
          id_calc_t'(restore.lq_tail),
          LQ_IDX_W,
          id_calc_t'(cfg.part.lq_size)
        ));
        sq_used_d[t] = sq_count_t'(id_distance(
          id_calc_t'(sq_head_d[t]),
          id_calc_t'(restore.sq_tail),
          SQ_IDX_W,
          id_calc_t'(cfg.part.sq_size)
        ));
        int_alloc_d[t] = restore.int_alloc;
        fp_alloc_d[t] = restore.fp_alloc;
        int_inflight_d[t] = restore.int_alloc - int_commit_d[t];
        fp_inflight_d[t] = restore.fp_alloc - fp_commit_d[t];
      end else if (flush.kill[t].valid) begin
        rob_tail_d[t] = rob_head_d[t];
        lq_tail_d[t] = lq_head_d[t];
        sq_tail_d[t] = sq_commit_d[t];
        rob_used_d[t] = '0;
        lq_used_d[t] = '0;
        sq_used_d[t] = sq_count_t'(id_distance(
          id_calc_t'(sq_head_d[t]),
          id_calc_t'(sq_commit_d[t]),
          SQ_IDX_W,
          id_calc_t'(cfg.part.sq_size)
        ));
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
        rob_used_d[t] = rob_used_q[t] + rob_count_t'(grant_rob[t]) - rob_count_t'(commit_rob_q[t]);
        lq_used_d[t] = lq_used_q[t] + lq_count_t'(grant_lq[t]) - lq_count_t'(commit_lq_q[t]);
        sq_used_d[t] = sq_used_q[t] + sq_count_t'(grant_sq[t]) - sq_count_t'(drain_sq_q[t]);
        int_alloc_d[t] = int_alloc_q[t] + reg_count_t'(grant_int[t]);
        fp_alloc_d[t] = fp_alloc_q[t] + reg_count_t'(grant_fp[t]);
        int_inflight_d[t] = int_inflight_q[t] + reg_count_t'(grant_int[t])
                            - reg_count_t'(commit_int_q[t]);
        fp_inflight_d[t] = fp_inflight_q[t] + reg_count_t'(grant_fp[t])
                           - reg_count_t'(commit_fp_q[t]);
      end

      // Early counts
      // These never read the checkpoint. A thread in its restore cycle shows
      // its counts advanced as if it had not been killed.
      if (fresh_q) begin
        rob_used_early[t] = '0;
        lq_used_early[t]  = '0;
        sq_used_early[t]  = '0;
      end else if (flush.kill[t].valid && !ckpt.restore_valid[t]) begin
        rob_used_early[t] = '0;
        lq_used_early[t] = '0;
        sq_used_early[t] = sq_count_t'(id_distance(
          id_calc_t'(sq_head_d[t]),
          id_calc_t'(sq_commit_d[t]),
          SQ_IDX_W,
          id_calc_t'(cfg.part.sq_size)
        ));
      end else begin
        rob_used_early[t] = rob_used_q[t] + rob_count_t'(grant_rob[t])
                            - rob_count_t'(commit_rob_q[t]);
        lq_used_early[t] = lq_used_q[t] + lq_count_t'(grant_lq[t]) - lq_count_t'(commit_lq_q[t]);
        sq_used_early[t] = sq_used_q[t] + sq_count_t'(grant_sq[t]) - sq_count_t'(drain_sq_q[t]);
      end
      if (flush.kill[t].valid && !ckpt.restore_valid[t] && !fresh_q) begin
        int_inflight_early[t] = '0;
        fp_inflight_early[t]  = '0;
      end else begin
        int_inflight_early[t] = int_inflight_q[t] + reg_count_t'(grant_int[t])
                                - reg_count_t'(commit_int_q[t]);
        fp_inflight_early[t] = fp_inflight_q[t] + reg_count_t'(grant_fp[t])
                               - reg_count_t'(commit_fp_q[t]);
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

  // CREDITS
  // Next values, so a thread in its restore cycle already shows the state it
  // is restored to.
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      credit.rob_tail[t] = rob_tail_d[t];
      credit.rob_free[t] = cfg.part.rob_size - rob_used_d[t];
      credit.lq_tail[t] = lq_tail_d[t];
      credit.lq_free[t] = cfg.part.lq_size - lq_used_d[t];
      credit.sq_tail[t] = sq_tail_d[t];
      credit.sq_free[t] = cfg.part.sq_size - sq_used_d[t];
      credit.int_alloc[t] = int_alloc_d[t];
      credit.fp_alloc[t] = fp_alloc_d[t];
      credit.int_inflight[t] = int_inflight_d[t];
      credit.fp_inflight[t] = fp_inflight_d[t];
      credit.rob_free_early[t] = cfg.part.rob_size - rob_used_early[t];
      credit.lq_free_early[t] = cfg.part.lq_size - lq_used_early[t];
      credit.sq_free_early[t] = cfg.part.sq_size - sq_used_early[t];
      credit.int_inflight_early[t] = int_inflight_early[t];
      credit.fp_inflight_early[t] = fp_inflight_early[t];
    end
  end

  // RECOVERY REGAIN
  assign credit.regain_rob = '0;
  assign credit.regain_lq  = '0;
  assign credit.regain_sq  = '0;
  assign credit.regain_int = '0;
  assign credit.regain_fp  = '0;

endmodule
