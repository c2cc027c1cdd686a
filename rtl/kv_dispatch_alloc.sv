// Per-thread allocation counters of reorder buffer entries, load and store ids and registers.
module kv_dispatch_alloc
  import kv_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    kv_cfg_if.unit cfg,
    kv_flush_if.unit flush,
    kv_credit_if.ds credit,
    kv_ckpt_if.ds ckpt,
    kv_commit_if.unit commit,
    kv_wb_if.unit wbus
);

  // Pointers are kept as an offset into the thread's queue with a wrap bit
  // above it, so a repartition only has to clear them. Queue sizes need not
  // be powers of two (48 store ids).
  localparam int unsigned CALC_W = 16;

  typedef logic [CALC_W-1:0] calc_t;
  typedef logic [ROB_ID_W-1:0] rob_ptr_t;
  typedef logic [LQ_ID_W-1:0] lq_ptr_t;
  typedef logic [SQ_ID_W-1:0] sq_ptr_t;
  typedef logic [PCOUNT_W-1:0] reg_count_t;

  function automatic calc_t queue_size(input int unsigned ids, input mode_e mode);
    return calc_t'(ids >> mode_shift(mode));
  endfunction

  function automatic calc_t offset_of(input calc_t pointer, input int unsigned idx_w);
    return pointer & ((calc_t'(1) << idx_w) - 1);
  endfunction

  function automatic calc_t pointer_advance(input calc_t pointer, input calc_t count,
                                            input int unsigned idx_w, input int unsigned ids,
                                            input mode_e mode);
    calc_t offset;
    logic  wrap;
    offset = offset_of(pointer, idx_w) + count;
    wrap = pointer[idx_w];
    if (offset >= queue_size(ids, mode)) begin
      offset -= queue_size(ids, mode);
      wrap = !wrap;
    end
    return offset | (calc_t'(wrap) << idx_w);
  endfunction

  function automatic calc_t pointer_free(input calc_t tail, input calc_t head,
                                         input int unsigned idx_w, input int unsigned ids,
                                         input mode_e mode);
    if (tail[idx_w] == head[idx_w]) begin
      return queue_size(ids, mode) - offset_of(tail, idx_w) + offset_of(head, idx_w);
    end
    return offset_of(head, idx_w) - offset_of(tail, idx_w);
  endfunction

  function automatic calc_t pointer_to_id(input calc_t pointer, input tid_t thread,
                                          input int unsigned idx_w, input int unsigned ids,
                                          input mode_e mode);
    return (queue_size(ids, mode) * calc_t'(thread) + offset_of(pointer, idx_w))
           | (calc_t'(pointer[idx_w]) << idx_w);
  endfunction

  function automatic calc_t id_to_pointer(input calc_t id, input tid_t thread,
                                          input int unsigned idx_w, input int unsigned ids,
                                          input mode_e mode);
    return (offset_of(id, idx_w) - queue_size(ids, mode) * calc_t'(thread))
           | (calc_t'(id[idx_w]) << idx_w);
  endfunction

  // COUNTERS
  rob_ptr_t   [NUM_THREADS-1:0] rob_tail_q;
  rob_ptr_t   [NUM_THREADS-1:0] rob_head_q;
  lq_ptr_t    [NUM_THREADS-1:0] lq_tail_q;
  lq_ptr_t    [NUM_THREADS-1:0] lq_head_q;
  sq_ptr_t    [NUM_THREADS-1:0] sq_tail_q;
  sq_ptr_t    [NUM_THREADS-1:0] sq_commit_q;  // committed, not yet drained
  sq_ptr_t    [NUM_THREADS-1:0] sq_head_q;
  reg_count_t [NUM_THREADS-1:0] int_alloc_q;
  reg_count_t [NUM_THREADS-1:0] int_commit_q;
  reg_count_t [NUM_THREADS-1:0] fp_alloc_q;
  reg_count_t [NUM_THREADS-1:0] fp_commit_q;

  rob_ptr_t   [NUM_THREADS-1:0] rob_tail_d;
  rob_ptr_t   [NUM_THREADS-1:0] rob_head_d;
  lq_ptr_t    [NUM_THREADS-1:0] lq_tail_d;
  lq_ptr_t    [NUM_THREADS-1:0] lq_head_d;
  sq_ptr_t    [NUM_THREADS-1:0] sq_tail_d;
  sq_ptr_t    [NUM_THREADS-1:0] sq_commit_d;
  sq_ptr_t    [NUM_THREADS-1:0] sq_head_d;
  reg_count_t [NUM_THREADS-1:0] int_alloc_d;
  reg_count_t [NUM_THREADS-1:0] int_commit_d;
  reg_count_t [NUM_THREADS-1:0] fp_alloc_d;
  reg_count_t [NUM_THREADS-1:0] fp_commit_d;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      alloc_state_t restore;
      restore = ckpt.restore_state[t];

      // Releases
      rob_head_d[t] = rob_ptr_t'(pointer_advance(calc_t'(rob_head_q[t]), calc_t'(commit.count[t]),
                                                 ROB_IDX_W, ROB_ENTRIES, cfg.mode));
      lq_head_d[t] = lq_ptr_t'(pointer_advance(calc_t'(lq_head_q[t]), calc_t'(commit.load_count[t]),
                                               LQ_IDX_W, LQ_IDS, cfg.mode));
      sq_commit_d[t] = sq_ptr_t'(pointer_advance(calc_t'(sq_commit_q[t]),
          calc_t'(commit.store_count[t]), SQ_IDX_W, SQ_IDS, cfg.mode));
      sq_head_d[t] = sq_ptr_t'(pointer_advance(calc_t'(sq_head_q[t]), calc_t'(wbus.st_drained[t]),
                                               SQ_IDX_W, SQ_IDS, cfg.mode));
      int_commit_d[t] = int_commit_q[t] + reg_count_t'(commit.int_count[t]);
      fp_commit_d[t] = fp_commit_q[t] + reg_count_t'(commit.fp_count[t]);

      // Allocation
      if (flush.kill[t].valid && ckpt.restore_valid[t]) begin
        rob_tail_d[t] = rob_ptr_t'(id_to_pointer(calc_t'(restore.rob_tail), tid_t'(t), ROB_IDX_W,
                                                 ROB_ENTRIES, cfg.mode));
        lq_tail_d[t] = lq_ptr_t'(id_to_pointer(calc_t'(restore.lq_tail), tid_t'(t), LQ_IDX_W, LQ_IDS,
                                               cfg.mode));
        sq_tail_d[t] = sq_ptr_t'(id_to_pointer(calc_t'(restore.sq_tail), tid_t'(t), SQ_IDX_W, SQ_IDS,
                                               cfg.mode));
        int_alloc_d[t] = restore.int_alloc;
        fp_alloc_d[t] = restore.fp_alloc;
      end else if (flush.kill[t].valid) begin
        rob_tail_d[t] = rob_head_d[t];
        lq_tail_d[t] = lq_head_d[t];
        sq_tail_d[t] = sq_commit_d[t];
        int_alloc_d[t] = int_commit_d[t];
        fp_alloc_d[t] = fp_commit_d[t];
      end else begin
        rob_tail_d[t] = rob_ptr_t'(pointer_advance(calc_t'(rob_tail_q[t]), calc_t'(credit.grant_rob[t]),
                                                   ROB_IDX_W, ROB_ENTRIES, cfg.mode));
        lq_tail_d[t] = lq_ptr_t'(pointer_advance(calc_t'(lq_tail_q[t]), calc_t'(credit.grant_lq[t]),
                                                 LQ_IDX_W, LQ_IDS, cfg.mode));
        sq_tail_d[t] = sq_ptr_t'(pointer_advance(calc_t'(sq_tail_q[t]), calc_t'(credit.grant_sq[t]),
                                                 SQ_IDX_W, SQ_IDS, cfg.mode));
        int_alloc_d[t] = int_alloc_q[t] + reg_count_t'(credit.grant_int[t]);
        fp_alloc_d[t] = fp_alloc_q[t] + reg_count_t'(credit.grant_fp[t]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || cfg.repartition) begin
      rob_tail_q <= '0;
      rob_head_q <= '0;
      lq_tail_q <= '0;
      lq_head_q <= '0;
      sq_tail_q <= '0;
      sq_commit_q <= '0;
      sq_head_q <= '0;
    end else begin
      rob_tail_q <= rob_tail_d;
      rob_head_q <= rob_head_d;
      lq_tail_q <= lq_tail_d;
      lq_head_q <= lq_head_d;
      sq_tail_q <= sq_tail_d;
      sq_commit_q <= sq_commit_d;
      sq_head_q <= sq_head_d;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      int_alloc_q <= '0;
      int_commit_q <= '0;
      fp_alloc_q <= '0;
      fp_commit_q <= '0;
    end else begin
      int_alloc_q <= int_alloc_d;
      int_commit_q <= int_commit_d;
      fp_alloc_q <= fp_alloc_d;
      fp_commit_q <= fp_commit_d;
    end
  end

  // CREDITS
  // A thread in its restore cycle shows the state it is restored to.
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      rob_ptr_t   rob_tail;
      lq_ptr_t    lq_tail;
      sq_ptr_t    sq_tail;
      reg_count_t int_alloc;
      reg_count_t fp_alloc;
      if (flush.kill[t].valid) begin
        rob_tail = rob_tail_d[t];
        lq_tail = lq_tail_d[t];
        sq_tail = sq_tail_d[t];
        int_alloc = int_alloc_d[t];
        fp_alloc = fp_alloc_d[t];
      end else begin
        rob_tail = rob_tail_q[t];
        lq_tail = lq_tail_q[t];
        sq_tail = sq_tail_q[t];
        int_alloc = int_alloc_q[t];
        fp_alloc = fp_alloc_q[t];
      end
      credit.rob_tail[t] = rob_id_t'(pointer_to_id(calc_t'(rob_tail), tid_t'(t), ROB_IDX_W, ROB_ENTRIES,
                                                     cfg.mode));
      credit.rob_free[t] = ROB_COUNT_W'(pointer_free(calc_t'(rob_tail), calc_t'(rob_head_q[t]),
                                                     ROB_IDX_W, ROB_ENTRIES, cfg.mode));
      credit.lq_tail[t] = lq_id_t'(pointer_to_id(calc_t'(lq_tail), tid_t'(t), LQ_IDX_W, LQ_IDS, cfg.mode));
      credit.lq_free[t] = LQ_ID_W'(pointer_free(calc_t'(lq_tail), calc_t'(lq_head_q[t]),
                                                LQ_IDX_W, LQ_IDS, cfg.mode));
      credit.sq_tail[t] = sq_id_t'(pointer_to_id(calc_t'(sq_tail), tid_t'(t), SQ_IDX_W, SQ_IDS, cfg.mode));
      credit.sq_free[t] = SQ_ID_W'(pointer_free(calc_t'(sq_tail), calc_t'(sq_head_q[t]),
                                                SQ_IDX_W, SQ_IDS, cfg.mode));
      credit.int_alloc[t] = int_alloc;
      credit.fp_alloc[t] = fp_alloc;
      credit.int_inflight[t] = int_alloc - int_commit_q[t];
      credit.fp_inflight[t] = fp_alloc - fp_commit_q[t];
    end
  end

endmodule
