// Dispatch: allocation counters, ready bits, port binding and queue writes.
module kv_dispatch
  import kv_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    kv_cfg_if.unit cfg,
    kv_flush_if.unit flush,
    kv_ds_if.ds ds_in,
    kv_credit_if.ds credit,
    kv_ckpt_if.ds ckpt,
    kv_commit_if.unit commit,
    kv_wb_if.unit wbus,
    kv_wake_if.sink wake,
    kv_iq_if.ds iq_a,
    kv_iq_if.ds iq_b,
    kv_iq_if.ds iq_mem,
    kv_iq_if.ds iq_fp
);

  assign credit.rob_tail = '0;
  assign credit.rob_free = '0;
  assign credit.lq_tail = '0;
  assign credit.lq_free = '0;
  assign credit.sq_tail = '0;
  assign credit.sq_free = '0;
  assign credit.int_inflight = '0;
  assign credit.fp_inflight = '0;
  assign credit.int_alloc = '0;
  assign credit.fp_alloc = '0;
  assign iq_a.wr_valid = '0;
  assign iq_a.wr_entry = '0;
  assign iq_b.wr_valid = '0;
  assign iq_b.wr_entry = '0;
  assign iq_mem.wr_valid = '0;
  assign iq_mem.wr_entry = '0;
  assign iq_fp.wr_valid = '0;
  assign iq_fp.wr_entry = '0;

endmodule
