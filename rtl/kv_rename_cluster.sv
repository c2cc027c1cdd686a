// Rename cluster: thread select, the rename map, both free lists and the checkpoint store.
module kv_rename_cluster
  import kv_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // FRONT END
    input  uop_t [NUM_THREADS-1:0][ WIDTH-1:0] fe_uop,
    input  logic [NUM_THREADS-1:0][TAKE_W-1:0] fe_count,
    output logic [NUM_THREADS-1:0][TAKE_W-1:0] fe_take,

    // ENGINE INTERFACES
    kv_cfg_if.unit cfg,
    kv_flush_if.unit flush,
    kv_wb_if.unit wbus,
    kv_credit_if.ts credit,
    kv_iq_if.ts iq_a,
    kv_iq_if.ts iq_b,
    kv_iq_if.ts iq_mem,
    kv_iq_if.ts iq_fp,
    kv_ckpt_if.state ckpt_state,
    kv_commit_if.unit commit,
    kv_ds_if.rn ds_out,
    kv_perf_if.ts perf
);

  // INTERNAL INTERFACES
  // Dispatch reads the allocation state of each reservation, which leaves
  // on the engine's checkpoint interface. Reservations, snapshots and
  // offers stay on the cluster's own, so they never leave the layout.
  kv_ts_if u_ts_if ();
  kv_fl_if u_int_fl_if ();
  kv_fl_if u_fp_fl_if ();
  kv_map_if u_map_if ();
  kv_ckpt_if u_ckpt_if ();

  assign ckpt_state.alloc_state_valid = u_ckpt_if.alloc_state_valid;
  assign ckpt_state.alloc_state_id    = u_ckpt_if.alloc_state_id;
  assign ckpt_state.alloc_state_tid   = u_ckpt_if.alloc_state_tid;
  assign ckpt_state.alloc_state       = u_ckpt_if.alloc_state;

  // THREAD SELECT
  kv_thread_select u_thread_select (
      .clk     (clk),
      .rst_n   (rst_n),
      .fe_uop  (fe_uop),
      .fe_count(fe_count),
      .fe_take (fe_take),
      .cfg     (cfg),
      .flush   (flush),
      .wbus    (wbus),
      .int_fl  (u_int_fl_if.ts),
      .fp_fl   (u_fp_fl_if.ts),
      .ckpt    (u_ckpt_if.ts),
      .credit  (credit),
      .iq_a    (iq_a),
      .iq_b    (iq_b),
      .iq_mem  (iq_mem),
      .iq_fp   (iq_fp),
      .ts_out  (u_ts_if.ts),
      .perf    (perf)
  );

  // RENAME MAP
  kv_rename u_rename (
      .clk   (clk),
      .rst_n (rst_n),
      .cfg   (cfg),
      .flush (flush),
      .ts_in (u_ts_if.rn),
      .int_fl(u_int_fl_if.rn),
      .fp_fl (u_fp_fl_if.rn),
      .ckpt  (u_ckpt_if.rn),
      .map   (u_map_if.map),
      .ds_out(ds_out)
  );

  // CHECKPOINT STORE
  kv_checkpoint_store u_checkpoint_store (
      .clk   (clk),
      .rst_n (rst_n),
      .cfg   (cfg),
      .flush (flush),
      .ckpt  (u_ckpt_if.store),
      .map   (u_map_if.store),
      .commit(commit)
  );

  // FREE LISTS
  kv_free_list #(
      .RCLASS  (RC_INT),
      .NUM_REGS(INT_PREGS)
  ) u_int_free_list (
      .clk   (clk),
      .rst_n (rst_n),
      .flush (flush),
      .fl    (u_int_fl_if.fl),
      .commit(commit)
  );

  kv_free_list #(
      .RCLASS  (RC_FP),
      .NUM_REGS(FP_PREGS)
  ) u_fp_free_list (
      .clk   (clk),
      .rst_n (rst_n),
      .flush (flush),
      .fl    (u_fp_fl_if.fl),
      .commit(commit)
  );

endmodule
