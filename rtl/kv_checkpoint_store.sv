// Checkpoint store: valid-vector snapshots and the committed vector.
module kv_checkpoint_store
  import kv_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    kv_cfg_if.unit cfg,
    kv_flush_if.unit flush,
    kv_ckpt_if.store ckpt,
    kv_map_if.store map,
    kv_commit_if.unit commit
);

  assign ckpt.free_id = '0;
  assign ckpt.free_count = '0;
  assign ckpt.used = '0;
  assign ckpt.restore_valid = '0;
  assign ckpt.restore_state = '0;
  assign map.int_restore_mask = '0;
  assign map.int_restore_value = '0;
  assign map.fp_restore_mask = '0;
  assign map.fp_restore_value = '0;

endmodule
