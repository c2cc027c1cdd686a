// Assertions bound to kv_replay_ctrl.
module kv_replay_ctrl_chk
  import kv_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input kill_t      [   NUM_THREADS-1:0] kill,
    input ld_status_t [NUM_LOAD_PORTS-1:0] ld_status,
    input logic       [NUM_LOAD_PORTS-1:0] due_valid,
    input tid_t       [NUM_LOAD_PORTS-1:0] due_tid,
    input rob_id_t    [NUM_LOAD_PORTS-1:0] due_rob,
    input wakeup_t    [NUM_LOAD_PORTS-1:0] wake_out,
    input shadow_t                         close_mask,
    input shadow_t                         cancel_mask
);

  for (genvar p = 0; p < NUM_LOAD_PORTS; p++) begin : g_port
    // The LSU answers every load at S+4 and only those, except in the
    // cycle of a kill, which may leave its status for a killed load.
    a_status_due :
    assert property (@(posedge clk) disable iff (!rst_n) due_valid[p] && !is_killed(
        kill[due_tid[p]], due_rob[p]
    ) |-> ld_status[p].valid && ld_status[p].tid == due_tid[p] && ld_status[p].rob == due_rob[p]);
    a_status_expected :
    assert property (@(posedge clk) disable iff (!rst_n) ld_status[p].valid |-> due_valid[p]);

    // A wakeup carries no slot that is being closed or cancelled.
    a_wake_clean :
    assert property (@(posedge clk) disable iff (!rst_n)
      wake_out[p].valid |-> (wake_out[p].shadow & (close_mask | cancel_mask)) == '0);
  end

endmodule

bind kv_replay_ctrl kv_replay_ctrl_chk u_kv_replay_ctrl_chk (
    .clk(clk),
    .rst_n(rst_n),
    .kill(kill),
    .ld_status(ld_status),
    .due_valid({stage_q[1][4].valid, stage_q[0][4].valid}),
    .due_tid({stage_q[1][4].tid, stage_q[0][4].tid}),
    .due_rob({stage_q[1][4].rob, stage_q[0][4].rob}),
    .wake_out(wake_out),
    .close_mask(close_mask),
    .cancel_mask(cancel_mask)
);
