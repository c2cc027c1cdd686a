// Assertions bound to kv_rename.
module kv_rename_chk
  import kv_pkg::*;
(
    input logic                                   clk,
    input logic                                   rst_n,
    input kill_t    [            NUM_THREADS-1:0] kill,
    input ts_slot_t [                  WIDTH-1:0] ts_slot,
    input logic     [$clog2(PREPICK_DEPTH+1)-1:0] int_prepick_count,
    input logic     [$clog2(PREPICK_DEPTH+1)-1:0] fp_prepick_count,
    input logic     [                 TAKE_W-1:0] int_pop_count,
    input logic     [                 TAKE_W-1:0] fp_pop_count,
    input tid_t     [                  WIDTH-1:0] int_pop_tid,
    input tid_t     [                  WIDTH-1:0] fp_pop_tid,
    input logic     [                        1:0] snap_valid,
    input tid_t     [                        1:0] snap_tid,
    input logic     [                  WIDTH-1:0] int_set_valid,
    input areg_t    [                  WIDTH-1:0] set_areg,
    input rn_slot_t [                  WIDTH-1:0] ds_slot
);

  // GROUP FROM THREAD SELECT
  logic [WIDTH-1:0] ts_ckpt;
  logic [WIDTH-1:0] ts_int_src3;
  tmask_t ts_threads;

  always_comb begin
    ts_threads = '0;
    for (int i = 0; i < WIDTH; i++) begin
      ts_ckpt[i] = ts_slot[i].valid && ts_slot[i].ckpt_valid;
      ts_int_src3[i] = ts_slot[i].valid && ts_slot[i].uop.src3.valid
          && !ts_slot[i].uop.exc_valid && (ts_slot[i].uop.uclass != UC_NONE)
          && (ts_slot[i].uop.src3.rclass == RC_INT);
      if (ts_slot[i].valid) begin
        ts_threads[ts_slot[i].tid] = 1'b1;
      end
    end
  end

  a_ts_two_checkpoints :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(ts_ckpt) <= 2);

  // The integer CAM has no third-source port.
  a_ts_no_int_src3 :
  assert property (@(posedge clk) disable iff (!rst_n) ts_int_src3 == '0);

  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_thread
    a_ts_idle_after_restore :
    assert property (@(posedge clk) disable iff (!rst_n) kill[t].valid |=> !ts_threads[t]);
  end

  // TAG TAKE
  a_int_take_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      int_pop_count <= TAKE_W'(WIDTH) && 32'(int_pop_count) <= 32'(int_prepick_count));

  a_fp_take_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      fp_pop_count <= TAKE_W'(WIDTH) && 32'(fp_pop_count) <= 32'(fp_prepick_count));

  for (genvar k = 0; k < WIDTH; k++) begin : g_take
    a_int_take_live_thread :
    assert property (@(posedge clk) disable iff (!rst_n)
        (int_pop_count > TAKE_W'(k)) |-> !kill[int_pop_tid[k]].valid);

    a_fp_take_live_thread :
    assert property (@(posedge clk) disable iff (!rst_n)
        (fp_pop_count > TAKE_W'(k)) |-> !kill[fp_pop_tid[k]].valid);
  end

  // SNAPSHOT COMMANDS
  a_snap_packed :
  assert property (@(posedge clk) disable iff (!rst_n) snap_valid[1] |-> snap_valid[0]);

  for (genvar p = 0; p < 2; p++) begin : g_snap
    a_snap_live_thread :
    assert property (@(posedge clk) disable iff (!rst_n)
        snap_valid[p] |-> !kill[snap_tid[p]].valid);
  end

  // MAP WRITE AND DISPATCH
  for (genvar i = 0; i < WIDTH; i++) begin : g_slot
    a_no_x0_write :
    assert property (@(posedge clk) disable iff (!rst_n) int_set_valid[i] |-> (set_areg[i] != '0));

    a_ds_new_tag :
    assert property (@(posedge clk) disable iff (!rst_n)
        ds_slot[i].valid && ds_slot[i].uop.dst.valid |-> (ds_slot[i].pdst != ds_slot[i].pdst_old));

    a_ds_no_x0_dst :
    assert property (@(posedge clk) disable iff (!rst_n)
        ds_slot[i].valid && ds_slot[i].uop.dst.valid && (ds_slot[i].uop.dst.rclass == RC_INT)
        |-> (ds_slot[i].uop.dst.areg != '0));
  end

  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {int_pop_count, fp_pop_count, snap_valid, int_set_valid}
  ));

  a_ds_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        ds_slot[0].valid,
        ds_slot[1].valid,
        ds_slot[2].valid,
        ds_slot[3].valid,
        ds_slot[4].valid,
        ds_slot[5].valid
      }
  ));

endmodule

bind kv_rename kv_rename_chk u_kv_rename_chk (
    .clk(clk),
    .rst_n(rst_n),
    .kill(flush.kill),
    .ts_slot(ts_in.slot),
    .int_prepick_count(int_fl.prepick_count),
    .fp_prepick_count(fp_fl.prepick_count),
    .int_pop_count(int_take),
    .fp_pop_count(fp_take),
    .int_pop_tid(int_pop_tid),
    .fp_pop_tid(fp_pop_tid),
    .snap_valid(ckpt.snap_valid),
    .snap_tid(ckpt.snap_tid),
    .int_set_valid(int_set_valid),
    .set_areg(set_areg),
    .ds_slot(ds_slot)
);
