// Assertions bound to kv_engine.
module kv_engine_chk
  import kv_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input kill_t  [    NUM_THREADS-1:0] kill,
    input issue_t [NUM_ISSUE_PORTS-1:0] iss,
    input tmask_t                       rob_restore,
    input logic   [    NUM_THREADS-1:0][TAKE_W-1:0] fe_take,

    // FREE LISTS
    input logic  [              INT_PREGS-1:0] int_avail,
    input logic  [$clog2(PREPICK_DEPTH+1)-1:0] int_prepick_count,
    input ptag_t [          PREPICK_DEPTH-1:0] int_prepick_tag,
    input logic  [               FP_PREGS-1:0] fp_avail,
    input logic  [$clog2(PREPICK_DEPTH+1)-1:0] fp_prepick_count,
    input ptag_t [          PREPICK_DEPTH-1:0] fp_prepick_tag,

    // MAP
    input logic  [INT_PREGS-1:0] int_valid,
    input tid_t  [INT_PREGS-1:0] int_owner,
    input areg_t [INT_PREGS-1:0] int_name,
    input logic  [ FP_PREGS-1:0] fp_valid,
    input tid_t  [ FP_PREGS-1:0] fp_owner,
    input areg_t [ FP_PREGS-1:0] fp_name,

    // UNCOMMITTED DESTINATIONS
    input logic [NUM_THREADS-1:0][PCOUNT_W-1:0] int_inflight,
    input logic [NUM_THREADS-1:0][PCOUNT_W-1:0] fp_inflight,

    // PER-THREAD STATE FOR FLUSH ISOLATION
    input rn_slot_t [             WIDTH-1:0]             ds_slot,
    input commit_t  [             WIDTH-1:0]             cm,
    input ptag_t    [             WIDTH-1:0]             cm_old_tag,
    input logic     [       NUM_THREADS-1:0][TAKE_W-1:0] cm_count,
    input logic     [         INT_PREGS-1:0]             int_committed,
    input logic     [          FP_PREGS-1:0]             fp_committed,
    input logic     [         INT_PREGS-1:0]             int_busy,
    input tid_t     [         INT_PREGS-1:0]             int_busy_tid,
    input rob_id_t  [         INT_PREGS-1:0]             int_busy_rob,
    input logic     [          FP_PREGS-1:0]             fp_busy,
    input tid_t     [          FP_PREGS-1:0]             fp_busy_tid,
    input rob_id_t  [          FP_PREGS-1:0]             fp_busy_rob,
    input rob_id_t  [       NUM_THREADS-1:0]             rob_head,
    input rob_id_t  [       NUM_THREADS-1:0]             rob_tail,
    input logic     [       CHECKPOINTS-1:0]             ckpt_used,
    input tid_t     [       CHECKPOINTS-1:0]             ckpt_tid,
    input rob_id_t  [       CHECKPOINTS-1:0]             ckpt_rob,
    input logic     [  NUM_BRANCH_PORTS-1:0]             ckpt_free,
    input ckpt_id_t [  NUM_BRANCH_PORTS-1:0]             ckpt_free_id,
    input logic     [                   1:0]             snap_write,
    input ckpt_id_t [                   1:0]             snap_write_id,
    input logic     [INT_PREGS+FP_PREGS-1:0]             snap_mem     [CHECKPOINTS]
);

  localparam int unsigned COUNT_W = PCOUNT_W + 2;

  typedef logic [COUNT_W-1:0] count_t;

  // FREE VECTORS
  logic [INT_PREGS-1:0] int_free;
  logic [ FP_PREGS-1:0] fp_free;

  always_comb begin
    int_free = int_avail;
    fp_free  = fp_avail;
    for (int j = 0; j < PREPICK_DEPTH; j++) begin
      for (int p = 0; p < INT_PREGS; p++) begin
        if (j < int'(int_prepick_count) && int_prepick_tag[j] == ptag_t'(p)) begin
          int_free[p] = 1'b1;
        end
      end
      for (int p = 0; p < FP_PREGS; p++) begin
        if (j < int'(fp_prepick_count) && fp_prepick_tag[j] == ptag_t'(p)) begin
          fp_free[p] = 1'b1;
        end
      end
    end
  end

  // VALID ENTRIES PER NAME
  logic [NUM_THREADS-1:0][ARCH_REGS-1:0] int_seen;
  logic [NUM_THREADS-1:0][ARCH_REGS-1:0] fp_seen;
  logic                                  int_twice;
  logic                                  fp_twice;

  always_comb begin
    int_seen  = '0;
    fp_seen   = '0;
    int_twice = 1'b0;
    fp_twice  = 1'b0;
    for (int p = 0; p < INT_PREGS; p++) begin
      if (int_valid[p]) begin
        int_twice = int_twice || int_seen[int_owner[p]][int_name[p]];
        int_seen[int_owner[p]][int_name[p]] = 1'b1;
      end
    end
    for (int p = 0; p < FP_PREGS; p++) begin
      if (fp_valid[p]) begin
        fp_twice = fp_twice || fp_seen[fp_owner[p]][fp_name[p]];
        fp_seen[fp_owner[p]][fp_name[p]] = 1'b1;
      end
    end
  end

  // COUNTS
  // Dispatch's in-flight counts are registers. They hold every grant before
  // the group in RN1, whose tags are still in the registered free list, and
  // every commit before the one in the commit register, whose old tags are
  // not yet free, so they equal the registers held. The count is not checked
  // in a restore cycle.
  count_t int_free_count;
  count_t fp_free_count;
  count_t int_valid_count;
  count_t fp_valid_count;
  count_t int_held_count;
  count_t fp_held_count;
  logic   restoring;

  always_comb begin
    int_free_count  = '0;
    fp_free_count   = '0;
    int_valid_count = '0;
    fp_valid_count  = '0;
    for (int p = 0; p < INT_PREGS; p++) begin
      int_free_count  = int_free_count + count_t'(int_free[p]);
      int_valid_count = int_valid_count + count_t'(int_valid[p]);
    end
    for (int p = 0; p < FP_PREGS; p++) begin
      fp_free_count  = fp_free_count + count_t'(fp_free[p]);
      fp_valid_count = fp_valid_count + count_t'(fp_valid[p]);
    end
    int_held_count = '0;
    fp_held_count  = '0;
    restoring      = 1'b0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      int_held_count = int_held_count + count_t'(int_inflight[t]);
      fp_held_count  = fp_held_count + count_t'(fp_inflight[t]);
      restoring      = restoring || kill[t].valid;
    end
  end

  // PROPERTIES
  a_int_free_not_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (int_free & int_valid) == '0)
  else $error("engine: an integer register is both free and mapped");

  a_fp_free_not_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (fp_free & fp_valid) == '0)
  else $error("engine: an FP register is both free and mapped");

  a_int_one_entry :
  assert property (@(posedge clk) disable iff (!rst_n) int_seen == '1 && !int_twice)
  else $error("engine: an integer architectural register has no or two valid map entries");

  a_fp_one_entry :
  assert property (@(posedge clk) disable iff (!rst_n) fp_seen == '1 && !fp_twice)
  else $error("engine: an FP architectural register has no or two valid map entries");

  a_int_conserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      restoring || int_free_count + int_valid_count + int_held_count == count_t'(INT_PREGS))
  else
    $error(
        "engine: integer registers free %0d, mapped %0d, awaiting %0d",
        int_free_count,
        int_valid_count,
        int_held_count
    );

  a_fp_conserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      restoring || fp_free_count + fp_valid_count + fp_held_count == count_t'(FP_PREGS))
  else
    $error(
        "engine: FP registers free %0d, mapped %0d, awaiting %0d",
        fp_free_count,
        fp_valid_count,
        fp_held_count
    );

  // FLUSH ISOLATION
  // A cycle with a kill is compared with the next one. Every thread that is
  // not killed may change only through its own rename writes (seen on DS a
  // cycle later), its own commits, its own dispatch and branch resolutions.
  localparam int unsigned SNAP_W = INT_PREGS + FP_PREGS;

  logic                                  last_live_q;
  kill_t   [NUM_THREADS-1:0]             last_kill_q;
  commit_t [      WIDTH-1:0]             last_cm_q;
  ptag_t   [      WIDTH-1:0]             last_cm_old_q;
  logic    [NUM_THREADS-1:0][TAKE_W-1:0] last_cm_count_q;
  logic    [NUM_THREADS-1:0][TAKE_W-1:0] last_ds_count_q;
  logic    [  INT_PREGS-1:0]             last_int_valid_q;
  tid_t    [  INT_PREGS-1:0]             last_int_owner_q;
  areg_t   [  INT_PREGS-1:0]             last_int_name_q;
  logic    [  INT_PREGS-1:0]             last_int_committed_q;
  logic    [  INT_PREGS-1:0]             last_int_busy_q;
  tid_t    [  INT_PREGS-1:0]             last_int_busy_tid_q;
  rob_id_t [  INT_PREGS-1:0]             last_int_busy_rob_q;
  logic    [   FP_PREGS-1:0]             last_fp_valid_q;
  tid_t    [   FP_PREGS-1:0]             last_fp_owner_q;
  areg_t   [   FP_PREGS-1:0]             last_fp_name_q;
  logic    [   FP_PREGS-1:0]             last_fp_committed_q;
  logic    [   FP_PREGS-1:0]             last_fp_busy_q;
  tid_t    [   FP_PREGS-1:0]             last_fp_busy_tid_q;
  rob_id_t [   FP_PREGS-1:0]             last_fp_busy_rob_q;
  rob_id_t [NUM_THREADS-1:0]             last_rob_head_q;
  rob_id_t [NUM_THREADS-1:0]             last_rob_tail_q;
  logic    [CHECKPOINTS-1:0]             last_ckpt_used_q;
  tid_t    [CHECKPOINTS-1:0]             last_ckpt_tid_q;
  rob_id_t [CHECKPOINTS-1:0]             last_ckpt_rob_q;
  logic    [CHECKPOINTS-1:0]             last_ckpt_resolved_q;
  logic    [CHECKPOINTS-1:0]             last_snap_written_q;
  logic    [     SNAP_W-1:0]             last_snap_q          [CHECKPOINTS];

  logic    [NUM_THREADS-1:0][TAKE_W-1:0] ds_count;
  logic    [CHECKPOINTS-1:0]             ckpt_resolved;
  logic    [CHECKPOINTS-1:0]             snap_written;

  always_comb begin
    ds_count = '0;
    for (int i = 0; i < WIDTH; i++) begin
      if (ds_slot[i].valid && !kill[ds_slot[i].tid].valid) begin
        ds_count[ds_slot[i].tid] = ds_count[ds_slot[i].tid] + 1'b1;
      end
    end
    ckpt_resolved = '0;
    snap_written  = '0;
    for (int c = 0; c < CHECKPOINTS; c++) begin
      for (int i = 0; i < NUM_BRANCH_PORTS; i++) begin
        if (ckpt_free[i] && (ckpt_free_id[i] == ckpt_id_t'(c))) begin
          ckpt_resolved[c] = 1'b1;
        end
      end
      for (int k = 0; k < 2; k++) begin
        if (snap_write[k] && (snap_write_id[k] == ckpt_id_t'(c))) begin
          snap_written[c] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    last_live_q <= rst_n;
    last_kill_q <= kill;
    last_cm_q <= cm;
    last_cm_old_q <= cm_old_tag;
    last_cm_count_q <= cm_count;
    last_ds_count_q <= ds_count;
    last_int_valid_q <= int_valid;
    last_int_owner_q <= int_owner;
    last_int_name_q <= int_name;
    last_int_committed_q <= int_committed;
    last_int_busy_q <= int_busy;
    last_int_busy_tid_q <= int_busy_tid;
    last_int_busy_rob_q <= int_busy_rob;
    last_fp_valid_q <= fp_valid;
    last_fp_owner_q <= fp_owner;
    last_fp_name_q <= fp_name;
    last_fp_committed_q <= fp_committed;
    last_fp_busy_q <= fp_busy;
    last_fp_busy_tid_q <= fp_busy_tid;
    last_fp_busy_rob_q <= fp_busy_rob;
    last_rob_head_q <= rob_head;
    last_rob_tail_q <= rob_tail;
    last_ckpt_used_q <= ckpt_used;
    last_ckpt_tid_q <= ckpt_tid;
    last_ckpt_rob_q <= ckpt_rob;
    last_ckpt_resolved_q <= ckpt_resolved;
    last_snap_written_q <= snap_written;
    last_snap_q <= snap_mem;
  end

  // Registers named by last cycle's rename writes (now on DS) and commits
  localparam int unsigned TAGS = 1 << PTAG_W;

  logic [TAGS-1:0] int_renamed;
  logic [TAGS-1:0] fp_renamed;
  logic [TAGS-1:0] int_retired;
  logic [TAGS-1:0] fp_retired;

  always_comb begin
    int_renamed = '0;
    fp_renamed  = '0;
    int_retired = '0;
    fp_retired  = '0;
    for (int i = 0; i < WIDTH; i++) begin
      if (ds_slot[i].valid && ds_slot[i].uop.dst.valid) begin
        if (ds_slot[i].uop.dst.rclass == RC_INT) begin
          int_renamed[ds_slot[i].pdst] = 1'b1;
          int_renamed[ds_slot[i].pdst_old] = 1'b1;
        end else begin
          fp_renamed[ds_slot[i].pdst] = 1'b1;
          fp_renamed[ds_slot[i].pdst_old] = 1'b1;
        end
      end
      if (last_cm_q[i].valid && last_cm_q[i].dst_valid) begin
        if (last_cm_q[i].dst_class == RC_INT) begin
          int_retired[last_cm_q[i].dst_tag] = 1'b1;
          int_retired[last_cm_old_q[i]] = 1'b1;
        end else begin
          fp_retired[last_cm_q[i].dst_tag] = 1'b1;
          fp_retired[last_cm_old_q[i]] = 1'b1;
        end
      end
    end
  end

  logic [NUM_THREADS-1:0] spared;  // not killed while another thread was
  logic [NUM_THREADS-1:0] map_changed;
  logic [NUM_THREADS-1:0] committed_changed;
  logic [NUM_THREADS-1:0] busy_changed;
  logic [NUM_THREADS-1:0] rob_changed;
  logic [NUM_THREADS-1:0] ckpt_changed;

  always_comb begin
    logic any_kill;
    any_kill = 1'b0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      any_kill = any_kill || last_kill_q[t].valid;
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      spared[t] = last_live_q && any_kill && !last_kill_q[t].valid;
      map_changed[t] = 1'b0;
      committed_changed[t] = 1'b0;
      busy_changed[t] = 1'b0;
      ckpt_changed[t] = 1'b0;

      // Map entries and the committed vector
      for (int p = 0; p < INT_PREGS; p++) begin
        if ((last_int_owner_q[p] == tid_t'(t)) && last_int_valid_q[p] && !int_renamed[p] &&
            (!int_valid[p] || (int_owner[p] != tid_t'(t)) || (int_name[p] != last_int_name_q[p]))) begin
          map_changed[t] = 1'b1;
        end
        if ((int_owner[p] == tid_t'(t)) && int_valid[p] && !int_renamed[p] &&
            (!last_int_valid_q[p] || (last_int_owner_q[p] != tid_t'(t)))) begin
          map_changed[t] = 1'b1;
        end
        if ((last_int_owner_q[p] == tid_t'(t)) && !int_retired[p] &&
            (int_committed[p] != last_int_committed_q[p])) begin
          committed_changed[t] = 1'b1;
        end
        if (last_int_busy_q[p] && (last_int_busy_tid_q[p] == tid_t'(t)) && !int_retired[p] &&
            (!int_busy[p] || (int_busy_tid[p] != tid_t'(t)) ||
            (int_busy_rob[p] != last_int_busy_rob_q[p]))) begin
          busy_changed[t] = 1'b1;
        end
      end
      for (int p = 0; p < FP_PREGS; p++) begin
        if ((last_fp_owner_q[p] == tid_t'(t)) && last_fp_valid_q[p] && !fp_renamed[p] &&
            (!fp_valid[p] || (fp_owner[p] != tid_t'(t)) || (fp_name[p] != last_fp_name_q[p]))) begin
          map_changed[t] = 1'b1;
        end
        if ((fp_owner[p] == tid_t'(t)) && fp_valid[p] && !fp_renamed[p] &&
            (!last_fp_valid_q[p] || (last_fp_owner_q[p] != tid_t'(t)))) begin
          map_changed[t] = 1'b1;
        end
        if ((last_fp_owner_q[p] == tid_t'(t)) && !fp_retired[p] &&
            (fp_committed[p] != last_fp_committed_q[p])) begin
          committed_changed[t] = 1'b1;
        end
        if (last_fp_busy_q[p] && (last_fp_busy_tid_q[p] == tid_t'(t)) && !fp_retired[p] &&
            (!fp_busy[p] || (fp_busy_tid[p] != tid_t'(t)) ||
            (fp_busy_rob[p] != last_fp_busy_rob_q[p]))) begin
          busy_changed[t] = 1'b1;
        end
      end

      // Reorder buffer queue
      rob_changed[t] = ((rob_head[t] != last_rob_head_q[t]) != (last_cm_count_q[t] != '0)) ||
          ((rob_tail[t] != last_rob_tail_q[t]) != (last_ds_count_q[t] != '0));

      // Checkpoints and their snapshots
      for (int c = 0; c < CHECKPOINTS; c++) begin
        if (last_ckpt_used_q[c] && (last_ckpt_tid_q[c] == tid_t'(t)) && !last_ckpt_resolved_q[c] &&
            (!ckpt_used[c] || (ckpt_tid[c] != tid_t'(t)) || (ckpt_rob[c] != last_ckpt_rob_q[c]))) begin
          ckpt_changed[t] = 1'b1;
        end
        if (last_ckpt_used_q[c] && (last_ckpt_tid_q[c] == tid_t'(t)) && !last_snap_written_q[c] &&
            (snap_mem[c] != last_snap_q[c])) begin
          ckpt_changed[t] = 1'b1;
        end
      end
    end
  end

  // ISSUE PORTS
  for (genvar p = 0; p < NUM_ISSUE_PORTS; p++) begin : g_issue
    a_no_killed_issue :
    assert property (@(posedge clk) disable iff (!rst_n) iss[p].valid |-> !is_killed(
        kill[iss[p].tid], iss[p].rob
    ))
    else $error("engine: port %0d issues a killed micro-op", p);
  end

  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_isolation
    a_flush_map :
    assert property (@(posedge clk) disable iff (!rst_n) !(spared[t] && map_changed[t]))
    else $error("engine: a flush of another thread changed thread %0d's map entries", t);

    a_flush_committed :
    assert property (@(posedge clk) disable iff (!rst_n) !(spared[t] && committed_changed[t]))
    else $error("engine: a flush of another thread changed thread %0d's committed vector", t);

    a_flush_free_list :
    assert property (@(posedge clk) disable iff (!rst_n) !(spared[t] && busy_changed[t]))
    else $error("engine: a flush of another thread released thread %0d's registers", t);

    a_flush_rob :
    assert property (@(posedge clk) disable iff (!rst_n) !(spared[t] && rob_changed[t]))
    else $error("engine: a flush of another thread moved thread %0d's reorder buffer queue", t);

    a_flush_checkpoints :
    assert property (@(posedge clk) disable iff (!rst_n) !(spared[t] && ckpt_changed[t]))
    else $error("engine: a flush of another thread changed thread %0d's checkpoints", t);

    // The reorder buffer holds the restore cycle from its own copy of the kill
    a_restore_copy :
    assert property (@(posedge clk) disable iff (!rst_n) rob_restore[t] == kill[t].valid)
    else $error("engine: restore register of thread %0d differs from the kill", t);

    a_restore_no_commit :
    assert property (@(posedge clk) disable iff (!rst_n) kill[t].valid |-> cm_count[t] == '0)
    else $error("engine: thread %0d commits in its restore cycle", t);
  end

  // Nothing is taken while reset is held
  a_reset_take :
  assert property (@(posedge clk) !rst_n |-> fe_take == '0)
  else $error("engine: micro-ops taken in reset");

endmodule

bind kv_engine kv_engine_chk u_engine_chk (
    .clk(clk),
    .rst_n(rst_n),
    .kill(u_flush_if.kill),
    .iss(iss),
    .rob_restore(u_rob.restore_q),
    .fe_take(fe_take),
    .int_avail(u_rename_cluster.u_int_free_list.avail_q),
    .int_prepick_count(u_rename_cluster.u_int_fl_if.prepick_count),
    .int_prepick_tag(u_rename_cluster.u_int_fl_if.prepick_tag),
    .fp_avail(u_rename_cluster.u_fp_free_list.avail_q),
    .fp_prepick_count(u_rename_cluster.u_fp_fl_if.prepick_count),
    .fp_prepick_tag(u_rename_cluster.u_fp_fl_if.prepick_tag),
    .int_valid(u_rename_cluster.u_map_if.int_valid),
    .int_owner(u_rename_cluster.u_map_if.int_owner),
    .int_name(u_rename_cluster.u_rename.u_int_cam.entry_name),
    .fp_valid(u_rename_cluster.u_map_if.fp_valid),
    .fp_owner(u_rename_cluster.u_map_if.fp_owner),
    .fp_name(u_rename_cluster.u_rename.u_fp_cam.entry_name),
    .int_inflight(u_credit_if.int_inflight),
    .fp_inflight(u_credit_if.fp_inflight),
    .ds_slot(u_ds_if.slot),
    .cm(u_release_if.cm),
    .cm_old_tag(u_release_if.old_tag),
    .cm_count(u_commit_if.count),
    .int_committed(u_rename_cluster.u_checkpoint_store.int_committed_q),
    .fp_committed(u_rename_cluster.u_checkpoint_store.fp_committed_q),
    .int_busy(u_rename_cluster.u_int_free_list.inflight_q),
    .int_busy_tid(u_rename_cluster.u_int_free_list.owner_q),
    .int_busy_rob(u_rename_cluster.u_int_free_list.rob_q),
    .fp_busy(u_rename_cluster.u_fp_free_list.inflight_q),
    .fp_busy_tid(u_rename_cluster.u_fp_free_list.owner_q),
    .fp_busy_rob(u_rename_cluster.u_fp_free_list.rob_q),
    .rob_head(u_rob.head_q),
    .rob_tail(u_rob.tail_q),
    .ckpt_used(u_rename_cluster.u_checkpoint_store.used_q),
    .ckpt_tid(u_rename_cluster.u_checkpoint_store.ckpt_tid_q),
    .ckpt_rob(u_rename_cluster.u_checkpoint_store.ckpt_rob_q),
    .ckpt_free(u_flush_if.ckpt_free),
    .ckpt_free_id(u_flush_if.ckpt_free_id),
    .snap_write(u_rename_cluster.u_checkpoint_store.snap_we),
    .snap_write_id(u_rename_cluster.u_checkpoint_store.snap_waddr),
    .snap_mem(u_rename_cluster.u_checkpoint_store.u_snap_ram.mem)
);
