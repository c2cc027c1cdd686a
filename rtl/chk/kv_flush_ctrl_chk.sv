// Assertions bound to kv_flush_ctrl.
module kv_flush_ctrl_chk
  import kv_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input tmask_t active,
    input wb_t [NUM_BRANCH_PORTS-1:0] resolution,
    input logic [NUM_THREADS-1:0] head_exc,
    input logic [NUM_THREADS-1:0] head_refetch,
    input logic [NUM_THREADS-1:0] head_irq,
    input rob_id_t [NUM_THREADS-1:0] head_rob,
    input kill_t [NUM_THREADS-1:0] kill,
    input logic [NUM_THREADS-1:0] restore_ckpt,
    input logic [NUM_BRANCH_PORTS-1:0] ckpt_free,
    input ckpt_id_t [NUM_BRANCH_PORTS-1:0] ckpt_free_id,
    input redirect_t [NUM_THREADS-1:0] redirect,
    input trap_t [NUM_THREADS-1:0] trap,
    input kill_t [NUM_THREADS-1:0] kill_d,
    input redirect_t [NUM_THREADS-1:0] redirect_d,
    input trap_t [NUM_THREADS-1:0] trap_d
);

  // RAW EVENTS
  logic [NUM_THREADS-1:0] head_any;
  logic [NUM_THREADS-1:0] mispredict_seen;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      head_any[t] = head_exc[t] || head_refetch[t] || head_irq[t];
      mispredict_seen[t] = 1'b0;
      for (int i = 0; i < NUM_BRANCH_PORTS; i++) begin
        if (resolution[i].valid && resolution[i].br_valid && resolution[i].br_mispredict
            && resolution[i].tid == tid_t'(t)) begin
          mispredict_seen[t] = 1'b1;
        end
      end
    end
  end

  // OLDEST LIVE MISPREDICT
  // The controller picks between two mispredicts of one thread before its
  // kill filter, which relies on a killed resolution being younger than a
  // surviving one. The restore must still name the older live branch.
  logic    [NUM_THREADS-1:0] live_seen;
  rob_id_t [NUM_THREADS-1:0] live_oldest;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      live_seen[t]   = 1'b0;
      live_oldest[t] = '0;
      for (int i = 0; i < NUM_BRANCH_PORTS; i++) begin
        if (resolution[i].valid && resolution[i].br_valid && resolution[i].br_mispredict
            && resolution[i].tid == tid_t'(t) && active[t]
            && !is_killed(
                kill[t], resolution[i].rob
            )) begin
          if (!live_seen[t] || rob_younger(live_oldest[t], resolution[i].rob)) begin
            live_oldest[t] = resolution[i].rob;
          end
          live_seen[t] = 1'b1;
        end
      end
    end
  end

  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_oldest
    a_restore_oldest_live :
    assert property (@(posedge clk) disable iff (!rst_n) restore_ckpt[t] |-> $past(
        live_seen[t]
    ) && kill[t].rob == $past(
        live_oldest[t]
    ))
    else $error("thread %0d restores from a branch that is not its oldest live mispredict", t);
  end

  // BROADCAST
  a_restore_count :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(restore_ckpt) <= 2);

  a_free_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
    &ckpt_free |-> ckpt_free_id[0] != ckpt_free_id[1]);

  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_thread
    a_kill_has_event :
    assert property (@(posedge clk) disable iff (!rst_n) kill[t].valid |-> $past(
        head_any[t] || mispredict_seen[t]
    ));

    a_redirect_has_kill :
    assert property (@(posedge clk) disable iff (!rst_n) redirect[t].valid |-> kill[t].valid);

    a_trap_full_flush :
    assert property (@(posedge clk) disable iff (!rst_n)
      trap[t].valid |-> kill[t].valid && kill[t].all);

    a_restore_partial :
    assert property (@(posedge clk) disable iff (!rst_n)
      restore_ckpt[t] |-> kill[t].valid && !kill[t].all);

    a_full_flush_point :
    assert property (@(posedge clk) disable iff (!rst_n)
      kill[t].valid && kill[t].all |-> kill[t].rob == $past(
        head_rob[t]
    ))
    else $error("full flush of thread %0d does not name its head", t);

    // The kill, redirect and trap leave from the decision flops.
    a_outputs_registered :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) |-> kill[t] == $past(
        kill_d[t]
    ) && redirect[t] == $past(
        redirect_d[t]
    ) && trap[t] == $past(
        trap_d[t]
    ))
    else $error("kill, redirect or trap of thread %0d is not registered", t);

    // Inputs from the reorder buffer
    a_head_active :
    assert property (@(posedge clk) disable iff (!rst_n) head_any[t] |-> active[t]);

    a_head_single :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
        {head_exc[t], head_refetch[t], head_irq[t]}
    ));

    // The reorder buffer reports its head unmasked in a restore cycle, and
    // the controller must not act on it
    a_no_head_in_restore :
    assert property (@(posedge clk) disable iff (!rst_n) kill[t].valid |-> !kill_d[t].all
                     && !trap_d[t].valid);
  end

  // Inputs from the branch units
  for (genvar i = 0; i < NUM_BRANCH_PORTS; i++) begin : g_port
    a_resolution_active :
    assert property (@(posedge clk) disable iff (!rst_n)
      resolution[i].valid && resolution[i].br_valid |-> active[resolution[i].tid]);

    a_mispredict_has_ckpt :
    assert property (@(posedge clk) disable iff (!rst_n)
      resolution[i].valid && resolution[i].br_valid && resolution[i].br_mispredict
      |-> resolution[i].ckpt_valid);
  end

endmodule

bind kv_flush_ctrl kv_flush_ctrl_chk u_kv_flush_ctrl_chk (
    .clk(clk),
    .rst_n(rst_n),
    .active(cfg.active),
    .resolution(resolution),
    .head_exc(commit.head_exc),
    .head_refetch(commit.head_refetch),
    .head_irq(head_irq),
    .head_rob(commit.head_rob),
    .kill(flush.kill),
    .restore_ckpt(flush.restore_ckpt),
    .ckpt_free(flush.ckpt_free),
    .ckpt_free_id(flush.ckpt_free_id),
    .redirect(redirect),
    .trap(trap),
    .kill_d(kill_d),
    .redirect_d(redirect_d),
    .trap_d(trap_d)
);
