// Performance counters.
module kv_perf_counters
  import kv_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    kv_cfg_if.unit cfg,
    kv_commit_if.unit commit,
    kv_perf_if.counters perf
);

  assign perf.rd_data = '0;
  assign perf.rd_hit = 1'b0;

endmodule
