// Assertions bound to kv_fp_sched.
module kv_fp_sched_chk
  import kv_pkg::*;
#(
    parameter int unsigned ENTRIES = 32
) (
    input logic                                       clk,
    input logic                                       rst_n,
    input kill_t    [NUM_THREADS-1:0]                 kill,
    input shadow_t                                    cancel_mask,
    input wakeup_t  [   NUM_WAKE-1:0]                 wake,
    input sel_uop_t [            1:0]                 sel_uop,
    input logic     [NUM_THREADS-1:0][IQ_COUNT_W-1:0] occ,
    input logic     [ IQ_COUNT_W-1:0]                 free_count,
    input logic     [            1:0][IQ_COUNT_W-1:0] port_occ,
    input logic     [            1:0][   ENTRIES-1:0] grant,
    input logic     [    ENTRIES-1:0]                 valid_q,
    input logic     [    ENTRIES-1:0]                 issued_q,
    input logic     [    ENTRIES-1:0]                 all_ready,
    input logic     [    ENTRIES-1:0]                 killed,
    input logic     [    ENTRIES-1:0]                 cancel_hit,
    input tid_t     [    ENTRIES-1:0]                 tid_q,
    input logic     [            1:0][   ENTRIES-1:0] bound_q,
    input logic     [    ENTRIES-1:0]                 late_q,
    input logic                                       divider_busy_q,
    input wakeup_t  [            1:0]                 now_wake,
    input wakeup_t  [            1:0]                 line_wake
);

  // COMMON QUEUE CHECKS
  kv_int_sched_chk #(
      .ENTRIES(ENTRIES)
  ) u_queue_chk (
      .clk           (clk),
      .rst_n         (rst_n),
      .kill          (kill),
      .cancel_mask   (cancel_mask),
      .wake          (wake),
      .sel_uop       (sel_uop),
      .occ           (occ),
      .free_count    (free_count),
      .port_occ      (port_occ),
      .grant         (grant),
      .valid_q       (valid_q),
      .issued_q      (issued_q),
      .all_ready     (all_ready),
      .killed        (killed),
      .cancel_hit    (cancel_hit),
      .tid_q         (tid_q),
      .bound_q       (bound_q),
      .late_q        (late_q),
      .divider_busy_q(divider_busy_q),
      .now_wake      (now_wake),
      .line_wake     (line_wake)
  );

  // THIRD OPERAND PORT
  a_one_three_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(sel_uop[0].valid && sel_uop[0].src3_valid && sel_uop[1].valid && sel_uop[1].src3_valid));

endmodule

bind kv_fp_sched kv_fp_sched_chk #(
    .ENTRIES(kv_pkg::FP_IQ_ENTRIES)
) u_kv_fp_sched_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .kill          (flush.kill),
    .cancel_mask   (wake.cancel_mask),
    .wake          (wake.wake),
    .sel_uop       (sel.uop),
    .occ           (iq.occ),
    .free_count    (iq.free_count),
    .port_occ      (iq.port_occ),
    .grant         (u_core.grant),
    .valid_q       (u_core.valid_q),
    .issued_q      (u_core.issued_q),
    .all_ready     (u_core.all_ready),
    .killed        (u_core.killed),
    .cancel_hit    (u_core.cancel_hit),
    .tid_q         (u_core.tid_q),
    .bound_q       (u_core.bound_q),
    .late_q        (u_core.late_q),
    .divider_busy_q(u_core.divider_busy_q),
    .now_wake      (u_core.now_wake),
    .line_wake     (u_core.line_wake)
);
