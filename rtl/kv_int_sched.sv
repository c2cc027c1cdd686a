// Integer scheduler: age-ordered queue with two ports.
module kv_int_sched
  import kv_pkg::*;
#(
    parameter int unsigned QUEUE = kv_pkg::IQ_A
) (
    input  logic clk,
    input  logic rst_n,
    kv_cfg_if.unit cfg,
    kv_flush_if.unit flush,
    kv_iq_if.iq iq,
    kv_wake_if.sink wake,
    kv_wb_if.unit wbus,
    output wakeup_t [1:0] wake_out,
    kv_sel_if.sched sel
);

  kv_sched_core #(
      .ENTRIES(INT_IQ_ENTRIES),
      .PORT_LO((QUEUE == IQ_A) ? PORT_ALU0 : PORT_ALU2),
      .PORT_HI((QUEUE == IQ_A) ? PORT_MUL : PORT_DIV),
      .LATE_WB(WB_LATE_INT)
  ) u_core (
      .clk     (clk),
      .rst_n   (rst_n),
      .flush   (flush),
      .iq      (iq),
      .wake    (wake),
      .wbus    (wbus),
      .wake_out(wake_out),
      .sel     (sel)
  );

endmodule
