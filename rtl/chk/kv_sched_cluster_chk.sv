// Assertions bound to kv_sched_cluster.
module kv_sched_cluster_chk
  import kv_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input wakeup_t [   NUM_WAKE-1:0] wake,
    input logic    [WB_LATE_INT-1:0] next_valid,
    input rclass_e [WB_LATE_INT-1:0] next_class,
    input ptag_t   [WB_LATE_INT-1:0] next_tag
);

  // BUS SCHEDULE
  // Register read's schedule is the broadcast of the cycle before, with the
  // kill and cancel of that cycle already applied.
  logic                      reset_seen_q;
  logic    [WB_LATE_INT-1:0] wake_valid_q;
  rclass_e [WB_LATE_INT-1:0] wake_class_q;
  ptag_t   [WB_LATE_INT-1:0] wake_tag_q;

  always_ff @(posedge clk) begin
    reset_seen_q <= !rst_n || reset_seen_q === 1'b1;
    for (int b = 0; b < WB_LATE_INT; b++) begin
      wake_valid_q[b] <= rst_n && wake[b].valid;
      wake_class_q[b] <= wake[b].rclass;
      wake_tag_q[b]   <= wake[b].tag;
    end
  end

  for (genvar b = 0; b < WB_LATE_INT; b++) begin : g_bus
    a_next_valid :
    assert property (@(posedge clk) (rst_n && reset_seen_q === 1'b1)
        |-> next_valid[b] == wake_valid_q[b])
    else $error("bus %0d: schedule valid is not the wakeup of the cycle before", b);

    a_next_tag :
    assert property (@(posedge clk) disable iff (!rst_n)
        next_valid[b] |-> next_class[b] == wake_class_q[b] && next_tag[b] == wake_tag_q[b])
    else $error("bus %0d: schedule tag is not the wakeup of the cycle before", b);
  end

endmodule

bind kv_sched_cluster kv_sched_cluster_chk u_kv_sched_cluster_chk (
    .clk(clk),
    .rst_n(rst_n),
    .wake(u_wake_if.wake),
    .next_valid(bypass.next_valid),
    .next_class(bypass.next_class),
    .next_tag(bypass.next_tag)
);
