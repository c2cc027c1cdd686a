// Dispatch: allocation counters of the reorder buffer, load and store ids and registers.
module kv_dispatch
  import kv_pkg::*;
(
    input logic clk,
    input logic rst_n,
    kv_cfg_if.unit cfg,
    kv_flush_if.unit flush,
    kv_credit_if.ds credit,
    kv_ckpt_if.ds ckpt,
    kv_commit_if.unit commit,
    kv_wb_if.unit wbus
);

  // ALLOCATION COUNTERS
  kv_dispatch_alloc u_alloc (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .flush(flush),
      .credit(credit),
      .ckpt(ckpt),
      .commit(commit),
      .wbus(wbus)
  );

endmodule
