// Rename map pipeline: RN1 lookup and RN2 bypass and map write.
module kv_rename
  import kv_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    kv_flush_if.unit flush,
    kv_ts_if.rn ts_in,
    kv_fl_if.rn int_fl,
    kv_fl_if.rn fp_fl,
    kv_ckpt_if.rn ckpt,
    kv_map_if.map map,
    kv_ds_if.rn ds_out
);

  assign int_fl.pop_count = '0;
  assign int_fl.pop_tid = '0;
  assign int_fl.pop_rob = '0;
  assign fp_fl.pop_count = '0;
  assign fp_fl.pop_tid = '0;
  assign fp_fl.pop_rob = '0;
  assign ckpt.snap_valid = '0;
  assign ckpt.snap_id = '0;
  assign ckpt.snap_tid = '0;
  assign map.int_valid = '0;
  assign map.int_owner = '0;
  assign map.fp_valid = '0;
  assign map.fp_owner = '0;
  assign ds_out.slot = '0;

endmodule
