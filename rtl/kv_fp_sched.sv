// FP scheduler: age-ordered queue with two ports.
module kv_fp_sched
  import kv_pkg::*;
(
    input logic clk,
    input logic rst_n,
    kv_cfg_if.unit cfg,
    kv_flush_if.unit flush,
    kv_iq_if.iq iq,
    kv_wake_if.sink wake,
    kv_wb_if.unit wbus,
    output wakeup_t [1:0] wake_out,
    kv_sel_if.sched sel
);

  // Memory queue outputs, open here
  // verilator lint_off UNUSEDSIGNAL
  logic     [              1:0][        FP_IQ_ENTRIES-1:0] pick_open;
  logic     [              1:0][$clog2(FP_IQ_ENTRIES)-1:0] index_open;
  sel_uop_t [              1:0]                            uop_open;
  logic     [FP_IQ_ENTRIES-1:0][             NUM_SRCS-1:0] read_open;
  // verilator lint_on UNUSEDSIGNAL

  kv_sched_core #(
      .ENTRIES(FP_IQ_ENTRIES),
      .PORT_LO(PORT_FP0),
      .PORT_HI(PORT_FP1),
      .LATE_WB(WB_LATE_FP)
  ) u_core (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
      .iq           (iq),
      .wake         (wake),
      .wbus         (wbus),
      .close_mask   (wake.close_mask),
      .cancel_mask  (wake.cancel_mask),
      .issue_ok     ('1),
      .release_entry('0),
      .retry_entry  ('0),
      .wake_out     (wake_out),
      .pick_out     (pick_open),
      .issue_index  (index_open),
      .issue_uop    (uop_open),
      .int_read     (read_open),
      .sel          (sel)
  );

endmodule
