// Flush and trap controller.
module kv_flush_ctrl
  import kv_pkg::*;
(
    input logic clk,
    input logic rst_n,
    kv_cfg_if.unit cfg,
    kv_wb_if.unit wbus,
    kv_commit_if.unit commit,
    input logic [NUM_THREADS-1:0][XLEN-1:0] trap_vector,
    input tmask_t irq,
    kv_flush_if.ctrl flush,
    output redirect_t [NUM_THREADS-1:0] redirect,
    output trap_t [NUM_THREADS-1:0] trap
);

  // DECISION REGISTERS
  kill_t     [     NUM_THREADS-1:0] kill_q;
  logic      [     NUM_THREADS-1:0] restore_q;
  ckpt_id_t  [     NUM_THREADS-1:0] ckpt_q;
  redirect_t [     NUM_THREADS-1:0] redirect_q;
  trap_t     [     NUM_THREADS-1:0] trap_q;
  logic      [NUM_BRANCH_PORTS-1:0] free_q;
  ckpt_id_t  [NUM_BRANCH_PORTS-1:0] free_id_q;

  // BRANCH RESOLUTIONS
  wb_t       [NUM_BRANCH_PORTS-1:0] resolution;
  logic      [NUM_BRANCH_PORTS-1:0] resolution_live;  // not in a range killed this cycle
  logic      [NUM_BRANCH_PORTS-1:0] mispredict;
  logic      [NUM_BRANCH_PORTS-1:0] correct;

  assign resolution[0] = wbus.wb[WB_P0];
  assign resolution[1] = wbus.wb[WB_P2];

  // The kill being broadcast filters this cycle's resolutions, because they
  // may have left the branch unit before it saw the kill. Every thread's kill
  // is compared and the thread id only selects the result.
  always_comb begin
    for (int i = 0; i < NUM_BRANCH_PORTS; i++) begin
      logic killed;
      killed = 1'b0;
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (resolution[i].tid == tid_t'(t) && is_killed(kill_q[t], resolution[i].rob)) begin
          killed = 1'b1;
        end
      end
      resolution_live[i] = resolution[i].valid && resolution[i].br_valid
                           && cfg.active[resolution[i].tid] && !killed;
      mispredict[i] = resolution_live[i] && resolution[i].br_mispredict;
      correct[i] = resolution_live[i] && !resolution[i].br_mispredict && resolution[i].ckpt_valid;
    end
  end

  // OLDEST EVENT PER THREAD
  // The two resolutions are compared with each other straight from the
  // buses, beside the kill filter, so neither the pick of the older
  // mispredict nor the checkpoint free waits for a compare after a pick.
  logic                   same_thread;
  logic                   first_younger;  // port 0's branch is younger than port 1's
  logic                   second_younger;
  logic [NUM_THREADS-1:0] head_irq;  // interrupt taken
  logic [NUM_THREADS-1:0] head_event;
  logic [NUM_THREADS-1:0] branch_event;
  wb_t  [NUM_THREADS-1:0] oldest_branch;

  assign same_thread    = resolution[0].tid == resolution[1].tid;
  assign first_younger  = rob_younger(resolution[0].rob, resolution[1].rob);
  assign second_younger = rob_younger(resolution[1].rob, resolution[0].rob);

  // A thread in its restore cycle has no head event. Its head is the
  // recovery point of that restore, and the reorder buffer reports the
  // head unmasked. The reorder buffer offers an interrupt at the head
  // (head_irq), and it is taken here when the thread's irq is high.
  // The pick between the two branches of a thread ignores the kill filter.
  // A resolution removed by the kill is younger than every one of its thread
  // that survives it, so the age compare alone already passes it over.
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      logic [NUM_BRANCH_PORTS-1:0] hit;
      logic [NUM_BRANCH_PORTS-1:0] claim;  // before the kill filter
      for (int i = 0; i < NUM_BRANCH_PORTS; i++) begin
        hit[i] = mispredict[i] && resolution[i].tid == tid_t'(t);
        claim[i] = resolution[i].valid && resolution[i].br_valid && resolution[i].br_mispredict
                   && resolution[i].tid == tid_t'(t);
      end
      head_irq[t] = commit.head_irq[t] && irq[t];
      head_event[t] = cfg.active[t] && !kill_q[t].valid
                      && (commit.head_exc[t] || commit.head_refetch[t] || head_irq[t]);
      branch_event[t] = |hit;
      if (claim[1] && (!claim[0] || first_younger)) begin
        oldest_branch[t] = resolution[1];
      end else begin
        oldest_branch[t] = resolution[0];
      end
    end
  end

  // NEXT BROADCAST
  // The reorder buffer loads its restore register by the same rule to hold
  // the thread's commit in the restore cycle, so a change to the valid of
  // the kill must be made there too.
  kill_t     [NUM_THREADS-1:0] kill_d;
  logic      [NUM_THREADS-1:0] restore_d;
  ckpt_id_t  [NUM_THREADS-1:0] ckpt_d;
  redirect_t [NUM_THREADS-1:0] redirect_d;
  trap_t     [NUM_THREADS-1:0] trap_d;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      kill_d[t] = '0;
      restore_d[t] = 1'b0;
      ckpt_d[t] = '0;
      redirect_d[t] = '0;
      trap_d[t] = '0;

      if (head_event[t]) begin
        kill_d[t].valid = 1'b1;
        kill_d[t].all = 1'b1;
        kill_d[t].rob = commit.head_rob[t];
        redirect_d[t].valid = 1'b1;
        if (commit.head_exc[t]) begin
          redirect_d[t].cause = RD_TRAP;
          redirect_d[t].pc = trap_vector[t];
          trap_d[t].valid = 1'b1;
        end else if (commit.head_refetch[t]) begin
          redirect_d[t].cause = RD_REFETCH;
          redirect_d[t].pc = commit.head_pc[t];
        end else begin
          redirect_d[t].cause = RD_INTERRUPT;
          redirect_d[t].pc = trap_vector[t];
          trap_d[t].valid = 1'b1;
          trap_d[t].is_irq = 1'b1;
        end
        if (trap_d[t].valid) begin
          trap_d[t].cause = commit.head_cause[t];
          trap_d[t].pc = commit.head_pc[t];
          trap_d[t].tval = commit.head_tval[t];
        end
      end else if (branch_event[t]) begin
        kill_d[t].valid = 1'b1;
        kill_d[t].rob = oldest_branch[t].rob;
        restore_d[t] = 1'b1;
        ckpt_d[t] = oldest_branch[t].ckpt;
        redirect_d[t].valid = 1'b1;
        redirect_d[t].cause = RD_MISPREDICT;
        redirect_d[t].pc = oldest_branch[t].br_target;
      end
    end
  end

  // CHECKPOINT FREES
  // A correct resolution in the range of the kill decided this cycle is not
  // freed here, because the restore in the next cycle frees it already. A
  // correct resolution is no mispredict itself, so only a mispredict of the
  // same thread on the other port can kill it.
  logic     [NUM_BRANCH_PORTS-1:0] free_d;
  ckpt_id_t [NUM_BRANCH_PORTS-1:0] free_id_d;
  logic     [NUM_BRANCH_PORTS-1:0] behind_other;  // younger than a mispredict on the other port

  assign behind_other[0] = mispredict[1] && same_thread && first_younger;
  assign behind_other[1] = mispredict[0] && same_thread && second_younger;

  always_comb begin
    for (int i = 0; i < NUM_BRANCH_PORTS; i++) begin
      free_d[i] = correct[i] && !head_event[resolution[i].tid] && !behind_other[i];
      free_id_d[i] = free_d[i] ? resolution[i].ckpt : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      kill_q <= '0;
      restore_q <= '0;
      ckpt_q <= '0;
      redirect_q <= '0;
      trap_q <= '0;
      free_q <= '0;
      free_id_q <= '0;
    end else begin
      kill_q <= kill_d;
      restore_q <= restore_d;
      ckpt_q <= ckpt_d;
      redirect_q <= redirect_d;
      trap_q <= trap_d;
      free_q <= free_d;
      free_id_q <= free_id_d;
    end
  end

  // RESTORE CYCLE OUTPUTS
  assign flush.kill = kill_q;
  assign flush.restore_ckpt = restore_q;
  assign flush.ckpt = ckpt_q;
  assign flush.ckpt_free = free_q;
  assign flush.ckpt_free_id = free_id_q;
  assign redirect = redirect_q;
  assign trap = trap_q;

endmodule
