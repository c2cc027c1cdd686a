module tb_sched_idle
  import kv_pkg::*;
(
    kv_cfg_if   cfg,
    kv_flush_if flush,
    kv_wb_if    wbus
);

  // CONFIGURATION
  assign cfg.mode = MODE_SMT4;
  assign cfg.part = mode_partition(cfg.mode);
  assign cfg.active = '1;
  assign cfg.policy = POLICY_RR;
  assign cfg.cap_int_reg = '1;
  assign cfg.cap_fp_reg = '1;
  assign cfg.cap_iq = '1;
  assign cfg.cap_ckpt = '1;
  assign cfg.drain = 1'b0;
  assign cfg.repartition = 1'b0;

  // CHECKPOINTS AND LSU
  assign flush.restore_ckpt = '0;
  assign flush.ckpt = '0;
  assign flush.ckpt_free = '0;
  assign flush.ckpt_free_id = '0;

  assign wbus.ld_status = '0;
  assign wbus.st_done = '0;
  assign wbus.order_viol = '0;
  assign wbus.st_drained = '0;
  assign wbus.miss_pending = '0;

endmodule
