// Assertions bound to kv_dispatch.
module kv_dispatch_chk
  import kv_pkg::*;
(
    input logic                                     clk,
    input logic                                     rst_n,
    input mode_e                                    mode,
    input kill_t [NUM_THREADS-1:0]                  kill,
    input logic  [NUM_THREADS-1:0][ROB_COUNT_W-1:0] rob_free,
    input logic  [NUM_THREADS-1:0][    LQ_ID_W-1:0] lq_free,
    input logic  [NUM_THREADS-1:0][    SQ_ID_W-1:0] sq_free,
    input logic  [NUM_THREADS-1:0][   PCOUNT_W-1:0] int_inflight,
    input logic  [NUM_THREADS-1:0][   PCOUNT_W-1:0] fp_inflight,
    input logic  [NUM_THREADS-1:0][     TAKE_W-1:0] grant_rob,
    input logic  [NUM_THREADS-1:0][     TAKE_W-1:0] grant_lq,
    input logic  [NUM_THREADS-1:0][     TAKE_W-1:0] grant_sq,
    input logic  [NUM_THREADS-1:0][     TAKE_W-1:0] regain_rob,
    input logic  [NUM_THREADS-1:0][     TAKE_W-1:0] regain_lq,
    input logic  [NUM_THREADS-1:0][     TAKE_W-1:0] regain_sq,
    input logic  [NUM_THREADS-1:0][     TAKE_W-1:0] regain_int,
    input logic  [NUM_THREADS-1:0][     TAKE_W-1:0] regain_fp,
    input logic  [NUM_THREADS-1:0][     TAKE_W-1:0] commit_count,
    input logic  [NUM_THREADS-1:0][     TAKE_W-1:0] commit_int,
    input logic  [NUM_THREADS-1:0][     TAKE_W-1:0] commit_fp,
    input logic  [NUM_THREADS-1:0][     TAKE_W-1:0] commit_loads
);

  function automatic int unsigned queue_size(input int unsigned ids, input mode_e mode_now);
    return ids >> mode_shift(mode_now);
  endfunction

  // COUNTERS
  // A grant arrives in the cycle in which the registered free count holds
  // every earlier grant, so it must fit that count.
  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_thread
    a_rob_overflow :
    assert property (@(posedge clk) disable iff (!rst_n) !$past(
        kill[t].valid
    ) |-> int'(grant_rob[t]) <= int'(rob_free[t]))
    else $error("dispatch: thread %0d reorder buffer overflow", t);

    a_id_overflow :
    assert property (@(posedge clk) disable iff (!rst_n) !$past(
        kill[t].valid
    ) |-> int'(grant_lq[t]) <= int'(lq_free[t]) && int'(grant_sq[t]) <= int'(sq_free[t]))
    else $error("dispatch: thread %0d load or store id overflow", t);

    a_rob_underflow :
    assert property (@(posedge clk) disable iff (!rst_n) int'(rob_free[t]) <= queue_size(
        ROB_ENTRIES, mode
    ) && int'(commit_count[t]) <= queue_size(
        ROB_ENTRIES, mode
    ) - int'(rob_free[t]))
    else $error("dispatch: thread %0d commits more than it holds", t);

    a_lq_underflow :
    assert property (@(posedge clk) disable iff (!rst_n) int'(lq_free[t]) <= queue_size(
        LQ_IDS, mode
    ) && int'(commit_loads[t]) <= queue_size(
        LQ_IDS, mode
    ) - int'(lq_free[t]))
    else $error("dispatch: thread %0d load ids underflow", t);

    a_sq_range :
    assert property (@(posedge clk) disable iff (!rst_n) int'(sq_free[t]) <= queue_size(
        SQ_IDS, mode
    ))
    else $error("dispatch: thread %0d store ids out of range", t);

    a_regain_after_kill :
    assert property (@(posedge clk) disable iff (!rst_n)
      (|{regain_rob[t], regain_lq[t], regain_sq[t], regain_int[t], regain_fp[t]}) |-> $past(
        kill[t].valid
    ))
    else $error("dispatch: thread %0d regain outside the cycle after its recovery", t);

    a_regain_range :
    assert property (@(posedge clk) disable iff (!rst_n)
      int'(regain_rob[t]) <= WIDTH && int'(regain_lq[t]) <= WIDTH && int'(regain_sq[t]) <= WIDTH
      && int'(regain_int[t]) <= WIDTH && int'(regain_fp[t]) <= WIDTH)
    else $error("dispatch: thread %0d regain above the rename width", t);

    a_reg_underflow :
    assert property (@(posedge clk) disable iff (!rst_n)
      int'(int_inflight[t]) <= INT_PREGS && int'(fp_inflight[t]) <= FP_PREGS
      && int'(commit_int[t]) <= int'(int_inflight[t]) && int'(commit_fp[t]) <= int'(fp_inflight[t]))
    else $error("dispatch: thread %0d register counts out of range", t);
  end

endmodule

bind kv_dispatch kv_dispatch_chk u_dispatch_chk (
    .clk(clk),
    .rst_n(rst_n),
    .mode(cfg.mode),
    .kill(flush.kill),
    .rob_free(credit.rob_free),
    .lq_free(credit.lq_free),
    .sq_free(credit.sq_free),
    .int_inflight(credit.int_inflight),
    .fp_inflight(credit.fp_inflight),
    .grant_rob(credit.grant_rob),
    .grant_lq(credit.grant_lq),
    .grant_sq(credit.grant_sq),
    .regain_rob(credit.regain_rob),
    .regain_lq(credit.regain_lq),
    .regain_sq(credit.regain_sq),
    .regain_int(credit.regain_int),
    .regain_fp(credit.regain_fp),
    .commit_count(commit.count),
    .commit_int(commit.int_count),
    .commit_fp(commit.fp_count),
    .commit_loads(commit.load_count)
);
