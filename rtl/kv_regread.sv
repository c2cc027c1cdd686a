// Register read: read-port mapping, register files, bypass and issue-port drive.
module kv_regread
  import kv_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    kv_flush_if.unit flush,
    kv_sel_if.rr sel_a,
    kv_sel_if.rr sel_b,
    kv_sel_if.rr sel_mem,
    kv_sel_if.rr sel_fp,
    kv_wb_if.unit wbus,
    kv_wake_if.sink wake,
    output wakeup_t [1:0] wake_late,
    output issue_t [NUM_ISSUE_PORTS-1:0] iss,
    kv_perf_if.rr perf
);

  assign wake_late = '0;
  assign iss = '0;
  assign perf.issued = '0;
  assign perf.issued_tid = '0;

endmodule
