// Register invariants of rename, bound to kv_engine.
module kv_regs_chk
  import kv_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input kill_t [NUM_THREADS-1:0] kill,

    // FREE LISTS
    input logic  [              INT_PREGS-1:0] int_avail,
    input logic  [              INT_PREGS-1:0] int_inflight,
    input logic  [$clog2(PREPICK_DEPTH+1)-1:0] int_prepick_count,
    input ptag_t [          PREPICK_DEPTH-1:0] int_prepick_tag,
    input logic  [                 TAKE_W-1:0] int_pop_count,
    input logic  [               FP_PREGS-1:0] fp_avail,
    input logic  [               FP_PREGS-1:0] fp_inflight,
    input logic  [$clog2(PREPICK_DEPTH+1)-1:0] fp_prepick_count,
    input ptag_t [          PREPICK_DEPTH-1:0] fp_prepick_tag,
    input logic  [                 TAKE_W-1:0] fp_pop_count,
    input logic  [                 TAKE_W-1:0] int_rename_take,
    input logic  [                 TAKE_W-1:0] fp_rename_take,

    // MAP AND COMMITTED VECTOR
    input logic  [INT_PREGS-1:0] int_valid,
    input tid_t  [INT_PREGS-1:0] int_owner,
    input areg_t [INT_PREGS-1:0] int_name,
    input logic  [INT_PREGS-1:0] int_committed,
    input logic  [ FP_PREGS-1:0] fp_valid,
    input tid_t  [ FP_PREGS-1:0] fp_owner,
    input areg_t [ FP_PREGS-1:0] fp_name,
    input logic  [ FP_PREGS-1:0] fp_committed,

    // DISPATCH AND COMMIT
    input rn_slot_t [WIDTH-1:0] ds_slot,
    input commit_t  [WIDTH-1:0] cm
);

  localparam int unsigned PREGS = (INT_PREGS > FP_PREGS) ? INT_PREGS : FP_PREGS;
  localparam int unsigned QCOUNT_W = $clog2(PREPICK_DEPTH + 1);

  typedef logic [PREGS-1:0] pvec_t;

  // UNCOMMITTED DESTINATIONS
  // Every destination that has left DS and whose commit has not yet left the
  // commit register, and that has not been killed, indexed by reorder buffer
  // slot. A destination in the commit register is still awaiting release.
  logic    [ROB_ENTRIES-1:0] held_q;
  tid_t    [ROB_ENTRIES-1:0] held_tid_q;
  rob_id_t [ROB_ENTRIES-1:0] held_rob_q;
  rclass_e [ROB_ENTRIES-1:0] held_class_q;
  ptag_t   [ROB_ENTRIES-1:0] held_new_q;
  ptag_t   [ROB_ENTRIES-1:0] held_old_q;

  logic    [      WIDTH-1:0] ds_dst;

  always_comb begin
    for (int i = 0; i < WIDTH; i++) begin
      ds_dst[i] = ds_slot[i].valid && ds_slot[i].uop.dst.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_q <= '0;
    end else begin
      for (int e = 0; e < ROB_ENTRIES; e++) begin
        if (held_q[e] && is_killed(kill[held_tid_q[e]], held_rob_q[e])) begin
          held_q[e] <= 1'b0;
        end
      end
      for (int i = 0; i < WIDTH; i++) begin
        if (cm[i].valid) begin
          held_q[cm[i].rob[ROB_IDX_W-1:0]] <= 1'b0;
        end
      end
      for (int i = 0; i < WIDTH; i++) begin
        if (ds_slot[i].valid && !kill[ds_slot[i].tid].valid) begin
          held_q[ds_slot[i].rob[ROB_IDX_W-1:0]] <= ds_dst[i];
          held_tid_q[ds_slot[i].rob[ROB_IDX_W-1:0]] <= ds_slot[i].tid;
          held_rob_q[ds_slot[i].rob[ROB_IDX_W-1:0]] <= ds_slot[i].rob;
          held_class_q[ds_slot[i].rob[ROB_IDX_W-1:0]] <= ds_slot[i].uop.dst.rclass;
          held_new_q[ds_slot[i].rob[ROB_IDX_W-1:0]] <= ds_slot[i].pdst;
          held_old_q[ds_slot[i].rob[ROB_IDX_W-1:0]] <= ds_slot[i].pdst_old;
        end
      end
    end
  end

  // AWAITING RELEASE
  // The old tag of every uncommitted destination, DS slots included because
  // the map already holds their write.
  pvec_t [1:0] awaiting;
  logic  [1:0] awaiting_twice;
  pvec_t [1:0] held_new;

  always_comb begin
    awaiting = '0;
    awaiting_twice = '0;
    held_new = '0;
    for (int e = 0; e < ROB_ENTRIES; e++) begin
      if (held_q[e]) begin
        awaiting_twice[held_class_q[e]] = awaiting_twice[held_class_q[e]] ||
            awaiting[held_class_q[e]][held_old_q[e]];
        awaiting[held_class_q[e]][held_old_q[e]] = 1'b1;
        held_new[held_class_q[e]][held_new_q[e]] = 1'b1;
      end
    end
    for (int i = 0; i < WIDTH; i++) begin
      if (ds_dst[i]) begin
        awaiting_twice[ds_slot[i].uop.dst.rclass] = awaiting_twice[ds_slot[i].uop.dst.rclass] ||
            awaiting[ds_slot[i].uop.dst.rclass][ds_slot[i].pdst_old];
        awaiting[ds_slot[i].uop.dst.rclass][ds_slot[i].pdst_old] = 1'b1;
        held_new[ds_slot[i].uop.dst.rclass][ds_slot[i].pdst] = 1'b1;
      end
    end
  end

  // FREE
  pvec_t [1:0] free;
  logic  [1:0] queue_bad;

  always_comb begin
    free = '0;
    queue_bad = '0;
    free[RC_INT][INT_PREGS-1:0] = int_avail;
    free[RC_FP][FP_PREGS-1:0] = fp_avail;
    for (int j = 0; j < PREPICK_DEPTH; j++) begin
      if (QCOUNT_W'(j) < int_prepick_count) begin
        queue_bad[RC_INT] = queue_bad[RC_INT] || (int'(int_prepick_tag[j]) >= INT_PREGS) ||
            free[RC_INT][int_prepick_tag[j]];
        free[RC_INT][int_prepick_tag[j]] = 1'b1;
      end
      if (QCOUNT_W'(j) < fp_prepick_count) begin
        queue_bad[RC_FP] = queue_bad[RC_FP] || (int'(fp_prepick_tag[j]) >= FP_PREGS) ||
            free[RC_FP][fp_prepick_tag[j]];
        free[RC_FP][fp_prepick_tag[j]] = 1'b1;
      end
    end
  end

  // MAPPED
  // Tags taken in RN1 count as mapped for the cycle before RN2 writes them.
  pvec_t [1:0] renaming_q;
  pvec_t [1:0] mapped;

  always_ff @(posedge clk) begin
    renaming_q <= '0;
    if (rst_n) begin
      for (int j = 0; j < WIDTH; j++) begin
        if (TAKE_W'(j) < int_pop_count) begin
          renaming_q[RC_INT][int_prepick_tag[j]] <= 1'b1;
        end
        if (TAKE_W'(j) < fp_pop_count) begin
          renaming_q[RC_FP][fp_prepick_tag[j]] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    mapped = renaming_q;
    mapped[RC_INT][INT_PREGS-1:0] = mapped[RC_INT][INT_PREGS-1:0] | int_valid;
    mapped[RC_FP][FP_PREGS-1:0] = mapped[RC_FP][FP_PREGS-1:0] | fp_valid;
  end

  // COMMITTED NAMES
  logic [1:0] committed_bad;

  always_comb begin
    logic [1:0][NUM_THREADS-1:0][ARCH_REGS-1:0] seen;
    seen = '0;
    committed_bad = '0;
    for (int p = 0; p < INT_PREGS; p++) begin
      if (int_committed[p]) begin
        committed_bad[RC_INT] = committed_bad[RC_INT] || seen[RC_INT][int_owner[p]][int_name[p]];
        seen[RC_INT][int_owner[p]][int_name[p]] = 1'b1;
      end
    end
    for (int p = 0; p < FP_PREGS; p++) begin
      if (fp_committed[p]) begin
        committed_bad[RC_FP] = committed_bad[RC_FP] || seen[RC_FP][fp_owner[p]][fp_name[p]];
        seen[RC_FP][fp_owner[p]][fp_name[p]] = 1'b1;
      end
    end
    committed_bad[RC_INT] = committed_bad[RC_INT] || (seen[RC_INT] != '1);
    committed_bad[RC_FP]  = committed_bad[RC_FP] || (seen[RC_FP] != '1);
  end

  // Unused bits of the narrower class read as covered.
  pvec_t [1:0] present;
  pvec_t [1:0] inflight;

  always_comb begin
    present = '0;
    inflight = '0;
    present[RC_INT][INT_PREGS-1:0] = '1;
    present[RC_FP][FP_PREGS-1:0] = '1;
    inflight[RC_INT][INT_PREGS-1:0] = int_inflight;
    inflight[RC_FP][FP_PREGS-1:0] = fp_inflight;
  end

  // COMMITTED NOT FREE
  // A flush in the cycle the registered commit arrives applies that commit
  // first, so a register of the committed vector is never free.
  pvec_t [1:0] committed;

  always_comb begin
    committed = '0;
    committed[RC_INT][INT_PREGS-1:0] = int_committed;
    committed[RC_FP][FP_PREGS-1:0] = fp_committed;
  end

  // PROPERTIES
  for (genvar r = 0; r < 2; r++) begin : g_class
    a_free_mapped :
    assert property (@(posedge clk) disable iff (!rst_n) (free[r] & mapped[r]) == '0)
    else $error("registers: class %0d register both free and mapped", r);

    a_free_awaiting :
    assert property (@(posedge clk) disable iff (!rst_n) (free[r] & awaiting[r]) == '0)
    else $error("registers: class %0d register both free and awaiting release", r);

    a_mapped_awaiting :
    assert property (@(posedge clk) disable iff (!rst_n) (mapped[r] & awaiting[r]) == '0)
    else $error("registers: class %0d register both mapped and awaiting release", r);

    a_classified :
    assert property (@(posedge clk) disable iff (!rst_n)
        (free[r] | mapped[r] | awaiting[r] | ~present[r]) == '1)
    else $error("registers: class %0d register neither free, mapped nor awaiting release", r);

    a_awaiting_once :
    assert property (@(posedge clk) disable iff (!rst_n) !awaiting_twice[r])
    else $error("registers: class %0d old tag held by two uncommitted micro-ops", r);

    a_committed_once :
    assert property (@(posedge clk) disable iff (!rst_n) !committed_bad[r])
    else $error("registers: class %0d name with no or two committed registers", r);

    a_committed_not_free :
    assert property (@(posedge clk) disable iff (!rst_n) (committed[r] & free[r]) == '0)
    else $error("registers: class %0d register in the committed vector and free", r);

    // A tag taken in RN1 waits a cycle in the free list before its in-flight
    // bit is set, so the tags in RN2 are not in flight yet.
    a_inflight :
    assert property (@(posedge clk) disable iff (!rst_n)
        inflight[r] == held_new[r] && (inflight[r] & renaming_q[r]) == '0)
    else $error("registers: class %0d in-flight bits differ from uncommitted destinations", r);

    a_queue :
    assert property (@(posedge clk) disable iff (!rst_n) !queue_bad[r])
    else $error("registers: class %0d pre-picked tag repeated, free or out of range", r);
  end

  // The free lists count the take from thread select's grants, rename from
  // its slots.
  a_int_take_count :
  assert property (@(posedge clk) disable iff (!rst_n) int_pop_count == int_rename_take)
  else
    $error(
        "registers: integer free list takes %0d tags, rename %0d", int_pop_count, int_rename_take
    );

  a_fp_take_count :
  assert property (@(posedge clk) disable iff (!rst_n) fp_pop_count == fp_rename_take)
  else $error("registers: FP free list takes %0d tags, rename %0d", fp_pop_count, fp_rename_take);

endmodule

bind kv_engine kv_regs_chk u_regs_chk (
    .clk(clk),
    .rst_n(rst_n),
    .kill(u_flush_if.kill),
    .int_avail(u_rename_cluster.u_int_free_list.avail_q),
    .int_inflight(u_rename_cluster.u_int_free_list.inflight_q),
    .int_prepick_count(u_rename_cluster.u_int_fl_if.prepick_count),
    .int_prepick_tag(u_rename_cluster.u_int_fl_if.prepick_tag),
    .int_pop_count(u_rename_cluster.u_int_free_list.take_count),
    .fp_avail(u_rename_cluster.u_fp_free_list.avail_q),
    .fp_inflight(u_rename_cluster.u_fp_free_list.inflight_q),
    .fp_prepick_count(u_rename_cluster.u_fp_fl_if.prepick_count),
    .fp_prepick_tag(u_rename_cluster.u_fp_fl_if.prepick_tag),
    .fp_pop_count(u_rename_cluster.u_fp_free_list.take_count),
    .int_rename_take(u_rename_cluster.u_rename.int_take),
    .fp_rename_take(u_rename_cluster.u_rename.fp_take),
    .int_valid(u_rename_cluster.u_map_if.int_valid),
    .int_owner(u_rename_cluster.u_map_if.int_owner),
    .int_name(u_rename_cluster.u_rename.u_int_cam.entry_name),
    .int_committed(u_rename_cluster.u_checkpoint_store.int_committed_q),
    .fp_valid(u_rename_cluster.u_map_if.fp_valid),
    .fp_owner(u_rename_cluster.u_map_if.fp_owner),
    .fp_name(u_rename_cluster.u_rename.u_fp_cam.entry_name),
    .fp_committed(u_rename_cluster.u_checkpoint_store.fp_committed_q),
    .ds_slot(u_ds_if.slot),
    .cm(u_release_if.cm)
);
