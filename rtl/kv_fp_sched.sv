// FP scheduler: age-ordered queue with two ports.
module kv_fp_sched
  import kv_pkg::*;
(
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
      .ENTRIES(FP_IQ_ENTRIES),
      .PORT_LO(PORT_FP0),
      .PORT_HI(PORT_FP1),
      .LATE_WB(WB_LATE_FP)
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
